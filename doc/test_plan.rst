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
     - ``test_aniso`` (derivatives (13,0) and (12,5) on 64x64 with one level, three probes at level 0 with the high-quality preset, and with a full chain past the 1x1 level, one probe, both presets and both probe filters; iProbes clamped to maxProbes 1, 2, 7 and 16 with widening; magnification below one texel on both axes; ceiling-rule sets whose blurFactor times aliasFactor is 2 or more; every probe count from 1 to 16; lanes of one quad with different counts, the largest in each lane in turn; constant colour in every filter mode, parameter set and probe filter; the Gaussian probe filter in point, bilinear and trilinear filtering; random anisotropic traffic with backpressure), ``test_perf`` (hit latency and throughput of anisotropic quads with Nmax 1, 2, 8 and 16 and with mixed lane counts), model tests ``dv/model/tests/test_feline.py`` (constant tables against the specification, rows summing to one, clamps, ceiling rule, agreement with the double-precision Feline equations) and ``test_ewa.py`` (mean error of each parameter set and probe filter against the float EWA reference)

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

Anisotropic error against the EWA reference
-------------------------------------------

The float EWA reference (``dv/model/ewa.py``) filters with the Gaussian exp(-2 d^2) over the footprint ellipse, with both radii at least one texel, from the single level in which the minor radius is 1.5 to 3 texels, as the mip-mapped EWA of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" (Section 4) does. The model is compared with it on 64x64 RGBA8 checkerboard, curved-line, brick and text textures with box-filtered mip chains, at 128 footprints per texture (12 angles, anisotropy ratios 1 to 16, minor radii of 1 and 2.5 texels, and the (13,0) and (12,5) footprint), with maxProbes 16 and repeat wrapping. The bound on the mean absolute error of every channel is 0.02 of full scale for the high-quality preset and 0.03 for the high-efficiency preset and for custom sets. The figures below were measured by ``make test`` (``dv/model/tests/test_ewa.py``), which prints them with each run.

.. list-table::
   :header-rows: 1

   * - Parameter set
     - Probe filter
     - Mean error R, G, B, A
     - Bound
   * - high quality (PARAM0 at reset)
     - bilinear
     - 0.0177, 0.0189, 0.0201, 0.0011
     - 0.02, missed on B (expected failure)
   * - high quality
     - Gaussian
     - 0.0173, 0.0180, 0.0195, 0.0012
     - 0.02
   * - high efficiency (PARAM1 at reset)
     - bilinear
     - 0.0167, 0.0178, 0.0189, 0.0010
     - 0.03
   * - high efficiency
     - Gaussian
     - 0.0172, 0.0180, 0.0192, 0.0011
     - 0.03
   * - custom, factors 1.0, nearest rule
     - bilinear
     - 0.0132, 0.0146, 0.0153, 0.0006
     - 0.03
   * - custom, factors 1.0, nearest rule
     - Gaussian
     - 0.0129, 0.0140, 0.0149, 0.0007
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - bilinear
     - 0.0173, 0.0182, 0.0194, 0.0011
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - Gaussian
     - 0.0177, 0.0183, 0.0197, 0.0013
     - 0.03
