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
     - ``test_cache`` (cold footprints across tile corners, hit under miss, four ways of a set, slot table and pending queue full, descriptor miss then back-to-back requests, output backpressure, AXI backpressure and interleave), ``dv/units/tag``
   * - Errors
     - ``test_errors`` (descriptor checks, descriptor read errors, fill errors on either beat)
   * - Ordering
     - ``test_invalidate`` (descriptor and texel invalidation in flight, table base and parameter writes under traffic, reads in flight not kept), ``test_mix.test_random_mix``
   * - Registers and reset
     - ``test_registers``, ``test_reset`` (every port offered an access in every cycle from reset release, reset in mid-traffic)
   * - Performance
     - ``test_perf`` (hit latency, hit throughput, seam pass cost, streaming trilinear in block and scanline order)
   * - Anisotropic filtering and probe filters
     - ``test_aniso`` (derivatives (13,0) and (12,5) on 64x64 with one level, three probes at level 0 with the high-quality preset, and with a full chain past the 1x1 level, one probe, both presets and both probe filters; iProbes clamped to maxProbes 1, 2, 7 and 16 with widening; magnification below one texel on both axes; ceiling-rule sets whose blurFactor times aliasFactor is 2 or more; every probe count from 1 to 16; constant colour in every filter mode, parameter set and probe filter; the Gaussian probe filter in point, bilinear and trilinear filtering; random anisotropic traffic with backpressure), ``test_perf`` (hit latency and throughput of anisotropic quads with Nmax 1, 2, 8 and 16 and with mixed lane counts), model tests ``dv/model/tests/test_feline.py`` (constant tables against the specification, rows summing to one, clamps, ceiling rule, agreement with the double-precision Feline equations) and ``test_ewa.py`` (mean error of each parameter set and probe filter against the float EWA reference)

Features not built yet
----------------------

Each case below has its rule in the specification and becomes a test when its feature is built.

.. list-table::
   :header-rows: 1

   * - Feature
     - Planned tests
   * - Cube maps
     - a derivative parallel to the direction (zero after the quotient rule in fp32); a 64x64-face cube with an anisotropic lane reaching 88 texels past the face edge, checked to fold once and clamp to the adjacent face; footprints across face edges and corners; cube seams with invalidation in flight
   * - Clamp to border and depth compare
     - border colour at every edge in every format; every compare function against texels equal to, below and above the reference
   * - BC formats and R32F
     - every format in every filter mode with constant and random blocks; R32F exact rounding
