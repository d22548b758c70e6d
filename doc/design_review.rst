Design review
=============

The plan is reviewed twice, and every later change to the architecture once, by reviewers with no part in the work. They work concrete cases through it (operations meeting on one state, full queues, errors and resets in mid-operation) and recompute its budgets. Every fault that they show with a failing case is listed here with its severity, the fix or the reason for none, and the test or run that covers it. Faults that full-size synthesis shows are listed in the same form. Tests are named as ``module.test`` under ``dv/tests``.

Plan, first review
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A descriptor miss blocks ``cpt_desc`` for a memory latency while ``req_ready`` depends only on free slots, so quads behind it are lost and never answered.
     - serious
     - A request queue in front of ``cpt_desc``. ``req_ready`` needs a free slot and a request-queue credit.
     - ``test_cache.test_descriptor_miss_back_to_back``, ``test_cache.test_slot_table_and_pending_queue_full``
   * - A texel invalidate while a referenced line is still filling either leaves the line hittable (stale data after the invalidate) or lets a refill take the way while old beats are still arriving. An error on the first beat has the same late-beat hazard.
     - serious
     - Separate ``hit``, ``pend`` and ``err`` bits per line. A victim needs count zero and ``pend`` clear, ``cpt_data`` waits while ``pend`` is set, and an invalidate clears ``hit`` only.
     - Murphi message model (``make model``); ``test_invalidate.test_texel_invalidate_in_flight``, ``test_errors.test_fill_errors``
   * - A parameter set whose blurFactor times aliasFactor is 2 or more gives zero probes under the ceiling rule, so the quad has no probe cycle and no response. A zero aliasFactor and a bad sampler field do the same.
     - serious
     - The probe count is clamped to 1..maxProbes under both rules, a zero factor write is refused with PSLVERR, and reserved sampler codes make an error quad.
     - ``test_registers.test_register_access_rules`` (zero factor), ``test_errors.test_descriptor_checks`` (reserved codes), ``test_aniso.test_parameter_set_below_one_probe`` and ``test_aniso.test_parameter_set_below_one_probe_gaussian`` (probe-count clamp), model tests in ``dv/model/tests/test_feline.py``
   * - ``rst_n`` rises and the synchroniser releases the internal reset two cycles later. ``req_ready`` and ``PREADY``, forced low only while ``rst_n`` is low, accept a transfer that the logic, still in synchronised reset, drops.
     - moderate
     - Every ready and valid comes from a flop cleared by the synchronised reset, and the specification gives the edge at which each port opens.
     - ``test_reset.test_reset_release_every_port``, ``test_reset.test_reset_mid_traffic``
   * - A 64x64 texture with one level and derivatives (13,0) and (12,5) passes the last stored level, and taking one probe there switches anisotropy off.
     - serious
     - The single-probe rule compares the LOD with the 1x1 level, and clamping to the last stored level is a separate step that keeps the probe count.
     - ``test_aniso.test_derivatives_13_0_12_5`` and ``test_aniso.test_derivatives_13_0_12_5_gaussian`` (one level and a full chain, both presets), model tests in ``dv/model/tests/test_feline.py``
   * - A probe cycle split into two passes reads one bank twice for different lines, and the second read overwrites the texels of the first.
     - serious
     - Every hitting probe cycle is one pass (see Texel cache placement and tracker pool below), and each texel entry of a pass names its own tag bank, row parity and column, so no read can overwrite another.
     - ``test_textures.test_wrap_seams_non_tile_multiple``, ``test_perf.test_seam_hits``, ``test_cube.test_cube_edges_corners_rgba8`` (and the RGBA16F and BC3 variants), ``test_perf.test_cube_hit_latency``, the ``cpt_data`` checker that compares every texel read with the bytes its fill wrote.
   * - Four cold lines of one footprint in four tag banks with the same set and way are written into one bank row, and three return another line's texels.
     - serious
     - The bank row is {tag bank, set, way}.
     - ``test_cache.test_cold_footprints_across_tile_corners``
   * - Bank conflicts break both timing targets for quads that hit everywhere (RGBA16F 1:1, the (16,0)/(0,1) 16-probe case, the (13,0)/(12,5) case).
     - serious
     - Each data bank has four read copies and each tag bank a lookup port per lane, so a hitting probe cycle is one pass in every format.
     - ``test_perf.test_hit_latency`` and ``test_perf.test_hit_throughput`` (RGBA8 point, bilinear and trilinear), ``test_perf.test_format_hit_latency`` and ``test_perf.test_format_hit_throughput`` (BC1, BC3, BC4, BC5, R32F), ``test_perf.test_seam_hits`` (RGBA8 and RGBA16F), ``test_perf.test_aniso_hit_latency`` and ``test_perf.test_aniso_hit_throughput`` (Nmax 1, 2, 8 and 16, mixed counts and the (16,0)/(0,1) quad). The timing of the (13,0)/(12,5) quad is not measured on its own, and its data is checked by ``test_aniso.test_derivatives_13_0_12_5``.
   * - The quad and pass queues exceed the 4,096-bit flop limit.
     - moderate
     - Both are RAM-backed with a flop head and bypass.
     - ``test_perf.test_hit_latency``, and the memory check of ``make synth``, which finds no array over 4,096 bits outside a RAM wrapper in the full-size build (the two-entry flop head of the pass queue, the two-entry input buffer of ``cpt_tag`` and the probe weight table of ``cpt_probe`` included).
   * - Three rounded weighted sums in ``cpt_filt`` overrun its 5-cycle budget.
     - moderate
     - One exact combined weight per texel and one rounding at the end.
     - ``test_perf.test_hit_latency``, ``test_constant.test_constant_colour_every_mode``, single-unit synthesis of the ``cpt_filt`` R32F lane at the slow corner (worst stage 2.07 ns), and the full-size ``make synth`` (``cpt_filt`` +1,240 ps at the slow corner).

Plan, second review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - In one set, way 0 holds line A with count zero and the other ways are pinned. A pass where lane 0 misses on B and lane 1 hits A lets lane 0 evict A, so lane 1 reads B's texels. Two misses in one set can also pick the same victim.
     - serious
     - A victim must not be matched by any lane of the same pass, all hit references are taken before allocation, and simultaneous misses in one set get different ways.
     - Murphi cycle model (``make model``), ``cpt_tag`` unit tests ``test_tag.test_same_pass_victim``, ``test_tag.test_misses_in_one_set`` and ``test_tag.test_counterexample_victim_matched_by_pass``, ``test_cache.test_four_ways_of_a_set``
   * - A 12-texel repeat texture with a vertical 16-probe footprint on the u seam reads line columns 2 and 0 in one tag bank, so every probe cycle takes two passes and the quad misses its latency and rate targets.
     - serious
     - A footprint whose lines collide in a tag bank, or whose element rows in one line share a parity, is placed by corner, so every hitting probe cycle is one pass.
     - ``test_perf.test_seam_sixteen_probes`` (the 12-wide case by name, 47 cycles), ``test_perf.test_seam_hits``
   * - An anisotropic cube probe 88 texels past a 64-texel face edge folds into the adjacent face outside its level.
     - serious
     - The specification folds a probe once onto the adjacent face and holds it short of the centre line of that face (see Cube maps below), and folds each texel that leaves the probe's face once.
     - ``test_cube.test_cube_probe_88_texels_past_edge`` (the case by name on a 64-texel face, every response against the model), model test ``test_cube.test_probe_far_past_the_edge_folds_once_short_of_the_centre_line`` (every texel read lies inside its level)
   * - Cube derivatives by the quotient rule at 8-bit precision cancel to a value of about 10 texels where the true value is zero.
     - moderate
     - The specification forms each quotient-rule numerator from two exact products with one rounding to 24 bits, and reduces only the resulting texel-space derivative to setup precision.
     - ``test_cube.test_cube_parallel_derivatives``, model test ``test_cube.test_parallel_derivative_gives_no_footprint`` (the setup-precision rule gives (6, -8) texels on a 1024-texel face, the specified one under 2^-10 texels, one probe at level 0)
   * - A 40-bit table base written as two 32-bit halves, or a parameter set written field by field, is used half updated by a descriptor miss or a quad in flight.
     - serious
     - Each table base (address bits 39:8) and each parameter set is one 32-bit register, replaced whole in one cycle.
     - ``test_invalidate.test_table_base_write_under_traffic``, ``test_invalidate.test_parameter_write_under_traffic``

Texel cache placement and tracker pool
--------------------------------------

This review covers corner placement for footprints whose lines collide, data banks owned by tag banks by element-row parity, and one shared pool of fill trackers. A reviewer with no part in the change worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - An RGBA8 descriptor and an RGBA16F descriptor alias one buffer. Line (0,0) has the same tag bank, set and tag under both, and an RGBA16F lookup hits a line filled with the RGBA8 row layout and reads the wrong bytes.
     - serious
     - The stored tag and the fill tracker hold the element-size class, so a lookup matches only a line filled with its own row layout.
     - ``test_cache.test_aliased_element_sizes``, ``cpt_tag`` unit test ``test_tag.test_class_match``. The top-level test also passes on a bank layout that does not depend on the element size, so it is not shown to catch a missing class on its own.
   * - A 9x8 RGBA8 repeat texture is warmed by interior quads. A quad on the u seam is placed by corner, finds line (0,0) in its natural tag bank only, and misses in the others, so "all texels hitting" does not imply the latency bound.
     - moderate
     - A hit is defined per placement, and the specification and the reference model say so. The model also decides which quads see a fill error on one copy of a line.
     - ``test_placement.test_fill_error_on_one_copy``, ``test_placement.test_fills_per_placement``, ``test_placement.test_random_fill_errors_per_copy``, ``test_perf.test_seam_hits`` (warmed by the measured quads), ``cpt_tag`` unit test ``test_tag.test_line_in_two_tag_banks``
   * - Scanline-order 1:1 trilinear RGBA8 on a 2048-wide screen needs 512 level-0 lines live between quad rows, but a level's group holds 256, so lines are fetched again and the AXI port limits the rate.
     - moderate
     - The specification states the workload behind the streaming target (a tiled walk of 8x8-quad tiles, or a scanline walk up to 512 texels wide). The tracker pool is shared so that no walk order is held by the tag-bank columns it touches.
     - ``test_perf.test_streaming_trilinear_throughput``, ``test_perf.test_streaming_trilinear_scanline_throughput``, ``test_perf.test_streaming_trilinear_scanline_wide`` (reported without a target), ``cpt_tag`` unit test ``test_tag.test_two_column_stream``

Cube maps
---------

This review covers ``cpt_cube``, which forms the face selection and the quotient-rule derivatives beside ``cpt_req`` and ``cpt_desc`` from the request handshake and hands them to ``cpt_aniso`` through the cube queue, and the exact rules of the specification for the centre, the derivatives and the folding. A reviewer with no part in the change read the requirements, the plan and the change and worked cases through them.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - An anisotropic probe 88 texels past edge s1 of a 64-texel +X face is clamped to the far edge of the adjacent face, and its footprint then folds again onto the face opposite the lane's own. No direction past an edge projects beyond the centre line of the adjacent face.
     - moderate
     - A probe is folded once, projectively, so it lands short of the centre line of the adjacent face and no texel of the opposite face is read (Folding in the specification, and the projective fold under Descriptor look-ahead, R32F accumulation and cube fold below).
     - ``test_cube.test_cube_probe_88_texels_past_edge``, model test ``test_cube.test_probe_far_past_the_edge_folds_once_short_of_the_centre_line``, ``cpt_addr`` unit test ``test_cubefold.test_cube_random`` (coordinates from -2.5 to 3.5 faces)
   * - A direction of magnitude 2^70 with an explicit derivative of the same size gives a numerator of 2^140, which an fp32 numerator turns into infinity, and a direction of 2^-64 flushes it to zero, where the derivative is -0.5 in both cases.
     - minor
     - The numerators keep a wider exponent and only the derivative is limited to the fp32 range.
     - ``test_cube.test_cube_scaled_directions`` (every direction and derivative scaled by 2^k up to 2^100 gives the same response), model tests ``test_cube.test_wide_numerators_keep_the_derivative`` and ``test_cube.test_numerator_has_no_exponent_range``, ``cpt_cube`` unit test ``test_cube.test_exponent_range``
   * - Two lanes of a quad almost opposite each other, (1, 0, 0.01) on +X and (-1, 0, 0.01) on -X, give implicit derivatives of about 10 texels on a 1024-texel face, where the whole cube lies between the two pixels.
     - minor
     - An implicit pair whose directions lie more than a quarter turn apart on the lane's face gets infinite numerators, so the lane takes the coarsest level.
     - ``test_cube.test_cube_aliasing_implicit_pairs``, model tests ``test_cube.test_opposite_lanes_alias_instead_of_a_small_footprint`` (the reviewer's case with numbers) and ``test_cube.test_aliasing_implicit_pairs_take_the_coarsest_level``, ``cpt_cube`` unit test ``test_cube.test_implicit_aliasing``
   * - A degenerate lane (zero, NaN or infinite direction) leaks NaN or infinity into the implicit derivatives of its neighbours, and the record does not say how a degenerate lane's own centre operands are written.
     - minor
     - The neighbours follow the IEEE rules into the existing treatment of NaN and infinite derivatives, and a degenerate lane is written with sc = tc = +0 and A = 1.0, so the centre divider gives exactly 0.5 without a flag.
     - ``test_cube.test_cube_degenerate_directions``, model test ``test_cube.test_degenerate_lanes_sample_the_face_centre``, ``cpt_cube`` unit test ``test_cube.test_special_values``
   * - The cube queue timing was stated two ways. Read as a registered push at edge 5, a quad in stage 1 of ``cpt_aniso`` pops an empty queue and every later quad pairs with the previous quad's record, silently.
     - minor
     - The push is driven by the stage 4 logic at edge 4 with no register of its own, the record carries the quad's slot, and the checker of ``cpt_aniso`` compares the slot at every pop and forbids a pop of an empty queue.
     - the ``cpt_aniso`` checker (``a_cube_head_valid``, ``a_cube_pop``, ``a_cube_head_slot``) and the ``cpt_cube`` checker in every top-level test, ``test_perf.test_cube_hit_latency`` and ``test_perf.test_cube_hit_throughput`` (back-to-back quads at the minimum latency), ``cpt_cube`` unit test ``test_cube.test_latency``

Also checked and found sound: the cube edge table (all 24 entries derived from the face table, the table is its own inverse and every corner joins the right three faces); texel indices in [-1, W] after the fold and agreement of probe and texel folds at a seam; point filtering at s = 1.0; zero-weight texels at the 1x1 level; BC faces whose size is not a multiple of 4; face selection on ties, -0 and NaN; the implicit and explicit numerators against the quotient rule and their continuity across an edge; the parallel-derivative case (numerators near 4.5e-10, about 4e-6 texels on a 16384 face); the GQ table (19 bits, neighbour differences at most 2036, relative error of q at most 2.5e-5); the cube queue depth (at most 13 records wait, through a descriptor miss, and every quad pushes and pops once); descriptor invalidation; the 32-cycle budget; corner placement with texels from two or three faces.

Descriptor look-ahead, R32F accumulation and cube fold
------------------------------------------------------

This review covers the descriptor misses fetched ahead of the oldest quad on IDs 96 to 127, the accumulation of R32F lanes in an extended float, and the cube fold measured against the float EWA reference. A reviewer with no part in the change read the requirements and the whole plan and worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - Textures 5 and 69 share entry 5 of a direct-mapped descriptor cache. A shader that alternates them, with every texel resident, misses on every quad, fills every texture read slot and drains one group of quads per memory latency, about 0.1 quads per clock with no end.
     - serious
     - Both descriptor caches are fully associative on the 8-bit index (64 tags in flops each), and a miss replaces an entry that is not the previous quad's. Any victim is safe, because every quad that recorded a hit on it is ahead of the quad that replaces it. A failed read clears the look-up state of its entry, not of an index.
     - ``test_perf.test_d1_alternating_indices`` (5, 69, 133 and 197 after warm-up), ``test_perf.test_d1_sixty_four_then_another``, ``cpt_desc`` unit tests ``test_desc.test_alternating_indices`` and ``test_desc.test_first_use_count``, model tests ``test_descriptor_cache.test_indices_sharing_low_bits_are_held_together`` and ``test_descriptor_cache.test_sixty_four_held_then_a_sixty_fifth_replaces_one_not_the_previous``
   * - On face +X of a 256-texel level a probe lands 8 texels past the edge at 0.9 of the half face from the centre along the edge. The projection puts it at depth 7.53 and 0.847 along the edge, a linear fold at 8 and 0.9, about 6.8 texels off along the edge. A fold that corrects only the depth leaves the larger error.
     - moderate
     - The projective fold scales both the depth past the edge and the offset along the edge by 1/(1+d), d in half-face units, through the interpolated reciprocal table of the Folding steps of the specification. A probe past both edges of a corner is folded across the edge of its greater depth. The fold lands within 2^12 of the projection (1/64 texel at 16384 texels). The float EWA comparison of cube maps shows the high-quality preset with bilinear probes outside its bound on corners, which is listed as a known issue.
     - model tests ``test_ewa_cube.test_d2_projection_figures``, ``test_ewa_cube.test_d2_projective_fold_against_projection`` and ``test_ewa_cube.test_cube_mean_error_against_ewa`` (edges, far along edges, corners and face interiors); ``cpt_addr`` unit tests ``test_cubefold.test_cube_fold_review_case`` (the case above on +X), ``test_cubefold.test_cube_fold_every_edge``, ``test_cubefold.test_cube_fold_corners``, ``test_cubefold.test_cube_fold_on_edge`` and ``test_cubefold.test_fold_projection_rule``; top-level tests ``test_cube.test_cube_probes_deep_past_edges_and_corners`` (probes where the projective and linear folds differ by a texel or more, and past both edges of every corner), ``test_cube.test_cube_probe_88_texels_past_edge`` and ``test_cube.test_cube_edges_corners_rgba8``, ``test_cube.test_cube_edges_corners_rgba16f`` and ``test_cube.test_cube_edges_corners_bc3``, each checked against the model
   * - An R32F buffer cleared to FLT_MAX beside a texel of 5.0, sampled at the texel centre (weights 1, 0, 0, 0) or trilinearly at a whole LOD. A zero-weight FLT_MAX texel sets the window exponent, the 5.0 product falls into the sticky bit and the lane returns 0. The model would follow the same rule, so bit-exact checks would pass.
     - moderate
     - The window aligns only to texels with a non-zero weight, and a texel with a zero weight takes no part, in the exponent or in any flag.
     - ``test_r32f.test_r32f_zero_weight_extreme_d3``, model tests ``test_r32f_filter.test_zero_weight_extremes_take_no_part`` and ``test_r32f_filter.test_zero_weight_extremes_at_texel_centres_and_whole_lods``
   * - A constant R32F texture of +inf, NaN or -0.0 cannot come back from a finite window, so "a constant R32F texture is returned exactly" does not hold for the window alone, and the width that exactness needs is not given.
     - minor
     - NaN, both infinities and the sign of zero are flags beside the window, set only by weighted texels, with the outcomes the specification states. The window is 64 bits: 24 bits of significand, 32 fraction bits of the weight, 7 carry bits for 128 terms and a sign, so a constant finite texture is exact.
     - ``test_r32f.test_r32f_constant_specials_d4`` (+inf, -inf, NaN, -0.0, the largest finite and the smallest normal values in every filter mode), model test ``test_r32f_filter.test_constant_textures_in_every_mode``, ``cpt_filt`` unit tests

Also checked and found sound: aliasing indices with quads merged onto a read; a failed read with quads merged onto it; an invalidate between a miss and its return, and between a failed read and the head; the head and the look-ahead pointer on one quad; an empty queue and a full set of slots; reset with reads in flight; 96 fill IDs and 32 descriptor IDs outstanding together. Installs at the head in queue order keep every recorded hit, and clearing a look-up entry only ever adds a read. These cases are covered by ``test_descriptors`` (``test_aliasing_indices_merged``, ``test_failed_read_with_merged_quads``, ``test_head_and_look_ahead_on_one_quad``, ``test_all_read_slots_busy``, ``test_all_ids_outstanding``, ``test_reset_with_descriptor_reads_in_flight``) and ``test_invalidate`` (``test_invalidate_between_miss_and_return``, ``test_invalidate_between_failed_read_and_head``).

Fill write and macro fanout
---------------------------

Full-size synthesis shows a fault that the reviews do not, in the fill write of ``cpt_data``, and the same shape wherever one control net reaches many RAM macros, as the Macro pin fanout section of the microarchitecture describes.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A fill beat from ``cpt_tag`` drives the write pins of the data macros in the cycle it arrives. ``fw_beat`` reaches 520 macro write-enable pins through one inverter, which the mapper does not buffer, and ``cpt_data`` misses setup at the slow corner by 20,539 ps (18,176 endpoints) in ``make synth``.
     - serious
     - ``cpt_data`` registers the beat once per data bank (row, column enables and data) and writes the macros from that stage at the next edge. Each 64-bit column has its own wrapper, whose enable drives the macro write enable with the mask open, and a bank's stage loads only for a beat that writes it. A line whose beat is in the stage is held back from issue for that cycle, so a waiting pass reads one edge after the write. The specification and the cache protocol chapter give this timing.
     - ``test_fill_timing.test_pass_waits_for_fill_write`` (good beats, SLVERR on beat 0, SLVERR on beat 1, response 13 edges after the last R beat); the Murphi cycle model (``make model``), which stops at a read of an unwritten line when the stage is left out of the issue rule; ``a_issue_after_write``, ``a_read_present_row`` and ``a_tx_texels`` of the ``cpt_data`` checker, bound in every top-level test and run here with ``test_cache``, ``test_errors``, ``test_invalidate``, ``test_placement``, ``test_perf`` and ``test_fill_timing``; ``a_read_not_written`` of the ``cpt_data_bank`` checker, which watches the column macros of every read copy of every data bank, bound in every top-level test and in the ``cpt_data`` unit testbench; ``make synth-unit UNIT=cpt_data`` (setup met by 788 ps at the slow corner, unplaced, on the RTL before the queue write register, and by 850.9 ps with it)
   * - A pending queue of ``cpt_data`` built as one queue drives 36 macro pins from each pointer bit and 18 from each row enable, and with the fill write registered the gate on the row write enable (18 pins, 583 ps) is the worst path of the unit. A pass queue of ``cpt_addr`` built as one queue drives 45 macro pins from each pointer bit and from its read and write enables.
     - moderate
     - Both queues are built as three slices of ``cpt_fifo_sliced``, each a whole queue over a third of the entry width with its own pointers, counts, enables and flop head, so one control flop or gate drives 12 (pending queue) or 15 (pass queue) macro pins. Depth, latency and rate are unchanged.
     - the slice checker (``a_slices_in_step``) and the order checker of every slice, bound in every top-level test and run with the same modules; ``test_perf.test_hit_latency``, ``test_perf.test_hit_throughput`` and the streaming tests of ``test_perf``; ``make synth-unit UNIT=cpt_data`` (788 ps of slack at the worst path, against 384 ps with one queue, on the RTL before the queue write register), ``make synth-unit UNIT=cpt_addr`` (the pass queue +1,165.3 ps with the queue write register)

Fill write stage and cube face at the handshake
-----------------------------------------------

This review covers two changes. ``cpt_data`` registers each fill beat once per data bank before its macros and holds back a pass whose line is in that stage, so that no single net drives every macro pin of the array. Each lane of ``cpt_cube`` chooses its face from the request port in the handshake cycle, so that its first stage forms only the four products per derivative pair that the face needs. A reviewer with no part in either change read the requirements, the plan and the two changes, worked cases through them on a scratch copy, ran lint, the ``cpt_cube`` unit testbench and the Murphi cycle model, and synthesized the handshake-cycle face logic alone. The review found no fault of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A ``cpt_cube`` unit testbench that drives only the request registers of ``cpt_req`` leaves the request-port inputs undriven, so the face register never loads, ``a_request_registered`` fires at the first cycle, and with assertions off every record carries the face of another direction.
     - moderate (testbench)
     - The testbench registers the request as ``cpt_req`` does and presents the handshake one cycle ahead of the request registers, and its latency count starts at the handshake.
     - ``dv/units/cube`` (every case, ``test_reset_in_traffic`` included); ``a_request_registered`` and ``a_request_source`` of the ``cpt_cube`` checker
   * - ``cpt_top`` rebuilds the handshake from ``req_valid`` and ``req_ready``, so the face register and the request registers of ``cpt_req`` would drift apart if the accept rule of ``cpt_req`` changed.
     - minor
     - None in the RTL. The ``cpt_cube`` checker asserts that the face register loads exactly when the request registers of ``cpt_req`` do, and from the same port values, so a drift fails every test.
     - ``a_request_registered`` and ``a_request_source``, bound in every top-level test
   * - An architecture that lets ``cpt_data`` read a row as soon as ``pend`` clears does not keep a read away from the write of its own row: ``pend`` clears one edge before the stage writes the macros, and a pass issued on ``pend`` alone reads the row at the edge of its write, the counterexample of the cycle model.
     - serious if built from the text
     - The architecture states the rule: a line counts as pending while ``pend`` is set or while one of its beats is in the fill write stage, and the macros are written one edge after ``pend`` clears.
     - ``a_issue_after_write`` of the ``cpt_data`` checker; ``a_read_not_written`` of the ``cpt_data_bank`` checker, at the column macros of every read copy; the Murphi cycle model (``make model``), which reaches a read of an unwritten line when the stage is left out of the issue rule; ``test_fill_timing.test_pass_waits_for_fill_write``
   * - A cache protocol chapter that ties the clearing of ``pend``, the freeing of a tracker and ``err_fill`` to the last bank write, which falls a cycle after the last beat leaves ``cpt_tag``, makes a testbench written from it check ``err_fill`` one cycle late.
     - moderate (documentation)
     - The chapter gives these events by the cycle in which the last beat is on ``fw_*``, and describes ``fw_*`` as the write request to the fill write stage.
     - ``dv/units/tag`` (its cycle model follows the chapter); ``test_fill_timing.test_pass_waits_for_fill_write``
   * - A fill error that meets the fill write stage is checked by neither Murphi model, and the stage's counterexample needs a directed test.
     - moderate (verification gap)
     - A directed test of the counterexample, with good beats and with SLVERR on either beat. The cycle model passes only the last beat of a fill through the stage, with no address, and runs without fill errors, so a fill error meeting the stage is covered in simulation only, as the cache protocol chapter says.
     - ``test_fill_timing.test_pass_waits_for_fill_write``, ``test_errors.test_random_fill_errors``, ``make model`` (367,132 states of the cycle model)
   * - The two changes move the lines of four rows of the mutant table (m39 and m40 in ``cpt_data``, m41 and m42 in ``cpt_cube``), so ``make mutants`` stops on them until the rows follow their lines.
     - minor
     - ``make mutants-refresh`` moves the rows with the change.
     - ``make mutants``

Also checked and found sound: the face register and the request registers load on the same signal, through back-to-back handshakes, backpressure, reset in mid-traffic and the first cycle after it, error quads and 2D quads; the pairing of explicit and implicit derivatives with the lane's own face; the operand selection by face against the cross products of every face; the face logic from the port (+815 ps at the slow corner with 750 ps of input delay, the reviewer's own synthesis of that logic alone). For the fill register: hit under miss with the lookup one, two or three cycles after the last beat; reads of other rows of a bank in the write cycle; reference counts and release (a way cannot be reallocated while its old beat is in the stage); fill errors on either beat; an invalidate in either cycle of the stage; a held head changes no state; nothing is written in reset or in the first cycle after it; streaming about 0.958 quads per cycle by the reviewer's estimate.

Queue write register
--------------------

For layout, every RAM-backed queue writes its macros from a write register inside ``cpt_fifo_ram``, a cycle after the push. The RAM count moves at the push, so count and full include the entry in the write register. A read of the row that the write register writes in the same cycle captures the write register into a forward register, and the head takes the forward register in place of the macro data. A reviewer with no part in the change read the requirements, the plan and the queue wrapper and worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - Head full with H0 and H1, RAM empty. In cycle 0, X is pushed into RAM row 0 and the write register holds X. In cycle 1, H0 pops and row 0 is read while the macro writes X, so X must be forwarded, and Y is pushed, so the write register now holds Y. If the head takes the write register in cycle 2, it takes Y, and the queue returns H0, H1, Y, Y.
     - serious
     - The forward register (``fwd_data_q``) captures the write register in the read cycle whenever the write register writes the row being read (``fwd_hit``), and the head takes ``fwd_data_q`` while ``fwd_sel_q`` is set. A later push changes only the write register.
     - The order proofs of ``formal/cpt_fifo_ram.sby``, tasks ``depth4`` and ``depth6`` (``make formal``), which fail at the order assertion when the head takes the write register in place of the forward register and when nothing is forwarded. The ``fifo`` unit testbench (``make -C dv/units UNITS=fifo``) pushes into the RAM while the head drains one entry a cycle.
   * - A read enable of a queue's macros decided from ``pop`` in the same cycle puts, in the quad queue of ``cpt_probe``, a path from ``pop`` through ``head_room`` to the read enable of 32 macros, the worst path of the unit in the block synthesis, and the write register does not touch it.
     - moderate
     - The read enable is a flop (``rd_en_q``), set while the RAM holds an entry, and the read address is the read pointer, so the macros read the oldest row in every cycle that the RAM holds one. The word is taken only when the head has room (``rd_pending_q``).
     - ``make synth-unit`` of the units that hold a RAM-backed queue (``cpt_addr``, ``cpt_cube``, ``cpt_data``, ``cpt_desc``, ``cpt_probe``, ``cpt_ret``)
   * - A ``cpt_ret`` proof that rebuilds the return queue from the macro model's array alone misses the entry just pushed while it waits in the write register, and fails. Mutant miters that read the queue and list only its flops as matching state miss the write and forward registers.
     - moderate
     - The ``cpt_ret`` proof takes the newest RAM entry from the write register while its enable is set, and the read in flight from the forward register while ``fwd_sel_q`` is set. Its invariants hold the read enable equal to a non-zero RAM count, and a set write enable to a RAM entry whose row is one behind the write pointer. The miters compare the write register, the forward register and the read enable of both copies as state. Their cut stays at the macro read data, so the forward path is part of each proof and only the macro contents are taken as equal, which the compared write registers justify.
     - ``make formal`` (``cpt_ret``, ``cpt_desc_ready`` and every task that reads ``cpt_fifo_ram.v``, with those of ``formal/long.txt`` in ``make formal-long``); the mutant proofs of m02, m28, m56, m66 and m72 (``scripts/mutants.py prove``), and the ``masked_lane`` miter of m21

Also checked and found sound: count and full include the entry in the write register, because the RAM count moves at the push, so the empty-queue bypass cannot overtake it and a queue of ``DEPTH`` entries still holds ``DEPTH``; no push is taken at full; the slices of ``cpt_fifo_sliced`` keep their own write and forward registers and stay in step; a reset clears the write enable with the pointers; the hit path passes an empty queue through its flop head and does not see the write register.

Macro arrays as modules
-----------------------

This review covers two changes that give a macro array of unit-level code a module of its own, so that layout takes one instance as a part whose macro write pins are driven from flops inside it. ``cpt_data_bank`` holds one data bank of ``cpt_data`` (its fill write stage, the read enable decode of its four copies and their 16 ``fakeregfile_64x64``), and ``cpt_data`` instantiates it once per tag bank and parity. ``cpt_aniso_delay`` holds the delay RAM of ``cpt_aniso`` (32 rows of 1,024 bits in 23 ``fakeregfile_32x46``) with a write register, so a record is written to its row a cycle after it arrives and read ``LAG`` (8) cycles after it arrived. A reviewer with no part in the changes read the requirements, the plan, the two modules and the cache protocol chapter, and worked cases through them with cycle tables and a short model of the delay pointers. The review found no fault. The notes below name the checks that each case needs.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Case
     - Severity
     - Fix or reason
     - Covered by
   * - The last beat of a line writes row R of a data bank at the end of c+2, and a pass that holds the line waits at the pending queue head. A tag is hit from its allocation, long before the write, so only the issue rule of ``cpt_data`` (a line waits while its ``pend`` bit is set or a beat of it is in a fill write stage) keeps a read off the row being written, and the bank module does not export its stage.
     - note
     - No change. The bank checker asserts at every copy that no read meets the row its own stage writes, which catches any drift between the stage that ``cpt_data`` tracks and the stages of the banks.
     - ``a_read_not_written`` (``cpt_data_bank_chk.sv``), ``a_issue_after_write`` and ``a_read_present_row`` (``cpt_data_chk.sv``), bound in every top-level test and in the ``data`` unit testbench; ``test_fill_timing.test_pass_waits_for_fill_write``; ``test_macro_cases.test_hit_under_miss_as_fill_lands``
   * - Two beats to one data bank in consecutive cycles, a beat with an empty column mask for the bank, a beat for another tag bank while the stage is full, and reset in either cycle of the stage.
     - none
     - The stage writes the older beat at the edge that loads the newer one, an empty mask loads nothing, and reset clears the column mask, so a staged write is dropped with the tracker that owned it.
     - ``a_write_once``, ``a_write_from_stage`` and ``a_quiet_in_reset`` (``cpt_data_bank_chk.sv``); the ``data`` unit testbench (``test_fill_rows_every_class``, ``test_random_traffic``); ``test_macro_cases.test_same_tag_bank_fill_beats_interleaved`` and ``test_macro_cases.test_reset_while_fills_return``
   * - The load of a bank's stage compares the tag bank but not the parity, so the parity of a beat is decided by the column mask and row that ``cpt_data`` forms for each bank.
     - note
     - No change. The column rule of every element class is stated and checked where ``cpt_data`` forms the masks.
     - ``cpt_data_line:prove`` (``make formal``); ``test_fill_rows_every_class`` of the ``data`` unit testbench against the model
   * - The plan's text names 292 data macros where its Storage table names 256, and a column wrapper of 64 x 64 bits is exactly at the size below which an array stays in flops.
     - note
     - 256 ``fakeregfile_64x64`` are the data banks (16 per ``cpt_data_bank``) and 36 ``fakeregfile_128x64`` the pending queue, 292 in ``cpt_data``. Every ``cpt_ram_1r1w`` instance is built of macros whatever its size.
     - ``make synth`` (the macro count per unit, and the check that no array is mapped to flops)
   * - Only the write pins of the part are driven from flops inside it. The read enables are decoded from the head pass at its ports and the read rows come from its ports.
     - note
     - Timed at the part boundary with the SDC port budgets.
     - ``make pnr PNR_RUNS=cpt_data/cpt_data_bank``; ``make synth``
   * - ``cpt_aniso_delay`` with ``LAG`` of 1 would read a row at the edge that writes it from the write register, and a ``DEPTH`` that is not a power of two would wrap its pointers at the wrong row. The module states both limits only in a comment.
     - note
     - The checker stops elaboration unless 2 <= ``LAG`` <= ``DEPTH`` and ``DEPTH`` is a power of two, and asserts the pointer relation and that no read meets the row being written. ``cpt_aniso`` passes ``LAG`` 8 and ``DEPTH`` 32.
     - ``cpt_aniso_delay_chk.sv`` (``a_read_row``, ``a_write_row``, ``a_read_clear_of_write``, ``a_read_data``), bound in every top-level test and the ``aniso`` unit testbench; ``cpt_aniso_delay_rows:prove`` (``make formal``)
   * - Reset with a record in the write register, a quad in the first cycle after reset, gaps in the quad stream and the pointer wrap after 32 rows.
     - none
     - The pointers reset together and the write enable clears, so the record in the write register is dropped with its quad. A row that no quad wrote is never read, because the read enable is the valid of stage 8.
     - ``test_reset_under_traffic`` of the ``aniso`` unit testbench; ``test_macro_cases.test_aniso_runs_with_gaps``; ``cpt_aniso_delay_rows:prove``; ``cpt_pipe:aniso``
   * - The unit before the change and the unit with ``cpt_aniso_delay`` must give the same records and handshakes.
     - note
     - A miter compares the two units with the earlier one taken from the repository history.
     - ``cpt_aniso_delay:any_start`` and ``zero_start`` (``make formal-long``, bounded to 48 cycles, past the first rewrite of a row)
   * - The read enable of the delay RAM is a flop of ``cpt_aniso`` outside the part, and the macro pin fanout table named ``qd_valid`` as the driver of the write enable.
     - note
     - The read enable is timed at the part boundary with the port budgets. The fanout table names the write register of ``cpt_aniso_delay``.
     - ``make pnr PNR_RUNS=cpt_aniso/cpt_aniso_delay:WIDTH=1024``; ``make synth``

Also checked and found sound: reads of other rows of a bank in the cycle its stage writes, and reads of a bank of another tag bank; a copy that does not read is never selected; one pass a cycle with fills arriving; a read and a write of the same delay RAM row in one cycle, which needs ``LAG`` of 1; one quad a cycle through the delay RAM with no forwarding, because no read needs the write register; the macro count of the delay RAM (23 macros hold 1,058 bits a row).

Length precision of the setup
-----------------------------

This review covers the reduction of the texel-space parts to 12-bit mantissas for the lengths of the LOD and the Feline setup, and the diagonal sums formed from 24-bit mantissas of the parts. The 8-bit parts that it replaces were truncated twice before the coefficients of the length approximation were applied, and erred down to -1.9% against the true length of the fp32 parts. A reviewer with no part in the change read the requirements, the plan and the change and worked cases through it with scripts of its own. The change was amended after the first round and reviewed again by another reviewer. The case of a flushed diagonal part came from the model's own tests of the stated bounds, and a third reviewer then worked the final text (the last four rows) with scripts of its own, about 500,000 cases with no counterexample to a stated bound.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Case
     - Severity
     - Fix or reason
     - Covered by
   * - A radius truncates the 20-bit L to a 9-bit mantissa, and LOD step 4 indexes LOG2 with the same 8 fraction bits. Parts of 11.7578 texels on both axes give L at -1.15% but a radius of 16.375 texels, -1.52% against the true 16.628, and x = (94.06, 94.06) gives a LOD of 1801/256 (-1.41% as a length). No 9-bit radius meets 1.2%.
     - serious
     - No change to the radius width. The radii, the ratio, the probe count and the LOD keep the 9-bit setup precision, the specification states that a radius lies up to 2^-8 of itself below the length, and the miss against the 1.2% requirement is listed as a known issue with its figure. A 12-bit radius would widen the reciprocal, LOG2 and weight-row steps of every lane.
     - ``test_feline.test_radii_against_true_length`` (model, prints the radius figures); ``test_length.test_length_random`` and ``test_length.test_length_anisotropic_random``, which allow the LOG2 step
   * - A diagonal sum that nearly cancels carries the truncation of its 12-bit parts into a much shorter vector: x = (128, 1.25), y = (120.06, 0) texels give a minor radius 1.86% long, and x = (128.0624, 128.0624), y = (120, 120) one 1.88% short, at ratios below 16.
     - moderate
     - The diagonal parts are formed from 24-bit wide mantissas of the parts (the top 24 bits of the exact product in stage 2) and reduced to 12 bits after the sum. The two cases then give +1.08% and -1.16% in the radius and length. The specification states the error of a diagonal part and the widened bound of the lengths of s and d.
     - ``test_feline.test_diagonal_parts_within_stated_error`` (model); the directed thin-parallelogram cases of the ``aniso`` unit testbench
   * - The coefficients alone exceed 1.2% in both branches: parts (64, 10) give +1.2133% at b = 5a/32, and the long branch reaches +1.2043%.
     - minor
     - No change, because the coefficients are those of Section 3.2 of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping". The miss stays listed, with the measured worst figure.
     - ``test_arithmetic.test_length_within_stated_bound`` (strict expected failure)
   * - Truncation can move a length across the branch switch at 8b = 3 mA in either direction (P = 8.0035, Q = 3.0 texels lowers L by 0.226%), so a split of the bound into the approximation and a truncation share is false.
     - minor
     - The specification states only the joint bound, -1.2% to +1.2134% for unsaturated parts (-1.1638% to +1.2133% for real parts reduced to 12 bits, and down to -1.1224% over exact 12-bit inputs).
     - ``test_arithmetic.test_length_within_formula_bound`` (model, fp32 vectors over the whole exponent range, with the switch cases)
   * - A zero operand of a diagonal sum, and the ordering of a zero against a non-zero part.
     - none
     - Already stated: when one operand is zero the result is the other, with the sign rule of a difference.
     - ``test_feline.test_signed_sum`` (model); the zero-part cases of the ``aniso`` unit testbench
   * - The plan sentence on the reason for 12 bits claimed that 8-bit parts more than double the error, and a first wording still said that the diagonal sums keep 12 bits.
     - minor
     - The architecture chapter gives the figures (-1.116% for the approximation, about -1.99% with 8-bit parts, -1.164% with 12-bit parts) and says that the diagonal sums use 24-bit parts.
     - Document check against the specification
   * - A diagonal sum with a saturated operand, or one that carries past the top exponent, is outside the stated error: two equal saturated parts give ud = 0, and x = y = (1.5 * 2^63, 0) gives an s length 33% short.
     - minor
     - The bounds of the specification exclude saturated operands and results. A part of 2^63 texels or more gives a lane whose LOD saturates.
     - ``test_feline.test_signed_sum`` (model, the saturating carry); the saturated-part cases of the ``aniso`` unit testbench against the model
   * - A diagonal part that becomes zero by its exponent is outside the widened bound of s and d: x = (2^-124, 0), y = (13 * 2^-128, 0) leave ud = 0 and a d vector with no length against a true 3 * 2^-128 texels.
     - minor
     - The bound of Setup step 3 excludes such a part and says why no result changes: it lies below 2^-126 texels, so its vector is either shorter than ONE, which gives the minor radius ONE as a zero vector does, or at least ONE long, where the lost part is far inside the bound.
     - ``test_feline.test_flushed_diagonal_length`` (model)
   * - The widening of the s and d bound by "2^-20 times the ratio" had no unit. ax = ay = 0, bx = 2^20 and by = 2^20 - 1.0625 texels give a d length 5.88% long, inside the bound read as a fraction (95.3%) and outside it read as percentage points.
     - moderate
     - Setup step 3 widens each limit by the fraction 2^-20 G / T, with T the true length and G the largest part.
     - ``test_feline.test_radii_against_true_length`` (model)
   * - "Setup precision" named both the 12-bit parts and the 9-bit radii, and the text said that the parts carry 12-bit mantissas while Setup step 1 also carries a 24-bit one.
     - minor
     - LOD step 2 reduces to a setup value with a 12-bit mantissa, a radius keeps a 9-bit mantissa, and the introduction names the 24-bit mantissas of the diagonal sums.
     - Document check against the specification
   * - The exception for a diagonal part that becomes zero by its exponent gave no reason why a vector below ONE stays below ONE.
     - minor
     - Setup step 3 states that such a part is below 2^-126 texels exactly and that a diagonal part below one texel is never formed above one texel. The reviewer found no counterexample in 19,253 vectors shorter than ONE and 12,292 longer ones.
     - ``test_feline.test_flushed_diagonal_length`` and ``test_feline.test_radii_against_true_length`` (model)
   * - The joint bound of LOD step 3 did not say what a NaN part is, and its true length is then undefined.
     - minor
     - The bound takes a NaN part as zero, as step 2 reduces it.
     - Document check against the specification

Also checked and found sound: m = w >> 12 equals the 12-bit part of LOD step 2 for every size (240,000 random parts); L stays in [2^18, 2^20) and R in 256 to 511; the p switch at L = 2^19; alignment gaps of 11 and 12 for lengths and of 23 and 24 for diagonal sums; exact cancellation, the first-operand tie and a one-zero operand; the smallest exponents; the (13, 0) and (12, 5) footprint; the diagonal part bound over 60,000 random and near-cancelling pairs; the widened bound of s and d. The timing of the wider stage 3 and the unchanged latency were argued by the reviewers, not computed, and are measured by ``make synth`` and ``make pnr``.
