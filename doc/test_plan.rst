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
     - ``test_constant.test_constant_colour_every_mode``, ``test_textures`` (checkerboard, curved lines, bricks, text, odd sizes, magnification, mirror corner, seams, LOD controls, array layers, special coordinates, formats), ``test_edges`` (LOD edge values, large textures, address wrap)
   * - Texel cache
     - ``test_cache`` (cold footprints across tile corners, hit under miss, four ways of a set, slot table and pending queue full, descriptor miss then back-to-back requests, output backpressure, AXI backpressure and interleave, RGBA8 and RGBA16F descriptors aliasing one buffer, random traffic over odd and non-tile-multiple sizes with repeat and mirror wrapping), ``test_placement`` (a fill error on one copy of a line after an interior warm-up and on a natural copy while seam copies are held, random bursts each with a failed fill of one copy, and the lines fetched by seam quads of every size pair, all checked per quad and per fetched line against the placement model), ``dv/units/tag``, and the placement model's own tests in ``dv/model/tests``
   * - Errors
     - ``test_errors`` (descriptor checks, descriptor read errors, fill errors on either beat)
   * - Ordering
     - ``test_invalidate`` (descriptor and texel invalidation in flight, table base and parameter writes under traffic, reads in flight not kept), ``test_mix.test_random_mix``
   * - Registers and reset
     - ``test_registers``, ``test_reset`` (every port offered an access in every cycle from reset release, reset in mid-traffic)
   * - Performance
     - ``test_perf`` (hit latency and throughput in the interior and at repeat seams of sizes 3, 5, 9, 12 and 13 in RGBA8 and RGBA16F, 16-probe footprints on the u seam, streaming trilinear in 8x8-quad tiles and in scanline order 512 and 2048 texels wide)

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
   * - Clamp to border and depth compare
     - border colour at every edge in every format; every compare function against texels equal to, below and above the reference
   * - BC formats and R32F
     - every format in every filter mode with constant and random blocks; R32F exact rounding
