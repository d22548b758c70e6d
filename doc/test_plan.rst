Test plan
=========

The block is verified at the top level against the Python reference model (``dv/model``), which predicts every response bit from the specification. The cocotb testbench (``dv/tests``) drives requests with random gaps, applies random response backpressure, serves memory through an AXI read model with a fixed latency, any-order returns and error injection by address and beat, and scores every response in order. Every test runs with the bound assertion checkers on and from random initial state. ``cpt_tag``, the hardest unit, has its own testbench (``dv/units/tag``) against a cycle-exact model of the cache protocol, and the protocol itself is model-checked in Murphi (``make model``). ``cpt_cube``, the centre divider of ``cpt_aniso`` and ``cpt_addr`` have testbenches of their own for the cube arithmetic and folding (``dv/units/cube``, ``dv/units/centre``, ``dv/units/cubefold``), and ``cpt_aniso`` has one for the whole setup (``dv/units/aniso``). ``cpt_data`` has a testbench of its own (``dv/units/data``) against a cycle-level model of its ports written from the cache chapters, driven by a model of the tag side that keeps ``pend`` from allocation to the edge that loads a line's last beat into the fill write stage. It compares every ``tx_*`` record, every release and every ``pd_credit`` with its model in every cycle. Its directed tests read every element of every class after interleaved beats, check the issue cycle of a pass whose last beat arrives in cycle F (F + 2 for every parity it reads, whichever beat was last) and of a pass beside a neighbour line in the fill write stage, and check return credits, failed fills and lanes whose fine level reads nothing. Its random tests run mixed traffic, mostly hits with short fills, a pending queue held full for over 1,000 cycles and six resets in traffic. A directed test resets the unit one edge after the bank write of one fill, while the last beat of another is in the fill write stage and with 42 passes in the pending queue, and then reads every element of the lines filled before the reset without a new fill. The banks keep their contents (the Reset section does not clear RAMs), the line whose beat was cut is filled again before it is read, and none of the queued passes leaves. Where the specification leaves a timing open, the model assumes that ``pd_credit`` follows an issue by one cycle and that a returned credit can be spent in the next cycle, and the unit agrees.

Built features
--------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Filtering and numerics
     - ``test_constant`` (constant colour in every format, filter, wrap, size and layer, with the border colour equal to the constant, and a separate anisotropic case), ``test_textures`` (checkerboard, curved lines, bricks, text, odd sizes, magnification, mirror corner, seams, LOD controls, array layers, special coordinates, formats), ``test_edges`` (LOD edge values, large textures, address wrap)
   * - R32F filtering
     - ``test_r32f`` (every filter mode with 1, 2, 4, 8 and 16 probes and both probe filters on spread, full-range and special texels; cancelling sums; opposite texels that cancel beside a survivor in the low bits of the window and a texel truncated into the sticky bit, picked so that the window's result differs from the exact sum rounded once; zero-weight FLT_MAX, -FLT_MAX, +inf and NaN beside a weighted 5.0 at texel centres and whole LODs; constant +inf, -inf, NaN, -0.0, the largest finite and the smallest normal values at 1 and 16 probes, both R32F cases of the design review), model tests in ``dv/model/tests/test_r32f_filter.py`` (exact results where every term has one exponent, the window's error bound, order and scaling properties for mixed exponents, hand-worked sticky, truncation and probe-order cases, subnormals, signed zeros, NaN and infinities, constants in every mode, and depth compare)
   * - Formats
     - ``test_formats`` (random traffic in all eleven formats for 2D and array textures under gaps, backpressure, reordered and interleaved fills, persistent fill errors and texel invalidation with a rewritten beat; point samples at every texel of BC1, BC3, BC4 and BC5 blocks in both palette modes, BC1 transparent texels included; R32F NaN, infinities, subnormals, signed zeros and extreme values), model tests in ``dv/model/tests/test_formats.py`` against an independent float decoder
   * - Clamp to border
     - ``test_border`` (footprints across every edge in every format, part border and part texture; coordinates far outside, infinite, NaN and on -1, 0, 1 and 2; point filtering on both sides of each edge; every border colour converted in every format, including NaN, signed zeros, infinities, subnormals, values outside the unorm and snorm ranges and sRGB formats; random traffic; constant textures with a matching border)
   * - Depth compare
     - ``test_depth`` (every function at texel centres with references equal to, one ulp below and one ulp above the texel, signed zeros, NaN and infinite references and texels; fractional visibility under bilinear, trilinear and anisotropic filtering; border texels compared through the converted border colour), in all eleven formats, each of which must both pass and fail a compare at texel centres
   * - Texel cache
     - ``test_cache`` (cold footprints across tile corners, hit under miss, four ways of a set, slot table and pending queue full, descriptor miss then back-to-back requests, output backpressure, AXI backpressure and interleave, RGBA8 and RGBA16F descriptors aliasing one buffer, random traffic over odd and non-tile-multiple sizes with repeat and mirror wrapping, a long random stream of 1,000 quads over textures that overfill their sets, sent without draining or invalidating, with failed fills on sixteen lines at their first use), ``test_placement`` (a fill error on one copy of a line after an interior warm-up and on a natural copy while seam copies are held, random bursts with interleaved fills each with a failed fill on either beat of a line fetched once, of a line fetched as two copies (either copy may take the error), or of a line whose fill failed in an earlier burst (the failed way stays taken, and a refetch may replace it or any line that no quad of its burst fetched and its own pass does not read), and the lines fetched by seam quads of every size pair, all checked per quad and per fetched line against the placement model), ``dv/units/tag``, and the placement model's own tests in ``dv/model/tests``. The long stream is checked by a replay of the whole stream (``dv/tests/cache_replay.py``) that keeps every state of the texel cache that the rules allow, with four ways per set from the architecture, because the Cache placement section states neither the ways nor a victim rule. Each pass looks up the copies that the placement rules name, in order. A miss in a full set may replace any way that the same pass does not look up and that is free by the AR of its fill. A way is free once its own fill has ended and every pass that looked it up has read, and a pass reads no earlier than 4 edges after the last beat of every fill that it found, in any set. The miss is looked up no earlier than the free edge of the way that it takes, which orders it after every failed fill that ended before that edge. A failed fill is seen by the lookups before its last beat and refetched by those after it. Each fetch must take a fill of its line whose AR follows the quad's request and whose last beat comes at least 13 edges before the quad's response, a quad that sees a failed fill must respond at least 13 edges after its last beat, every fill must be taken once, and the error flag of every quad must follow from the outcome. The Performance section gives the 4 and the 13 edges. Each set is replayed on its own, sets that may share a fill of one line (copies at corner-placed seams) are replayed together until the fill is given, and all sets are joined on the error flags and on one monotone order of lookups against the failed-fill ends, so correlations between sets are kept over the whole stream. The test also shows that the replay rejects the stream with one error flag flipped and with its first fill removed, and ``dv/model/tests/test_cache_replay.py`` gives the replay a short stream for each of the two rules on reads and victims that it must reject. The specification does not say that passes read in request order, so the replay bounds the read of a pass by its own fills only, not by the passes ahead of it. Because the sets of a pass are replayed apart, the bound that one group of sets gives the others is the least over that group's outcomes. Because the victim is free, a refetch that another victim choice would avoid is not an error.
   * - Fill write timing
     - ``test_fill_timing`` (a pass that waits at the head of the pending queue for the fill of its line, with good beats and with SLVERR on beat 0 and on beat 1: the response follows the last R beat by the distance that the Performance section of the specification gives, with the data or the error flag and zero data)
   * - Full queues
     - ``test_full_queues`` (responses held while one- and two-probe quads fill the slot table, the request queue and every queue below it together, checked against the model)
   * - Errors
     - ``test_errors`` (descriptor checks, descriptor read errors, fill errors on either beat, and random trilinear and anisotropic traffic over four 2D textures, two with corner-placed seams, with SLVERR and DECERR on either beat of 32 lines at their first use, 16 of them injected twice so that the refetch after the failed fill fails again, and R beats of different IDs interleaved, failed bursts among them on both beats). The random test compares data with the model and checks the error flag of every quad and every fill with the replay of the texel cache described under Texel cache, and every injection must be used. Which quads see a failed fill is fixed by the specification except for quads that look the line up while the fill's last beat may or may not have passed. The replay accepts either flag only for those, with one order of lookups for all failed fills.
   * - Ordering
     - ``test_invalidate`` (descriptor and texel invalidation in flight, table base and parameter writes under traffic, reads in flight not kept), ``test_mix.test_random_mix``
   * - Registers and reset
     - ``test_registers``, ``test_reset`` (every port offered an access in every cycle from reset release, reset in mid-traffic)
   * - Performance
     - ``test_perf`` (hit latency and throughput in the interior and at repeat seams of sizes 3, 5, 9, 12 and 13 in RGBA8 and RGBA16F, 16-probe footprints on the u seam, streaming trilinear in 8x8-quad tiles and in scanline order 512 and 2048 texels wide, hit latency and throughput of BC1, BC3, BC4, BC5 and R32F quads)
   * - Cube maps
     - ``test_cube`` (quads straddling each of the 12 edges and 8 corners in point, bilinear, trilinear and anisotropic filtering with implicit and explicit derivatives, in RGBA8, RGBA16F and BC3; the anisotropic probe 88 texels past the edge of a 64-texel face; derivatives parallel to the direction; degenerate directions and face-selection ties; aliasing implicit pairs; directions and derivatives scaled by powers of two up to 2^100; fill errors on one copy of an edge line, checked with every outcome of the victim choice among the ways of failed fills and the lines of earlier bursts, where a quad that would raise the outcomes of its burst past 64 is left out and counted, and so is one whose miss could wait for a fill of its own burst (7 and none in the last run, beside 96 quads sent); constant colours in every format and filter mode; random traffic in RGBA8, RGBA16F, R32F, BC1 and BC3 with gaps, backpressure, fill errors and invalidates), ``test_invalidate.test_invalidate_cube_and_block_quads_in_flight``, ``test_perf.test_cube_hit_latency`` and ``test_perf.test_cube_hit_throughput``. The unit testbenches of ``cpt_cube`` (``dv/units/cube``), of the centre divider (``dv/units/centre``) and of the ``cpt_addr`` folding (``dv/units/cubefold``) check every output against exact Python implementations of the specification written in the tests, and the model tests (``dv/model/tests/test_cube.py``) check the model's edge table against the geometry of the faces.
   * - Descriptor look-ahead
     - ``test_descriptors`` (one quad with new descriptors on an empty block, indices 5, 69, 133 and 197 interleaved while their reads are in flight, 24 quads with new descriptors against the 16 read slots of each kind and the 16-quad request queue, 96 fills and 32 descriptor reads outstanding together on the AR channel, failed reads with quads merged onto them followed by a quad that reads again, reset with 32 descriptor reads in flight), ``test_invalidate`` (an invalidate between a miss and its return, with the descriptor rewritten, and between a failed read and the head of the request queue), ``test_perf`` (runs of 16 and 32 quads with new textures and samplers after an invalidate, and the cases of the design review in which textures 5 and 69 share one entry of a direct-mapped cache: indices 5, 69, 133 and 197 alternated, and 64 distinct indices then a 65th, at the hit latency and rate), model tests ``dv/model/tests/test_descriptor_cache.py``. Every descriptor read of these tests is checked against the ID table of the specification.
   * - Anisotropic setup unit
     - ``dv/units/aniso`` compares every field of the ``cpt_aniso`` output record (centre, stepping vector, layer, face, level, blend fraction, probe count, weight row, reference, slot, error flag and the descriptor copies) with the model's LOD, Feline and cube functions, on random 2D, array and cube quads under the reset and random parameter sets, zero, infinite, NaN, subnormal and extreme derivatives, ratios on the ties of both probe-count rules, explicit LODs at and one step either side of the 1x1 level, and cube records from directions and from raw face operands. Records are matched to quads by ``qa_valid`` in input order, because the unit has no ready signal and its latency is the architecture's, not the specification's. Each record must leave within 32 cycles, the hit latency of the whole block, and each cube record must be popped once per quad. A 2D centre is expected exactly as given, subnormal too, because the Probe positions section reads a subnormal centre as zero where the positions are formed, and the model does the same. Error quads are checked for what the specification gives them, one record each in request order with its slot and the error flag, and half of them carry random descriptor copies and lanes, as a quad that failed in the descriptor stage can (``test_error_quads`` puts 30% of them, and runs of up to 12, among good quads sent back to back). The other fields of an error quad's record are not checked, because the specification gives an error quad no probe, level or coordinate.
   * - Anisotropic filtering and probe filters
     - ``test_aniso`` (derivatives (13,0) and (12,5) on 64x64 with one level, three probes at level 0 with the high-quality preset, and with a full chain past the 1x1 level, one probe, both presets and both probe filters; iProbes clamped to maxProbes 1, 2, 7 and 16 with widening; magnification below one texel on both axes; ceiling-rule sets whose blurFactor times aliasFactor is 2 or more; every probe count from 1 to 16; lanes of one quad with different counts, the largest in each lane in turn; constant colour in every filter mode, parameter set and probe filter; the Gaussian probe filter in point, bilinear and trilinear filtering; random anisotropic traffic with backpressure), ``test_perf`` (hit latency and throughput of anisotropic quads with Nmax 1, 2, 8 and 16 and with mixed lane counts), model tests ``dv/model/tests/test_feline.py`` (constant tables against the specification, rows summing to one, clamps, ceiling rule, agreement with the double-precision Feline equations) and ``test_ewa.py`` (mean error of each parameter set and probe filter against the float EWA reference)

Anisotropic error against the EWA reference
-------------------------------------------

The float EWA reference (``dv/model/ewa.py``) filters with the Gaussian exp(-2 d^2) over the footprint ellipse, with both radii at least one texel, from the single level in which the minor radius is 1.5 to 3 texels, as the mip-mapped EWA of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" (Section 4) does. It addresses texels by the wrap mode of the sampler (repeat, mirrored repeat or clamp to edge). The model is compared with it on 64x64 RGBA8 checkerboard, curved-line, brick and text textures with box-filtered mip chains, at 128 footprints per texture (12 angles, anisotropy ratios 1 to 16, minor radii of 1 and 2.5 texels, and the (13,0) and (12,5) footprint), for every parameter set and probe filter at maxProbes 16, 8 and 4 and with repeat, mirror and clamp-to-edge wrapping. The bound on the mean absolute error of every channel is 0.02 of full scale for the high-quality preset and 0.03 for the high-efficiency preset and for custom sets. The table gives the mean error of the blue channel, which is the largest of the four in every case. The figures were measured by ``make test`` (``dv/model/tests/test_ewa.py``), which prints all four channels with each run. A missed bound is an expected failure of that test.

.. list-table::
   :header-rows: 1

   * - Parameter set
     - Probe filter
     - maxProbes
     - Repeat
     - Mirror
     - Clamp to edge
     - Bound
   * - high quality
     - bilinear
     - 16
     - 0.0201 (missed)
     - 0.0200
     - 0.0233 (missed)
     - 0.02
   * - high quality
     - bilinear
     - 8
     - 0.0225 (missed)
     - 0.0226 (missed)
     - 0.0263 (missed)
     - 0.02
   * - high quality
     - bilinear
     - 4
     - 0.0264 (missed)
     - 0.0264 (missed)
     - 0.0305 (missed)
     - 0.02
   * - high quality
     - Gaussian
     - 16
     - 0.0195
     - 0.0194
     - 0.0228 (missed)
     - 0.02
   * - high quality
     - Gaussian
     - 8
     - 0.0221 (missed)
     - 0.0223 (missed)
     - 0.0261 (missed)
     - 0.02
   * - high quality
     - Gaussian
     - 4
     - 0.0261 (missed)
     - 0.0262 (missed)
     - 0.0304 (missed)
     - 0.02
   * - high efficiency
     - bilinear
     - 16
     - 0.0189
     - 0.0188
     - 0.0221
     - 0.03
   * - high efficiency
     - bilinear
     - 8
     - 0.0212
     - 0.0213
     - 0.0250
     - 0.03
   * - high efficiency
     - bilinear
     - 4
     - 0.0255
     - 0.0258
     - 0.0300
     - 0.03
   * - high efficiency
     - Gaussian
     - 16
     - 0.0192
     - 0.0192
     - 0.0226
     - 0.03
   * - high efficiency
     - Gaussian
     - 8
     - 0.0213
     - 0.0216
     - 0.0253
     - 0.03
   * - high efficiency
     - Gaussian
     - 4
     - 0.0255
     - 0.0258
     - 0.0300 (missed)
     - 0.03
   * - custom, factors 1.0, nearest rule
     - bilinear
     - 16
     - 0.0153
     - 0.0155
     - 0.0186
     - 0.03
   * - custom, factors 1.0, nearest rule
     - bilinear
     - 8
     - 0.0193
     - 0.0198
     - 0.0234
     - 0.03
   * - custom, factors 1.0, nearest rule
     - bilinear
     - 4
     - 0.0243
     - 0.0245
     - 0.0288
     - 0.03
   * - custom, factors 1.0, nearest rule
     - Gaussian
     - 16
     - 0.0149
     - 0.0152
     - 0.0183
     - 0.03
   * - custom, factors 1.0, nearest rule
     - Gaussian
     - 8
     - 0.0190
     - 0.0194
     - 0.0232
     - 0.03
   * - custom, factors 1.0, nearest rule
     - Gaussian
     - 4
     - 0.0243
     - 0.0245
     - 0.0289
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - bilinear
     - 16
     - 0.0194
     - 0.0193
     - 0.0228
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - bilinear
     - 8
     - 0.0224
     - 0.0224
     - 0.0262
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - bilinear
     - 4
     - 0.0269
     - 0.0269
     - 0.0310 (missed)
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - Gaussian
     - 16
     - 0.0197
     - 0.0197
     - 0.0232
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - Gaussian
     - 8
     - 0.0224
     - 0.0226
     - 0.0265
     - 0.03
   * - custom, 1.0, 1.25, 1.25, ceiling rule
     - Gaussian
     - 4
     - 0.0266
     - 0.0268
     - 0.0310 (missed)
     - 0.03

The high-quality preset is within its bound only at maxProbes 16, with Gaussian probes under repeat and mirror and with bilinear probes under mirror. The misses come from the algorithm, not from the precision of the arithmetic. Feline evaluated in double precision (``float_setup`` with exact probe positions and weights and a float trilinear filter) gives 0.0202 with bilinear and 0.0195 with Gaussian probes, measured by ``make test`` (``test_ewa.test_double_precision_feline_against_ewa``, an expected failure with bilinear probes).

Cube maps are compared with a float EWA reference of the cube (``ewa_cube_sample`` in ``dv/model/ewa.py``), built from the same equations. The pixel's ellipse lies in the plane of the face that its direction selects, with the face-space derivatives of the projection, and every texel of every face of the chosen level is weighted at its central projection onto that plane, by the Gaussian of its position in the ellipse times its projected area (its area on its own face over A^3, with A the major component of its direction on the pixel's face). Inside a face this is the 2D reference. The cube maps are made from the same four patterns, each face turned and shifted so that the seams differ, at 64 texels per face with box-filtered chains. Each place has 160 footprints (four angles, anisotropy ratios 1 to 16, minor radii of 1 and 2.5 texels, random faces): inside faces, within three texels of an edge at an along-edge position between 0.3 and 0.7, the same past 0.75 of the half face from the face centre, and within three texels of a corner. The custom sets are measured on 2D textures only, to keep the run short. Every footprint is folded by the projective fold of the specification. The figures below were measured by ``make test`` (``dv/model/tests/test_ewa_cube.py``).

.. list-table::
   :header-rows: 1

   * - Parameter set
     - Probe filter
     - Place
     - Mean error R, G, B, A
     - Bound
   * - high quality
     - bilinear
     - inside
     - 0.0171, 0.0187, 0.0192, 0.0007
     - 0.02
   * - high quality
     - bilinear
     - edge
     - 0.0170, 0.0185, 0.0194, 0.0009
     - 0.02
   * - high quality
     - bilinear
     - edge, far along
     - 0.0169, 0.0176, 0.0188, 0.0009
     - 0.02
   * - high quality
     - bilinear
     - corner
     - 0.0183, 0.0204, 0.0207, 0.0003
     - 0.02, missed on G and B (expected failure)
   * - high quality
     - Gaussian
     - inside
     - 0.0158, 0.0174, 0.0180, 0.0007
     - 0.02
   * - high quality
     - Gaussian
     - edge
     - 0.0152, 0.0165, 0.0171, 0.0008
     - 0.02
   * - high quality
     - Gaussian
     - edge, far along
     - 0.0172, 0.0178, 0.0192, 0.0010
     - 0.02
   * - high quality
     - Gaussian
     - corner
     - 0.0170, 0.0190, 0.0194, 0.0003
     - 0.02
   * - high efficiency
     - bilinear
     - inside
     - 0.0168, 0.0181, 0.0186, 0.0006
     - 0.03
   * - high efficiency
     - bilinear
     - edge
     - 0.0172, 0.0187, 0.0194, 0.0008
     - 0.03
   * - high efficiency
     - bilinear
     - edge, far along
     - 0.0160, 0.0169, 0.0177, 0.0007
     - 0.03
   * - high efficiency
     - bilinear
     - corner
     - 0.0207, 0.0235, 0.0237, 0.0003
     - 0.03
   * - high efficiency
     - Gaussian
     - inside
     - 0.0163, 0.0176, 0.0183, 0.0007
     - 0.03
   * - high efficiency
     - Gaussian
     - edge
     - 0.0159, 0.0171, 0.0177, 0.0008
     - 0.03
   * - high efficiency
     - Gaussian
     - edge, far along
     - 0.0170, 0.0180, 0.0189, 0.0008
     - 0.03
   * - high efficiency
     - Gaussian
     - corner
     - 0.0200, 0.0228, 0.0230, 0.0003
     - 0.03

The high-quality preset misses its bound only at corners with bilinear probes, on G and B, and the cause is not traced. The high-efficiency preset stays within its bound everywhere, with 0.0237 at corners. The point of that design review case (8 texels past edge s1 of +X on a 256-texel level, 0.9 of the half face along the edge), which the reference places at depth 7.53 and along-edge position 0.847 (``test_d2_projection_figures``), is folded within 1/64 texel of its projection on both axes (``test_d2_projective_fold_against_projection``).

Random initial state
--------------------

Every simulator build uses ``--x-initial unique --x-assign unique``, and every run starts with ``+verilator+rand+reset+2``, so flops and RAMs come up random. ``make test-top`` runs every module on the default seed. ``make test-init-seeds`` runs ``test_reset``, ``test_registers``, ``test_errors`` and ``test_mix`` again on three named seeds (``libeccio``, ``maestrale`` and ``scirocco``), each turned into a Verilator seed by its checksum. These modules cover reset release on every port, reset in mid-traffic, register reset values, the error paths and the long random mix. The other modules run on the default seed only, to keep the CI run shorter.

Verilator models an asynchronous clear as an edge on the reset. The reset synchroniser comes up random like every other flop, and when its output starts low no unit flop or checker sees a falling reset, so the checkers that are disabled through a flop cleared by reset fired at the first clock edge. The testbench therefore sets the two synchroniser flops high at time zero, before ``rst_n`` falls. The synchronised reset then falls and clears every unit flop at once, as the asynchronous clear does in silicon. No other state is set by the testbench.

The unit testbench of the RAM-backed queues (``dv/units/fifo``) holds ``cpt_fifo_ram`` at 16 x 265 and 192 x 383 bits and ``cpt_fifo_sliced`` with three slices at 16 x 1,321 and 192 x 1,149 bits, the sizes of the return, request and pending queues, and checks valid, count, full and the head word in every cycle against a Python queue. ``test_push_into_ram_while_head_drains`` pushes into the RAM while the head drains one entry a cycle, in 24 orders of push and pop, from row 0 and across the row wrap, so that the head takes a row in the cycle its write register writes it. A random test of 20,000 cycles fills and drains each queue at least three times, and a reset test releases eleven resets in traffic with a push in the first cycle after each. The two deliberate test bugs of the forward path (the head takes the write register, nothing is forwarded) fail the first test with 176 and 272 mismatches and stop on ``a_order`` of the bound checker.

The unit testbenches start from random initial state as well. A ``rst_n`` that comes up low gives no falling edge, so the asynchronously reset flops would keep their random values until the first rising clock edge, and a checker that is disabled through such a flop fires at that edge. Every unit testbench therefore drives ``rst_n`` high for 1 ps and then low before its clock starts (``dv/units/reset_start.py``, and the same lines in the ``cpt_tag`` testbench).

Test lengths
------------

The longest random tests run at a CI length in ``make test`` and at twice that in ``make test-long`` (``CPT_TEST_LENGTH=long``, outside CI), which writes into the same results folders. Coverage and the cover points are taken from the CI lengths. A value of ``CPT_TEST_LENGTH`` other than ``ci`` or ``long`` fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - CI length
     - ``make test-long``
   * - ``test_cache.test_long_random_stream_with_evictions``
     - 500 quads
     - 1,000 quads
   * - ``test_aniso.test_random_aniso_traffic_gaussian``
     - 150 quads
     - 300 quads
   * - ``test_mix.test_random_mix``
     - 6 steps of 60 quads
     - 6 steps of 120 quads
   * - ``test_errors.test_random_fill_errors``
     - 5 segments
     - 8 segments
   * - ``test_cube.test_cube_random_*`` (five tests)
     - 3 phases of 24 quads
     - 3 phases of 48 quads
   * - ``test_formats.test_random_formats_2d``, ``test_random_formats_array``
     - 18 and 15 quads per format
     - 36 and 30 quads per format
   * - ``cpt_data`` unit testbench, random traffic and mostly hits
     - 4,000 and 3,000 cycles
     - 8,000 and 6,000 cycles
   * - ``cpt_fmt`` unit testbench, ``test_block_channel_pairs``
     - every pair with an end at 0, 1, 254 or 255, every pair whose ends differ by at most one, and every fifth other pair, with every selector
     - every endpoint pair

Every mode, phase, invalidate kind and error phase of these tests runs at the CI length. The tests that a mutant row names, ``test_perf`` and the tests whose reach checks need their full length (``cpt_tag`` ``test_stress_wide_and_resets``, ``test_random_odd_sizes``, ``test_random_fill_errors_per_copy`` and ``test_cube_fill_error_per_copy``) run at one length only.

The top-level and unit testbench models are built with ``--output-split-cfuncs 3000``, so that no generated scheduling function holds one compiler for minutes. A cold top-level build on two cores took 199 s with it and 681 s without (``make -C dv/tests build``, ``BUILD_JOBS=2``, on a shared machine), for 1 to 2.5% more processor time in simulation.

Coverage
--------

``make coverage`` runs every test and then reports line and branch coverage of the shipped RTL (``rtl/*.v`` and ``rtl/common/*.v``, without the checkers and the macro models) together with the count of every cover point. The simulator builds of ``make test`` and of the unit testbenches carry ``--coverage-line --coverage-user``, and each run writes its counts beside its results file. CI therefore reports coverage from the runs of ``make test`` (``make coverage-report``) instead of running the tests twice. Mutant builds are made without coverage.

The target is 90% of lines and 90% of branches for the block. The report gives the same figures for each unit and holds each unit to 90% as well. Branches are the two arms of every ``if``, and every ``case`` item counts as a line. Exclusions are listed in ``dv/coverage_exclusions.tsv``, one file or one exactly matching source line per row, each with its reason. The generated constant tables are excluded whole, and so is the default of the cube edge table in ``cpt_addr_cube_edge``, which only the face codes 6 and 7 reach and ``cpt_cube`` never sends. A shortfall or an unhit cover point fails the target unless it is listed in ``dv/coverage_misses.tsv`` with its figure and reason. A listed miss is reported without failing, and a listed miss that is met is reported so that its row can be removed. The report also writes annotated sources and the list of unhit lines to ``build/coverage``.

Coverage costs little in the test builds: the ``cpt_tag`` testbench (27 tests) runs in 1,100 s with it and 967 s without, and the top-level model grows from 82 MB to about 125 MB of C++. The generated tables are built without coverage points, because with them the ``cpt_fmt`` model alone has 16 MB of C++ against 6.9 MB.

The cover points are ``cover property`` statements in ``rtl/checkers/cpt_cover.sv``, which is bound into ``cpt_top`` and reads only its ports and the nets between the units. Descriptor fields are sampled on ``qd_data`` of quads without an error, probe counts and cube faces on ``qa_data``. The fill level of each credit loop is counted in the checker from the valid and credit nets of the loop, and fills and descriptor reads in flight from the AXI handshakes.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Hit when
   * - ``c_filter_point``, ``c_filter_bilinear``, ``c_filter_trilinear``, ``c_filter_aniso``
     - a quad uses the filter mode
   * - ``c_probe_filter_bilinear``, ``c_probe_filter_gauss``
     - a quad that is not point filtered uses the probe filter
   * - ``c_format_rgba8_unorm`` to ``c_format_bc5`` (eleven points)
     - a quad reads a texture of the format
   * - ``c_wrap_u_repeat`` to ``c_wrap_v_border`` (eight points)
     - a quad on a 2D texture or array uses the wrap mode on the axis
   * - ``c_type_2d``, ``c_type_array``, ``c_type_cube``
     - a quad reads a texture of the type
   * - ``c_probes_1`` to ``c_probes_16``
     - an anisotropic lane gets the probe count
   * - ``c_rule_nearest``, ``c_rule_ceiling``
     - an anisotropic quad uses a parameter set with the probe count rule
   * - ``c_face_pos_x`` to ``c_face_neg_z`` (six points)
     - a cube lane is placed on the face
   * - ``c_compare_never`` to ``c_compare_always`` (eight points)
     - a quad uses the depth compare function
   * - ``c_fill_error_first_beat``, ``c_fill_error_last_beat``
     - a fill beat returns SLVERR or DECERR
   * - ``c_desc_read_error``, ``c_error_quad``
     - a descriptor read returns an error, a quad leaves ``cpt_desc`` as an error quad
   * - ``c_slot_table_full``, ``c_request_refused``
     - all 192 slots are in use, a request is offered while ``req_ready`` is low
   * - ``c_request_queue_full``, ``c_quad_queue_full``, ``c_pass_queue_full``, ``c_pending_queue_full``, ``c_return_queue_full``
     - every credit of the loop is taken (16, 16, 8, 192 and 16 entries)
   * - ``c_trackers_full``, ``c_descriptor_reads_all_open``
     - 96 fills are in flight, 32 descriptor reads (every read slot of both kinds) are in flight
   * - ``c_response_backpressure``, ``c_backpressure_every_queue_full``
     - ``resp_ready`` is low while ``resp_valid`` is high, and then also while the slot table and every queue above are full
   * - ``c_invalidate_texels_fills_in_flight``, ``c_invalidate_descriptors_reads_in_flight``
     - a texel invalidate takes effect while a fill is in flight, a descriptor invalidate while a descriptor read is in flight

Mutants
-------

The mutant table (``dv/mutants.tsv``) holds one-line faults in the RTL, drawn with ``shuf`` from a fixed random source across the units, half of them on control lines. Each row gives the file, the line, the old and the new text, the check that must catch the fault and its status. Each fault is applied to a copy of ``rtl/`` and never to the design. The check column takes one of the forms below.

.. list-table::
   :header-rows: 1

   * - Test column
     - Check
   * - ``top:test_cache.test_descriptor_miss_back_to_back``
     - one top-level test case, or several joined by ``|``
   * - ``unit:tag.test_hit_miss_fill``
     - the named test cases of a unit testbench, joined by ``|`` (``unit:tag`` alone runs the whole testbench)
   * - ``eqy:cpt_desc/qd_data``
     - an ``eqy`` proof of the unit with every flip-flop and every RAM instance cut into an input and an output, of the named outputs only, each as a function of the unit's inputs and of the register and RAM outputs
   * - ``eqy:cpt_req``
     - an ``eqy`` proof of a whole unit, or of a proof top in ``dv/mutant_proofs/`` that joins the mutated unit to the units that read its value, at the outputs of that top
   * - ``sby:filt_single_window``
     - a SymbiYosys miter in ``dv/mutant_proofs/`` (a ``.sby`` file and one proof top per task). A proof top places the mutated module beside the original, or two copies of a unit that carries or reads the changed value with inputs that differ as that value may, and asserts that the values named in the row's status agree. Every task of the file must pass

``make mutants`` first checks every row's test on the unmutated design. A test that passed in the test step of the same run (``make test``, results in ``build/dv/results`` and ``build/units/results``) is taken from those results, with its time there, when every test case it names passed and the results are newer than every file under ``rtl/`` and ``dv/`` (the table and ``dv/mutant_proofs`` aside). Any other test runs on the unmutated copy, and a test that fails there fails the step. The unmutated copy is read by the synthesis front end, and its top-level model is built with the mutant build options, which fills the compiler cache for the mutant builds. The step then takes every row on its own copy, side by side on all cores (``MUTANT_ARGS="--jobs N"`` limits them). The synthesis front end (``read_slang`` in Yosys) elaborates the mutated unit as its own top, and a mutant that it refuses does not build. The simulator is then built and the row's test is run. A row is killed when its test fails through the scoreboard, a bound assertion or the cycle watchdog of the testbench. A build error, a missing results file or a hang guard is no kill.

For an ``eqy`` or ``sby`` row the proof directory holds the original sources and the sources of the mutated copy with every module renamed ``gate_cpt_*``, so that one proof top can instantiate both. An ``eqy`` partition is proved by ``sat`` induction to depth 5, or by ``sby`` with ``smtbmc`` when it holds a constant table. The cut form proves the whole mutated unit equivalent only when the mutated net reaches nothing but the named outputs. A miter starts both copies from one common state, with every input free (reset included), assumes every register pair equal or related as the row allows, and proves the relation in every cycle by k-induction at depth 1. The read data of a queue macro are cut to one free value in both copies, because both copies write the same words at the same addresses. Constant tables are mapped to logic, and products of equal operands are cut to one free value. A cut can only widen what a proof covers.

The run fails when a row's result differs from its status, when a row does not build or has no result, when a row in force is undecided, when more than two rows are waived and when fewer than 30 rows are in force. A row's test has a hang guard of four times its time in the test step (or on the unmutated copy) and at least 600 s. The model of a mutated copy is built first under a guard of its own: four times the unmutated top-level build and at least an hour for a top-level model, and an hour for a unit testbench model, because the compiler cache cannot serve the mutated unit. Every build, test and proof holds as many cores as it runs jobs, so the step never asks for more cores than the run has. Proofs start first, then top-level rows by the size of the mutated module's C++ in the unmutated build, then unit rows. A proof has a guard of 5,400 s. A row that reaches a guard fails the run as a check that could not run. ``MUTANT_ARGS=--update`` writes the results into the status column, ``scripts/mutants.py prove --ids m22`` runs the proof of a row, and ``--miter NAME`` runs a named miter on the row's copy without changing the table.

A proof that has passed is not run again while nothing it reads has changed. ``scripts/mutants.py`` writes a record for each passing proof into ``dv/mutant_proofs/records.tsv`` (a generated file, committed): a SHA-256 key over the row, the proof's configuration, every file that the proof reads and the first version lines of ``yosys``, ``sby``, ``eqy``, ``yices-smt2`` and ``bitwuzla``. A row whose key equals its record is taken as equivalent without a run, and the run lists it. ``MUTANT_ARGS=--reprove`` runs every proof. A tool rebuilt under the same version line is not noticed. ``MUTANT_PROOF_JOBS`` (2 by default) sets the solver processes of one ``sby`` proof.

Mutant builds keep the modules apart (``-fno-inline``) and leave out the dataflow pass (``-fno-dfg``), which renumbers temporaries across modules, so a mutant recompiles little more than its own module. They read the checkers from the worktree and take every module but the mutated one from the compiler cache of the unmutated build. Each mutant is compiled with one job at Verilator's default C++ optimization, because a model compiled at ``-O0`` simulates about eight times slower.

A row leaves the table only when its line is gone or it does not build, and later draws only add rows. ``make mutants-refresh`` follows a line that moved when its old text occurs once, marks rows whose line is gone as removed (the id is never reused) and draws one replacement of the same unit and kind for each, and draws one control and one data row for every unit whose files differ from the revision in which the table was last committed. ``make mutants-draw MUTANT_UNITS=tag MUTANT_COUNT=2`` adds rows by hand. Generated constant tables (``cpt_addr_recip`` and the others of ``scripts/gen_tables.py``) are not drawn from. m81 holds the count fault of m07 and m77, whose lines are gone: the count update of the pending queue moved into ``cpt_fifo_ram`` (m77) and then into its ``ram_count_next`` line (m81), which the queue testbench kills. Every row of a unit with a testbench of its own runs against that testbench, except m53 and m74, which survive their unit testbench and keep their top-level test, and m57, which survives both.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the row's test
     - 50
   * - proved equivalent
     - 9 (m02, m16, m22, m28, m48, m50, m56, m66, m72)
   * - waived
     - 2 (m21, m57)
   * - survived
     - 0
   * - in force
     - 61 (31 control, 30 data)
   * - removed because the synthesis read refuses them
     - 8 (m05, m19, m20, m30, m59, m64, m65, m71)
   * - removed because their line is gone
     - 11 (m03, m08, m11, m12, m24, m25, m31, m32, m35, m58, m77)

The counts are those of the status column of ``dv/mutants.tsv``, as the last ``make mutants`` left it.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Check
     - Result
   * - m02
     - reset value of ``resp_error_q`` in ``cpt_ret``
     - ``sby:ret_error_reset``: every output the same, ``resp_error`` while ``resp_valid`` is high
     - equivalent
   * - m16
     - reset value of the bank write row of ``cpt_tag_fill`` (96 trackers)
     - ``sby:fill_row_reset``: the write row while ``fw_valid`` is high, the completion row and error while ``cmp_valid`` is high
     - equivalent
   * - m22
     - the default of ``record_s2`` in ``cpt_req``, overwritten field by field
     - ``eqy`` on ``cpt_req``
     - equivalent
   * - m28
     - the sign of an exact zero difference in the subtracter of ``cpt_req``
     - ``sby:zero_sign``, three tasks (below)
     - equivalent, with one link read
   * - m48
     - an R32F texel with exponent 255 decoded as a normal term in ``cpt_filt_single``
     - ``sby:filt_single_window``: the R32F result of each lane, one task per lane, with ``bitwuzla``
     - equivalent
   * - m50
     - the default of ``tex_ctx_r`` in ``cpt_desc``, overwritten field by field
     - ``eqy`` on ``cpt_desc`` cut at its flops and RAMs, output ``qd_data``
     - equivalent
   * - m56
     - reset value of ``data_fill_valid_s1_q`` in ``cpt_data``
     - ``sby:fill_valid_reset``: every output the same, the register differing only while the pending queue head is empty
     - equivalent
   * - m66
     - reset value of ``fill_cols_q`` in ``cpt_data``
     - ``sby:fill_columns_reset``, nine tasks (below)
     - equivalent, with steps read
   * - m72
     - reset value of the texture entry recorded for a queue position in ``cpt_desc``
     - ``sby:desc_entry_reset``: every output the same, the entries from the head to the commit position free to differ
     - equivalent
   * - m21
     - probe offset of a finished lane in ``cpt_probe``
     - ``test_aniso.test_lane_counts_differ`` and ``test_masked_lanes.test_finished_lanes_fetch_nothing``, which it survives
     - waived
   * - m57
     - width of the zeros above an 8-byte element in ``cpt_data``
     - ``test_cache.test_cold_footprints_across_tile_corners``, which it survives
     - waived

Every miter was also run by hand on a copy with a fault that a port shows, and each such run fails, so each miter can tell a fault from the equivalent change. The ``eqy`` cut of m50 fails likewise on a copy that inverts one bit of the levels field.

m28 is proved in three tasks. No sign reaches the probe count unit, so its outputs are cut to one free value for both copies.

.. list-table::
   :header-rows: 1

   * - Task
     - Copies
     - Proved in every cycle
   * - ``req``
     - the mutated ``cpt_req`` beside the original, with the same inputs
     - every output is the same, except that a derivative word of ``rq_data`` may differ in its sign bit while both words are an exact zero (a slot number past the table reads no entry, so ``tag_rd_data`` is compared for slots in the table)
   * - ``queue``
     - two request queues of ``cpt_desc`` (``cpt_fifo_sliced`` at its depth, width and three slices), the second fed with the records of the first and any sign on each derivative word that is an exact zero
     - valid, full and count are the same, and the head records differ only as the written records may
   * - ``lane``
     - two ``cpt_aniso_lane``, the second fed with the derivatives of the first and any sign on each that is an exact zero
     - level, level fraction, layer, probe count, weight row and both step components are the same

The links between the tasks are read in the RTL, not proved: ``cpt_desc`` loads the head record whole into ``record_r_q`` and places it in ``qd_data``, ``cpt_aniso`` passes the derivatives of each lane unchanged to its ``cpt_aniso_lane``, and nothing else reads the derivative fields. The derivatives of a cube lane come from ``cpt_cube``, which reads the request registers of ``cpt_req`` and not its subtracters.

m66 makes every column macro of every bank write the stale fill row while the reset is active and in the first cycle after it. Whether a port shows that word depends on the line state in ``cpt_tag``. The nine tasks share one monitor (``fill_line_cells``), which records which of the eight cells of a picked line the beats on ``fw_*`` have written since the reset ended. Every task closes by k-induction at depth 1 with ``bitwuzla``.

.. list-table::
   :header-rows: 1

   * - Task
     - Design and inputs
     - Proved in every cycle
   * - ``data``
     - the mutated ``cpt_data`` beside the original, from any common state, every input free, reset included, except the head assumptions below
     - every output is the same, ``tx_data`` while ``tx_valid`` is high, and a read of the picked cell of the picked line by the picked read copy finds the same word in both copies, with neither copy writing it in that cycle
   * - ``tag0`` to ``tag7``
     - ``cpt_tag`` with its banks and ``cpt_tag_fill`` at full size (96 trackers), from reset, the picked line in the tag bank of the task, the other seven tag banks cut at their outputs to free values. The read channel keeps to AXI4 with two beats a read: a beat only for an ID whose address was taken, and the last beat second
     - a pass on ``pd_*`` with a valid line entry that names the picked line finds ``line_pend`` of the line set or every cell written, and ``line_pend`` of the line stays set until every cell is written

In the ``data`` task the head pass is assumed to be as ``cpt_tag`` writes it: every enabled texel names a valid line entry of its lane, the texels of a lane's fine and coarse levels sit in their own level groups, and a valid entry that names the picked line finds it pending or with every cell written. The tag tasks prove the last of these. The steps below are read and not proved. Every head pass was written by ``cpt_tag`` since the last reset, which rests on the order of the pending queue, proved for ``cpt_fifo_ram`` only at depths 4 and 6 by ``make formal``. The level-group assumptions are asserted by the bound checkers in every top-level test (``a_entries_consistent`` and ``a_groups_consistent`` of ``cpt_addr``, ``a_pass_consistent`` and ``a_levels_in_groups`` of ``cpt_data``). That the last beat of an AXI read is its second is an assumption on the memory, which the specification requires to keep to AXI4. Without the head assumption, a bounded check of depth 6 fails at step 1, so the miter sees the fault wherever the line state of ``cpt_tag`` does not exclude it.

m21 and m57 hold the two waivers. For m21 only the first step is proved: the miter ``masked_lane`` (``scripts/mutants.py prove --ids m21 --miter masked_lane``) proves that the mutated ``cpt_probe`` differs from the original only in the positions of a lane that the lane mask clears. ``cpt_addr``, the pass and pending queues, ``cpt_tag``, ``cpt_data`` and ``cpt_fmt`` carry those positions as texel fractions until ``cpt_fmt`` clears them with the lane mask, and no proof covers them. m57 elaborates to the same logic by the width rules of the language, but neither an ``eqy`` proof of ``cpt_data`` (whole or cut to ``tx_data``) nor a Yosys equivalence check of the whole unit finishes.

Deliberate test bugs
--------------------

``dv/planted_bugs.tsv`` lists deliberate test bugs, each a text change that shows a test can catch the fault it was written for. Each row gives the file, the old and the new text, the test, the bound assertions taken out of the copy's checkers (``left_out``, by label), the expected result and the result of the last run. ``scripts/planted_bugs.py`` applies each row to its own copy of ``rtl/`` under ``build/planted`` and runs the row's test there, never on the design, and it fails when a result differs from the table (``--ids`` picks rows). A row is caught when its test fails through the scoreboard, a bound assertion or the cycle watchdog. A build error, a missing result or the wall-clock limit is no catch.

.. list-table::
   :header-rows: 1

   * - Row
     - Deliberate test bug
     - Test
     - Result
   * - ``tag_without_element_class``
     - the tag compare of ``cpt_tag_bank`` leaves out the element class, so an RGBA16F lookup hits a line filled with the RGBA8 row layout
     - ``test_cache.test_aliased_element_sizes``
     - caught: ``a_tx_texels`` of ``cpt_data_chk.sv`` fails at 946 ns (texel data differs from the bytes written by its fill). The same test passes on the design.
   * - ``tag_without_element_class_scoreboard``
     - the same change, with ``a_tx_texels`` taken out of the copy's ``cpt_data_chk.sv``
     - ``test_cache.test_aliased_element_sizes``
     - caught by the scoreboard: 19 responses differ from the model, the first from an RGBA8 quad (texture 1) at cycle 388. No other bound assertion fails.

A build without assertions (``ASSERT=0``) still stops in the same checker, so the second row takes the assertion out of the copy instead, which shows that the scoreboard alone sees the fault. Both results were taken with ``python3 scripts/planted_bugs.py --make-args "RTL_COVERAGE=0 CXX_OPT=-O0 VERILATOR_OPTS="``, one row at a time (``--ids``).

Formal
------

``make formal`` runs the SymbiYosys proofs in ``formal/`` except those listed in ``formal/long.txt``, which ``make formal-long`` runs outside CI (``cpt_data:prove``, ``cpt_addr:prove``, ``cpt_addr:cover`` and ``cpt_data:link``, which take 6 to 27 minutes each, the three allocation tasks of ``cpt_tag_link``, which have not passed in full, and the per-bank tasks of ``cpt_tag_hit``, ``cpt_tag_pend`` and ``cpt_tag_wait`` beyond banks 0 and 4, which take several minutes each or would add too much to a CI run on two cores, as ``formal/long.txt`` says of each). Both run two proofs at a time, the proofs that ``formal/run.sh`` lists as the longest first and the rest in file order, and print one line per proof with its result, wall-clock time, engine and depth, then the total time. Any result other than a pass fails the target: a counterexample, an error, an induction that does not close, a cover statement that is not reached, or a proof stopped after ``FORMAL_TIMEOUT`` seconds (5,400 by default, a guard against a hung solver rather than a time budget). Every harness starts in reset and constrains only the protocol of the unit's neighbours. Each property is written again as a concurrent assertion in a bound checker (``rtl/checkers/cpt_fifo_ram_formal_chk.sv``, ``cpt_ret_formal_chk.sv``, ``cpt_req_formal_chk.sv``, ``cpt_axi_formal_chk.sv``, ``cpt_tag_fill_formal_chk.sv``, ``cpt_desc_cache_formal_chk.sv``, ``cpt_addr_formal_chk.sv`` and ``cpt_tag_formal_chk.sv``, or the unit checkers named below), so that Verilator checks it at full size in every top-level test, and ``cpt_top_formal_chk.sv`` checks the order of responses at the ports of ``cpt_top``. The checkers keep a full reference queue or per-tracker and per-slot state.

The fill proofs take ``cpt_axi`` and ``cpt_tag_fill`` at a small size, set through their module parameters: four trackers, eight AXI ids (fill ids 0 to 3, descriptor ids 6 and 7), one tag bank bit and two set and way bits (eight rows), and 2-bit line addresses and data. The descriptor proofs take ``cpt_desc_cache`` with four read slots, four look-ahead entries, 2-bit descriptor indices and 2-bit beats. The parameters default to the values of ``cpt_defs.vh``, so the full-size design is unchanged. The fill harness shadows every tracker and every row, and it names the tracker that an allocation takes by the rule at the port of ``cpt_tag_fill`` (the k-th allocation of a cycle takes the k-th lowest free tracker), so the row, line and element class allocated to each tracker are known to the properties. The descriptor harness shadows every read slot.

The path proofs take the units between ``cpt_req`` and ``cpt_ret`` one at a time, at full size, except that the harness of ``cpt_data`` sets its pending queue to four entries with a ``defparam``, which leaves the design unchanged. Their properties read only control: valid bits, slots, error and quad flags, credits and handshakes. Yosys drops the logic that feeds none of them, and ``abc pdr`` then works on the cone of each assertion, which it reports in its log. The AIG of ``cpt_pipe:aniso``, for example, keeps 1,633 latches (the stage valids, the error flags and the slot column of the delay line RAM, and none of the Feline datapath), and ``pdr`` reports at most 232 flops in any of its frames. In ``cpt_data:prove`` the figures are 2,748 latches, nearly all RAM rows of the pending queue, and at most 126 flops. Where a unit waits on state that another unit owns, the signal that decides is made a cut point (``cutpoint``), so the proof holds for any value of it: the line wait vector that ``cpt_data`` forms for its head pass, the all-held signal of the lookup pass of ``cpt_tag`` (which cuts away its tag banks and fill trackers), and the three readiness signals of the head of the request queue of ``cpt_desc`` (which cut away both descriptor caches). What the cut logic does is left to its own proofs or to simulation, and the chain below says which.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design and size
     - Engine and depth
     - Properties
   * - ``cpt_fifo_ram:depth4``, ``depth6``
     - ``cpt_fifo_ram`` at depths 4 and 6 (a power of two and a wrap at a non-power of two), 3-bit entries
     - ``abc pdr``, unbounded
     - ``count``, ``full`` and ``out_valid`` follow a shadow count, so no entry is lost or duplicated. An entry picked at any push leaves after exactly the entries that were ahead of it, with its own data.
   * - ``cpt_req:prove``
     - ``cpt_req`` at full size (192 slots, 16 request queue credits), the request fields other than ``req_tag`` tied to zero
     - ``smtbmc`` with yices, k-induction with k = 2, unbounded
     - A request is accepted only while a slot is free and the request queue has room for it (the quads accepted and not yet pushed, and those held by the request queue, are fewer than 16). Every accepted request is pushed once into the request queue, in request order, on the slot after the one before it (ring order over the 192 slots), within two cycles of its handshake. ``slot_head`` is the oldest slot held. For a request picked at any handshake, ``tag_rd_data`` returns its tag whenever ``tag_rd_slot`` names its slot, until that slot is freed.
   * - ``cpt_ret:prove``
     - ``cpt_ret`` at full size (16-entry return queue, 192 slots)
     - ``smtbmc`` with yices, k-induction with k = 4, unbounded
     - Every response carries the slot at the head of the slot table, so responses leave in the order the requests were accepted. ``resp_valid`` is high exactly while the return path holds a finished quad. A quad picked at any finish leaves once, after the quads ahead of it, with its own slot and error flag, in exactly the (k + 1)-th cycle with ``resp_ready`` high after its finish cycle, where k is the number of quads still held ahead of it after that cycle (at most 15). A quad that finishes with none held ahead is offered on ``resp_*`` in the next cycle. Every response releases one slot and returns one credit.
   * - ``cpt_fill:prove``
     - ``cpt_axi`` and ``cpt_tag_fill`` joined as in ``cpt_top``, small size
     - ``abc pdr``, unbounded
     - ``trk_free`` offers exactly the free trackers. Every allocated tracker issues exactly one AR, on its own id, for the line allocated to it, and never while that id is outstanding. Every fill beat reaches the fill side once, in the next cycle, with its data, error and last flag, and never the descriptor side. No beat reaches a tracker that is not waiting for its read. Every beat is written once, in the cycle after, to the row and with the element class allocated to its tracker, and the last beat completes the fill once, on that row, failed when either beat failed. A tracker is free again only after its completion, so exactly one fill completes for each allocation.
   * - ``cpt_fill:fair``
     - as above, with the environment of ``cpt_fill:prove`` (any memory latency, descriptor reads)
     - ``smtbmc`` with yices, k-induction with k = 4, unbounded
     - A waiting tracker has its fill request accepted on ``fr_*`` after at most three requests of other trackers (``TRACKERS`` - 1) and within four cycles (``TRACKERS``) in which ``fr_ready`` is high or ``fr_valid`` is low, both counted from its allocation. Both bounds are reached.
   * - ``cpt_fill:progress``
     - as above, with the descriptor port idle and a memory that answers within a bound
     - ``smtbmc`` with yices, k-induction with k = 12, unbounded
     - Every allocated fill completes (its tracker is free again) within 20 cycles of its allocation, checked by a counter per tracker. The bound is reached, so it is exact for this environment.
   * - ``cpt_fill:desc``
     - ``cpt_axi`` and ``cpt_tag_fill`` at the small size, with descriptor reads of both kinds beside the fills, ``ARREADY`` always high and a memory that answers within a bound
     - ``abc bmc3``, bounded, 50 cycles from reset
     - Every allocated fill completes within 22 cycles of its allocation, checked by the same counter. A fill allocated in the first 28 cycles is therefore checked up to its bound, and later ones only up to cycle 50. A bound of 20 fails at step 22, and 21 was not tried.
   * - ``cpt_desc_cache:texture``, ``sampler``
     - ``cpt_desc_cache`` at the small size above, two beats per read (texture) and one (sampler), the look-ahead tags included and the descriptor RAMs as black boxes
     - ``smtbmc`` with yices, k-induction with k = 2, unbounded
     - A miss at the look-ahead takes a read slot that holds neither a descriptor waiting for the head nor a read in flight. ``rd_valid`` is high exactly while an allocated slot has not been read. Each allocated slot is offered for reading exactly once, in allocation order, with the descriptor index of its own look-up, and never while a read of it is in flight. The head issues a missed descriptor only after the last beat of its read.
   * - ``cpt_pipe:aniso``
     - ``cpt_aniso`` at full size
     - ``abc pdr``, unbounded
     - Every quad on ``qd`` leaves on ``qa`` exactly nine cycles later with its slot and error flag, and nothing else leaves. The cube queue is popped once per quad, in the cycle after the quad arrives.
   * - ``cpt_pipe:fmt``
     - ``cpt_fmt`` at full size
     - ``abc pdr``, unbounded
     - Every pass on ``tx`` reaches ``fi`` exactly two cycles later with its slot, error flag and quad-last flag, and nothing else does.
   * - ``cpt_pipe:filt``
     - ``cpt_filt`` at full size
     - ``abc pdr``, unbounded
     - One response per quad, exactly five cycles after its last probe cycle, with the slot of that cycle and an error flag that is set when any probe cycle of the quad had its flag set. Nothing else reaches ``rs``.
   * - ``cpt_desc:prove``
     - ``cpt_desc`` at full size (16-entry request queue, 16 quad queue credits), with the readiness signals of the head as cut points
     - ``abc bmc3``, bounded, 15 cycles from reset
     - Quads leave on ``qd`` in push order, each once, with their own slot. The head quad leaves in the cycle after the first cycle in which both of its descriptors are ready and a quad queue credit is held, and only then. At most 16 quads hold quad queue credits, and a request queue credit goes back in the cycle after each quad leaves the queue.
   * - ``cpt_probe:prove``
     - ``cpt_probe`` at full size (16-entry quad queue, 8 pass queue credits)
     - ``abc bmc3``, bounded, 15 cycles from reset
     - Quads leave in arrival order, each as one run of exactly Nmax probe cycles (its largest lane count, one for an error quad), each cycle with the quad's slot and error flag, the first marked first and the last marked last. At most the 8 pass queue credits are in use.
   * - ``cpt_probe:progress``
     - as above, with every pass queue credit returned five cycles after its probe cycle
     - ``abc bmc3``, bounded, 15 cycles from reset
     - The properties above, and a quad's probe cycles run back to back, starting at the latest two cycles after it arrives or in the cycle after the last probe cycle of the quad ahead.
   * - ``cpt_addr:prove``
     - ``cpt_addr`` at full size (8-entry pass queue)
     - ``abc bmc3``, bounded, 16 cycles from reset
     - Passes leave on ``ps`` in probe cycle order, each once, with their slot and error, first and last flags. The oldest pass is offered from five cycles after its probe cycle until it is taken, and never earlier. One pass queue credit goes back with every pass taken.
   * - ``cpt_tag:prove``
     - ``cpt_tag`` at full size, with the all-held signal of the lookup pass as a cut point, which removes the tag banks and fill trackers
     - ``smtbmc`` with yices, k-induction with k = 3, unbounded
     - Passes leave on ``pd`` in the order they were taken on ``ps``, each once, with their slot and flags. The lookup pass leaves in the cycle after the first cycle in which every line it needs is held, hit or allocated and a pending queue credit is free, and only then. At most 192 passes hold pending queue credits. ``ps_ready`` is high exactly while the two-entry input buffer has room, from the first edge after reset.
   * - ``cpt_data:prove``, ``progress``
     - ``cpt_data`` with its pending queue at four entries and the 16 return credits, with the line wait vector of the head as a cut point
     - ``abc pdr``, unbounded, and ``cpt_data:progress`` with ``abc bmc3``, bounded, 14 cycles from reset
     - Passes leave on ``tx`` in push order, each once, with their slot and quad-last flag, and a pass pushed with its error flag set leaves with it set (``prove``). The head pass issues in the first cycle in which none of its lines waits and, for a quad's first pass, a return credit is held, and it is on ``tx`` in the next cycle (``progress``). At most 16 quads are started on ``tx`` without their return credit back, and a pending queue credit goes back in the cycle after each pass leaves the queue.
   * - ``cpt_data_line:prove``
     - ``cpt_data`` at full size, with the head of the pending queue (``data_head_s0`` and its valid) as a cut point, so the queue drops out and any head pass is allowed in any cycle
     - ``smtbmc`` with yices, k-induction with k = 3, unbounded
     - A line of the head pass waits exactly while it is valid and its ``pend`` bit is set or a beat of it is in the fill write stage, which holds the beat taken on ``fw_*`` in the cycle before. The head issues in every cycle in which it is valid, no line waits and, for a quad's first pass, a return credit is held, and only then, with ``tx_valid`` and a pending queue credit in the next cycle. No pass issues while a beat of one of its lines is on ``fw_*`` or in the stage, and every bank read is of a valid line with ``pend`` clear. At each of the 256 column macros of the data banks a write is of the row of the beat in the stage and no read at the same edge names that row.
   * - ``cpt_data:link``
     - as ``cpt_data:prove`` (four queue entries) with no cut point
     - ``smtbmc`` with bitwuzla, memories unmapped, bounded, 14 cycles from reset (``make formal-long``)
     - The tracked pass issues in the first cycle at the head in which no valid line of it, by the line fields it was pushed with, has ``pend`` set or a beat in the fill write stage and, for a quad's first pass, a return credit is held. It is on ``tx`` in the next cycle, and never otherwise.
   * - ``cpt_desc_ready:ready``, ``read_texture``, ``read_sampler``
     - ``cpt_desc`` at full size (16-entry request queue, 16 quad queue credits) with both descriptor caches at four entries, four read slots and 3-bit indices, set through the module parameters of ``cpt_desc_cache``
     - ``smtbmc``, k-induction, unbounded (yices with k = 3, yices with k = 1, bitwuzla with k = 1)
     - A quad at the head has been looked up or is in its look-up stage. It is ready exactly while both of its descriptors are present, each from a look-up hit or from the last beat of its own read on ``dd`` in an earlier cycle. A quad whose own read failed on any beat leaves with its error flag set. With ``dr_ready`` never low two cycles in a row, the texture read of a quad is on ``dr`` at most 2 x 4 + 2 cycles after the look-up that took its slot and its sampler read at most 6 x 4 + 2 cycles after it, because texture reads go first.
   * - ``cpt_tag_hit:bank0`` to ``bank7``, ``combine``, ``need0`` to ``need7`` and three cover tasks
     - ``cpt_tag`` at full size without the all-held cut point. Each bank task keeps one tag bank and cuts the lookup and line outputs of the other seven to free values. ``combine`` cuts all eight. The fill trackers and fill completion are cut in every task. The lookup pass is read from the input buffer, whose order ``cpt_tag:prove`` covers
     - ``smtbmc`` with bitwuzla, k-induction, unbounded. ``bank0``, ``bank4``, ``combine``, ``bank0_cover`` and ``combine_cover`` run in ``make formal``, the other bank tasks, the ``need`` tasks and ``need0_cover`` in ``make formal-long``
     - In every lookup cycle the entry of a picked lane in the task's tag bank is looked up by the owner that the placement rule gives, and a line it owns that hits in a picked way is held or taken in that cycle (``bankN``). ``tag_all_held_s1`` is this rule over the 32 entries of the pass, and an all-held pass with a pending queue credit free is on ``pd`` in the next cycle (``combine``). Together the nine tasks show that a pass whose lines all hit by the placement rule is all-held in its first lookup cycle. All eight bank tasks have passed, banks 1 to 3 and 5 to 7 outside CI. The entry of the picked lane is offered for allocation exactly when it is owned, not held, misses, and its set has a way with a zero count, ``pend`` clear and no match by an unheld lookup of the same pass (``needN``). All eight ``need`` tasks have passed (``need0`` in 709 s, ``need1`` to ``need7`` in 417 to 563 s of wall-clock time) and ``need0_cover`` is reached, each run on its own with ``sby``
   * - ``cpt_tag_pend:bank0`` to ``bank7``, ``grant``, ``free`` and two cover tasks
     - ``cpt_tag`` at full size. Each bank task keeps one tag bank with its pend bits, the 96 fill trackers and the fill completion, and cuts the tags and counts of that bank and the outputs of the other seven. ``grant`` and ``free`` cut every bank. The read channel answers each fill read with two beats on its own ID, the last marked, after its address was taken
     - ``smtbmc`` with bitwuzla, k-induction, unbounded. ``bank0``, ``bank4``, ``grant`` and both cover tasks run in ``make formal``, the other tasks in ``make formal-long``
     - ``pend`` of a watched line (any line of the task's tag bank) is set from the edge of its allocation to the edge that loads the last beat of its fill into the fill write stage. Its tracker is allocated with it, the last beat on ``fw_*`` finds ``pend`` set and one beat of the fill written, and ``pend`` falls only in the cycle after such a beat (``bankN``, all eight passed). Each lookup cycle allocates in as many offering tag banks as there are fill candidates, whatever the tag banks offer (``grant``), and the candidates number min(4, free trackers) (``free``, 664 s)
   * - ``cpt_tag_wait:victim0`` to ``victim7``, ``buffer0`` to ``buffer7``, ``grant``, ``trackers``, ``bound``, ``bound_cover``
     - ``cpt_tag`` at full size. Each task cuts the lookup and line outputs of the tag banks that it does not check, never their inputs, because the inputs of a tag bank are nets of ``cpt_tag`` that a cut would free for every reader. ``victimN`` also cuts the line state of its tag bank and the head fields, ``grant`` the offers and the offered tracker slots, ``trackers`` the allocations and ``bound`` every tag bank output and the offered slots
     - ``smtbmc`` with yices, k-induction with k = 2 (``victimN``, ``grant``) or k = 1 (``bufferN``), ``smtbmc`` with bitwuzla, k-induction with k = 1 (``trackers``), ``abc pdr`` (``bound``), all unbounded, and ``bound_cover`` a cover to 34 cycles. ``victim0``, ``buffer0``, ``grant``, ``trackers``, ``bound`` and ``bound_cover`` run in ``make formal``, the tasks of banks 1 to 7 in ``make formal-long``
     - In every lookup cycle the line of each lane in tag bank N is offered for allocation exactly when the pass owns it, does not yet hold it and misses, and its set has a way with a zero count, ``pend`` clear and no match by a lookup of the same pass, for any line state (``victimN``). The head fields that the tag banks read are those of the oldest pass in the input buffer, with the owner rule of the placement (``bufferN``). For any offers, exactly min(offered slots, offering tag banks) tag banks allocate, one line each, the lowest lane that each offers (``grant``), and the offered slots are the four lowest free trackers, or all of them when fewer are free, and every allocation takes a free tracker (``trackers``). So a tracker is taken in the same cycle whenever one is free and a tag bank offers. A pass at the lookup stage is all-held by its 28th lookup cycle when, from its 21st on, every line that it does not hold hits or has a victim and four slots are offered (``bound``), and a pass can still be taking lines in its 28th cycle (``bound_cover``). All twenty tasks have passed
   * - ``cpt_tag_link:alloc``, ``alloc_bmc``, ``alloc_cover``
     - ``cpt_tag`` at full size in one model, with a model of the lookup compare and owner rule of every bank in the harness
     - ``smtbmc`` k-induction and ``abc bmc3`` BMC (8 cycles), in ``make formal-long``
     - The allocation rule in one model. The k-induction of ``alloc`` does not close (its induction step fails at depth 1 on the candidate list assertion), ``alloc_bmc`` did not finish step 3 in a run stopped after 45 minutes, and ``alloc_cover`` is reached, so ``make formal-long`` fails on ``alloc`` and ``alloc_bmc``. The per-bank forms above prove the same rules

Five of the path proofs are bounded, besides ``cpt_data:link`` (its own row above). ``abc pdr`` does not close ``cpt_addr:prove``, ``cpt_desc:prove`` or ``cpt_probe:prove`` in 20 to 30 minutes, nor the two progress assertions of ``cpt_data``, which is why ``cpt_data`` has two tasks. k-induction would need invariants that place the tracked item in the queue RAM, as those of ``cpt_ret:prove`` do, and they have not been written. The depths are what ``abc bmc3`` reaches in two to seven minutes. They check every behaviour of the first 15 or 16 cycles after reset, which fills the pass queue of ``cpt_addr`` (eight entries behind five pipeline stages) but cannot fill the 16-entry queues of ``cpt_desc`` and ``cpt_probe``, which take at most one quad per cycle, so those two units at a full queue are checked only in simulation. ``cpt_data:progress`` at 14 cycles fills its four-entry queue. ``cpt_pipe:aniso``, ``fmt`` and ``filt``, ``cpt_tag:prove`` and ``cpt_data:prove`` are unbounded.

The induction of ``cpt_fill:progress`` closes with invariants in the harness that name flops inside ``cpt_tag_fill`` and ``cpt_axi``: every busy tracker sits at exactly one place on its way (wait list, request register, AR skid entry, AR register, memory, beat register, bank write), the candidate list holds the lowest free trackers, the round-robin mask has its reset or post-grant form, and the age of each tracker is bounded at each place (its read is accepted within 10 cycles of its allocation, and its age exceeds its memory age by at most 10). The requests ahead of a waiting tracker are bounded by the round-robin position: the requests of others already counted, the trackers from the round-robin start up to it, and a request of another tracker held in the request register add up to at most three. ``cpt_fill:fair`` uses the same request-side invariants. The invariants of ``cpt_desc_cache`` say that the read queue holds exactly the allocated, unread slots in allocation order, with their indices. ``abc pdr`` did not close the completion bound of ``cpt_fill:progress`` in 9 minutes. On the descriptor properties at full size (16 slots, with the look-ahead hit left free) it did not close in 23 minutes, and k-induction with the invariants did not finish in 10 minutes, so the descriptor proofs run at the small size.

Each proof file also has a ``cover`` task, which must reach a full queue, a tracked entry leaving at full occupancy, a failed fill completing, a read issued while every tracker is busy, a request accepted after three requests of others and after four open cycles, a fill completing in the 20th cycle after its allocation, every read slot in flight, a read taken with every slot waiting, a slot used a second time, a look-ahead hit, a missed descriptor issued at the head, a request accepted with 15 quads in the request queue, a tracked request whose slot is freed after others, reads of both descriptor kinds in flight while a fill completes, and a fill request held back by a descriptor read.

The harnesses assume the following of the environment:

- Users push into ``cpt_fifo_ram`` only when it is not full, as each holds a credit per entry.
- Quads reach ``cpt_ret`` in slot order, only for allocated slots, and only with one of the 16 return credits. The tag table is modelled as holding each slot's own number, so ``resp_tag`` names the slot.
- ``cpt_desc`` returns a request queue credit only for a quad that its queue holds, and ``cpt_ret`` frees the oldest slot only after its quad has been pushed. ``tag_rd_slot`` is free. The request fields other than ``req_tag`` are tied to zero, because no property of ``cpt_req:prove`` reads them.
- Memory returns R beats only for outstanding ids, ``ARLEN`` + 1 of them with ``RLAST`` on the last, in any order across ids, and only while ``RREADY`` is high. ``ARREADY`` is free.
- The descriptor fetcher holds a request until it is taken. The APB port is idle.
- ``cpt_tag`` allocates only when ``trk_free`` is high for the slot, allocates a prefix of the slots in a cycle (slot k only with slot k - 1), because its offers are ranked from 0 up, and allocates only rows with no fill pending, each once in a cycle. ``cpt_tag_fill`` keeps its next four free trackers in a list a cycle ahead and relies on the prefix. The simulation checker asserts these (``a_alloc_free``, ``a_alloc_prefix`` and ``a_alloc_way_idle``) in every top-level test.
- For ``cpt_fill:progress`` only: the descriptor port is idle, ``ARREADY`` is low for at most one cycle in a row, and memory returns the last beat of every read within 8 cycles of its AR. Four reads of two beats can always meet that bound, so the assumption prunes no behaviour of the design.
- For ``cpt_fill:desc`` only: ``ARREADY`` stays high, memory returns the last beat of every read, fill or descriptor, within 8 cycles of its AR, and the descriptor fetcher asks for a kind again only after the last beat of its read of that kind has been taken, because it has one read slot of each kind at this size. It may ask again in the next cycle, so descriptor reads take every AR cycle they can.
- ``cpt_fill:fair``, ``cpt_fill:progress`` and ``cpt_fill:desc`` assume the safety properties of ``cpt_fill:prove``, which is sound because that proof holds for every environment these tasks allow.
- ``cpt_desc`` commits only a quad loaded into stage b and only while ``b_can`` is high, takes only an offered read, issues the head only while ``h_ready`` is high, and issues a missed descriptor only on the slot allocated to it. Memory answers each taken read with its beats (two for textures, one for samplers), only for reads in flight. ``a_index``, ``inv`` and the hit entry at the head are free. The checker asserts these (``a_commit_can``, ``a_take_offered``, ``a_issue_ready``, ``a_issue_own_slot``, ``a_beat_in_flight`` and ``a_beat_count``) at full size.
- ``cpt_aniso``, ``cpt_fmt`` and ``cpt_filt`` take any input from reset on.
- ``cpt_req`` pushes into ``cpt_desc`` only with one of its 16 request queue credits, and ``cpt_probe`` returns a quad queue credit only for a quad that it holds. The descriptor read port, the indices and the invalidates are free.
- ``cpt_desc`` sends a quad to ``cpt_probe`` only with one of the 16 quad queue credits, and ``cpt_addr`` returns a pass queue credit only for a probe cycle that it holds (in ``cpt_probe:progress``, exactly five cycles after that probe cycle). Both counts are taken at ``cpt_probe``'s own ports, which allows more than the real neighbours do, because they take their credit earlier.
- ``cpt_probe`` sends a probe cycle only with one of the 8 pass queue credits, counted at the ports of ``cpt_addr``, and ``ps_ready`` is free.
- ``cpt_data`` returns a pending queue credit only for a pass that it holds. Passes, releases and fill beats are free.
- ``cpt_tag`` pushes into ``cpt_data`` only with a pending queue credit and in whole quads, so a pass is a quad's first exactly when the pass pushed before it was a quad's last. ``cpt_ret`` returns a credit only for a quad whose last pass has left on ``tx``. ``line_pend``, ``line_err`` and the fill write port are free.

The simulation checkers add, at full size: ``a_offer_free_tracker``, ``a_request_once``, ``a_beat_waiting``, ``a_write_alloc_row`` and ``a_complete_alloc_row`` in ``cpt_tag_fill_formal_chk.sv`` for the properties of ``cpt_fill:prove``, ``a_request_fair`` and ``a_request_open`` for those of ``cpt_fill:fair`` (at most 95 requests of others and 96 open cycles), ``a_fill_progress`` (no fill stays open for 4,096 cycles), ``a_alloc_slot_free``, ``a_read_offered``, ``a_read_once``, ``a_read_order``, ``a_read_index`` and ``a_head_after_read`` in ``cpt_desc_cache_formal_chk.sv`` for the descriptor proofs, ``a_leave_within_ready`` in ``cpt_ret_formal_chk.sv``, ``a_accept_slot``, ``a_accept_queue_room``, ``a_push_accepted``, ``a_push_order``, ``a_push_latency``, ``a_head_oldest`` and ``a_tag_held`` in ``cpt_req_formal_chk.sv`` for ``cpt_req:prove``, and ``a_accept_slot_free``, ``a_response_open``, ``a_response_order`` and ``a_response_progress`` in ``cpt_top_formal_chk.sv``, which keep the tags of accepted requests in a queue and check every response against the oldest. ``a_response_progress`` (no accepted request waits for 16,384 cycles with ``resp_ready`` high) guards against a hang like ``a_fill_progress`` and is not a proved bound, because the testbench memory has no latency bound that a proof could use. The 20-cycle bound of ``cpt_fill:progress`` holds only for the memory and descriptor traffic of that proof, and the testbench memory is slower, so at full size the completion of a fill is checked only against the 4,096-cycle limit.

The path proofs have the same properties in the unit checkers, at full size: ``a_latency``, ``a_no_spurious``, ``a_slot``, ``a_error`` and ``a_cube_pop`` in ``cpt_aniso_chk.sv`` for ``cpt_pipe:aniso``, ``a_latency``, ``a_no_spurious`` and ``a_fields`` in ``cpt_fmt_chk.sv`` for ``cpt_pipe:fmt``, ``a_response``, ``a_no_early``, ``a_order`` and ``a_error`` in ``cpt_filt_chk.sv`` for ``cpt_pipe:filt``, ``a_slot_order``, ``a_issue_latency``, ``a_qq_needs_credit``, ``a_issue_needs_credit`` and ``a_credit_follows_pop`` in ``cpt_desc_chk.sv`` for ``cpt_desc:prove``, ``a_quad_identity``, ``a_first_frames``, ``a_probe_count``, ``a_pc_credit``, ``a_pq_credit_bound``, ``a_empty_latency`` and ``a_no_bubble`` in ``cpt_probe_chk.sv`` for the two proofs of ``cpt_probe``, ``a_pass_in_order`` and ``a_credit_per_pass`` in ``cpt_addr_chk.sv`` with ``a_offer_within`` and ``a_offer_not_early`` in ``cpt_addr_formal_chk.sv`` for ``cpt_addr:prove``, ``a_order`` and ``a_pd_credit`` in ``cpt_tag_chk.sv`` with ``a_pending_bound``, ``a_ready_room``, ``a_ready_when_room``, ``a_leave_when_held`` and ``a_leave_only_when_held`` in ``cpt_tag_formal_chk.sv`` for ``cpt_tag:prove``, and ``a_head_in_order``, ``a_tx_in_order``, ``a_tx_error``, ``a_tx_per_pass``, ``a_issue_when_ready``, ``a_issue_lines_present``, ``a_issue_credit_held``, ``a_credits_bounded`` and ``a_pd_credit_per_pass`` in ``cpt_data_chk.sv`` for ``cpt_data:prove``. The unit checkers state some of these on the unit's own flops rather than on a tracked item at the ports: ``a_no_bubble`` and ``a_empty_latency`` of ``cpt_probe`` hold while the unit holds a pass queue credit, which ``cpt_probe:progress`` derives from the credit timing at its ports, and the issue rules of ``cpt_desc`` and ``cpt_data`` are checked on the head of their queues. The checkers of ``cpt_data`` also decode the line wait of the head pass themselves, which is the cut point of ``cpt_data:prove``. The new proofs have theirs too: ``a_line_wait_exact``, ``a_issue_exact``, ``a_credits_match``, ``a_stage_holds_beat`` and ``a_read_not_written`` in ``cpt_data_chk.sv`` for ``cpt_data_line:prove`` (``a_read_not_written`` in its bank-level form, the stage's row against the read rows of its bank), ``a_leave_exact_ready`` and ``a_empty_next_cycle`` in ``cpt_ret_formal_chk.sv`` for ``cpt_ret:prove``, ``a_head_looked_up``, ``a_head_ready``, ``a_read_fail_error``, ``a_tex_read_bound`` and ``a_smp_read_bound`` in ``cpt_desc_chk.sv`` for ``cpt_desc_ready`` (the read bounds at 16 slots, 34 and 98 cycles, checked only for reads during whose wait ``dr_ready`` was never low two cycles in a row), and ``a_hit_held_first``, ``a_need_victim``, ``a_grant_count``, ``a_pend_set_at_alloc``, ``a_pend_clear_after_last`` and ``a_pend_whole_fill`` in ``cpt_tag_chk.sv`` for ``cpt_tag_link``.

``make formal`` holds 56 proofs, and ``make formal-long`` the 43 of ``formal/long.txt``. In the clean-clone CI run of this revision ``make formal`` passed in 1,188 s, two proofs at a time beside ``make test``. Neither set has been timed on an idle machine. Each path proof reads a whole unit, and the RAM rows of its queues stay in the model until the AIG is written, so writing the AIG is a large part of the time of ``cpt_addr:prove``.

Every file in ``rtl/checkers`` is compiled into the top-level testbench, and every top-level module passes with every checker bound (``make test``). The unit testbenches bind only the checkers of their own unit, so neither of the two formal checkers of the path runs there.

The bound on a whole quad is built as a chain of per-unit proofs. Each unit is proved to pass a quad, or each pass of it, from its input handshake to its output handshake within its own bound, under assumptions at its ports that are the guarantees proved of its neighbours (credits returned only for work handed over, whole quads in order, a credit returned a fixed number of cycles after its pass). The table follows one quad from its request handshake, which is cycle 0, with ``resp_ready`` high. A step that ends with a condition holds its bound only once the condition is met, and what meets it is named in the last column. Four links are bounded proofs (see above), so for them the bound is proved only for the first 14 to 16 cycles after reset.

.. list-table::
   :header-rows: 1

   * - Step of a quad
     - Bound proved
     - Proof
     - Condition and what meets it
   * - request intake in ``cpt_req``
     - pushed into the request queue at most two cycles after the handshake, in request order, on the next ring slot
     - ``cpt_req:prove``
     - none
   * - request queue of ``cpt_desc``
     - leaves on ``qd`` in push order, one cycle after the first cycle in which it is at the head with both descriptors ready and a quad queue credit held. A quad whose two look-ups hit (index held, or merged onto a read of a quad ahead) is ready in its first cycle at the head, so it leaves two cycles after its push when it has no quad ahead and a credit is held. A quad with a read of its own is ready in the cycle after the last beat of that read is on ``dd``, and never earlier, and leaves as an error quad when a beat of the read failed
     - ``cpt_desc:prove`` (bounded, 15 cycles) with ``cpt_desc_ready:ready`` (unbounded, both descriptor caches at four entries and four read slots)
     - a quad queue credit: returned by ``cpt_probe`` (``cpt_probe:prove``), with no proved bound. For a quad with a miss, its read is on ``dr`` within 10 (texture) or 26 (sampler) cycles of the look-up that took its slot, while ``dr_ready`` is never low two cycles in a row (``cpt_desc_ready:read_texture``, ``read_sampler``, four read slots), and memory answers it, with no proved bound. How long a look-up waits for a free read slot is not proved, because a slot is freed only when its quad leaves the head.
   * - ``cpt_aniso``
     - exactly nine cycles
     - ``cpt_pipe:aniso``
     - none
   * - ``cpt_probe``
     - Nmax probe cycles in a run, the first two cycles after the quad arrives or in the cycle after the last probe cycle of the quad ahead, the last Nmax - 1 cycles after the first
     - ``cpt_probe:progress`` (order and count for any credit timing in ``cpt_probe:prove``), both bounded, 15 cycles
     - every pass queue credit back five cycles after its probe cycle, which ``cpt_addr:prove`` gives while ``ps_ready`` is high
   * - ``cpt_addr``
     - each pass offered on ``ps`` five cycles after its probe cycle, or once the passes ahead of it are taken, and held until taken
     - ``cpt_addr:prove`` (bounded, 16 cycles, ``make formal-long``, outside CI)
     - ``ps_ready`` high: ``cpt_tag:prove`` shows that it is high whenever the input buffer of ``cpt_tag`` has room
   * - lookup in ``cpt_tag``
     - leaves on ``pd`` one cycle after the first cycle at the lookup stage in which every line it needs is held, hit or allocated and a pending queue credit is free, so two cycles after it is taken when that holds at once
     - ``cpt_tag:prove``
     - all lines held: a pass whose lines all hit by the placement rule is all-held in its first lookup cycle, proved at full size by ``cpt_tag_hit:bank0`` to ``bank7`` (one tag bank each, the other seven free) and ``cpt_tag_hit:combine`` (all-held is the per-entry rule over the pass), banks 0 and 4 and ``combine`` in ``make formal``. A missing line is offered in every lookup cycle in which its set has a way with a zero count, ``pend`` clear and no match by the same pass, and min(4, free trackers, offering tag banks) tag banks allocate in every lookup cycle (``cpt_tag_wait:victimN``, ``bufferN``, ``grant`` and ``trackers``, unbounded at full size). ``a_hit_held_first``, ``a_own_rule``, ``a_hit_entry_held``, ``a_all_held_rule``, ``a_need_victim`` and ``a_grant_count`` of ``cpt_tag_chk.sv`` check the same at full size in every unit and top-level test. A pass is all-held within 28 cycles of its first lookup cycle (``cpt_tag_wait:bound``) if, from its 21st lookup cycle on, every line it does not hold hits or has a victim and four trackers are offered. Those two conditions are not proved. They follow from every fill completing within 20 cycles of its allocation and every reference being released within 20 cycles of its pass leaving on ``pd``, because by then every way that the pass does not hold has a zero count and ``pend`` clear, and at least 64 trackers are free (a pass holds at most four lines of a set and allocates at most 32). But no proof ties the reference counts to the passes on ``pd``, fill completion within 20 cycles is proved only at four trackers with the descriptor port idle (``cpt_fill:progress``), and the release bound is not a proved guarantee of ``cpt_data``. ``pend``: ``cpt_tag`` sets it at the edge of the allocation and clears it at the edge after the last beat of the fill is on ``fw_*``, which loads that beat into the fill write stage, only after both beats have been written, proved for any line at full size by ``cpt_tag_pend:bank0`` to ``bank7`` (banks 0 and 4 in ``make formal``) and checked by ``a_pend_set_at_alloc``, ``a_pend_clear_after_last``, ``a_pend_whole_fill`` and ``a_pend_clear_at_write`` in every test. A pending queue credit: returned by ``cpt_data`` one cycle after each pass leaves its queue (``cpt_data:prove``).
   * - pending queue of ``cpt_data``
     - on ``tx`` one cycle after the first cycle at the head in which none of its lines waits and, for a quad's first pass, a return credit is held, so two cycles after its push when that holds at once. A line waits exactly while its ``pend`` bit is set or its beat is in the fill write stage, so a pass whose last line's last beat is on ``fw_*`` in cycle t issues in t + 2 at the earliest
     - ``cpt_data:prove`` (four queue entries, order unbounded, ``make formal-long``, outside CI), ``cpt_data:progress`` (bounded, 14 cycles), ``cpt_data_line:prove`` (the line wait and the issue rule for any head, unbounded) and ``cpt_data:link`` (the two joined with no cut point, bounded, 14 cycles, outside CI)
     - ``pend`` cleared: see the lookup row. A fill completes on ``cmp_*`` in the cycle after its last beat reaches ``fb_*`` (``cpt_fill:prove``). A return credit: returned by ``cpt_ret`` with every response (``cpt_ret:prove``). That the head is the tracked pass with its own line fields is proved only to 14 cycles (``cpt_data:link``), and for its slot and flags without a bound (``cpt_data:prove``).
   * - ``cpt_fmt``
     - exactly two cycles per pass
     - ``cpt_pipe:fmt``
     - none
   * - ``cpt_filt``
     - response five cycles after the quad's last probe cycle
     - ``cpt_pipe:filt``
     - none
   * - return in ``cpt_ret``
     - offered on ``resp_*`` in the cycle after its last result arrives when no quad is held ahead of it. With k quads ahead it leaves in exactly the (k + 1)-th cycle with ``resp_ready`` high, so within 16 such cycles
     - ``cpt_ret:prove``
     - none

For a quad whose descriptors and texels all hit, with no quad ahead of it, the proved bounds add up to 2 (``cpt_req``) + 2 (``cpt_desc``) + 9 + 2 + (Nmax - 1) + 5 + 2 (``cpt_tag``) + 2 (``cpt_data``) + 2 + 5 = 31 + (Nmax - 1) cycles from the request handshake to the quad's entry into ``cpt_ret``, and ``cpt_ret:prove`` adds exactly one cycle when no quad is held ahead in the return queue, so the bound that the proofs give is the 32 + (Nmax - 1) cycles of the specification, which ``test_perf.test_hit_latency`` and ``test_perf.test_aniso_hit_latency`` also measure. The sum rests on two conditions that no proof covers in full: every line of every pass held in its first lookup cycle (checked in every test and by a BMC that reached 5 cycles), and the ``pend`` bits of a hitting pass's lines clear when it reaches the head of the pending queue. That the head of the request queue is ready in its first cycle there when both look-ups hit is proved at four read slots (``cpt_desc_ready:ready``), and that a line of the head pass of ``cpt_data`` waits only while its ``pend`` bit is set or its beat is in the fill write stage is proved for any head (``cpt_data_line:prove``). A quad behind others waits for them at each queue, which the bounds of the table express as the cycle after the work ahead has left. With misses, the lookup waits for trackers and victim ways and the pending queue head waits for ``pend`` to clear and for return credits. No proof bounds the lookup's waits or the wait for a free descriptor read slot, so progress of a whole quad with misses is not proved. At full size it is checked only against the 16,384-cycle limit of ``a_response_progress``.

Request order across the path follows from the same proofs. ``cpt_req:prove`` puts accepted requests on the ring slots in request order. ``cpt_desc:prove``, ``cpt_pipe:aniso``, ``cpt_probe:prove``, ``cpt_addr:prove``, ``cpt_tag:prove``, ``cpt_data:prove``, ``cpt_pipe:fmt`` and ``cpt_pipe:filt`` each show that work leaves in the order in which it arrived, each item once and with its own slot, and ``cpt_probe:prove`` shows that each quad becomes one run of probe cycles marked first and last, which ``cpt_data:prove`` and ``cpt_pipe:filt`` take as given. Quads therefore reach ``cpt_ret`` in slot order, which is what ``cpt_ret:prove`` assumes. Its other two assumptions hold as well: every slot that reaches it was allocated by ``cpt_req``, and ``cpt_data:prove`` shows that at most 16 quads are started on ``tx`` without their return credit back, which bounds the quads in ``cpt_fmt``, ``cpt_filt`` and the return queue together. One link is proved at a reduced size. The pending queue of ``cpt_data`` holds four entries in its proof against 192 in the design, and the queue itself (``cpt_fifo_sliced`` over ``cpt_fifo_ram``) is proved only at depths 4 and 6 (``cpt_fifo_ram:depth4``, ``depth6``) and checked at 192 entries in simulation (``a_head_in_order`` and ``a_tx_in_order`` of ``cpt_data_chk.sv``). The cube queue between ``cpt_cube`` and ``cpt_aniso`` decides only which cube record a quad reads, not its order, and ``cpt_pipe:aniso`` proves only that it is popped once per quad. ``cpt_top_formal_chk.sv`` still checks the order of responses at the ports in every top-level test. A proof of ``cpt_req`` and ``cpt_ret`` joined in one harness at full size, under ``abc pdr`` and without invariants, had not closed after 12 minutes on a machine under a load of about 30 and was stopped.

Descriptor reads take priority over fills on the AR channel, so in ``cpt_fill:desc`` the cycles that they take while a fill request waits are bounded only by the memory bound and by each kind having one read in flight. An induction for this task would need invariants that place every descriptor read and bound those cycles, and they have not been written, so it is a BMC. With ``ARREADY`` low for single cycles (the environment of ``cpt_fill:progress``) and descriptor reads beside the fills, the same BMC with ``abc bmc3`` fails a bound of 36 at step 47 and passes a bound of 40 to a depth of 64, which checks fills allocated in the first 24 cycles. That run took 26 minutes on the shared machine, too long for ``make formal``, so that environment is not in the target. In the failing trace fill requests are accepted about once every six cycles, between descriptor reads and ``ARREADY`` stalls. At full size the look-ahead of ``cpt_desc`` stops issuing reads once its 32 read slots are used, and a slot is freed only when its quad leaves the descriptor stage. By the flow control of the architecture, quads stop leaving that stage once the queues behind a waiting fill are full, so descriptor reads then stop and the fill is taken. No proof covers that limit.

``cpt_tag_fill`` needs at least four trackers, because its candidate list resets to four free entries, so the fill proofs cannot go below four. The 20-cycle fill bound is for four trackers. At full size the same argument gives a bound that grows with the 96 trackers, and it is not proved.

The induction invariants of ``cpt_req:prove``, ``cpt_ret:prove``, ``cpt_fill:fair``, ``cpt_fill:progress``, ``cpt_tag:prove`` and the descriptor proofs name flops inside the units, so a change to those internals needs the invariants updated. The invariants of ``cpt_tag:prove`` place the tracked pass in the two-entry input buffer of ``cpt_tag`` by its read pointer and tie the pending queue credit counter to the count of passes held by ``cpt_data``. The path harnesses also name the cut points and a few internal signals in their properties (the read stage valid of ``cpt_desc`` and ``cpt_data``, the readiness of the head of ``cpt_desc``, the line wait vector of ``cpt_data`` and the all-held signal of ``cpt_tag``). ``cpt_fill:prove`` uses only the ports of ``cpt_axi`` and ``cpt_tag_fill``.

Each proof in the table below was run once on a copy of the RTL with a deliberate test bug, which is never applied to the design. ``cpt_desc_cache:sampler``, ``cpt_pipe:fmt``, ``cpt_data:progress``, ``cpt_desc:prove``, ``cpt_probe:prove``, ``cpt_probe:progress`` and the k-induction tasks of ``cpt_tag_link`` have not been run against a deliberate fault. These runs have no make target, and their copies are not kept in the repository (``dv/planted_bugs.tsv`` holds only the two simulation rows of Deliberate test bugs). The new proofs were run as a BMC of the copy, with the induction invariants taken out of the copied harness so that the failing assertion is the property itself, and the path proofs as BMCs with ``abc bmc3`` (``cpt_tag:prove`` with ``smtbmc``):

.. list-table::
   :header-rows: 1

   * - Proof
     - Deliberate test bug in the copy
     - Result
   * - ``cpt_fifo_ram:depth4``
     - the second head flop loads the push data where it should load the RAM word
     - fails on the order assertion at cycle 7
   * - ``cpt_fifo_ram:depth4``, ``depth6``
     - the head takes the write register in place of the forward register when the row being read is the one being written
     - both fail on the order assertion at step 7
   * - ``cpt_fifo_ram:depth4``, ``depth6``
     - nothing is forwarded, so a read of the row being written takes the macro's old word
     - fail on the order assertion at steps 7 and 8
   * - ``cpt_ret:prove``
     - the bypass is taken while the return queue holds quads
     - induction fails, and a 12-cycle BMC of the copy breaks the count of held quads at cycle 5
   * - ``cpt_fill:prove``
     - a tracker is freed at its first beat
     - fails at step 11, because the last beat of the fill is dropped and ``trk_free`` offers a tracker whose fill is open
   * - ``cpt_fill:prove``
     - the last beat is written to the row of the beat before it
     - fails at step 13, where the last beat of tracker 0 writes the row allocated to tracker 2
   * - ``cpt_fill:fair``
     - the round-robin mask stays at its reset value, so the lowest waiting tracker always wins
     - fails at step 12, a request accepted after more than three requests of others
   * - ``cpt_fill:progress``
     - the last tracker is requested only while a lower tracker is also waiting
     - fails at step 22, a fill still open 20 cycles after its allocation
   * - ``cpt_desc_cache:texture``
     - the read queue head advances only when the queue count is odd
     - fails at step 5, where a slot already read is offered again, out of allocation order
   * - ``cpt_req:prove``
     - an accepted tag is written into the slot at the head of the ring instead of the new slot
     - fails at step 4, where a held slot reads a tag other than that of its request
   * - ``cpt_req:prove``
     - ``req_ready`` ignores the request queue credits
     - fails at step 18, where a request is accepted while 16 quads hold the request queue
   * - ``cpt_fill:desc``
     - ``cpt_axi`` refuses fill requests whenever ``dr_kind`` is high, also while ``dr_valid`` is low
     - fails at step 24, a fill still open 22 cycles after its allocation
   * - ``cpt_pipe:filt``
     - the accumulation stage keeps the slot of a quad's first probe cycle instead of its last
     - fails at step 7, a response with the slot of another probe cycle
   * - ``cpt_pipe:aniso``
     - the delay line is read one cycle early
     - fails at step 10, a quad that leaves with the slot and error flag of the quad before it
   * - ``cpt_tag:prove``
     - ``ps_ready`` stays high when both entries of the input buffer are full
     - fails at step 4, ``ps_ready`` high with a full buffer
   * - ``cpt_data:prove``
     - the quad-last flag on ``tx`` is taken from the quad-first flag of the pass
     - fails at step 3, a pass on ``tx`` with a quad-last flag other than the one it was pushed with
   * - ``cpt_addr:prove``
     - the pass queue credit is returned when a pass enters the queue instead of when it leaves
     - fails at step 5, a credit returned in a cycle in which no pass is taken
   * - ``cpt_data_line:prove``
     - the fill write stage left out of the line wait
     - fails at step 2 on the line wait, the issue rule, the read of a waiting line and a column macro read of the row written at the same edge
   * - ``cpt_data_line:prove``
     - the column macros written at the row of the beat on ``fw_*`` instead of the row in the stage
     - fails at step 2, a macro write of a row other than the stage's, read at the same edge
   * - ``cpt_data_line:prove``
     - a quad's first pass issues with no return credit held
     - fails at step 17 (``abc bmc3``), a pass issued while not ready, once the 16 credits are used up
   * - ``cpt_data:link``
     - the fill write stage left out of the line wait
     - fails at step 3, a pass on ``tx`` before it was ready
   * - ``cpt_ret:prove`` (latency)
     - the bypass taken only while the output register is empty, not while it is handed over
     - fails at step 4, a quad finished behind an empty queue and not offered in the next cycle
   * - ``cpt_desc_ready:ready``
     - the head's readiness loses the bypass of a look-up in stage b
     - fails at step 9 on the readiness assertion
   * - ``cpt_desc_ready:ready``
     - the head's texture hit ignores the recorded hit
     - fails at step 9 on the readiness assertion
   * - ``cpt_desc_ready:ready``
     - a read slot is marked done on every beat, not only the last
     - fails at step 7, ready after the first texture beat
   * - ``cpt_desc_ready:ready``
     - the beat error of an earlier beat is forgotten
     - fails at step 9 on the error assertion
   * - ``cpt_desc_ready:read_texture``
     - the ``dr`` register reloads only when empty
     - fails at step 14 on the texture read bound
   * - ``cpt_desc_ready:read_sampler``
     - reads are held back while beats return
     - fails at step 15, but on the texture read bound, which the task also asserts, so no fault was shown to break the sampler bound itself
   * - ``cpt_tag_link:alloc_bmc``
     - a way matched by the same pass can be the victim
     - fails in cycle 3
   * - ``cpt_tag_hit:bank0``
     - the tag compare of every lane uses the line address of lane 0
     - fails in cycle 4 as a BMC, and in the induction step as committed
   * - ``cpt_tag_hit:combine``
     - the all-held signal ignores the lines taken in the current cycle
     - fails in cycle 3
   * - ``cpt_tag_hit:need0``
     - a way matched by the same pass can be the victim
     - fails in cycle 5 (a search to cycle 4 found nothing)
   * - ``cpt_tag_pend:bank0``
     - a fill completes, and ``pend`` clears, on its first beat
     - fails in cycle 8
   * - ``cpt_tag_pend:grant``
     - the offer ranking starts at one, so a fourth offer is never granted
     - fails in cycle 3
   * - ``cpt_tag_wait:victim0``
     - a way matched by the same pass can be the victim
     - fails in step 1
   * - ``cpt_tag_wait:grant``
     - the slot grant uses three of the four slots
     - fails in step 1
   * - ``cpt_tag_wait:bound``
     - allocated lines are not kept held
     - fails in step 30
   * - ``cpt_tag_wait:buffer0``
     - the owner rule at arrival leaves out the valid bit of the lower lane
     - fails in the induction step as committed, and in step 3 as a BMC
   * - ``cpt_tag_wait:trackers``
     - a candidate can be offered again behind itself
     - fails in the induction step as committed, and in step 2 as a BMC

The bypass fault was also run in simulation on a copy. ``test_cache.test_output_backpressure`` stops on ``a_bypass_only_empty`` of ``cpt_ret_chk.sv``, and with that checker removed from the copy it stops on ``a_oldest_first`` of ``cpt_ret_formal_chk.sv``. The tag fault of ``cpt_req:prove`` was also run in simulation on a copy. ``test_cache.test_hit_under_miss`` stops on ``a_tag_held`` of ``cpt_req_formal_chk.sv`` at 956 ns, and with that checker and ``cpt_req_chk.sv`` removed from the copy it stops on ``a_response_order`` of ``cpt_top_formal_chk.sv`` at 959 ns. The proofs of ``cpt_probe`` and ``cpt_desc:prove`` have not been run against a deliberate fault. The readiness fault of ``cpt_desc_ready`` stops ``test_descriptors.test_all_ids_outstanding`` on ``a_head_ready`` at 8,865 ns, and the ``dr`` reload fault stops ``test_descriptors.test_head_and_look_ahead_on_one_quad`` on the older ``a_tex_send_once``, so ``a_tex_read_bound``, ``a_smp_read_bound`` and ``a_read_fail_error`` were not shown to fire in simulation. The fault of the line wait of ``cpt_data`` stops ``test_fill_timing.test_pass_waits_for_fill_write`` on ``a_issue_exact`` at 334 ns, on ``a_line_wait_exact`` with that one removed, and on ``a_read_not_written`` with those two, ``a_issue_after_write`` and ``a_read_present_row`` removed. The bypass fault of the ``cpt_ret`` latency stops ``test_perf.test_hit_throughput`` on ``a_leave_exact_ready`` at 1,021 ns with ``a_held_count``, ``a_bypass_latency`` and ``a_offered_while_held`` removed from the copy. In the unit testbench of ``cpt_tag``, ``a_hit_held_first``, ``a_need_victim``, ``a_grant_count``, ``a_pend_set_at_alloc``, ``a_hit_entry_held``, ``a_all_held_rule`` and ``a_own_rule`` each fired on a fault of a copy, and ``a_pend_clear_after_last`` and ``a_pend_whole_fill`` have not been shown to fire on a fault of their own. A deliberate test bug for ``cpt_tag_formal_chk.sv`` was run in simulation on a copy, in which the lookup pass of ``cpt_tag`` also waits in every cycle in which a new pass is taken: ``test_cache.test_output_backpressure`` stops on ``a_leave_when_held`` at 269 ns. ``cpt_addr_formal_chk.sv`` and the other formal checkers were not run against a deliberate fault in simulation.

Limits of the checks
--------------------

The README lists every known issue in one line. The limits below are those whose detail no other section of this plan holds.

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
   * - ``make formal-long``
     - It has not been run as a whole. It fails on ``cpt_tag_link:alloc`` and ``cpt_tag_link:alloc_bmc``, and every other task of ``formal/long.txt`` has passed when run on its own with ``sby`` (``cpt_tag_hit:need1`` to ``need7`` in 417 to 563 s each).
   * - Descriptor model
     - The model replaces the least recently used entry once 64 indices are held, one of the outcomes that the specification allows, so read counts are checked exactly only up to 64 distinct indices. Which quads are merged onto a failed read depends on timing and is not modelled, so the tests accept any leading run of error responses.
   * - Descriptor victim
     - ``cpt_desc`` replaces by a not-recently-used approximation, so after its used bits are cleared an entry used two quads earlier can be replaced. The specification forbids only the entry of the previous quad.
   * - Descriptor read order
     - Texture reads go ahead of sampler reads on AR, and a sampler read's wait is bounded only because every read slot belongs to a quad in the request queue.
   * - Descriptor miss run
     - ``test_perf.test_descriptor_miss_run`` asserts ceil(quads / 16) memory latencies plus issue (480 cycles for 32 quads), which the specification's look-ahead allows, so the missed figure of one latency plus issue (304 cycles) fails no check.
   * - Feline ties
     - The LOD of the widened minor radius comes from log tables and the step length from a reciprocal table, as the specification states, so near a tie of the ceiling rule the two can take different branches. The model follows the same tables.
   * - ``cpt_data`` testbench
     - The ``tx_data`` element of a texel whose enable is clear is not given by the specification, so only its ``tvalid`` bit is checked. A fill beat in the fill write stage when ``rst_n`` falls may or may not reach the banks, so the testbench fills such a line again before reading it.
   * - R32F window
     - That the window cannot overflow rests on each lane's weights summing to at most 2^32, which a checker asserts and no proof covers. Random R32F stimulus rarely tells the extended float from the exact sum, so only ``test_r32f.test_r32f_sticky_after_cancellation`` and the -0 constants do.
