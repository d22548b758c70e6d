Test plan
=========

The block is verified at the top level against the Python reference model (``dv/model``), which predicts every response bit from the specification. The cocotb testbench (``dv/tests``) drives requests with random gaps, applies random response backpressure, serves memory through an AXI read model with a fixed latency, any-order returns and error injection by address and beat, and scores every response in order. Every test runs with the bound assertion checkers on and from random initial state. ``cpt_tag``, the hardest unit, has its own testbench (``dv/units/tag``) against a cycle-exact model of the cache protocol, and the protocol itself is model-checked in Murphi (``make model``).

Built features
--------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Filtering and numerics
     - ``test_constant`` (constant colour in every format, filter, wrap, size and layer, with the border colour equal to the constant, and a separate anisotropic case), ``test_textures`` (checkerboard, curved lines, bricks, text, odd sizes, magnification, mirror corner, seams, LOD controls, array layers, special coordinates, formats), ``test_edges`` (LOD edge values, large textures, address wrap)
   * - Formats
     - ``test_formats`` (random traffic in all eleven formats for 2D and array textures under gaps, backpressure, reordered and interleaved fills, persistent fill errors and texel invalidation with a rewritten beat; point samples at every texel of BC1, BC3, BC4 and BC5 blocks in both palette modes, BC1 transparent texels included; R32F NaN, infinities, subnormals, signed zeros and extreme values), model tests in ``dv/model/tests/test_formats.py`` against an independent float decoder
   * - Clamp to border
     - ``test_border`` (footprints across every edge in every format, part border and part texture; coordinates far outside, infinite, NaN and on -1, 0, 1 and 2; point filtering on both sides of each edge; every border colour converted in every format, including NaN, signed zeros, infinities, subnormals, values outside the unorm and snorm ranges and sRGB formats; random traffic; constant textures with a matching border)
   * - Depth compare
     - ``test_depth`` (every function at texel centres with references equal to, one ulp below and one ulp above the texel, signed zeros, NaN and infinite references and texels; fractional visibility under bilinear, trilinear and anisotropic filtering; border texels compared through the converted border colour), in R32F, RGBA8 unorm, snorm and sRGB, RGBA16F, BC1 and BC4
   * - Texel cache
     - ``test_cache`` (cold footprints across tile corners, hit under miss, four ways of a set, slot table and pending queue full, descriptor miss then back-to-back requests, output backpressure, AXI backpressure and interleave), ``dv/units/tag``
   * - Errors
     - ``test_errors`` (descriptor checks, descriptor read errors, fill errors on either beat)
   * - Ordering
     - ``test_invalidate`` (descriptor and texel invalidation in flight, table base and parameter writes under traffic, reads in flight not kept), ``test_mix.test_random_mix``
   * - Registers and reset
     - ``test_registers``, ``test_reset`` (every port offered an access in every cycle from reset release, reset in mid-traffic)
   * - Performance
     - ``test_perf`` (hit latency, hit throughput, seam pass cost, streaming trilinear in block and scanline order, hit latency and throughput of BC1, BC3, BC4, BC5 and R32F quads)

Features not built yet
----------------------

Each case below has its rule in the specification and becomes a test when its feature is built.

.. list-table::
   :header-rows: 1

   * - Feature
     - Planned tests
   * - Feline setup
     - derivatives (13,0) and (12,5) on a 64x64 texture with one level (three probes at level 0) and with a full chain past the 1x1 level (one probe); iProbes clamped to maxProbes with widening; a parameter set whose blurFactor times aliasFactor is 2 or more (probe count clamped to 1); the (16,0)/(0,1) 16-probe quad in one pass per probe cycle; the float EWA reference bounding the mean error of both presets
   * - Cube maps
     - a derivative parallel to the direction (zero after the quotient rule in fp32); a 64x64-face cube with an anisotropic lane reaching 88 texels past the face edge, checked to fold once and clamp to the adjacent face; footprints across face edges and corners; cube seams with invalidation in flight
