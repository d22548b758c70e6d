Test plan
=========

Capraia-TMU is tested at the top level against the Python reference model (``dv/model``), which predicts every response bit from the specification. The cocotb testbench (``dv/tests``) drives ``cpt_top`` in Verilator with random request gaps and response backpressure, serves memory through an AXI read model with a fixed latency (160 cycles unless a test sets another), any-order and interleaved returns and SLVERR or DECERR injected by address and beat, and programs registers through cocotbext-apb. Every test runs with every bound checker of ``rtl/checkers`` from random initial state, and it fails on a response that differs from the model, a bound assertion, or the watchdog, which fires when no request, response or AXI read moves for 4,000 cycles. Units that are hard to reach from the ports have testbenches of their own (``dv/units``), the texel cache protocol is model-checked in Murphi, SymbiYosys proves ordering, completion and latency unit by unit, and one-line RTL mutants show that the tests see faults.

.. list-table::
   :header-rows: 1

   * - Make target
     - What it runs
     - In CI
   * - ``make test-model``
     - the tests of the model and of the float EWA reference (``pytest dv/model``)
     - yes
   * - ``make test-units``
     - the ten unit testbenches of ``dv/units``, side by side
     - yes
   * - ``make test-top``
     - every top-level module on the default initial state, and the tests of ``dv/tests/xfail.txt`` apart without failing the run (the file lists none)
     - yes
   * - ``make test-init-seeds``
     - ``test_reset``, ``test_registers``, ``test_errors`` and ``test_mix`` again on the initial states ``libeccio``, ``maestrale`` and ``scirocco``
     - yes
   * - ``make coverage-report``
     - line, branch and cover-point report of the runs of ``make test`` (``make coverage`` runs ``make test`` first)
     - yes
   * - ``make formal``
     - the 58 proofs of ``formal/`` that ``formal/long.txt`` does not list
     - yes
   * - ``make mutants``
     - every row of ``dv/mutants.tsv`` on its own copy of the RTL
     - yes
   * - ``make test-long``
     - ``make test`` with the random tests at their long lengths
     - no
   * - ``make formal-long``
     - the 46 proofs of ``formal/long.txt``
     - no
   * - ``make model``
     - the Murphi models of the texel cache protocol
     - no
   * - ``python3 scripts/planted_bugs.py``
     - the deliberate test bugs of ``dv/planted_bugs.tsv``
     - no

CI runs ``make lint elab formal``, ``make -k test``, ``make coverage-report`` and ``make mutants``. The gate-level runs (``make gl-reset``, ``make gl-test``) are described in the implementation chapter.

Top-level tests
---------------

The Checks column gives what a test checks beyond the comparison with the model. Performance tests print ``TARGET`` lines and fail when a figure misses the limit of the specification. Hit tests warm the cache with the measured quads themselves, because a hit is defined per placement, and fail when the warm-up evicts a line or the block fetches one during the measurement. The README (Measured results) gives the measured figures.

Filtering, coordinates and formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``test_constant.test_constant_colour_every_mode``
     - constant textures in every filter, wrap, size, format, layer and angle, with the border colour equal to the constant
     - exact colour
   * - ``test_constant.test_constant_colour_block_and_r32f``
     - constant R32F textures and BC blocks whose selectors all pick one colour, interpolated colours included
     - exact colour
   * - ``test_constant.test_constant_colour_anisotropic``
     - anisotropic filtering of constant textures in every format
     - exact colour
   * - ``test_textures.test_checkerboard_random``, ``test_curved_line_random``, ``test_brick_random``, ``test_text_random``, ``test_noise_odd_size_random``
     - 160 random quads each on a 16x16 checkerboard, 32x24 curved lines, 64x32 bricks, 48x40 text and 20x13 noise, every filter with four wrap pairs, under gaps, backpressure and reordered fills
     -
   * - ``test_textures.test_magnification_below_one_texel``
     - 120 quads whose footprints are 2^-7 to 2^-0.5 texels on both axes
     -
   * - ``test_textures.test_mirror_checkerboard_corner``
     - a 2x2 checkerboard with mirror wrapping on both axes, sampled in every filter at the corners -1, 0, 1 and 2 and 1/64 either side
     -
   * - ``test_textures.test_wrap_seams_non_tile_multiple``
     - 10x10, 12x6 and 12x12 textures, bilinear and trilinear, repeat and mirror, footprints across the seams
     - at least one quad corner-placed in the model
   * - ``test_textures.test_lod_controls``
     - 200 quads on a 64x64 texture, point to trilinear, LOD bias and minimum and maximum LOD in seven combinations
     -
   * - ``test_textures.test_array_layers``
     - a five-layer array, 120 random quads, and layer coordinates that are NaN, infinite, on or beside the rounding points -0.5, 0.5, 3.5 and 4.5, huge or subnormal
     -
   * - ``test_textures.test_special_coordinates``
     - coordinates of zero, signed zero, one, subnormal, 1 - 2^-24, huge, infinite and NaN in every filter
     -
   * - ``test_textures.test_formats``
     - 200 quads over RGBA8 unorm, snorm and sRGB, RGB10A2, RG16 and RGBA16F with finite and special halves
     -
   * - ``test_edges.test_lod_edge_values``
     - explicit derivatives and LOD fields at zero, subnormal, NaN, infinite and saturating values
     -
   * - ``test_length.test_length_near_three_eighths``
     - one quad with du/dx = 0x3D00F5C3 and dv/dx = 0x3C438477 in every lane (8.0600 and 3.0550 texels, a part ratio near 3/8, 8.6195 texels long) and zero d/dy, at (0.5, 0.5) of a 256x256 RGBA8 unorm texture with 9 levels, black (0, 0, 0, 255) even and white odd levels, trilinear with bilinear probes, repeat, no bias, LOD limits 0 and 4095
     - grey from 0x3B00 to 0x3B50 (224/256 to 234/256) and alpha one in every lane, which is LOD 790 to 800, the LOG2 step of 0.988 and 1.012134 times the exact length. Prints ``resp_data`` of lane 0 and the length error that the LOD read back implies (0x3B40, LOD 792 and -1.024% to -0.662% in the last ``make test-top``)
   * - ``test_length.test_length_random``, ``test_length_anisotropic_random``
     - 600 trilinear quads with one or two fp32 derivative vectors per lane from 2^-31 to 2^31 texels, and 300 anisotropic quads with maxProbes 1 and unit factors, whose one widened probe takes the LOD of the major radius. Part ratios are zero, from 2^-40 to 2^-14, from 2^-13 to 2^-10, one, near 3/8 and uniform, with both signs, on 256x256, 1000x24 and 40x3000 textures whose levels are black and white in turn with alpha 21 k at level k, under sampler biases and ``req_lod`` that bring the LOD inside a level
     - each lane's LOD, read from the grey and the blended alpha, within the LOG2 step of 0.988 and 1.012134 times the exact length of its longer vector, and every octave from -31 (1 for anisotropic lanes) to 31 reached. Prints the lanes outside the bound, the largest distance between alpha and the LOD read back, and the length error that the LOD of the shortest and of the longest lane implies (in the last ``make test-top``, none outside, distances 1.32 and 1.27, and -1.407% and -1.519% for the shortest lanes and +1.445% and +1.403% for the longest at the far ends of their intervals)
   * - ``test_edges.test_large_textures``
     - an 8192x4 texture with 14 levels and a 3x5000 texture, random quads over many repeats
     -
   * - ``test_edges.test_address_wrap``
     - level data that runs past 2^40 and a layer stride that wraps the layer base
     - a fill reads the part that wraps to address 0
   * - ``test_interface_rules.test_largest_textures``
     - 16384x16384, 16384x1 and 1x16384 RGBA8 textures with 15 levels, sampled at every level, at the repeat seams and at the far edges
     - no error response, levels 0, 7, 13 and 14 reached
   * - ``test_formats.test_random_formats_2d``, ``test_random_formats_array``
     - every format in a 2D texture and in a three-layer array, point to trilinear, under gaps, backpressure, reordered and interleaved fills, persistent fill errors and texel invalidation with a rewritten beat
     -
   * - ``test_formats.test_block_modes_every_texel``
     - point samples at every texel of BC1, BC3, BC4 and BC5 blocks in every palette mode and selector, transparent BC1 texels included
     -
   * - ``test_formats.test_r32f_special_values``
     - R32F NaN, infinities, subnormals, signed zeros and extreme finite texels in every filter
     -
   * - ``test_formats.test_r32f_rounding_near_smallest_normal``
     - bilinear halves of texel pairs whose mean lies just below 2^-126
     - rounded to 24 bits, then flushed to +0
   * - ``test_mutant_kills.test_rg16_small_codes``
     - RG16 codes 0 to 63 in R and G, point sampled, so the unorm decode meets fp16 subnormals
     -
   * - ``test_mutant_kills.test_depth_references_near_half_subnormals``
     - RGBA16F texels from the top of the fp16 subnormal range to the smallest normal, compared in every function with references equal to each texel and one fp32 step either side
     -
   * - ``test_border.test_border_footprints_every_format``
     - footprints across the edges of every format, part border and part texture, every border colour
     -
   * - ``test_border.test_border_far_outside``
     - coordinates far outside, infinite, NaN and exactly on -1, 0, 1 and 2 under clamp to border
     -
   * - ``test_border.test_border_point_at_edges``
     - point filtering on both sides of every edge
     - last texel inside, then border
   * - ``test_border.test_border_colour_conversion``
     - every border colour (NaN, signed zeros, infinities, subnormals, values outside the unorm and snorm ranges) in every format, sRGB included, sampled wholly outside
     - converted colour, no memory read
   * - ``test_border.test_border_random``
     - random traffic in every format with clamp to border on one or both axes, 2D and arrays
     -
   * - ``test_border.test_border_constant_texture``
     - a constant texture whose border colour equals its colour
     - exact colour across the edges
   * - ``test_depth.test_depth_every_function_point``
     - every compare function at texel centres in all eleven formats, references equal to, one ulp below and one ulp above each texel, signed zeros, NaN and infinite references and texels
     - each format both passes and fails a compare
   * - ``test_depth.test_depth_fractional_visibility``
     - bilinear, trilinear and anisotropic compares across texel edges
     - weighted share of passing texels, over 100 partly visible lanes
   * - ``test_depth.test_depth_border``
     - compares against border texels
     - border R converted per format
   * - ``test_depth.test_depth_compare_names``
     - each function on one texel pair
     - a failure names its function
   * - ``test_r32f.test_r32f_every_filter_mode``
     - random R32F textures with spread exponents, the whole exponent range with subnormals, and special codes, every filter with 1 to 16 probes and both probe filters
     -
   * - ``test_r32f.test_r32f_cancelling_sums``
     - opposite texels of equal and nearby magnitude, large beside small
     -
   * - ``test_r32f.test_r32f_zero_weight_extreme_d3``
     - FLT_MAX, -FLT_MAX, +inf and NaN texels beside a texel of 5.0, sampled at its centre and trilinearly at whole LODs
     - exactly 5.0 in every lane
   * - ``test_r32f.test_r32f_constant_specials_d4``
     - constant +inf, -inf, NaN, -0.0, largest finite and smallest normal textures, every filter and probe filter, 1 and 16 probes
     - exact value
   * - ``test_r32f.test_r32f_sticky_after_cancellation``
     - two cancelling texels, a third 2^-30 of their size in the low bits of the window and a fourth truncated into the sticky bit, at the centre of a 2x2 texture
     - a window result that differs from the exact sum rounded once
   * - ``test_r32f.test_r32f_infinite_and_nan_texels``
     - infinite and NaN texels amid large finite ones, lanes on, beside, between and away from the special texel, then 16-probe footprints through it
     -

Texel cache, placement and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``test_cache.test_cold_footprints_across_tile_corners``
     - bilinear footprints that straddle a tile corner in every lane, on a cold cache
     -
   * - ``test_cache.test_hit_under_miss``
     - hitting quads behind a missing quad
     - one fill only, the hits return within 28 cycles after the miss
   * - ``test_cache.test_four_ways_of_a_set``
     - five textures that map texel (0, 0) to one set and tag bank
     - four lines stay resident, the fifth evicts one
   * - ``test_cache.test_slot_table_and_pending_queue_full``
     - memory stalls under many seam quads of two passes each
     - 192 slots taken (also in ``STATUS``), ``req_ready`` low, at most 96 fills
   * - ``test_cache.test_descriptor_miss_back_to_back``
     - back-to-back requests behind descriptor misses
     - one read per entry
   * - ``test_cache.test_output_backpressure``
     - ``resp_ready`` low for long stretches, so the return path and the slot table fill
     - ``req_ready`` drops
   * - ``test_cache.test_axi_backpressure_and_interleave``
     - ``ARREADY`` mostly low, bursts of different IDs interleaved beat by beat and out of order
     -
   * - ``test_cache.test_aliased_element_sizes``
     - an RGBA8 and an RGBA16F descriptor on one buffer, quads interleaved
     - each element size keeps its own lines
   * - ``test_cache.test_random_odd_sizes``
     - random quads on odd and non-tile-multiple sizes, repeat and mirror, point to trilinear, under backpressure
     - more than 50 quads corner-placed
   * - ``test_cache.test_long_random_stream_with_evictions``
     - a long stream over textures that overfill their sets, without draining or invalidating, with failed fills on sixteen lines at their first use
     - fills and error flags against the cache replay
   * - ``test_placement.test_fill_error_on_one_copy``
     - interior warm-up of a 9x8 texture, then a failed refetch of line (2, 0) into tag bank 2 by a seam, then a failed natural copy of line (0, 0) while its seam copies are held
     - only readers of the failed copy see the error
   * - ``test_placement.test_fills_per_placement``
     - interior warm-up, then seam quads on every size pair, format, filter and wrap, back to back
     - the block fetches exactly the copies the placement model names, each once
   * - ``test_placement.test_random_fill_errors_per_copy``
     - bursts of seam and interior quads on odd sizes, each with a failed fill on either beat of a line fetched once, of a line fetched as two copies, or of a line whose fill failed in an earlier burst, with other IDs interleaved
     - error flag per quad and lines fetched, against the placement model
   * - ``test_fill_timing.test_pass_waits_for_fill_write``
     - one point quad that waits at the head of the pending queue for its last R beat, with good beats and with SLVERR on beat 0 and on beat 1
     - response first valid exactly 13 edges after the last beat, error flag and zero data on a failed fill
   * - ``test_macro_cases.test_same_tag_bank_fill_beats_interleaved``
     - fills of two lines in one tag bank whose beats arrive interleaved on consecutive edges (A0, B0, A1, B1), in every tag bank of both groups, the two lines in one set and in different sets, RGBA8 and RGBA16F, then quads that read both lines in one pass
     - the beats in the planned order, each line fetched once
   * - ``test_macro_cases.test_hit_under_miss_as_fill_lands``
     - a quad that misses one line and a second quad on that line, timed to read it 0 to 6 edges after the fill's last beat were it a hit, alone or beside a resident line, RGBA8 and RGBA16F
     - every offset reached, the line fetched once, no quad on the line responding earlier than 13 edges after the last beat
   * - ``test_interface_rules.test_fills_only_read_lines``
     - random traffic on a cold cache over 2D textures, 2D arrays, a cube map and a BC3 texture, with clamp to border, trilinear and anisotropic filtering
     - the lines fetched are exactly those holding texels read with a non-zero weight
   * - ``test_interface_rules.test_ar_offer_held_until_taken``
     - random traffic with descriptor misses and fills under an ``ARREADY`` that is mostly low
     - every AR offer held with the same ID, address and burst fields until it is taken
   * - ``test_interface_rules.test_exokay_is_okay``
     - EXOKAY on every beat of texel fills and of texture and sampler descriptor reads
     - no error response
   * - ``test_full_queues.test_backpressure_every_queue_full``
     - responses held while one- and two-probe quads fill the slot table, the request queue and every queue below it
     - the slot table fills first, ``STATUS`` counts the slots in use, no request is taken while full
   * - ``test_masked_lanes.test_finished_lanes_fetch_nothing``
     - lanes that finish early beside a 16-probe lane, each quad on a cold cache
     - lines fetched exactly those of the placement model
   * - ``test_errors.test_descriptor_checks``
     - nine invalid textures (valid bit clear, formats 11 and 31, type 3, zero levels, levels beyond the size, non-square cube, cube without six layers, 15 levels on 8192x1) and seven invalid samplers, each used twice between good quads, and five valid edge cases
     - one error response per bad use, sticky error bits
   * - ``test_errors.test_descriptor_read_errors``
     - SLVERR and DECERR on either beat of a texture descriptor read and on a sampler read
     -
   * - ``test_errors.test_fill_errors``
     - SLVERR and DECERR on either beat of a fill while other quads hold the line
     -
   * - ``test_errors.test_random_fill_errors``
     - random trilinear and anisotropic quads on four 2D textures, two with corner-placed seams, SLVERR and DECERR on either beat of 32 lines at their first use (16 of them twice, so the refetch fails again), R beats of different IDs interleaved
     - error flags and fills against the cache replay, every injection used

The long stream and the random fill errors are checked by a replay of the whole stream (``dv/tests/cache_replay.py``) that keeps every state of the texel cache that the rules allow, with the four ways per set of the Cache placement section (Limits of the checks). Each pass looks up the copies that the placement rules name, in order. A miss in a full set may replace any way that the same pass does not look up and that is free by the AR of its fill. A way is free once its own fill has ended and every pass that looked it up has read, and a pass reads no earlier than 4 edges after the last beat of every fill it found. The miss is looked up no earlier than the free edge of the way it takes. A failed fill is seen by the lookups before its last beat and refetched by those after it. Each fetch must take a fill of its line whose AR follows the quad's request and whose last beat comes at least 13 edges before the quad's response, a quad that sees a failed fill must respond at least 13 edges after its last beat, every fill must be taken once, and every error flag must follow from the outcome. The Performance section of the specification gives the 4 and the 13 edges. Each set is replayed alone, sets that may share a fill of one line are replayed together until the fill is given, and all sets are joined on the error flags and on one monotone order of lookups against the failed-fill ends. Only quads that look a line up while the fill's last beat may or may not have passed may take either error flag. The long-stream test also shows that the replay rejects the stream with one error flag flipped and with its first fill removed, and ``dv/model/tests/test_cache_replay.py`` gives it a short stream for each of its two rules on reads and victims that it must reject.

Descriptors, registers, invalidation and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor reads of every test of ``test_descriptors``, of ``test_cache.test_descriptor_miss_back_to_back``, ``test_invalidate.test_invalidate_between_miss_and_return`` and ``test_invalidate_between_failed_read_and_head``, of ``test_interface_rules.test_base_write_keeps_cached_descriptors`` and ``test_quads_after_failed_read_not_merged``, and of the three descriptor tests of ``test_perf`` are checked against the ID table of the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``test_descriptors.test_head_and_look_ahead_on_one_quad``
     - one quad with a new texture and sampler on an empty block
     - one read of each kind
   * - ``test_descriptors.test_aliasing_indices_merged``
     - indices 5, 69, 133 and 197 interleaved while their reads are in flight
     - one read each
   * - ``test_descriptors.test_all_read_slots_busy``
     - 24 quads with new textures and samplers
     - 16 reads of each kind in flight and no more, 16 quads held, every index read once
   * - ``test_descriptors.test_all_ids_outstanding``
     - misses and new descriptors together
     - 96 fills and 32 descriptor reads outstanding at once
   * - ``test_descriptors.test_failed_read_with_merged_quads``
     - a failed descriptor read with later quads merged onto it
     - merged quads err as a prefix, a later quad reads again
   * - ``test_descriptors.test_reset_with_descriptor_reads_in_flight``
     - reset with 32 descriptor reads in flight
     - every index read again at first use
   * - ``test_interface_rules.test_descriptor_read_ahead_of_waiting_fills``
     - ``ARREADY`` held low while four quads wait for sixteen fills, then a quad with a texture descriptor that is not held
     - the descriptor read taken right after the address already offered, ahead of the waiting fills
   * - ``test_interface_rules.test_quads_after_failed_read_not_merged``
     - a descriptor read that fails while its quad waits behind an older quad's slow read, then quads on the same index accepted after its last beat
     - only the issuing quad gets an error, one new read of the index
   * - ``test_interface_rules.test_base_write_keeps_cached_descriptors``
     - table base writes while descriptors are held, then an invalidate of one kind
     - held indices read no memory, new indices and the invalidated kind are read at the new base
   * - ``test_invalidate.test_descriptor_invalidate_in_flight``
     - a descriptor and a sampler rewritten and invalidated while quads use them
     - old or new value only where the specification allows either
   * - ``test_invalidate.test_texel_invalidate_in_flight``
     - texels rewritten and invalidated with quads and fills in flight
     - as above
   * - ``test_invalidate.test_table_base_write_under_traffic``
     - ``TEX_BASE`` moved under traffic, then a texture descriptor invalidate
     - as above
   * - ``test_invalidate.test_parameter_write_under_traffic``
     - parameter sets rewritten while quads that select them are in flight
     - as above
   * - ``test_invalidate.test_descriptor_read_in_flight_not_kept``
     - a descriptor read in flight at an invalidate
     - serves its waiting quad, not kept for later quads
   * - ``test_invalidate.test_texel_fill_in_flight_not_kept``
     - a fill in flight at a texel invalidate
     - serves its holders, a later quad refetches
   * - ``test_invalidate.test_invalidate_between_miss_and_return``
     - quads merged onto a read in flight, the descriptor rewritten and invalidated before it returns
     -
   * - ``test_invalidate.test_invalidate_between_failed_read_and_head``
     - a read that fails while its quad waits behind a slower read, an invalidate before it reaches the head
     -
   * - ``test_invalidate.test_invalidate_cube_and_block_quads_in_flight``
     - texel and descriptor invalidates while cube (RGBA8, BC1) and 2D BC3 and BC1 quads are queued
     - quads sent again refetch lines and descriptors
   * - ``test_interface_rules.test_memory_write_seen_after_invalidate``
     - texels and both descriptors rewritten in memory while held, the quads sent again before and after an invalidate of all three kinds
     - no memory read and the old results before the invalidate, the new bytes read and returned after it
   * - ``test_mix.test_random_mix``
     - mixed textures, formats, samplers and wraps under gaps, backpressure, reordered fills, invalidations and read errors
     -
   * - ``test_registers.test_register_reset_values``
     - APB reads after reset
     - ID, bases, invalidate, status, error and the four parameter sets at their reset values
   * - ``test_registers.test_register_access_rules``
     - APB writes and reads of every register and of unmapped addresses
     - read-write registers, bit 30 of a parameter set read as zero, zero factors refused, partial strobes refused, read-only registers, PSLVERR and zero data on unmapped addresses, invalidate reads zero, error bits write-one-to-clear
   * - ``test_interface_rules.test_refused_and_ignored_register_writes``
     - INVALIDATE and ERROR writes with partial strobes, a PARAM write with a zero factor, INVALIDATE bits above bit 2 and writes under every PPROT value
     - refused writes and ignored bits have no effect
   * - ``test_interface_rules.test_error_event_beside_clear``
     - a write-one-to-clear of ERROR bit 2 at a different edge of each of 48 runs of quads with an invalid texture descriptor, read directly after the write
     - the read returns the value after the write's edge, later quads set the bit again
   * - ``test_reset.test_reset_release_every_port``
     - requests and an APB write offered from before ``rst_n`` rises, ``resp_ready`` high
     - every port low at edges 1 to 3 after ``rst_n`` rises, ``req_ready``, ``RREADY`` and ``PREADY`` high at edge 4, the first request taken at edge 4
   * - ``test_reset.test_reset_mid_traffic``
     - ``rst_n`` asserted asynchronously in three rounds with quads, fills and descriptor reads in flight
     - every port low 200 ps after the fall, ``STATUS`` and ``ERROR`` zero after the last reset, traffic after it against the model
   * - ``test_interface_rules.test_reset_clears_registers_and_caches``
     - a reset after register writes, with texels and descriptors rewritten in memory and nothing invalidated
     - every register at its reset value, lines and descriptors fetched again, the new bytes returned
   * - ``test_macro_cases.test_reset_while_fills_return``
     - ``rst_n`` asserted between the two beats of a fill or 0 to 5 edges after its last beat while other fills return, texels rewritten during the reset, the same quads offered from inside the reset or from edge 1
     - the first request taken at edge 4, every line read fetched again, results from the new texels only

Cube maps
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``test_cube.test_cube_descriptor_checks``
     - cube descriptors that are not square, do not hold six layers or hold too many levels, cached or not, between 2D quads
     - error quad on every use
   * - ``test_cube.test_cube_edges_corners_rgba8``, ``test_cube_edges_corners_rgba16f``, ``test_cube_edges_corners_bc3``
     - quads across all 12 edges and 8 corners in every filter with implicit and explicit derivatives, on 16-texel RGBA8, 12-texel RGBA16F and 32-texel BC3 faces
     -
   * - ``test_cube.test_cube_probe_88_texels_past_edge``
     - an anisotropic probe 88 texels past the edge of a 64-texel face
     - folded once onto the adjacent face
   * - ``test_cube.test_cube_probes_deep_past_edges_and_corners``
     - lanes beside every edge (0.55 to 0.95 of the half face along it) and every corner, anisotropic footprints across them with Nmax 1, 8 and 16 on 32-texel faces
     -
   * - ``test_cube.test_cube_parallel_derivatives``
     - derivative vectors parallel to the direction
     - zero footprint
   * - ``test_cube.test_cube_degenerate_directions``
     - zero, subnormal, NaN and infinite direction components, alone and beside finite lanes
     -
   * - ``test_cube.test_cube_aliasing_implicit_pairs``
     - implicit quads whose neighbouring lanes lie more than a quarter turn apart
     - infinite derivatives, coarsest level
   * - ``test_cube.test_cube_scaled_directions``
     - directions and derivatives scaled by 2^-100 to 2^100
     - response of the unscaled quad
   * - ``test_cube.test_cube_face_selection_ties``
     - equal magnitudes on two or three axes, signed zeros on the major axis, lanes on different faces
     -
   * - ``test_cube.test_cube_fill_error_per_copy``
     - bursts of edge and corner quads on cold RGBA8, RGBA16F and BC1 cubes, each with a failed fill of one copy fetched once
     - lines fetched and error flag per quad against every victim outcome of the placement model
   * - ``test_cube.test_cube_reset_mid_traffic``
     - reset while cube quads wait behind a descriptor miss, and again with fills in flight
     - traffic after the last reset against the model
   * - ``test_cube.test_cube_constant_colour``, ``test_cube_constant_colour_anisotropic``
     - constant cube maps in every format, point to trilinear, and anisotropic in every parameter set and probe filter
     - exact colour
   * - ``test_cube.test_cube_random_rgba8``, ``test_cube_random_rgba16f``, ``test_cube_random_r32f``, ``test_cube_random_bc1``, ``test_cube_random_bc3``
     - random cube traffic in phases, with gaps, backpressure, marked fill errors and texel, texture or sampler invalidates
     - at least one error response

Anisotropic filtering
~~~~~~~~~~~~~~~~~~~~~

A test whose name ends in ``_gaussian`` repeats the test named before it with the Gaussian probe filter.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
   * - ``test_aniso.test_derivatives_13_0_12_5``, ``test_derivatives_13_0_12_5_gaussian``
     - derivatives (13,0) and (12,5) on 64x64, with one level (three probes at level 0) and with a full chain past the 1x1 level (one probe), both presets
     -
   * - ``test_aniso.test_max_probes_clamp``, ``test_max_probes_clamp_gaussian``
     - long footprints clamped to maxProbes 1, 2, 7 and 16, both presets and the nearest rule
     - widened to match
   * - ``test_aniso.test_magnification_both_axes``, ``test_magnification_both_axes_gaussian``
     - footprints below one texel on both axes
     - one probe at level 0
   * - ``test_aniso.test_parameter_set_below_one_probe``, ``test_parameter_set_below_one_probe_gaussian``
     - ceiling-rule sets whose blurFactor times aliasFactor is 2 or more
     - one probe, every quad answered
   * - ``test_aniso.test_odd_and_even_counts``, ``test_odd_and_even_counts_gaussian``
     - every probe count from 1 to 16, lanes of one quad with different counts
     -
   * - ``test_aniso.test_special_derivatives``, ``test_special_derivatives_gaussian``
     - zero, subnormal, NaN, infinite and huge explicit derivatives
     -
   * - ``test_aniso.test_lane_counts_differ``
     - lanes with different probe counts, the largest in each lane in turn, at positions that need rounding
     -
   * - ``test_aniso.test_constant_colour_every_preset``
     - constant textures in every filter, parameter set and probe filter
     - exact colour
   * - ``test_aniso.test_random_aniso_traffic``, ``test_random_aniso_traffic_gaussian``
     - random anisotropic quads on pattern textures, every parameter set, with backpressure
     - at least eight distinct Nmax reached
   * - ``test_aniso.test_gaussian_probe_filter_isotropic``
     - the Gaussian probe filter in point, bilinear and trilinear filtering
     -
   * - ``test_interface_rules.test_single_probe_at_1x1_level``
     - anisotropic lanes one LOD step below, exactly at and one step above the 1x1 level, by explicit LOD, request bias and sampler bias, on textures with one, two and all levels and with LOD clamps
     - one probe exactly from the 1x1 level of the unclamped LOD
   * - ``test_macro_cases.test_aniso_runs_with_gaps``
     - anisotropic quads with every texel held: 100 single-probe quads, 160 quads in runs of 1 to 24 with gaps of 1 to 16 cycles, and 100 quads of mixed probe counts back to back
     - the single-probe quads taken on consecutive edges, no fill while a segment is measured

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Limit checked
   * - ``test_perf.test_hit_latency``, ``test_hit_throughput``
     - interior quads on 16x16 in every filter, alone and back to back
     - 32 + (Nmax - 1) cycles, one quad per Nmax cycles
   * - ``test_perf.test_seam_hits``
     - quads on the u seam, the v seam and their corner, repeat and mirror, sizes 3, 5, 9, 12 and 13, bilinear and trilinear, RGBA8 and RGBA16F
     - 32 cycles, one quad per cycle
   * - ``test_perf.test_seam_sixteen_probes``
     - vertical 16-probe footprints on the u seam, the 12-wide repeat case included
     - 47 cycles, one quad per 16 cycles
   * - ``test_perf.test_aniso_hit_latency``, ``test_aniso_hit_throughput``
     - anisotropic quads on a 32x32 texture with Nmax 1, 2, 8 and 16 and with mixed lane counts
     - 32 + (Nmax - 1) cycles, one quad per Nmax cycles
   * - ``test_perf.test_format_hit_latency``, ``test_format_hit_throughput``
     - BC1, BC3, BC4, BC5 and R32F quads in every filter
     - 32 cycles, one quad per cycle
   * - ``test_perf.test_cube_hit_latency``, ``test_cube_hit_throughput``
     - cube quads on the 12 edges and 8 corners, bilinear, trilinear and anisotropic with Nmax 1, 8 and 16, 16-texel RGBA8 faces
     - 32 + (Nmax - 1) cycles, one quad per Nmax cycles
   * - ``test_perf.test_cube_format_hits``
     - bilinear and trilinear cube quads on edges and corners in RGBA16F, R32F, BC1 and BC3
     - 32 cycles, one quad per cycle
   * - ``test_interface_rules.test_hit_timing_remaining_modes``
     - RGBA8 snorm and sRGB, RGB10A2, RG16 and RGBA16F, clamp to edge and clamp to border at the edges, 2D arrays, depth compare, the Gaussian probe filter, and anisotropic quads with the Gaussian probe filter and with clamp to border, alone and back to back
     - 32 + (Nmax - 1) cycles, one quad per Nmax cycles
   * - ``test_perf.test_streaming_trilinear_throughput``
     - 1:1 trilinear RGBA8 in 8x8-quad tiles against the 160-cycle memory
     - 0.9 quads per cycle (steady)
   * - ``test_perf.test_streaming_trilinear_scanline_throughput``
     - the same in scanline order, level 0 512 texels wide
     - 0.9 quads per cycle (steady)
   * - ``test_perf.test_streaming_trilinear_scanline_wide``
     - the same 2048 texels wide, outside the stated workload
     - none, reported only
   * - ``test_perf.test_descriptor_miss_run``
     - runs of 16 and 32 quads with a texture and a sampler not held, after an invalidate, every texel held
     - ceil(quads / 16) memory latencies plus issue
   * - ``test_perf.test_d1_alternating_indices``
     - textures and samplers 5, 69, 133 and 197 alternated after warm-up
     - 32 cycles, one quad per cycle
   * - ``test_perf.test_d1_sixty_four_then_another``
     - 64 distinct textures and samplers, then a 65th
     - each read once, the 65th does not evict the previous quad's index

Features and their top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table names, for each feature of the block, the top-level tests that exercise it against the model.

The two tests of ``test_features`` drive combinations that no other module reaches. ``test_features.test_parameter_factors_off_presets`` sends 320 anisotropic quads under four parameter sets with lengthFactor 1.5, 1023/256, 2.5 and 2.0, blurFactor and aliasFactor from 0.5 to 1023/256 and both rules, and fails unless every set gives at least 20 lanes with several probes and 20 lanes whose major radius the model moves by lengthFactor, and at least eight values of Nmax. ``test_features.test_depth_compare_cube_and_array`` sends 400 quads with depth compare on R32F, RGBA16F and RGBA8 cube maps and on R32F and RGBA16F arrays, in every compare function and filter with both probe filters, and fails unless cube and array lanes each pass, fail and are partly visible at least 50 times and at least 50 cube lanes read more than one face.

.. list-table::
   :header-rows: 1

   * - Feature
     - Top-level tests
     - Note
   * - Request and response handshakes, one request per cycle
     - ``test_perf.test_hit_throughput``, ``test_full_queues.test_backpressure_every_queue_full``, ``test_cache.test_output_backpressure``
     - every test drives gaps and backpressure
   * - Implicit derivatives from the quad
     - ``test_textures.test_checkerboard_random`` and the other pattern tests, ``test_cube.test_cube_aliasing_implicit_pairs``
     -
   * - Explicit derivatives
     - ``test_edges.test_lod_edge_values``, ``test_aniso.test_special_derivatives``, ``test_cube.test_cube_edges_corners_rgba8``
     - random quads carry explicit derivatives one time in five
   * - LOD bias of the request and explicit LOD
     - ``test_edges.test_lod_edge_values``, ``test_interface_rules.test_single_probe_at_1x1_level``, ``test_textures.test_lod_controls``
     -
   * - Sampler LOD bias, minimum and maximum LOD
     - ``test_textures.test_lod_controls``, ``test_interface_rules.test_single_probe_at_1x1_level``, ``test_mix.test_random_mix``
     -
   * - Tag, in-order responses and one response per request
     - every top-level test
     - the tag starts at a random value and wraps at 4096
   * - Results in fp16, and in fp32 for R32F
     - ``test_textures.test_formats``, ``test_r32f.test_r32f_every_filter_mode``
     -
   * - Point, bilinear and trilinear filtering
     - ``test_textures.test_checkerboard_random`` and the other pattern tests, ``test_constant.test_constant_colour_every_mode``
     -
   * - Anisotropic filtering (Simple Feline)
     - ``test_aniso.test_random_aniso_traffic``, ``test_random_aniso_traffic_gaussian``, ``test_aniso.test_constant_colour_every_preset``
     -
   * - maxProbes from 1 to 16
     - ``test_aniso.test_odd_and_even_counts``, ``test_aniso.test_random_aniso_traffic``
     -
   * - Parameter sets and their reset presets
     - ``test_registers.test_register_reset_values``, ``test_aniso.test_constant_colour_every_preset``, ``test_aniso.test_derivatives_13_0_12_5``
     -
   * - lengthFactor, blurFactor and aliasFactor away from the presets
     - ``test_features.test_parameter_factors_off_presets``, ``test_aniso.test_parameter_set_below_one_probe``, ``test_invalidate.test_parameter_write_under_traffic``
     - lengthFactor above 1.0 is reached only by ``test_features``
   * - Probe-count rules (round to nearest with widening, ceiling form)
     - ``test_aniso.test_max_probes_clamp``, ``test_aniso.test_parameter_set_below_one_probe``, ``test_features.test_parameter_factors_off_presets``
     -
   * - Major and minor radius, length approximation, radii clamped to one texel
     - ``test_aniso.test_derivatives_13_0_12_5``, ``test_aniso.test_magnification_both_axes``, ``test_aniso.test_special_derivatives``
     - the 1.2% bound of the approximation is a model test and a known miss (Limits of the checks)
   * - iProbes clamped to maxProbes, with widening
     - ``test_aniso.test_max_probes_clamp``, ``test_max_probes_clamp_gaussian``
     -
   * - Single probe from the 1x1 level on
     - ``test_interface_rules.test_single_probe_at_1x1_level``, ``test_aniso.test_derivatives_13_0_12_5``
     -
   * - Stepping vector, odd and even probe patterns, lanes with different counts
     - ``test_aniso.test_odd_and_even_counts``, ``test_aniso.test_lane_counts_differ``, ``test_masked_lanes.test_finished_lanes_fetch_nothing``
     -
   * - Weight table of the probes
     - ``test_aniso.test_constant_colour_every_preset``, ``test_aniso.test_random_aniso_traffic``
     -
   * - Bilinear and Gaussian probe filters
     - the ``_gaussian`` tests of ``test_aniso``, ``test_aniso.test_gaussian_probe_filter_isotropic``, ``test_r32f.test_r32f_every_filter_mode``
     -
   * - Mean error of the anisotropic modes against the EWA reference
     - none
     - measured on the model (``dv/model/tests/test_ewa.py``), which every top-level test matches bit for bit
   * - Repeat, mirror, clamp-to-edge and clamp-to-border wrapping, per axis
     - ``test_textures.test_checkerboard_random`` and the other pattern tests, ``test_border.test_border_random``, ``test_textures.test_wrap_seams_non_tile_multiple``
     -
   * - Mirror-repeated 2x2 checkerboard sampled at a corner
     - ``test_textures.test_mirror_checkerboard_corner``
     -
   * - Border colour and its conversion per format
     - ``test_border.test_border_colour_conversion``, ``test_border.test_border_footprints_every_format``
     -
   * - Depth compare, every function
     - ``test_depth.test_depth_every_function_point``, ``test_depth.test_depth_fractional_visibility``, ``test_depth.test_depth_border``
     -
   * - Depth compare on cube maps and 2D arrays
     - ``test_features.test_depth_compare_cube_and_array``
     - cube lanes across faces, edges and corners, both probe filters
   * - RGBA8 unorm, snorm and sRGB, RGB10A2, RG16 and RGBA16F
     - ``test_textures.test_formats``, ``test_formats.test_random_formats_2d``, ``test_formats.test_random_formats_array``
     -
   * - R32F
     - ``test_r32f.test_r32f_every_filter_mode`` and the other tests of ``test_r32f``, ``test_formats.test_r32f_special_values``
     -
   * - BC1, BC3, BC4 and BC5
     - ``test_formats.test_block_modes_every_texel``, ``test_formats.test_random_formats_2d``, ``test_constant.test_constant_colour_block_and_r32f``
     -
   * - 2D textures up to 16384 texels on a side with 15 levels
     - ``test_interface_rules.test_largest_textures``, ``test_edges.test_large_textures``
     -
   * - 2D arrays
     - ``test_textures.test_array_layers``, ``test_formats.test_random_formats_array``
     -
   * - Cube maps, face selection and folding across edges and corners
     - ``test_cube.test_cube_edges_corners_rgba8`` and the other tests of ``test_cube``
     - RGBA8 snorm and sRGB, RGB10A2, RG16, BC4 and BC5 cubes are sampled as constant textures only
   * - Magnification below one texel on both axes
     - ``test_textures.test_magnification_below_one_texel``, ``test_aniso.test_magnification_both_axes``
     -
   * - Tiled texture layout, level offsets, layer stride and the 40-bit address wrap
     - ``test_placement.test_fills_per_placement``, ``test_interface_rules.test_fills_only_read_lines``, ``test_edges.test_address_wrap``
     -
   * - Texture and sampler descriptors read through AXI, 64-entry descriptor caches
     - ``test_descriptors.test_head_and_look_ahead_on_one_quad``, ``test_perf.test_d1_sixty_four_then_another``, ``test_descriptors.test_aliasing_indices_merged``
     -
   * - Descriptor look-ahead with 16 read slots per kind
     - ``test_descriptors.test_all_read_slots_busy``, ``test_perf.test_descriptor_miss_run``
     -
   * - Descriptor checks
     - ``test_errors.test_descriptor_checks``, ``test_cube.test_cube_descriptor_checks``
     -
   * - Table bases
     - ``test_interface_rules.test_base_write_keeps_cached_descriptors``, ``test_invalidate.test_table_base_write_under_traffic``
     -
   * - Descriptor invalidate with quads in flight
     - ``test_invalidate.test_descriptor_invalidate_in_flight``, ``test_invalidate.test_invalidate_between_miss_and_return``, ``test_invalidate.test_invalidate_cube_and_block_quads_in_flight``
     -
   * - Texel invalidate with quads and fills in flight
     - ``test_invalidate.test_texel_invalidate_in_flight``, ``test_invalidate.test_texel_fill_in_flight_not_kept``, ``test_interface_rules.test_memory_write_seen_after_invalidate``
     -
   * - Non-blocking misses and hit under miss
     - ``test_cache.test_hit_under_miss``, ``test_macro_cases.test_hit_under_miss_as_fill_lands``, ``test_fill_timing.test_pass_waits_for_fill_write``
     -
   * - 96 fills and 128 AXI IDs outstanding
     - ``test_descriptors.test_all_ids_outstanding``
     -
   * - 192 quad slots and their count in STATUS
     - ``test_cache.test_slot_table_and_pending_queue_full``, ``test_full_queues.test_backpressure_every_queue_full``
     -
   * - Cache placement, four ways per set, no eviction of a line with a pending reference
     - ``test_placement.test_fills_per_placement``, ``test_cache.test_four_ways_of_a_set``, ``test_cache.test_long_random_stream_with_evictions``
     - eviction rules are checked through the cache replay
   * - No texel read outside the addressed level and layer
     - ``test_interface_rules.test_fills_only_read_lines``, ``test_masked_lanes.test_finished_lanes_fetch_nothing``
     -
   * - SLVERR and DECERR on descriptor reads
     - ``test_errors.test_descriptor_read_errors``, ``test_descriptors.test_failed_read_with_merged_quads``, ``test_interface_rules.test_quads_after_failed_read_not_merged``
     -
   * - SLVERR and DECERR on fills
     - ``test_errors.test_fill_errors``, ``test_errors.test_random_fill_errors``, ``test_placement.test_random_fill_errors_per_copy``
     -
   * - Error responses and the ERROR register
     - ``test_errors.test_descriptor_checks``, ``test_interface_rules.test_error_event_beside_clear``, ``test_mix.test_random_mix``
     -
   * - Registers and refused APB accesses
     - ``test_registers.test_register_reset_values``, ``test_registers.test_register_access_rules``, ``test_interface_rules.test_refused_and_ignored_register_writes``
     -
   * - AXI read master fields, ID map and descriptor priority on AR
     - ``test_interface_rules.test_ar_offer_held_until_taken``, ``test_interface_rules.test_descriptor_read_ahead_of_waiting_fills``, ``test_descriptors.test_all_ids_outstanding``
     - every test checks the AR fields and ID ranges
   * - Out-of-order and interleaved R beats, AR backpressure, EXOKAY
     - ``test_cache.test_axi_backpressure_and_interleave``, ``test_macro_cases.test_same_tag_bank_fill_beats_interleaved``, ``test_interface_rules.test_exokay_is_okay``
     -
   * - Reset release and the first transfer on each port
     - ``test_reset.test_reset_release_every_port``, ``test_macro_cases.test_reset_while_fills_return``
     -
   * - Reset with quads, fills and descriptor reads in flight
     - ``test_reset.test_reset_mid_traffic``, ``test_descriptors.test_reset_with_descriptor_reads_in_flight``, ``test_cube.test_cube_reset_mid_traffic``
     - ``make test-init-seeds`` repeats the reset tests from three named initial states
   * - Hit latency of 32 + (Nmax - 1) cycles
     - ``test_perf.test_hit_latency``, ``test_aniso_hit_latency``, ``test_cube_hit_latency``, ``test_interface_rules.test_hit_timing_remaining_modes``
     -
   * - One quad per Nmax cycles
     - ``test_perf.test_hit_throughput``, ``test_aniso_hit_throughput``, ``test_cube_hit_throughput``, ``test_seam_sixteen_probes``
     -
   * - 0.9 quads per cycle on the streaming trilinear workload
     - ``test_perf.test_streaming_trilinear_throughput``, ``test_perf.test_streaming_trilinear_scanline_throughput``
     -
   * - Bit-exact results
     - every top-level test
     - each response is compared with the model

Model tests
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File in ``dv/model/tests``
     - Checks
   * - ``test_arithmetic.py``
     - fp32 subtract against an exact reference, fp16 rounding, LOD field saturation, unorm and sRGB tables, log2 table, the 12-bit setup values and the length of LOD step 3 (table below), constant colours, the 40-bit memory wrap
   * - ``test_feline.py``
     - constant tables against the specification, weight rows summing to one, clamps, ceiling rule, the (13,0) and (12,5) case, the parts, diagonal parts and radii of the Feline setup (table below), probe counts and step lengths against the double-precision Feline equations
   * - ``test_probe.py``
     - probe offsets and positions against the exact rational form, the Gaussian table, axis weights summing to one
   * - ``test_formats.py``
     - block decode against an independent float decoder, every BC palette mode, R32F flushing, border conversion, compare functions
   * - ``test_r32f_filter.py``
     - exact results where every term has one exponent, the window error bound, order and scaling properties, hand-worked sticky, truncation and probe-order cases, subnormals, signed zeros, NaN, infinities, constants in every mode, depth compare
   * - ``test_cube.py``
     - the face and edge tables against the geometry of the faces, face selection, centre and numerator arithmetic against float64, the projective fold and its reciprocal table, cube descriptor checks
   * - ``test_cache_model.py``
     - the placement and residency model, victim choices and the outcome count limit
   * - ``test_cache_replay.py``
     - two short streams that the replay must reject
   * - ``test_descriptor_cache.py``
     - held indices, the 65th index, failed reads, invalidate and reset
   * - ``test_ewa.py``, ``test_ewa_cube.py``
     - the float EWA references and the mean error of the model against them

The tests of the setup values, lengths and radii are listed below with the figures printed by the last ``make test-model``. The true length is taken from the exact fp32 parts, and a random sweep draws the ratio of the smaller part to the larger from seven kinds (zero, tiny, uniform, near 5/32, near 3/8, near 1 and equal) with the larger part anywhere from the smallest normal derivative to 2^64 texels and level sizes from 1 to 16384.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Figure of the last run
   * - ``test_arithmetic.test_length_within_formula_bound``
     - the length of LOD step 3 against the true length of 84,001 random vectors, within -1.2% and +1.2134%
     - -1.1635% and +1.2129%
   * - ``test_arithmetic.test_length_within_stated_bound``
     - the same lengths against the 1.2% of the requirement (strict expected failure, Limits of the checks)
     - +1.2129% above +1.2%
   * - ``test_arithmetic.test_setup_value_of_random_parts``, ``test_setup_value_edges``, ``test_saturated_parts``
     - the setup value (e, m) of LOD step 2 against an exact-fraction reference for 20,000 random parts and 2,000 parts near and above 2^64, and at zero, subnormal, NaN, infinite and smallest normal inputs and the 12-bit truncation
     - exact
   * - ``test_arithmetic.test_named_vector_length``, ``test_length_of_random_vectors``, ``test_log2_of_unit_and_powers``
     - the 8.62-texel vector step by step (L = 279607, lod_raw 792), 5,000 vectors of parts up to 1000 within the length bound, the log2 of LOD step 4 at powers of two, at the p switch of L = 2^19 and at alignment gaps of 11 and 12
     - exact
   * - ``test_feline.test_wide_parts``
     - the sign bit and wide mantissa w of Setup step 1 against the exact part for 20,000 random parts, w = 2^24 - 1 for infinite parts and parts of 2^64 or more, and no part for zero, subnormal and NaN inputs
     - exact
   * - ``test_feline.test_signed_sum``
     - hand-worked diagonal parts of Setup step 2: carry into the next exponent, cancellation, alignment gaps of 23 and 24, the -126 exponent limit, saturated operands and results
     - exact
   * - ``test_feline.test_diagonal_parts_within_stated_error``
     - 42,000 sums and differences of random part pairs within 2^-11 of the exact sum plus 2^-21 of the larger part, saturated sums at (63, 4095), every sum that becomes zero by its exponent below 2^-126 texels, and the vector of each such sum (with a random other part) shorter than ONE with the minor radius ONE or within the widened bound of Setup step 3
     - worst 0.9930 of the bound, 37 saturated sums, 31 sums zero by their exponent (21 vectors shorter than ONE, 10 within the bound)
   * - ``test_feline.test_saturated_diagonal_parts``
     - diagonal parts and lanes with a saturated operand or result: the stated outcome, the minor radius ONE from a zero d vector, and one probe at the saturated LOD
     - exact
   * - ``test_feline.test_radii_against_true_length``
     - the radii of x, y, s and d for 14,001 random lanes, x and y within the length bound and s and d within the widened bound, each with a further 2^-8 below, and a vector with a diagonal part zero by its exponent shorter than ONE with the minor radius ONE or within the bound
     - x -1.5204% and +1.2087%, y -1.5133% and +1.2084%, s -1.5044% and +1.2087%, d -1.5044% and +1.2080% (13,998 lanes, 3 with a d part zero by its exponent, all shorter than ONE)
   * - ``test_feline.test_thin_parallelograms``
     - the s and d lengths of 4,000 nearly parallel or antiparallel x and y, short diagonal at least one texel, within the widened bound
     - s -1.1235% and +1.2108%, d -1.1423% and +1.2102%, largest part up to 498.8 times the short diagonal, no length past the unwidened bound
   * - ``test_feline.test_diagonal_length_cases``
     - three hand-worked lanes: a ud of 7.939453125 texels from cancellation (radius (3, 260)), equal d parts of 2063 (radius (3, 360)), and parts (64, 10) at +1.2133%
     - exact
   * - ``test_feline.test_flushed_diagonal_length``
     - x = (2^-124, 0) and y = (13 * 2^-128, 0) at size 1, where ud becomes zero by its exponent, the d vector has no length and the minor radius is ONE, the same u parts with equal v parts, where the zero d vector alone gives ONE against radii of (2, 320), and with v parts 5 and 3, where d = (3 * 2^-128, 2) loses its u part and gives the minor radius (1, 256) within the bound
     - exact

Unit testbenches
----------------

The unit testbenches start from random initial state like the top level. Each binds only the checkers of its own unit, so neither formal checker of the quad path runs there.

``cpt_tag`` (``dv/units/tag``) runs against a cycle-exact model of the cache protocol written from the cache chapters. The ``test_counterexample_*`` tests are the counterexamples that the cache protocol chapter lists.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives and checks
   * - ``test_hit_miss_fill``
     - a cold line misses and fills, then hits in the same way
   * - ``test_hit_under_miss``
     - a second pass on a filling line is written at once and names the same way
   * - ``test_lanes_share_one_reference``
     - four lanes on one line take one reference, one release frees the way
   * - ``test_fifth_line_waits``
     - with four ways referenced, a fifth line waits for a release
   * - ``test_same_pass_victim``
     - a miss never evicts a way another lane of the same pass hits
   * - ``test_misses_in_one_set``
     - misses of one pass in one set take different ways and wait for ways
   * - ``test_fill_errors``
     - an error on the first, last or both beats fails the line for its holders
   * - ``test_fills_in_any_order``
     - beats of many fills interleaved and in reverse order
   * - ``test_invalidate_in_flight``
     - invalidate with fills in flight and references held, a new lookup takes a second way
   * - ``test_tracker_exhaustion``
     - all 96 trackers busy, a freed tracker serves any tag bank
   * - ``test_four_allocations_per_cycle``
     - misses in eight tag banks allocate four per cycle, in tag bank order, to the lowest free trackers
   * - ``test_two_column_stream``
     - misses in tag banks 0, 1, 4 and 5 only keep all 96 trackers busy
   * - ``test_line_in_two_tag_banks``
     - one line in tag banks 0 and 1, two fills, two hits, both invalidated, a failed fill on one copy
   * - ``test_class_match``
     - one address under two element classes is two lines
   * - ``test_credit_exhaustion``
     - without credits the pass waits and ``ps_ready`` falls
   * - ``test_release_with_lookup``
     - a release and a lookup of one line in one cycle leave its count unchanged
   * - ``test_error_passes``
     - error passes keep order and make no lookup
   * - ``test_aliased_sets``
     - one address in two sets of a tag bank is not shared
   * - ``test_reset_mid_traffic``
     - reset clears every line, tracker and credit, a pass follows at once
   * - ``test_stress_crowded_sets``, ``test_stress_errors_and_invalidates``, ``test_stress_wide_and_resets``
     - random passes on crowded sets with slow memory, with fill errors, invalidates and error passes, and over many sets with stalls and resets
   * - ``test_counterexample_victim_matched_by_pass``, ``test_counterexample_pend_clears_at_bank_write``, ``test_counterexample_hit_while_pending``, ``test_counterexample_invalidate_with_request``, ``test_counterexample_tracker_busy_until_last_beat``
     - the five protocol counterexamples

``cpt_data`` (``dv/units/data``) runs against a cycle-level model of its ports written from the cache chapters, driven by a model of the tag side that keeps ``pend`` from allocation to the edge that loads a line's last beat into the fill write stage. Every ``tx_*`` record, every release and every ``pd_credit`` is compared with the model in every cycle. Where the specification leaves a timing open, the model assumes that ``pd_credit`` follows an issue by one cycle and that a returned credit can be spent in the next cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives and checks
   * - ``test_fill_rows_every_class``
     - every element class, beat, row and column, lines filled with interleaved beats and read whole by four lanes in both levels
   * - ``test_wait_for_fill_write``
     - a pass whose last beat arrives in cycle F issues in F + 2, never in F + 1, for every parity and beat order
   * - ``test_neighbour_in_write_stage``
     - a pass beside another line of the same banks in the fill write stage issues in F + 2
   * - ``test_hits_back_to_back``
     - resident passes leave one per clock, two cycles after their push
   * - ``test_fine_group_from_enabled_texels``
     - lanes whose fine or coarse level reads nothing, random values in disabled entries
   * - ``test_return_credits``
     - sixteen quads take the return credits at their first passes, the next waits
   * - ``test_failed_fills``
     - holders of a failed line are flagged, a later fill of the way or a copy clears the flag
   * - ``test_error_passes``
     - error passes name no line, take a credit and keep order, at least 100 of them
   * - ``test_random_traffic``, ``test_random_mostly_hits``
     - mixed random traffic with failed fills and reused ways, and mostly hits with short fills so passes meet their line in the write stage
   * - ``test_full_pending_queue``
     - slow fills hold the head while the queue stays full for over 1,000 cycles
   * - ``test_reset_in_traffic``
     - six resets in traffic, each followed by a pass and a beat in the first cycle after it
   * - ``test_banks_kept_across_reset``
     - a reset one edge after one fill's bank write, with another fill's last beat in the stage and 42 passes queued, then reads without a new fill

After the reset of ``test_banks_kept_across_reset`` every line filled before it returns its bytes, because the Reset section does not clear RAMs, the line whose beat was cut is filled again before it is read, and no queued pass leaves.

Besides ``cpt_data_chk.sv`` and the queue checkers, the testbench binds ``cpt_data_bank_chk.sv`` into each of the 16 ``cpt_data_bank`` instances, as every top-level test does. It reads the bank's ports and the ports of its 16 column wrappers, and checks them against the pass at the head and the fill beat of the cycle before. Each assertion was shown to fire in this testbench on a copy of the RTL with the deliberate fault of its row, never applied to the design, and with the ``cpt_data_chk.sv`` assertions named in the row taken out of the copy, so that the bank checker is the first to stop the test. Each fires in ``test_fill_rows_every_class``, except ``a_read_row``, which fires in ``test_wait_for_fill_write``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
     - Deliberate fault that fires it
   * - ``a_quiet_in_reset``
     - no column macro is read or written and no read enable is set while reset is asserted or at the first edge after it, from the first reset on
     - ``fill_cols_q`` reset to all ones
   * - ``a_read_decode``
     - a copy's read enable is set exactly when the pass issues and an enabled texel of its lane names the bank's tag bank and parity
     - parity compare of the read decode inverted
   * - ``a_read_column``, ``a_read_row``
     - every column wrapper of a copy reads exactly with the copy's read enable, at the row {set, way} of its lane
     - column read enable taken from the issue alone (``a_read_column``), every copy reading lane 0's row (``a_read_row``)
   * - ``a_write_once``
     - a column wrapper is written exactly at the edge after a beat that names its tag bank and column
     - ``fill_cols_q`` holding its value when no beat loads, with ``a_stage_holds_beat`` taken out
   * - ``a_write_from_stage``
     - every column write has the row and the 64 bits of its column from that beat
     - write data of column c taken from column 3 - c
   * - ``a_read_not_written``
     - no copy reads, in any column, the row that it writes at the same edge
     - fill write stage left out of the line wait in ``cpt_data``, with ``a_line_wait_exact``, ``a_issue_exact``, ``a_issue_after_write``, ``a_read_present_row`` and ``a_read_not_written`` of ``cpt_data_chk.sv`` taken out

The checker's cover point is a fill write of a copy beside a read of another row of the same copy. It is hit in ``test_neighbour_in_write_stage``, ``test_random_traffic`` and ``test_random_mostly_hits`` among others, by the cover counts of the testbench run one test at a time (``make -C dv/units/data FILTER=<test>``). It is unnamed, like the other cover points of the unit checkers, so ``make coverage-report`` does not check it.

``cpt_desc`` (``dv/units/desc``) serves descriptor images that carry their index and version in their fields, and checks each quad's descriptors, the read count of each index, that error quads follow a failed read they could be merged onto, and that versions never go back.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives and checks
   * - ``test_alternating_indices``
     - textures 5, 69, 133 and 197 alternated, each read once, one quad per cycle
   * - ``test_new_descriptors_fetched_ahead``
     - 64 new indices read about 16 at a time, within six memory latencies
   * - ``test_merged_reads``
     - quads on an index in flight issue no read
   * - ``test_random_traffic``
     - random indices over more than 64 of each kind, AR stalls, latency jitter, interleaved beats
   * - ``test_first_use_count``
     - at most 64 indices of a kind, each read exactly once
   * - ``test_failed_reads``
     - a failed beat gives the owner and merged quads errors, later quads read again
   * - ``test_invalidate_in_flight``
     - rewrites and invalidates with quads and reads in flight
   * - ``test_reset_with_reads_in_flight``
     - after a reset with reads in flight the next quads read again

``cpt_aniso`` (``dv/units/aniso``) compares every field of the output record (centre, stepping vector, layer, face, level, blend fraction, probe count, weight row, reference, slot, error flag and descriptor copies) with the model's LOD, Feline and cube functions. Records are matched to quads by ``qa_valid`` in input order, because the unit has no ready signal and its latency is the architecture's. Each record must leave within 32 cycles and each cube record must be popped once per quad. A 2D centre is expected exactly as given, subnormal too, because the Probe positions section reads a subnormal centre as zero where the positions are formed. Error quads are checked for one record each in request order with its slot and the error flag (Limits of the checks).

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
   * - ``test_single_quads``
     - single quads through an idle unit
   * - ``test_random_setup_presets``, ``test_random_setup_parameter_sets``
     - random 2D, array and cube quads under the reset sets, and under random sets of both rules
   * - ``test_error_quads``
     - 30% error quads in runs of up to 12 among good quads back to back, half with random descriptor copies and lanes
   * - ``test_edge_derivatives``
     - zero, infinite, NaN, subnormal and extreme derivatives
   * - ``test_probe_count_ties``
     - ratios on the ties of both probe-count rules
   * - ``test_single_probe_level``
     - explicit LODs at and one step either side of the 1x1 level
   * - ``test_cube_faces``
     - cube quads on every face, records from directions and from raw face operands
   * - ``test_directed_setup_cases``
     - 24 directed cases, each as a 2D and a cube quad under the two presets, unit factors and trilinear filtering (192 quads back to back): the vector (0x3D00F5C3, 0x3C438477) as x alone, as y alone and as x against a perpendicular and a short y, the x vectors (64, 10) and (94.06, 94.06), two thin parallelograms whose diagonal d nearly cancels, alignment gaps 11 and 12 of the lengths and 11, 12, 23 and 24 of the diagonal parts, diagonal parts that cancel at gaps 0 to 2, saturated and infinite parts, saturated diagonal operands, sums at exponent 63, a zero part (+0, -0, subnormal, NaN) in each position of sums and differences, and parts near 2^-126. It prints the model's minor radius of the two thin cases against the true minor radius (+1.085% and -1.333% in the last ``make test-units``)
   * - ``test_reset_under_traffic``
     - seven resets of one to three cycles with quads in flight, at delay RAM rows before and after the pointer wraps, each followed by a quad in the first cycle after it. The quads in flight leave no record, and every later record carries its own quad's fields

``cpt_cube`` (``dv/units/cube``), the centre divider of ``cpt_aniso`` (``dv/units/centre``) and the ``cpt_addr`` coordinate path (``dv/units/cubefold``) are checked against exact Python implementations of the specification written in the tests.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests and what they drive
   * - ``cube``
     - ``test_latency`` (output four cycles after the request registers), ``test_explicit``, ``test_implicit``, ``test_implicit_aliasing``, ``test_special_values``, ``test_exponent_range`` (overflow and underflow of N and D), ``test_full_queue`` (all 16 records, then streaming), ``test_reset_in_traffic``
   * - ``centre``
     - ``test_edges`` (abs(sc) = A, sc = -A, signed zeros, subnormal and tiny sc), ``test_ties`` (quotients on rounding midpoints), ``test_random_back_to_back``, ``test_random_gaps``
   * - ``cubefold``
     - ``test_edge_table_geometry`` and ``test_fold_projection_rule`` (the bench's own tables against the face projection), ``test_cube_random``, ``test_cube_every_edge_and_corner``, ``test_cube_point_at_one``, ``test_cube_fold_every_edge``, ``test_cube_fold_on_edge``, ``test_cube_fold_corners``, ``test_cube_fold_review_case`` (+X of a 256-texel level, 8 texels past an edge at 0.9 of a half face), ``test_flat_random`` (2D and arrays in every wrap mode)

``cpt_fmt`` (``dv/units/fmt``) is checked against a reference written from the Decode, Border colour, Depth compare and Weights rules, and ``cpt_filt`` (``dv/units/filt``) against fp16 sums written from the Filter rules and the model's R32F accumulation.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests and what they drive
   * - ``fmt``
     - ``test_block_formats`` (every selector of BC1, BC3, BC4 and BC5 in both modes), ``test_all_formats`` (border texels, depth compare, both probe filters), ``test_gaussian_table`` (every fraction), ``test_normalized_codes`` (every code of every normalized channel width), ``test_block_channel_pairs`` (BC5 endpoint pairs with every selector)
   * - ``filt``
     - ``test_exact_accumulation`` (R32F and RGBA16F quads of 1 to 16 probe cycles), ``test_short_negative_sums``, ``test_constant_textures``, ``test_zero_weight_extremes``, ``test_growing_exponent`` (sums shifted into the sticky bit), ``test_cancellation_residue``

The queue testbench (``dv/units/fifo``) holds ``cpt_fifo_ram`` at 16 x 265 and 192 x 383 bits and ``cpt_fifo_sliced`` with three slices at 16 x 1,321 and 192 x 1,149 bits, the sizes of the return, request and pending queues, and checks valid, count, full and the head word in every cycle against a Python queue. ``test_push_into_ram_while_head_drains`` pushes into the RAM while the head drains one entry a cycle, in 24 orders of push and pop, from row 0 and across the row wrap, so that the head takes a row in the cycle its write register writes it. ``test_random_traffic`` runs 20,000 cycles that fill and drain each queue at least three times, and ``test_reset_in_traffic`` releases eleven resets in traffic with a push in the first cycle after each.

Anisotropic error against the EWA reference
-------------------------------------------

The float EWA reference (``dv/model/ewa.py``) filters with the Gaussian exp(-2 d^2) over the footprint ellipse, with both radii at least one texel, from the single level in which the minor radius is 1.5 to 3 texels, as the mip-mapped EWA of "Feline: Fast Elliptical Lines for Anisotropic Texture Mapping" (Section 4) does. It addresses texels by the wrap mode of the sampler. The model is compared with it on 64x64 RGBA8 checkerboard, curved-line, brick and text textures with box-filtered mip chains, at 128 footprints per texture (12 angles, anisotropy ratios 1 to 16, minor radii of 1 and 2.5 texels, and the (13,0) and (12,5) footprint), for every parameter set and probe filter at maxProbes 16, 8 and 4 under repeat, mirror and clamp-to-edge wrapping. The bound on the mean absolute error of every channel is 0.02 of full scale for the high-quality preset and 0.03 for the high-efficiency preset and custom sets. The table gives the blue channel, the largest of the four in every case, as measured by ``make test-model`` (``dv/model/tests/test_ewa.py``), which prints all four. Each maxProbes column gives repeat, mirror and clamp to edge in that order. Custom sets are named by lengthFactor, blurFactor, aliasFactor and probe count rule. Figures in bold miss their bound and are strict expected failures of the test.

========================  ============  =====  ============================  ================================  ================================
Parameter set             Probe filter  Bound  maxProbes 16                  maxProbes 8                       maxProbes 4
========================  ============  =====  ============================  ================================  ================================
high quality              bilinear      0.02   **0.0201** 0.0200 **0.0233**  **0.0226** **0.0226** **0.0263**  **0.0264** **0.0264** **0.0306**
high quality              Gaussian      0.02   0.0195 0.0195 **0.0229**      **0.0222** **0.0223** **0.0261**  **0.0261** **0.0262** **0.0304**
high efficiency           bilinear      0.03   0.0189 0.0188 0.0221          0.0212 0.0213 0.0250              0.0255 0.0258 0.0300
high efficiency           Gaussian      0.03   0.0193 0.0193 0.0226          0.0213 0.0216 0.0253              0.0255 0.0258 **0.0301**
1.0, 1.0, 1.0, nearest    bilinear      0.03   0.0153 0.0155 0.0186          0.0193 0.0198 0.0235              0.0243 0.0245 0.0288
1.0, 1.0, 1.0, nearest    Gaussian      0.03   0.0149 0.0152 0.0183          0.0190 0.0194 0.0232              0.0243 0.0245 0.0289
1.0, 1.25, 1.25, ceiling  bilinear      0.03   0.0194 0.0193 0.0228          0.0224 0.0224 0.0262              0.0269 0.0269 **0.0310**
1.0, 1.25, 1.25, ceiling  Gaussian      0.03   0.0197 0.0197 0.0232          0.0225 0.0227 0.0265              0.0267 0.0269 **0.0310**
========================  ============  =====  ============================  ================================  ================================

Two figures that round to their bound are within it: high efficiency with bilinear probes at maxProbes 4 under clamp to edge (0.02999 before rounding) and high quality with bilinear probes at maxProbes 16 under mirror (0.01998). The misses come from the algorithm, not from the precision of the arithmetic. Feline evaluated in double precision (``float_setup`` with exact probe positions and weights and a float trilinear filter) gives 0.0202 with bilinear and 0.0195 with Gaussian probes for the high-quality preset (``test_ewa.test_double_precision_feline_against_ewa``, a strict expected failure with bilinear probes).

Cube maps are compared with a float EWA reference of the cube (``ewa_cube_sample`` in ``dv/model/ewa.py``) built from the same equations. The pixel's ellipse lies in the plane of the face that its direction selects, with the face-space derivatives of the projection, and every texel of every face of the chosen level is weighted at its central projection onto that plane by the Gaussian of its position in the ellipse times its projected area (its area on its own face over A^3, with A the major component of its direction on the pixel's face). Inside a face this is the 2D reference. The cube maps are made from the same four patterns, each face turned and shifted so that the seams differ, at 64 texels per face with box-filtered chains. Each place has 160 footprints (four angles, anisotropy ratios 1 to 16, minor radii of 1 and 2.5 texels, random faces): inside faces, within three texels of an edge at an along-edge position between 0.3 and 0.7, the same past 0.75 of the half face from the face centre, and within three texels of a corner. Every footprint is folded by the projective fold of the specification, and custom sets are measured on 2D textures only. The figures (R, G, B, A) are measured by ``make test-model`` (``dv/model/tests/test_ewa_cube.py``).

===============  ============  =====  ===========================  ===========================  ===========================  ===================================
Parameter set    Probe filter  Bound  Inside                       Edge                         Edge, far along              Corner
===============  ============  =====  ===========================  ===========================  ===========================  ===================================
high quality     bilinear      0.02   0.0170 0.0186 0.0191 0.0007  0.0171 0.0185 0.0194 0.0009  0.0169 0.0176 0.0188 0.0009  0.0182 **0.0204** **0.0207** 0.0003
high quality     Gaussian      0.02   0.0159 0.0175 0.0180 0.0007  0.0153 0.0166 0.0172 0.0008  0.0173 0.0179 0.0192 0.0010  0.0170 0.0190 0.0194 0.0003
high efficiency  bilinear      0.03   0.0167 0.0181 0.0186 0.0006  0.0172 0.0187 0.0194 0.0008  0.0160 0.0169 0.0177 0.0007  0.0207 0.0235 0.0237 0.0003
high efficiency  Gaussian      0.03   0.0164 0.0176 0.0184 0.0007  0.0159 0.0171 0.0177 0.0008  0.0171 0.0180 0.0189 0.0008  0.0200 0.0228 0.0230 0.0003
===============  ============  =====  ===========================  ===========================  ===========================  ===================================

The high-quality corner miss with bilinear probes is a strict expected failure, and its cause is not traced. The point of the design review's fold case (8 texels past edge s1 of +X on a 256-texel level, 0.9 of the half face along the edge), which the reference places at depth 7.53 and along-edge position 0.847 (``test_d2_projection_figures``), is folded within 1/64 texel of its projection on both axes (``test_d2_projective_fold_against_projection``).

Random initial state
--------------------

Every simulator build uses ``--x-initial unique --x-assign unique``, and every run starts with ``+verilator+rand+reset+2``, so flops and RAMs come up random. ``make test-top`` runs every module on the default seed, and ``make test-init-seeds`` runs ``test_reset``, ``test_registers``, ``test_errors`` and ``test_mix`` again on the named seeds ``libeccio``, ``maestrale`` and ``scirocco``, each turned into a Verilator seed by its checksum. These modules cover reset release on every port, reset in mid-traffic, register reset values, the error paths and the long random mix. The other modules run on the default seed only, to keep CI short.

Verilator models an asynchronous clear as an edge on the reset. The reset synchronizer comes up random like every other flop, and when its output starts low no flop or checker sees a falling reset, so a checker disabled through a flop cleared by reset would fire at the first clock edge. The top-level testbench therefore sets the two synchronizer flops high at time zero, before ``rst_n`` falls, and the synchronized reset then clears every unit flop at once, as the asynchronous clear does in silicon. No other state is set by the testbench. Every unit testbench drives ``rst_n`` high for 1 ps and then low before its clock starts (``dv/units/reset_start.py``, and the same lines in the ``cpt_tag`` testbench) for the same reason.

Test lengths
------------

The longest random tests run at a CI length in ``make test`` and at the longer length of the table in ``make test-long`` (``CPT_TEST_LENGTH=long``, outside CI). Coverage and the cover points are taken at the CI lengths. A value of ``CPT_TEST_LENGTH`` other than ``ci`` or ``long`` fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - CI length
     - ``make test-long``
   * - ``test_cache.test_long_random_stream_with_evictions``
     - 500 quads
     - 1,000 quads
   * - ``test_length.test_length_random``, ``test_length_anisotropic_random``
     - 600 and 300 quads
     - 6,000 and 3,000 quads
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
   * - ``cpt_data`` unit testbench, ``test_random_traffic`` and ``test_random_mostly_hits``
     - 4,000 and 3,000 cycles
     - 8,000 and 6,000 cycles
   * - ``cpt_fmt`` unit testbench, ``test_block_channel_pairs``
     - every pair with an end at 0, 1, 254 or 255, every pair whose ends differ by at most one, and every fifth other pair, with every selector
     - every endpoint pair

Every mode, phase, invalidate kind and error phase of these tests runs at the CI length. Every other test has one length, among them ``test_aniso.test_random_aniso_traffic`` (300 quads), the tests that a mutant row names, ``test_perf``, and the tests whose reach checks need their full length (``cpt_tag`` ``test_stress_wide_and_resets``, ``test_cache.test_random_odd_sizes``, ``test_placement.test_random_fill_errors_per_copy`` and ``test_cube.test_cube_fill_error_per_copy``).

The top-level and unit testbench models are built with ``--output-split-cfuncs 3000``, so that no generated scheduling function holds one compiler for minutes. A cold top-level build with two compile jobs (``make -C dv/tests build``, ``BUILD_JOBS=2``) takes 199 s with it and 681 s without, for 1 to 2.5% more processor time in simulation.

Coverage
--------

``make coverage`` runs every test and then reports line and branch coverage of the shipped RTL (``rtl/*.v`` and ``rtl/common/*.v``, without the checkers and the macro models) with the count of every cover point. The simulator builds of ``make test`` and of the unit testbenches carry ``--coverage-line --coverage-user``, and each run writes its counts beside its results file, so CI reports coverage from the runs of ``make test`` (``make coverage-report``) instead of running the tests twice. Mutant builds have no coverage.

The target is 90% of lines and 90% of branches for the block and for each unit, and every cover point hit. Branches are the two arms of every ``if``, and every ``case`` item counts as a line. A shortfall or an unhit cover point fails the target unless ``dv/coverage_misses.tsv`` lists it with its figure and reason, and a listed miss that is met is reported so that its row can be removed. The file lists no miss. The report also writes annotated sources and the list of unhit lines to ``build/coverage``. The measured figures are in the README (Measured results).

``dv/coverage_exclusions.tsv`` holds the exclusions, one file or one exactly matching source line per row, each with its reason. The eleven generated constant tables (``cpt_addr_recip``, ``cpt_aniso_inv``, ``cpt_aniso_log2``, ``cpt_aniso_log_two_over``, ``cpt_aniso_rcp``, ``cpt_aniso_two_over``, ``cpt_aniso_wide_step``, ``cpt_cube_gq``, ``cpt_fmt_gauss_table``, ``cpt_fmt_srgb_table`` and ``cpt_probe_weight``) are excluded whole, and they are built without coverage points, because with them the ``cpt_fmt`` model alone has 16 MB of C++ against 6.9 MB. The default of the cube edge table in ``cpt_addr_cube_edge`` is excluded, because only the face codes 6 and 7 reach it and ``cpt_cube`` never sends them. A row that matches nothing fails the report.

The cover points are ``cover property`` statements in ``rtl/checkers/cpt_cover.sv``, which is bound into ``cpt_top`` and reads only its ports and the nets between the units. Descriptor fields are sampled on ``qd_data`` of quads without an error, probe counts and cube faces on ``qa_data``. The fill level of each credit loop is counted in the checker from the valid and credit nets of the loop, and fills and descriptor reads in flight from the AXI handshakes. The 77 points are listed below. The unnamed ``cover property`` statements of the unit checkers are not part of the target.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Hit when
   * - ``c_filter_point``, ``c_filter_bilinear``, ``c_filter_trilinear``, ``c_filter_aniso``
     - a quad uses the filter mode
   * - ``c_probe_filter_bilinear``, ``c_probe_filter_gauss``
     - a quad that is not point filtered uses the probe filter
   * - ``c_format_rgba8_unorm``, ``c_format_rgba8_snorm``, ``c_format_rgba8_srgb``, ``c_format_rgb10a2``, ``c_format_rg16``, ``c_format_rgba16f``, ``c_format_r32f``, ``c_format_bc1``, ``c_format_bc3``, ``c_format_bc4``, ``c_format_bc5``
     - a quad reads a texture of the format
   * - ``c_wrap_u_repeat``, ``c_wrap_u_mirror``, ``c_wrap_u_edge``, ``c_wrap_u_border``, ``c_wrap_v_repeat``, ``c_wrap_v_mirror``, ``c_wrap_v_edge``, ``c_wrap_v_border``
     - a quad on a 2D texture or array uses the wrap mode on the axis
   * - ``c_type_2d``, ``c_type_array``, ``c_type_cube``
     - a quad reads a texture of the type
   * - ``c_probes_1`` to ``c_probes_16`` (sixteen points)
     - an anisotropic lane gets the probe count
   * - ``c_rule_nearest``, ``c_rule_ceiling``
     - an anisotropic quad uses a parameter set with the probe count rule
   * - ``c_face_pos_x``, ``c_face_neg_x``, ``c_face_pos_y``, ``c_face_neg_y``, ``c_face_pos_z``, ``c_face_neg_z``
     - a cube lane is placed on the face
   * - ``c_compare_never``, ``c_compare_less``, ``c_compare_equal``, ``c_compare_less_equal``, ``c_compare_greater``, ``c_compare_not_equal``, ``c_compare_greater_equal``, ``c_compare_always``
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

Formal
------

``make formal`` runs the 58 SymbiYosys proofs of ``formal/`` that ``formal/long.txt`` does not list, and ``make formal-long`` runs the 46 that it lists, outside CI. ``formal/long.txt`` gives each of those its reason and last time. Both targets run two proofs at a time, the longest first, and print one line per proof with its result, time, engine and depth. Any result other than a pass fails: a counterexample, an error, an induction that does not close, an unreached cover, or a proof stopped after ``FORMAL_TIMEOUT`` seconds (5,400 by default, a guard against a hung solver). In the 8-core clean-clone CI run of the README, ``make formal`` passed in 566 s of wall-clock time beside ``make test``.

Every harness starts in reset and constrains only the protocol of the unit's neighbours. The fill proofs take ``cpt_axi`` and ``cpt_tag_fill`` at a small size set through module parameters: four trackers (the least, because the candidate list resets to four free entries), eight AXI IDs (fills 0 to 3, descriptors 6 and 7), eight rows, and 2-bit line addresses and data. The descriptor proofs take ``cpt_desc_cache`` with four read slots, four look-ahead entries, 2-bit indices and 2-bit beats. The parameters default to ``cpt_defs.vh``, so the design is unchanged. The fill harness names the tracker that an allocation takes by the port rule of ``cpt_tag_fill`` (the k-th allocation of a cycle takes the k-th lowest free tracker) and shadows every tracker and row, and the descriptor harness shadows every read slot.

The path proofs take the units from ``cpt_req`` to ``cpt_ret`` one at a time at full size, except that ``cpt_data`` has a four-entry pending queue (set by ``defparam``). Their properties read only control, so Yosys drops the datapath (``cpt_pipe:aniso`` keeps 1,633 latches, and ``cpt_data:prove`` 2,748, nearly all RAM rows). Where a unit waits on state that another unit owns, the deciding signal is a cut point, so the proof holds for any value of it: the line wait vector of the head pass of ``cpt_data``, the all-held signal of the lookup pass of ``cpt_tag`` (which cuts away the tag banks and trackers), and the three readiness signals of the request queue head of ``cpt_desc`` (which cut away both descriptor caches).

The table gives each proof with its engine and depth. "k" is the induction depth of ``smtbmc``, and a proof marked long runs in ``make formal-long``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design
     - Engine
     - Properties
   * - ``cpt_fifo_ram:depth4``, ``depth6``
     - ``cpt_fifo_ram``, depths 4 and 6, 3-bit entries
     - ``abc pdr``
     - Count, full and valid follow a shadow count. A picked entry leaves after exactly the entries ahead of it, with its own data.
   * - ``cpt_req:prove``
     - ``cpt_req``, full size, request fields other than ``req_tag`` tied to zero
     - yices, k = 2
     - A request is accepted only while a slot is free and the request queue has room. Each is pushed once, in order, on the next ring slot, within two cycles. ``slot_head`` is the oldest slot held. ``tag_rd_data`` returns a held slot's own tag.
   * - ``cpt_ret:prove``
     - ``cpt_ret``, full size
     - yices, k = 4
     - Every response carries the head slot. ``resp_valid`` is high exactly while a finished quad is held. A picked quad leaves once, in order, with its slot and error flag, in exactly the (k + 1)-th cycle with ``resp_ready`` high after its finish, k being the quads ahead (at most 15), and in the next cycle when none is ahead. Each response releases one slot and one credit.
   * - ``cpt_fill:prove``
     - ``cpt_axi`` and ``cpt_tag_fill``, small size
     - ``abc pdr``
     - ``trk_free`` offers exactly the free trackers. Each allocation issues one AR on its own ID for its line, never while the ID is outstanding. Each beat reaches the fill side once, a cycle later, never the descriptor side or a tracker not waiting. Each beat is written once to the row and element class of its tracker, and the last completes the fill once, failed when either beat failed. A tracker is free only after its completion. An address offered on AR stays unchanged until it is taken. Every descriptor read and fill request taken is offered on AR once, in the order taken within its kind, and AR is offered while one waits. A fill is put on AR only when no descriptor read waited, on ``dr_valid`` or inside ``cpt_axi``, in the cycle before.
   * - ``cpt_fill:fair``
     - as above, any memory latency, descriptor reads
     - yices, k = 4
     - A waiting tracker is accepted after at most three requests of others and within four open cycles of its allocation. Both bounds are reached.
   * - ``cpt_fill:progress``
     - as above, descriptor port idle, bounded memory
     - yices, k = 12
     - Every fill completes within 20 cycles of its allocation, a bound that is reached.
   * - ``cpt_fill:desc``
     - as above with descriptor reads of both kinds, ``ARREADY`` high
     - ``abc bmc3``, 50 cycles
     - Every fill completes within 22 cycles, so fills allocated in the first 28 cycles are checked to their bound. A bound of 20 fails at step 22, and 21 is not tried.
   * - ``cpt_desc_cache:texture``, ``sampler``
     - ``cpt_desc_cache``, small size, two beats (texture) or one (sampler), RAMs as black boxes
     - yices, k = 2
     - A miss takes a slot holding neither a waiting descriptor nor a read. ``rd_valid`` is high exactly while a slot is unread. Each slot is offered once, in allocation order, with its index. The head issues a missed descriptor only after its last beat.
   * - ``cpt_pipe:aniso``, ``fmt``, ``filt``
     - ``cpt_aniso``, ``cpt_fmt``, ``cpt_filt``, full size
     - ``abc pdr``
     - Every quad leaves ``cpt_aniso`` exactly nine cycles later with its slot and error flag, and the cube queue is popped once per quad, a cycle after arrival. Every pass leaves ``cpt_fmt`` exactly two cycles later with slot, error and quad-last flags. ``cpt_filt`` gives one response per quad five cycles after its last probe cycle, with that slot and the OR of the error flags. Nothing else leaves.
   * - ``cpt_aniso_delay:any_start``, ``zero_start``
     - ``cpt_aniso`` beside the ``cpt_aniso`` of the revision before ``cpt_aniso_delay`` was added, both with stub Feline lanes and centre dividers and 11 of the 1,024 delay line bits free
     - ``abc bmc3``, 48 cycles, long
     - The two copies give the same ``qa_valid`` and ``cube_pop`` in every cycle, and the same record while it is valid from any start state (``any_start``) or in every cycle from all zero (``zero_start``), with reset free after the first cycle. The bound passes the first rewrite of a row (the 33rd quad after a reset) and that record's exit 9 cycles later.
   * - ``cpt_aniso_delay_rows:prove``
     - ``cpt_aniso_delay``, 32 rows, lag 8, 2-bit data, write, read and reset free
     - ``abc pdr``
     - A row read 8 cycles after its quad arrived returns that quad's data a cycle later, for any traffic and after any reset, so a quad's row is never read before or in the cycle of its write.
   * - ``cpt_desc:prove``
     - ``cpt_desc``, full size, head readiness cut
     - ``abc bmc3``, 15 cycles
     - Quads leave in push order, each once, with their slot, a cycle after the first cycle in which the head has both descriptors and a quad queue credit, and only then. At most 16 credits are held, and a request queue credit returns a cycle after each quad leaves.
   * - ``cpt_probe:prove``, ``progress``
     - ``cpt_probe``, full size, in ``progress`` each pass queue credit returned five cycles after its probe cycle
     - ``abc bmc3``, 15 cycles
     - Quads leave in order, each as one run of exactly Nmax probe cycles (one for an error quad), with slot and error flag, first and last marked. At most 8 credits are used. In ``progress`` the run starts at latest two cycles after arrival or the cycle after the previous quad's last probe cycle, back to back.
   * - ``cpt_addr:prove`` (long)
     - ``cpt_addr``, full size
     - ``abc bmc3``, 16 cycles
     - Passes leave in order, each once, with slot and flags, the oldest offered from five cycles after its probe cycle until taken and never earlier. One credit returns per pass taken.
   * - ``cpt_tag:prove``
     - ``cpt_tag``, full size, all-held cut
     - yices, k = 3
     - Passes leave on ``pd`` in order, each once, a cycle after the first lookup cycle in which every line is held, hit or allocated and a credit is free, and only then. At most 192 credits are held. ``ps_ready`` is high exactly while the two-entry input buffer has room.
   * - ``cpt_data:prove`` (long), ``cpt_data:progress``
     - ``cpt_data``, four-entry queue, line wait cut
     - ``abc pdr`` (``prove``), ``abc bmc3`` 14 cycles (``progress``)
     - Passes leave in order, each once, with slot, quad-last and error flags (``prove``). The head issues in the first cycle in which no line waits and, for a quad's first pass, a return credit is held, and is on ``tx`` a cycle later (``progress``). At most 16 quads are started without their return credit, and a pending queue credit returns a cycle after each pass leaves.
   * - ``cpt_data_line:prove``
     - ``cpt_data``, full size, queue head cut so any head pass is allowed
     - yices, k = 3
     - A head line waits exactly while valid with ``pend`` set or a beat in the fill write stage. The head issues exactly when valid, no line waits and a needed return credit is held. No pass issues while a beat of its lines is on ``fw_*`` or staged, and every bank read is of a valid line with ``pend`` clear. At each of the 256 column macros a write is of the staged row and no read at the same edge names it.
   * - ``cpt_data:link`` (long)
     - as ``cpt_data:prove`` without a cut
     - bitwuzla, memories unmapped, BMC 14 cycles
     - The tracked pass issues in the first cycle at the head in which, by the line fields it was pushed with, no line waits and a needed return credit is held, and never otherwise.
   * - ``cpt_desc_ready:ready``, ``read_texture``, ``read_sampler``
     - ``cpt_desc``, full size, both caches at four entries, four slots and 3-bit indices
     - yices k = 3, yices k = 1, bitwuzla k = 1
     - A head quad has been looked up. It is ready exactly while both descriptors are present, from a hit or from its own read's last beat in an earlier cycle, and a failed read gives its error flag. With ``dr_ready`` never low two cycles in a row, a texture read is on ``dr`` within 2 x 4 + 2 cycles of the look-up that took its slot, and a sampler read within 6 x 4 + 2.
   * - ``cpt_tag_hit:bank0`` to ``bank7``, ``combine``, ``need0`` to ``need7``
     - ``cpt_tag``, full size, one tag bank kept and the outputs of the others cut (``combine`` cuts all), trackers and completion cut
     - bitwuzla, k = 1. Long except ``bank0``, ``bank4``, ``combine``
     - A picked lane's entry in bank N is looked up by its placement owner, and an owned line that hits is held or taken in that cycle (``bankN``). ``tag_all_held_s1`` is that rule over the 32 entries, and an all-held pass with a credit is on ``pd`` next cycle (``combine``). So a pass whose lines all hit is all-held in its first lookup cycle. The entry is offered for allocation exactly when owned, unheld, missing, and its set has a way with zero count, ``pend`` clear and no match by the same pass (``needN``).
   * - ``cpt_tag_pend:bank0`` to ``bank7``, ``grant``, ``free``
     - ``cpt_tag``, full size, one bank with its pend bits, the 96 trackers and completion kept, its tags and counts and the other banks cut. Two beats per fill on its own ID
     - bitwuzla, k = 1. Long except ``bank0``, ``bank4``, ``grant``
     - ``pend`` of any watched line is set from its allocation to the edge that stages the last beat of its fill, the last beat finds ``pend`` set and one beat written, and ``pend`` falls only the cycle after such a beat (``bankN``). Each cycle allocates in as many offering banks as there are candidates (``grant``), and candidates number min(4, free trackers) (``free``).
   * - ``cpt_tag_wait:victim0`` to ``victim7``, ``buffer0`` to ``buffer7``, ``grant``, ``trackers``, ``bound``
     - ``cpt_tag``, full size, outputs (never inputs) of the unchecked banks cut, with further cuts per task
     - yices k = 2 (``victimN``, ``grant``), yices k = 1 (``bufferN``), bitwuzla k = 1 (``trackers``), ``abc pdr`` (``bound``). Banks 1 to 7 long
     - A lane's line in bank N is offered exactly as in ``needN``, for any line state (``victimN``). The head fields the banks read are those of the oldest buffered pass (``bufferN``). Exactly min(offered slots, offering banks) banks allocate, the lowest lane of each (``grant``). The offered slots are the four lowest free trackers (``trackers``). A pass is all-held by its 28th lookup cycle when from its 21st every unheld line hits or has a victim and four slots are offered (``bound``).
   * - ``cpt_tag_link:alloc``, ``alloc_bmc`` (long)
     - ``cpt_tag``, full size, one model with every bank's compare modelled in the harness
     - bitwuzla k = 1, ``abc bmc3`` 8 cycles
     - The allocation rule in one model. Neither passes (Limits of the checks), and the per-bank tasks prove the same rules.

Every proof file also has cover tasks, which must reach among others a full queue, a tracked entry leaving at full occupancy, a failed fill completing, every tracker or read slot busy, a fill completing in its 20th cycle, a look-ahead hit, a request accepted with 15 quads queued, reads of both kinds in flight beside a fill, a pass still taking lines in its 28th lookup cycle (``cpt_tag_wait:bound_cover``, 34 cycles), and a ``cpt_aniso`` record read from a delay RAM row written again after the pointer wrapped (``cpt_aniso_delay:cover``, ``cpt_aniso_delay_rows:cover``). ``cpt_addr:cover``, ``cpt_aniso_delay:cover``, ``cpt_tag_hit:need0_cover`` and ``cpt_tag_link:alloc_cover`` are long.

Six path proofs are bounded (``cpt_desc:prove``, ``cpt_probe:prove``, ``cpt_probe:progress``, ``cpt_addr:prove``, ``cpt_data:progress`` and ``cpt_data:link``), because ``abc pdr`` does not close ``cpt_addr:prove``, ``cpt_desc:prove``, ``cpt_probe:prove`` or the progress assertions of ``cpt_data`` in 20 to 30 minutes and the invariants that would place the tracked item in the queue RAM, as those of ``cpt_ret:prove`` do, are not written. The depths are what ``abc bmc3`` reaches in two to seven minutes. They fill the pass queue of ``cpt_addr`` and the four-entry queue of ``cpt_data``, but not the 16-entry queues of ``cpt_desc`` and ``cpt_probe``, which are checked full only in simulation. ``cpt_fill:desc`` is bounded because no invariant bounds the AR cycles that descriptor reads take from a waiting fill. With one-cycle ``ARREADY`` stalls beside descriptor reads, a bound of 36 fails at step 47 and a bound of 40 holds to 64 cycles in a 26-minute run, so that environment is not in the target. ``abc pdr`` does not close the bound of ``cpt_fill:progress`` in 9 minutes, and on the descriptor properties at full size it does not close in 23 minutes nor k-induction in 10, which is why those proofs run small.

The inductions of ``cpt_req:prove``, ``cpt_ret:prove``, ``cpt_fill:fair``, ``cpt_fill:progress``, ``cpt_tag:prove`` and the descriptor proofs close with invariants in the harness that name flops inside the units, so a change to those internals needs them updated. The path harnesses also name their cut points and a few internal signals. ``cpt_fill:prove`` uses only ports.

The ``cpt_aniso_delay`` miter is bounded because it compares two whole pipelines with their RAMs, and ``cpt_aniso_delay_rows:prove`` gives the unbounded result for the delay RAM alone. The miter takes the earlier unit from the repository history (``formal/cpt_aniso_prior.sh``), so it fails in a copy without that history and runs in ``make formal-long``. Its three tasks pass when run on their own, and ``cpt_aniso_delay_rows`` runs in CI.

Environment
~~~~~~~~~~~

The harnesses assume the following of the environment.

- Users push into ``cpt_fifo_ram`` only when it is not full.
- Quads reach ``cpt_ret`` in slot order, for allocated slots, with one of the 16 return credits, and the tag table holds each slot's number. ``cpt_desc`` returns a request queue credit only for a quad it holds, ``cpt_ret`` frees the oldest slot only after its quad was pushed, and ``tag_rd_slot`` is free.
- Memory returns ``ARLEN`` + 1 beats with ``RLAST`` on the last, only for outstanding IDs and while ``RREADY`` is high, in any order across IDs. ``ARREADY`` is free, the descriptor fetcher holds a request until taken, and APB is idle.
- ``cpt_tag`` allocates only where ``trk_free`` is high, a prefix of the slots, and only rows with no fill pending, each once a cycle (asserted by ``a_alloc_free``, ``a_alloc_prefix`` and ``a_alloc_way_idle`` in every top-level test).
- For ``cpt_fill:progress`` only, the descriptor port is idle, ``ARREADY`` is low at most one cycle in a row, and every read's last beat returns within 8 cycles of its AR, which four two-beat reads can always meet, so no behaviour of the design is pruned.
- For ``cpt_fill:desc`` only, ``ARREADY`` is high, every read returns within 8 cycles, and a descriptor kind is asked again only after the last beat of its previous read, possibly in the next cycle, so descriptor reads take every AR cycle they can.
- ``cpt_fill:fair``, ``progress`` and ``desc`` assume the safety properties of ``cpt_fill:prove``, which holds in every environment they allow.
- ``cpt_desc`` commits only a quad in stage b while ``b_can`` is high, takes only offered reads, issues the head only while ``h_ready`` is high and a miss only on its own slot, and memory answers each read with two beats (textures) or one (samplers). ``a_index``, ``inv`` and the hit entry at the head are free. The checker asserts these at full size (``a_commit_can``, ``a_take_offered``, ``a_issue_ready``, ``a_issue_own_slot``, ``a_beat_in_flight``, ``a_beat_count``).
- ``cpt_aniso``, ``cpt_fmt`` and ``cpt_filt`` take any input from reset on.
- Credits of the path are used only when held and returned only for work handed over, counted at the ports of the unit under proof, which allows more than the real neighbours do. ``cpt_tag`` pushes whole quads, so a pass is a quad's first exactly when the pass before it was a quad's last, and ``cpt_ret`` returns a credit only after a quad's last pass left on ``tx``. The descriptor read port, indices and invalidates of ``cpt_desc:prove``, and ``ps_ready``, ``line_pend``, ``line_err``, passes, releases and fill beats of the later units, are free.

Simulation counterparts
~~~~~~~~~~~~~~~~~~~~~~~

Each property is also a concurrent assertion in a bound checker, so Verilator checks it at full size in every top-level test with every file of ``rtl/checkers`` bound, and every top-level module passes with them. The unit testbenches bind only their own unit's checkers.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker
   * - ``cpt_fifo_ram``
     - ``cpt_fifo_ram_formal_chk.sv``
   * - ``cpt_req:prove``, ``cpt_ret:prove``
     - ``cpt_req_formal_chk.sv``, ``cpt_ret_formal_chk.sv``
   * - ``cpt_fill``
     - ``cpt_tag_fill_formal_chk.sv``, ``cpt_axi_formal_chk.sv``, ``cpt_axi_chk.sv`` for the AR offer and order (``a_ar_stable``, ``a_ar_in_order``, ``a_ar_desc_ahead``, ``a_ar_offered``), with ``a_request_fair`` and ``a_request_open`` at 95 requests and 96 open cycles, and ``a_fill_progress`` (no fill open for 4,096 cycles)
   * - descriptor proofs
     - ``cpt_desc_cache_formal_chk.sv``, and ``cpt_desc_chk.sv`` for ``cpt_desc:prove`` and ``cpt_desc_ready`` (the read bounds at 16 slots, 34 and 98 cycles, checked only for reads during whose wait ``dr_ready`` was never low two cycles in a row)
   * - ``cpt_pipe``
     - ``cpt_aniso_chk.sv``, ``cpt_fmt_chk.sv``, ``cpt_filt_chk.sv``
   * - ``cpt_aniso_delay_rows:prove``
     - ``cpt_aniso_delay_chk.sv`` (``a_read_data`` and ``a_read_clear_of_write``), also in the ``cpt_aniso`` unit testbench
   * - ``cpt_probe``
     - ``cpt_probe_chk.sv``
   * - ``cpt_addr:prove``
     - ``cpt_addr_chk.sv``, ``cpt_addr_formal_chk.sv``
   * - ``cpt_tag`` proofs
     - ``cpt_tag_chk.sv`` (also in the unit testbench), ``cpt_tag_formal_chk.sv``
   * - ``cpt_data`` proofs
     - ``cpt_data_chk.sv``, which decodes the line wait of the head pass itself, and ``cpt_data_bank_chk.sv``, whose ``a_write_from_stage`` and ``a_read_not_written`` state the column macro rule of ``cpt_data_line:prove`` in every data bank
   * - order at the ports
     - ``cpt_top_formal_chk.sv`` keeps the tags of accepted requests in a queue and checks every response against the oldest, with ``a_response_progress`` (no request waits 16,384 cycles with ``resp_ready`` high)

Some unit checkers state a property on the unit's own flops rather than on a tracked item: ``a_no_bubble`` and ``a_empty_latency`` of ``cpt_probe`` hold while the unit holds a pass queue credit, and the issue rules of ``cpt_desc`` and ``cpt_data`` are checked on the head of their queues. ``a_response_progress`` and ``a_fill_progress`` guard against hangs and are not proved bounds, because the testbench memory has no latency bound.

Latency and order of a quad
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound on a whole quad is a chain of per-unit proofs, each under port assumptions that are the guarantees proved of its neighbours. The table follows one quad from its request handshake with ``resp_ready`` high. A bound with a condition holds once the condition is met.

.. list-table::
   :header-rows: 1

   * - Step
     - Bound
     - Proof
     - Condition
   * - ``cpt_req``
     - pushed within 2 cycles, in order, on the next ring slot
     - ``cpt_req:prove``
     - none
   * - ``cpt_desc``
     - leaves a cycle after the first cycle at the head with both descriptors and a credit. A quad whose look-ups hit is ready in its first cycle at the head, so it leaves 2 cycles after its push when nothing is ahead. A quad with its own read is ready the cycle after the read's last beat
     - ``cpt_desc:prove`` (15 cycles), ``cpt_desc_ready:ready``
     - a quad queue credit (no proved bound). A missed read is on ``dr`` within 10 (texture) or 26 (sampler) cycles of its look-up (``read_texture``, ``read_sampler``). The wait for a free read slot and for memory is not bounded.
   * - ``cpt_aniso``
     - exactly 9 cycles
     - ``cpt_pipe:aniso``
     - none
   * - ``cpt_probe``
     - Nmax probe cycles back to back, the first 2 cycles after arrival or after the previous quad's last
     - ``cpt_probe:progress`` (15 cycles)
     - credits back five cycles after each probe cycle, which ``cpt_addr:prove`` gives
   * - ``cpt_addr``
     - each pass offered 5 cycles after its probe cycle, or once the passes ahead are taken
     - ``cpt_addr:prove`` (16 cycles, long)
     - ``ps_ready``, high whenever the input buffer of ``cpt_tag`` has room (``cpt_tag:prove``)
   * - lookup in ``cpt_tag``
     - leaves on ``pd`` a cycle after the first lookup cycle with every line held and a credit free, so 2 cycles after it is taken when that holds at once
     - ``cpt_tag:prove``
     - all lines held. A pass whose lines all hit is all-held at once (``cpt_tag_hit``). A missing line is offered and allocated whenever a victim way and a tracker exist (``cpt_tag_wait``), and within 28 lookup cycles under the conditions of ``bound``, which follow from fills completing and references being released within 20 cycles, neither proved at full size. ``pend`` clears the edge after the last beat is staged (``cpt_tag_pend``). Credits return a cycle after each pass leaves ``cpt_data`` (``cpt_data:prove``).
   * - ``cpt_data``
     - on ``tx`` a cycle after the first cycle at the head with no line waiting and a needed return credit, so 2 cycles after its push when that holds at once. A pass whose last beat is on ``fw_*`` in cycle t issues in t + 2 at the earliest
     - ``cpt_data:progress`` (14 cycles), ``cpt_data_line:prove``, ``cpt_data:link`` (14 cycles, long)
     - ``pend`` clear, and a fill completes a cycle after its last beat (``cpt_fill:prove``). Return credits come back with every response (``cpt_ret:prove``). That the head is the tracked pass with its own line fields is proved only to 14 cycles.
   * - ``cpt_fmt``
     - exactly 2 cycles
     - ``cpt_pipe:fmt``
     - none
   * - ``cpt_filt``
     - 5 cycles after the quad's last probe cycle
     - ``cpt_pipe:filt``
     - none
   * - ``cpt_ret``
     - the next cycle with no quad ahead, otherwise the (k + 1)-th ready cycle
     - ``cpt_ret:prove``
     - none

For a quad whose descriptors and texels all hit, with nothing ahead, the bounds add up to 2 + 2 + 9 + 2 + (Nmax - 1) + 5 + 2 + 2 + 2 + 5 = 31 + (Nmax - 1) cycles to ``cpt_ret``, which adds one cycle, giving the 32 + (Nmax - 1) cycles of the specification that ``test_perf.test_hit_latency`` and ``test_aniso_hit_latency`` measure. The sum rests on two conditions no proof covers in full: every line held in the first lookup cycle (proved per bank and combined, checked in every test), and the ``pend`` bits of a hitting pass clear at the pending queue head. With misses no proof bounds the lookup's waits or the wait for a descriptor read slot, so progress is checked only against ``a_response_progress``.

Request order follows from the same proofs. ``cpt_req:prove`` puts requests on the ring slots in order, every later unit is proved to pass work in arrival order, each item once with its own slot, and ``cpt_probe:prove`` makes each quad one run of probe cycles marked first and last, which ``cpt_data:prove`` and ``cpt_pipe:filt`` take as given. Quads therefore reach ``cpt_ret`` in slot order, with allocated slots and at most 16 quads without a return credit (``cpt_data:prove``), as ``cpt_ret:prove`` assumes. The pending queue is proved at four entries against 192, and the queue itself only at depths 4 and 6, so it is checked at 192 in simulation (``a_head_in_order``, ``a_tx_in_order``). The cube queue decides only which record a quad reads, and ``cpt_pipe:aniso`` proves it popped once per quad.

Faults run against the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proof below was run once on a copy of the RTL with a deliberate fault, never applied to the design. The runs have no make target and their copies are not kept. Inductive proofs were run as BMCs with the invariants taken out of the copied harness, so that the failing assertion is the property itself. ``cpt_desc_cache:sampler``, ``cpt_pipe:fmt``, ``cpt_desc:prove``, ``cpt_probe:prove``, ``cpt_probe:progress``, ``cpt_data:progress`` and ``cpt_tag_link:alloc`` have not been run against a fault.

.. list-table::
   :header-rows: 1

   * - Proof
     - Faults and the step at which each fails
   * - ``cpt_fifo_ram:depth4``, ``depth6``
     - second head flop loads the push data (cycle 7), head takes the write register instead of the forward register (step 7), nothing forwarded (steps 7 and 8)
   * - ``cpt_ret:prove``
     - bypass taken while the queue holds quads (induction, and cycle 5 of a 12-cycle BMC), bypass only while the output register is empty (step 4)
   * - ``cpt_fill:prove``
     - tracker freed at its first beat (step 11), last beat written to the previous beat's row (step 13), a descriptor read taken while the hold register is full (step 7), the hold register loaded while AR waits (step 10), a waiting fill loaded beside a new descriptor read (step 8), a fill taken while a descriptor read is held (step 6)
   * - ``cpt_fill:fair``, ``progress``, ``desc``
     - round-robin mask stuck at reset (step 12), last tracker requested only beside a lower one (step 22), fills refused whenever ``dr_kind`` is high (step 24)
   * - ``cpt_desc_cache:texture``
     - read queue head advances only on an odd count (step 5)
   * - ``cpt_req:prove``
     - tag written into the head slot (step 4), ``req_ready`` ignores the credits (step 18)
   * - ``cpt_pipe:filt``, ``aniso``
     - slot of the first probe cycle kept (step 7), delay line read a cycle early (step 10)
   * - ``cpt_tag:prove``, ``cpt_data:prove``, ``cpt_addr:prove``
     - ``ps_ready`` high with a full buffer (step 4), quad-last taken from quad-first (step 3), credit returned on entry (step 5)
   * - ``cpt_data_line:prove``, ``cpt_data:link``
     - fill write stage left out of the line wait (step 2, and step 3 of ``link``), macros written at the row on ``fw_*`` (step 2), first pass issued without a return credit (step 17)
   * - ``cpt_desc_ready``
     - stage b bypass lost (step 9), recorded hit ignored (step 9), slot done on every beat (step 7), earlier beat error forgotten (step 9), ``dr`` reloaded only when empty (``read_texture``, step 14), reads held while beats return (``read_sampler``, step 15 on the texture bound, so no fault breaks the sampler bound itself)
   * - ``cpt_tag_hit``, ``cpt_tag_link:alloc_bmc``
     - every lane compares lane 0's address (``bank0``, cycle 4, and the committed induction), all-held ignores lines taken this cycle (``combine``, cycle 3), a way matched by the same pass as victim (``need0`` cycle 5, ``alloc_bmc`` cycle 3)
   * - ``cpt_tag_pend``
     - ``pend`` clears on the first beat (``bank0``, cycle 8), offer ranking starts at one (``grant``, cycle 3)
   * - ``cpt_tag_wait``
     - a matched way as victim (``victim0``, step 1), three of four slots granted (``grant``, step 1), allocated lines not kept (``bound``, step 30), owner rule without the lower lane's valid (``buffer0``), a candidate offered again (``trackers``), both failing the committed induction and steps 3 and 2 as BMCs

Several faults were also run in simulation on a copy. The ``cpt_ret`` bypass stops ``test_cache.test_output_backpressure`` on ``a_bypass_only_empty``, and on ``a_oldest_first`` without it. The ``cpt_req`` tag fault stops ``test_cache.test_hit_under_miss`` on ``a_tag_held`` at 956 ns, and on ``a_response_order`` at 959 ns without the ``cpt_req`` checkers. The readiness fault of ``cpt_desc_ready`` stops ``test_descriptors.test_all_ids_outstanding`` on ``a_head_ready`` at 8,865 ns, and the ``dr`` reload fault stops ``test_head_and_look_ahead_on_one_quad`` on ``a_tex_send_once``, so ``a_tex_read_bound``, ``a_smp_read_bound`` and ``a_read_fail_error`` are not shown to fire. The ``cpt_data`` line wait fault stops ``test_fill_timing.test_pass_waits_for_fill_write`` on ``a_issue_exact`` at 334 ns, then on ``a_line_wait_exact`` and ``a_read_not_written`` as each is removed. The ``cpt_ret`` latency fault stops ``test_perf.test_hit_throughput`` on ``a_leave_exact_ready`` at 1,021 ns with three other checks removed. In the ``cpt_tag`` testbench ``a_hit_held_first``, ``a_need_victim``, ``a_grant_count``, ``a_pend_set_at_alloc``, ``a_hit_entry_held``, ``a_all_held_rule`` and ``a_own_rule`` fire on faults, and ``a_pend_clear_after_last`` and ``a_pend_whole_fill`` are not shown to. A lookup pass that also waits whenever a new pass is taken stops ``test_cache.test_output_backpressure`` on ``a_leave_when_held`` at 269 ns. ``cpt_addr_formal_chk.sv`` and the other formal checkers are not run against a fault in simulation.

Mutants
-------

``dv/mutants.tsv`` holds one-line RTL faults drawn with ``shuf`` from a fixed random source across the units, half on control lines, each with an operator from a fixed list. A row gives the unit, kind, file, line, old and new text, the check that must catch it and its status. The counts below are those of the status column as the last ``make mutants`` left it.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 57
   * - proved equivalent
     - 10 (m02, m16, m22, m28, m48, m50, m56, m66, m72, m90)
   * - waived
     - 2 (m21, m57)
   * - survived
     - 0
   * - in force
     - 69 (35 control, 34 data)
   * - removed, refused by the synthesis read
     - 10 (m05, m19, m20, m30, m59, m64, m65, m71, m88, m91)
   * - removed, line gone
     - 13 (m03, m08, m11, m12, m15, m17, m24, m25, m31, m32, m35, m58, m77)

The check is a top-level test (``top:test_cache.test_descriptor_miss_back_to_back``, several joined by ``|``), unit tests (``unit:tag.test_hit_miss_fill``, or ``unit:tag`` for the whole testbench), an ``eqy`` proof of a unit or of a proof top in ``dv/mutant_proofs`` (``eqy:cpt_req``), an ``eqy`` proof cut at every flop and RAM instance for the named outputs (``eqy:cpt_desc/qd_data``), or a SymbiYosys miter of ``dv/mutant_proofs`` whose every task must pass (``sby:filt_single_window``). Rows of a unit with a testbench of its own use it, except proof rows and m53, m57, m74, m80, m92 and m93, which run a top-level test (m53 and m74 survive their unit testbench, m57 both, and m92 and m93 were drawn with the top-level test of the LOD controls).

``make mutants`` first runs every row's test on the unmutated design, or takes it from the test step of the same run when every named case passed there and the results are newer than every file under ``rtl/`` and ``dv/`` (the table and ``dv/mutant_proofs`` aside). A test that fails unmutated fails the step. Each row then runs on its own copy of ``rtl/``, side by side (``MUTANT_ARGS="--jobs N"`` limits them), proofs first, then top-level rows by the size of the mutated module's C++, then unit rows. ``read_slang`` elaborates the mutated unit, and a refused mutant does not build. A row is killed when its test fails through the scoreboard, a bound assertion or the cycle watchdog, and a build error, a missing result or a guard is no kill. A test's guard is four times its unmutated time and at least 600 s, a mutated top-level model's build guard four times the unmutated build and at least an hour, a unit model's an hour, and a proof's 5,400 s. A row that reaches a guard fails the run. The run also fails when a result differs from its status, a row has no result, a row in force is undecided, more than two rows are waived or fewer than 30 are in force. Mutant builds use ``-fno-inline`` and ``-fno-dfg`` and the compiler cache of the unmutated build, so a mutant recompiles little more than its own module, at Verilator's default C++ optimization because ``-O0`` simulates about eight times slower. ``MUTANT_ARGS=--update`` writes results into the status column, and ``scripts/mutants.py prove --ids m22`` runs one row's proof (``--miter NAME`` a named miter).

A proof directory holds the original sources and the mutated ones renamed ``gate_cpt_*``. An ``eqy`` partition is proved by ``sat`` induction to depth 5, or by ``sby`` when it holds a constant table. A miter places the mutated module beside the original, or two copies of a unit fed with values that differ as the change allows, from one common state with every input free, reset included, and proves the row's relation by k-induction at depth 1 with bitwuzla. Queue macro read data, constant tables and products of equal operands are cut to free values or logic, which can only widen what a proof covers. Every miter was also run by hand on a copy with a fault a port shows and fails there, as does the ``eqy`` cut of m50 on a flipped levels bit. ``dv/mutant_proofs/records.tsv`` (generated by ``scripts/mutants.py``, committed) keeps a SHA-256 key of each passing proof over the row, its configuration, every file it reads and the version lines of ``yosys``, ``sby``, ``eqy``, ``yices-smt2`` and ``bitwuzla``, and a row whose key matches is listed as equivalent without a run. ``MUTANT_ARGS=--reprove`` runs every proof.

A row leaves the table only when its line is gone or it does not build, and later draws only add rows. ``make mutants-refresh`` follows a moved line whose old text occurs once, marks rows whose line is gone as removed (ids are never reused), draws a replacement of the same unit and kind for each, and draws one control and one data row for every unit changed since the table was last committed. ``make mutants-draw MUTANT_UNITS=tag MUTANT_COUNT=2`` adds rows. Generated constant tables are not drawn from. m81 carries the count fault of m07 and m77, whose lines are gone, onto ``ram_count_next`` of ``cpt_fifo_ram``.

The status column of each proved row names its proof. Three rest on steps read in the RTL. m28 (the sign of an exact zero difference in the ``cpt_req`` subtracter) is proved in three tasks of ``sby:zero_sign``: ``req`` shows every output of ``cpt_req`` the same except the sign of an exact-zero derivative word, ``queue`` that the request queue of ``cpt_desc`` carries such words only as written, and ``lane`` that ``cpt_aniso_lane`` gives the same level, fraction, layer, probe count, weight row and steps for either sign. The links between them are read: ``cpt_desc`` loads the head record whole into ``qd_data``, ``cpt_aniso`` passes derivatives unchanged to its lanes, and cube derivatives come from ``cpt_cube``, not the subtracters. m66 (the reset value of ``fill_cols_q`` in ``cpt_data_bank``, so every column macro writes a stale row during and just after reset) is proved in nine tasks of ``sby:fill_columns_reset`` with a shared monitor of the cells of a picked line. ``data`` proves every output of ``cpt_data`` the same given that the head pass is as ``cpt_tag`` writes it, and ``tag0`` to ``tag7`` prove for ``cpt_tag`` at full size that a pass naming the picked line finds it pending or fully written. That every head pass was written by ``cpt_tag`` since reset rests on the queue order, proved only at depths 4 and 6, the level-group assumptions are asserted by ``a_entries_consistent``, ``a_groups_consistent``, ``a_pass_consistent`` and ``a_levels_in_groups``, and two beats per read is an assumption on the memory. Without the head assumption a depth-6 check fails at step 1.

m90 (the centre dividers of ``cpt_aniso`` loaded for every quad and idle cycle, not only for cube quads) is proved by ``sby:aniso_centre_load``, in four tasks of one lane each. The real ``cpt_aniso`` beside the mutated copy gives the same ``qa_valid`` and ``cube_pop`` in every cycle and, while ``qa_valid`` is high, the same U and V fields of the lane and the same slot, error, reference and context fields of the quad. That ``centre_load`` drives only the dividers, so the other lane fields of ``qa_data`` cannot differ, and that ``cpt_probe`` reads ``qa_data`` only while ``qa_valid`` is high, are read in the RTL.

m21 (the probe offset of a finished lane in ``cpt_probe``) is waived. It survives ``test_aniso.test_lane_counts_differ`` and ``test_masked_lanes.test_finished_lanes_fetch_nothing``, because a finished lane contributes nothing and reads no memory. The miter ``masked_lane`` proves that ``cpt_probe`` changes only the positions of a masked lane, but no proof follows them through ``cpt_addr``, the queues, ``cpt_tag`` and ``cpt_data`` to ``cpt_fmt``, which clears them. m57 (the width of the zeros above an 8-byte element in ``cpt_data``) is waived. It survives ``test_cache.test_cold_footprints_across_tile_corners`` and elaborates to the same logic by the width rules of the language, but no ``eqy`` proof of ``cpt_data`` (whole or cut to ``tx_data``) and no Yosys equivalence check finishes. The status column gives the attempts.

Interface rules and their checks
--------------------------------

The tables below take the rules of the interface specification that can be seen at the ports, section by section, and give the checks of each: a top-level test, a proof of ``formal/`` or a concurrent assertion of a bound checker (named with its file under ``rtl/checkers``). "Every top-level test" means the comparison of each response with the model, the request driver and response monitor of ``dv/tests/cpt_tb.py``, the AR checks of the testbench memory (``dv/tests/axi_memory.py``) or the port check that ``m_axi_rready`` and ``s_apb_pready`` stay high from edge 4 after reset. The arithmetic of the Sampling sections is checked through the model in every test and listed in Top-level tests, so only its rules on memory reads appear here. A rule marked none has no check, and the row gives the reason.

Clock, reset, request and response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Lane l of a per-lane field is at bits [32l +: 32] and of a result at [64l +: 64], lane 0 top left to lane 3 bottom right
     - every top-level test, with the lane order through the implicit derivatives of quad requests (``test_textures.test_checkerboard_random``); ``a_implicit_pairs`` (``cpt_req_chk.sv``)
     - test, assertion
   * - A result lane holds R, G, B and A as fp16 from bit 0
     - every top-level test, ``test_textures.test_formats``
     - test
   * - A transfer happens at a rising edge at which valid and ready are both high
     - every top-level test
     - test
   * - ``req_valid`` may be raised at any time and the request fields are held until the transfer
     - every top-level test (idle request fields carry noise), ``test_reset.test_reset_release_every_port`` (a request offered before ``rst_n`` rises); ``a_req_hold`` (``cpt_req_chk.sv``) holds the testbench to the rule
     - test, assertion
   * - ``resp_valid`` and the response fields stay stable until the transfer
     - every top-level test (a change or a drop while stalled fails), ``test_cache.test_output_backpressure``; ``a_resp_stable`` (``cpt_ret_chk.sv``)
     - test, assertion
   * - The block accepts one request per cycle when it has room
     - ``test_perf.test_hit_throughput``, ``test_full_queues.test_backpressure_every_queue_full``; ``a_ready_slot``, ``a_ready_credit`` (``cpt_req_chk.sv``), ``a_accept_slot_free`` (``cpt_top_formal_chk.sv``); ``cpt_req:prove``
     - test, assertion, proof
   * - ``resp_tag`` is the tag of the request
     - every top-level test; ``a_response_order`` (``cpt_top_formal_chk.sv``); ``cpt_ret:prove``
     - test, assertion, proof
   * - ``resp_error`` marks a failed request, whose ``resp_data`` is zero
     - ``test_errors.test_descriptor_checks``, ``test_errors.test_fill_errors``; ``a_error_zero`` (``cpt_ret_chk.sv``)
     - test, assertion
   * - All ports are synchronous to ``clk`` at 400 MHz
     - none in simulation. The clock is a timing figure of ``make synth`` and ``make pnr`` (implementation chapter)
     - none

AXI4 read master
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - ``m_axi_arsize`` is 5, ``m_axi_arburst`` INCR, ``m_axi_arlock`` 0, ``m_axi_arcache`` 4'b0010 and ``m_axi_arprot`` 3'b000
     - every top-level test; ``a_ar_fixed`` (``cpt_axi_chk.sv``)
     - test, assertion
   * - IDs 0 to 95 are fills of 64 bytes in 2 beats, 96 to 111 texture descriptor reads of 64 bytes in 2 beats, and 112 to 127 sampler descriptor reads of 32 bytes in 1 beat
     - every top-level test (ID range, ``m_axi_arlen`` and alignment per ID), the ID table check by address of the descriptor tests (Descriptors, registers, invalidation and reset); ``a_ar_shape`` (``cpt_axi_chk.sv``)
     - test, assertion
   * - At most one read is outstanding per ID
     - every top-level test; ``a_ar_no_reuse`` (``cpt_axi_chk.sv``); ``cpt_fill:prove``
     - test, assertion, proof
   * - All 128 IDs can be outstanding at once
     - ``test_descriptors.test_all_ids_outstanding``
     - test
   * - Descriptor reads take priority over fills on the AR channel
     - ``test_interface_rules.test_descriptor_read_ahead_of_waiting_fills``, which holds ``m_axi_arready`` low behind waiting fills; ``a_desc_first`` (``cpt_axi_chk.sv``) at the requests into ``cpt_axi``; ``cpt_fill:prove`` and ``cpt_fill:desc``
     - test, assertion, proof
   * - An address offered on AR stays offered, unchanged, until ``m_axi_arready`` takes it (AXI4)
     - ``test_interface_rules.test_ar_offer_held_until_taken``; ``a_ar_stable`` (``cpt_axi_chk.sv``)
     - test, assertion
   * - Reads with different IDs may complete in any order and their beats may interleave
     - ``test_cache.test_axi_backpressure_and_interleave``, ``test_interface_rules.test_fills_only_read_lines``, ``test_mix.test_random_mix``
     - test
   * - The first beat of a burst carries the lower 32 bytes
     - every top-level test
     - test
   * - SLVERR and DECERR are errors
     - ``test_errors.test_descriptor_read_errors``, ``test_errors.test_fill_errors``
     - test
   * - OKAY and EXOKAY are treated alike
     - ``test_interface_rules.test_exokay_is_okay``
     - test
   * - ``m_axi_rready`` is always high out of reset
     - every top-level test, ``test_reset.test_reset_release_every_port``; ``a_rready_open`` (``cpt_axi_chk.sv``)
     - test, assertion

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - ``s_apb_pprot`` is ignored
     - ``test_interface_rules.test_refused_and_ignored_register_writes``
     - test
   * - ``s_apb_pready`` is always high out of reset, so every access completes in its first access cycle
     - every top-level test, ``test_reset.test_reset_release_every_port``; ``a_ready_open`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - Read data is the register value at the edge that ends the setup phase
     - ``a_read_data`` (``cpt_apb_regs_chk.sv``) on every read; ``test_interface_rules.test_error_event_beside_clear``
     - assertion, test
   * - A refused access has no effect and reads as zero
     - ``test_registers.test_register_access_rules``, ``test_interface_rules.test_refused_and_ignored_register_writes``; ``a_slverr``, ``a_refused_zero`` (``cpt_apb_regs_chk.sv``)
     - test, assertion

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Reset values of ID, TEX_BASE, SMP_BASE, INVALIDATE, STATUS, ERROR and PARAM0 to PARAM3
     - ``test_registers.test_register_reset_values``, ``test_interface_rules.test_reset_clears_registers_and_caches``
     - test
   * - TEX_BASE, SMP_BASE and PARAMk read back what was written, PARAMk bit 30 as zero
     - ``test_registers.test_register_access_rules``; ``a_tex_base``, ``a_smp_base``, ``a_param`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - INVALIDATE reads as zero, and its bits 0, 1 and 2 invalidate texture descriptors, sampler descriptors and texels
     - ``test_registers.test_register_access_rules``, the tests of ``test_invalidate``, ``test_interface_rules.test_memory_write_seen_after_invalidate``; ``a_invalidate`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - Bits of INVALIDATE above bit 2 are ignored
     - ``test_interface_rules.test_refused_and_ignored_register_writes``
     - test
   * - STATUS holds the quad slots in use in bits 7:0 and busy in bit 8
     - ``test_cache.test_slot_table_and_pending_queue_full``, ``test_full_queues.test_backpressure_every_queue_full``; ``a_read_data`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - ERROR bits are sticky and cleared by writing one
     - ``test_errors.test_descriptor_checks``, ``test_registers.test_register_access_rules``, ``test_interface_rules.test_refused_and_ignored_register_writes``
     - test
   * - An error event in the same cycle as a write-one-to-clear of its ERROR bit leaves the bit set
     - ``test_interface_rules.test_error_event_beside_clear``; ``a_read_data`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - PARAMk fields and probe-count rule bit
     - ``test_aniso.test_parameter_set_below_one_probe``, ``test_aniso.test_constant_colour_every_preset``
     - test
   * - An access is refused for an unmapped address (bits 1:0 not zero included), a write of a read-only register, strobes other than 4'b1111, or a PARAM write with a zero factor
     - ``test_registers.test_register_access_rules``, ``test_interface_rules.test_refused_and_ignored_register_writes``; ``a_slverr`` (``cpt_apb_regs_chk.sv``)
     - test, assertion
   * - The block never uses a half-written base or parameter set
     - ``test_invalidate.test_table_base_write_under_traffic``, ``test_invalidate.test_parameter_write_under_traffic``
     - test
   * - A table base must be 256-byte aligned
     - none. The register holds address bits 39:8, so no other base can be written
     - none
   * - Changing a base does not invalidate the descriptor caches
     - ``test_interface_rules.test_base_write_keeps_cached_descriptors``, ``test_invalidate.test_table_base_write_under_traffic``
     - test

Descriptors
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - A texture descriptor is read as 64 bytes at ``TEX_BASE * 256 + req_tex * 64``, a sampler descriptor as 32 bytes at ``SMP_BASE * 256 + req_smp * 32``
     - the ID table check by address of the descriptor tests, ``test_interface_rules.test_base_write_keeps_cached_descriptors``
     - test
   * - Descriptor fields as the tables lay them out
     - every top-level test, whose descriptors the model packs from their fields
     - test
   * - Widths and heights up to 16384 with up to 15 levels
     - ``test_interface_rules.test_largest_textures``, ``test_edges.test_large_textures``
     - test
   * - Reserved descriptor bits must be zero
     - none. It is a rule for software, and no test sets a reserved bit
     - none
   * - Descriptor checks, on every use including hits
     - ``test_errors.test_descriptor_checks``, ``test_cube.test_cube_descriptor_checks``
     - test
   * - 64 descriptors of each kind, fully associative on the 8-bit index
     - ``test_perf.test_d1_sixty_four_then_another``, ``test_perf.test_d1_alternating_indices``, ``test_descriptors.test_aliasing_indices_merged``
     - test
   * - A request queue of 16 quads, so at most 15 requests are accepted behind an oldest quad that waits for a descriptor read
     - ``test_descriptors.test_all_read_slots_busy``
     - test
   * - Quads leave the descriptor stage in request order, one per cycle, once both descriptors are present
     - ``cpt_desc:prove`` (bounded), ``cpt_desc_ready:ready``
     - proof
   * - Look-ups run ahead of the oldest quad and do not wait for the reads of earlier quads
     - ``test_descriptors.test_head_and_look_ahead_on_one_quad``, ``test_perf.test_descriptor_miss_run``
     - test
   * - A hit reads nothing, a look-up of an index being read merges onto that read, and a miss reads the index once
     - ``test_descriptors.test_aliasing_indices_merged``, ``test_cache.test_descriptor_miss_back_to_back``, ``test_interface_rules.test_refused_and_ignored_register_writes``
     - test
   * - A miss needs a free read slot of its kind (16 per kind) and waits with every later look-up while none is free, and a slot is freed when its quad leaves the descriptor stage
     - ``test_descriptors.test_all_read_slots_busy``; ``cpt_desc_cache:texture``, ``sampler`` (four slots)
     - test, proof
   * - A held index is never read again until it is replaced or invalidated
     - ``test_interface_rules.test_memory_write_seen_after_invalidate``, ``test_perf.test_d1_alternating_indices``
     - test
   * - A miss replaces an entry only when all 64 hold an index, and never the entry of the previous quad's index
     - ``test_perf.test_d1_sixty_four_then_another``
     - test
   * - A failed read gives an error to its quad and to every quad merged onto it, and a later look-up reads the index again
     - ``test_descriptors.test_failed_read_with_merged_quads``, ``test_errors.test_descriptor_read_errors``, ``test_interface_rules.test_quads_after_failed_read_not_merged``
     - test

Texture memory layout and reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Levels are stored in 4x4 tiles of elements of 4, 8 or 16 bytes at the stated address
     - every top-level test, ``test_placement.test_fills_per_placement``, ``test_interface_rules.test_fills_only_read_lines``, ``test_cache.test_cold_footprints_across_tile_corners``
     - test
   * - Addresses wrap modulo 2^40
     - ``test_edges.test_address_wrap``
     - test
   * - Channel layouts of the formats
     - ``test_textures.test_formats``, ``test_formats.test_random_formats_2d``
     - test
   * - A border texel and a texel with zero weight read no memory and cause no error (Texel coordinates, Weights)
     - ``test_interface_rules.test_fills_only_read_lines``, ``test_masked_lanes.test_finished_lanes_fetch_nothing``, ``test_border.test_border_colour_conversion``
     - test
   * - A cube footprint reads no texel outside the addressed level and the six faces (Folding)
     - ``test_interface_rules.test_fills_only_read_lines``
     - test
   * - An anisotropic lane takes one probe from the 1x1 level on, and the clamp to the last stored level keeps its count (Level of detail of Anisotropic filtering)
     - ``test_interface_rules.test_single_probe_at_1x1_level``
     - test

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Responses leave in the order the requests were accepted
     - every top-level test; ``a_response_order`` (``cpt_top_formal_chk.sv``); the path proofs (Latency and order of a quad)
     - test, assertion, proof
   * - A quad whose descriptor read is in flight waits with every later quad, and later quads are still looked up
     - ``test_descriptors.test_head_and_look_ahead_on_one_quad``, ``test_perf.test_descriptor_miss_run``
     - test
   * - Quads that use one index while its read is in flight are merged onto it, one read of the index at a time
     - ``test_descriptors.test_aliasing_indices_merged``, ``test_cache.test_descriptor_miss_back_to_back``
     - test
   * - Quads merged onto a failed read are a leading run, and a quad accepted after its last beat is never merged onto it
     - ``test_descriptors.test_failed_read_with_merged_quads``, ``test_interface_rules.test_quads_after_failed_read_not_merged``
     - test
   * - Descriptor invalidate while quads are in flight
     - ``test_invalidate.test_descriptor_invalidate_in_flight``, ``test_descriptor_read_in_flight_not_kept``, ``test_invalidate_between_miss_and_return``, ``test_invalidate_between_failed_read_and_head``
     - test
   * - Texel invalidate while quads and fills are in flight
     - ``test_invalidate.test_texel_invalidate_in_flight``, ``test_texel_fill_in_flight_not_kept``, ``test_invalidate_cube_and_block_quads_in_flight``
     - test
   * - Parameter set write while quads are in flight
     - ``test_invalidate.test_parameter_write_under_traffic``
     - test
   * - Table base write while quads are in flight
     - ``test_invalidate.test_table_base_write_under_traffic``, ``test_interface_rules.test_base_write_keeps_cached_descriptors``
     - test
   * - Two descriptors aliasing one buffer read the same bytes
     - ``test_cache.test_aliased_element_sizes``, and the descriptor tests whose textures share one texel image
     - test
   * - Fills returning in any order have no visible effect except timing
     - ``test_cache.test_axi_backpressure_and_interleave``, ``test_mix.test_random_mix``
     - test
   * - Memory written by another agent is seen only after an invalidate
     - ``test_interface_rules.test_memory_write_seen_after_invalidate`` and the invalidate rows above. A fill torn by a write is not exercised, because the testbench memory reads a burst whole when its address is taken
     - test
   * - A quad that looks up a line after its fill failed refetches it
     - ``test_errors.test_fill_errors``, ``test_errors.test_random_fill_errors``, ``test_placement.test_random_fill_errors_per_copy``
     - test

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Every accepted request gets exactly one response, and an error neither removes a request nor changes the order
     - every top-level test (a response with none outstanding fails, and so does a request left at the drain); ``a_response_open``, ``a_response_order``, ``a_response_progress`` (``cpt_top_formal_chk.sv``)
     - test, assertion
   * - A failed descriptor read sets ERROR bit 0 (texture) or 1 (sampler)
     - ``test_errors.test_descriptor_read_errors``, ``test_interface_rules.test_quads_after_failed_read_not_merged``
     - test
   * - A descriptor that fails a check gives an error response with zero data and sets ERROR bit 2 or 3
     - ``test_errors.test_descriptor_checks``, ``test_cube.test_cube_descriptor_checks``
     - test
   * - A failed fill gives an error response with zero data to every quad that reads a texel with non-zero weight from it, and sets ERROR bit 4
     - ``test_errors.test_fill_errors``, ``test_errors.test_random_fill_errors``, ``test_placement.test_fill_error_on_one_copy``, ``test_placement.test_random_fill_errors_per_copy``, ``test_fill_timing.test_pass_waits_for_fill_write``
     - test

Reset
~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - ``rst_n`` clears the block at once
     - ``test_reset.test_reset_mid_traffic``
     - test
   * - ``req_ready``, ``resp_valid``, ``m_axi_arvalid``, ``m_axi_rready`` and ``s_apb_pready`` are low while in reset
     - ``test_reset.test_reset_release_every_port``, ``test_reset.test_reset_mid_traffic``; ``a_reset_quiet`` (``cpt_axi_chk.sv``, ``cpt_apb_regs_chk.sv``, ``cpt_ret_chk.sv``), ``a_reset_closed`` (``cpt_req_chk.sv``)
     - test, assertion
   * - The ready outputs rise at edge 3 after ``rst_n`` rises, so the first transfer completes at edge 4
     - ``test_reset.test_reset_release_every_port``, ``test_macro_cases.test_reset_while_fills_return``
     - test
   * - A reset abandons every request in flight without a response and clears the descriptor caches, the texel cache and the registers
     - ``test_reset.test_reset_mid_traffic``, ``test_cube.test_cube_reset_mid_traffic``, ``test_interface_rules.test_reset_clears_registers_and_caches``, ``test_macro_cases.test_reset_while_fills_return``
     - test
   * - Descriptor reads in flight are abandoned and every index is read again at its first use
     - ``test_descriptors.test_reset_with_descriptor_reads_in_flight``
     - test
   * - RAM contents are never read before they are written
     - every top-level test from random initial state, ``make test-init-seeds``
     - test
   * - The AXI interconnect and memory must be reset together with the block
     - none. It is a rule for the system around the block, and the testbench memory is reset with it
     - none

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - A quad that hits responds 32 + (Nmax - 1) cycles after its request, in every mode, format, wrap and type
     - ``test_perf.test_hit_latency``, ``test_aniso_hit_latency``, ``test_format_hit_latency``, ``test_cube_hit_latency``, ``test_interface_rules.test_hit_timing_remaining_modes``
     - test
   * - Hitting quads issue back to back at one per Nmax cycles
     - ``test_perf.test_hit_throughput``, ``test_aniso_hit_throughput``, ``test_format_hit_throughput``, ``test_cube_hit_throughput``, ``test_interface_rules.test_hit_timing_remaining_modes``
     - test
   * - The same holds at wrap seams and at cube edges and corners
     - ``test_perf.test_seam_hits``, ``test_seam_sixteen_probes``, ``test_cube_hit_latency``, ``test_cube_format_hits``
     - test
   * - A quad that waits for a fill reads the line 4 edges after its last beat at the earliest and responds at edge 13 at the earliest, exactly at 13 for a single-probe quad with nothing older, a failed fill included
     - ``test_fill_timing.test_pass_waits_for_fill_write``, ``test_macro_cases.test_hit_under_miss_as_fill_lands``, the 4- and 13-edge bounds of the cache replay (``test_cache.test_long_random_stream_with_evictions``, ``test_errors.test_random_fill_errors``)
     - test
   * - A run of quads with N new descriptors of one kind waits about N / 16 memory latencies
     - ``test_perf.test_descriptor_miss_run`` (Limits of the checks)
     - test
   * - At least 0.9 quads per cycle on the streaming workload
     - ``test_perf.test_streaming_trilinear_throughput``, ``test_perf.test_streaming_trilinear_scanline_throughput``
     - test

Cache placement
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
     - Kind
   * - Tag bank groups by level, natural and corner placement, the set of a line, and a match on line address and element size
     - ``test_placement.test_fills_per_placement``, ``test_cache.test_four_ways_of_a_set``, ``test_cache.test_aliased_element_sizes``, ``test_cache.test_random_odd_sizes``
     - test
   * - A failed fill marks only its own copy of a line
     - ``test_placement.test_fill_error_on_one_copy``, ``test_placement.test_random_fill_errors_per_copy``, ``test_cube.test_cube_fill_error_per_copy``
     - test

Deliberate test bugs
--------------------

``dv/planted_bugs.tsv`` lists deliberate test bugs, each showing that a test catches the fault it was written for. A row gives the file, old and new text, the test, the assertions left out of the copy's checkers (``left_out``), the expected and the last result. ``python3 scripts/planted_bugs.py`` applies each row to its own copy of ``rtl/`` under ``build/planted``, runs its test there and fails when a result differs from the table (``--ids`` picks rows). A row is caught by the scoreboard, a bound assertion or the watchdog, and a build error, missing result or time limit is no catch. It runs outside CI.

.. list-table::
   :header-rows: 1

   * - Row
     - Bug
     - Test
     - Last result
   * - ``tag_without_element_class``
     - the tag compare of ``cpt_tag_bank`` leaves out the element class, so an RGBA16F lookup hits a line filled in the RGBA8 layout
     - ``test_cache.test_aliased_element_sizes``
     - caught by ``a_tx_texels`` of ``cpt_data_chk.sv`` at 946 ns
   * - ``tag_without_element_class_scoreboard``
     - the same with ``a_tx_texels`` left out
     - ``test_cache.test_aliased_element_sizes``
     - caught by the scoreboard, 19 responses differ, the first an RGBA8 quad (texture 1) at cycle 388, and no other assertion fails

The second row exists because a build with ``ASSERT=0`` still stops in the same checker. Both results were taken with ``python3 scripts/planted_bugs.py --make-args "RTL_COVERAGE=0 CXX_OPT=-O0 VERILATOR_OPTS="``, one row at a time, and the test passes on the design.

Limits of the checks
--------------------

Every known failing, waived or partial check is listed here with its reason. The README lists each in one line.

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
   * - Length approximation
     - ``test_arithmetic.test_length_within_stated_bound`` is a strict expected failure. Against the true length of random fp32 parts of every exponent the length lies within -1.1635% and +1.2129%, above the required 1.2%, because the coefficients that the specification takes from Feline alone overshoot by 1.2133% at b = 5a/32.
   * - 2D EWA error
     - The high-quality preset misses 0.02 except at maxProbes 16 with Gaussian probes under repeat and mirror and with bilinear probes under mirror. At maxProbes 4 under clamp to edge the high-efficiency preset with Gaussian probes and the custom ceiling-rule set miss 0.03. Feline itself misses in double precision, and each miss is a strict expected failure.
   * - Cube EWA error
     - The high-quality preset with bilinear probes misses 0.02 at corners (0.0207), cause not traced, a strict expected failure.
   * - Descriptor miss run
     - ``test_perf.test_descriptor_miss_run`` asserts ceil(quads / 16) memory latencies plus issue (480 cycles for 32 quads), which the look-ahead of 16 quads and 16 read slots per kind allows, so 32 quads take 446 cycles against the one latency plus issue (304 cycles) of the target and fail no check.
   * - Descriptor model
     - The model replaces the least recently used entry once 64 indices are held, one of the outcomes the specification allows, so read counts are exact only up to 64 distinct indices. Which quads merge onto a failed read depends on timing and is not modelled, so the tests accept any leading run of error responses.
   * - Descriptor victim
     - ``cpt_desc`` replaces by a not-recently-used approximation, so after its used bits clear an entry used two quads earlier can be replaced. The specification forbids only the entry of the previous quad.
   * - Descriptor read order
     - Texture reads go ahead of sampler reads on AR, so a sampler read's wait is bounded only because every read slot belongs to a quad in the request queue.
   * - Cache replay
     - The specification does not say that passes read in request order, so the replay bounds a pass's read by its own fills only and can accept a way reused before its holder read. It takes the four ways per set of the Cache placement section but accepts any free way as the victim, not only the way after the rotating pointer, because it keeps no pointers. Sets of a pass are replayed apart, so the bound one group of sets gives the others is the least over that group's outcomes. A refetch that another victim choice would avoid is no error.
   * - ``test_cube_fill_error_per_copy``
     - A quad that would raise the victim outcomes of its burst past 64, or whose miss could wait for a fill of its own burst, is left out and counted, to bound the run time. The last ``make test`` left out 7 of 96 quads for the first reason and none for the second.
   * - ``test_length`` case
     - The case texture repeats its grey every two levels, so in ``test_length.test_length_near_three_eighths`` an LOD off by about two levels gives a grey inside the expected range. Only the comparison with the model sees such an error there. The random tests read the level from the alpha code and do not share this limit.
   * - ``cpt_aniso`` testbench
     - An error quad is checked only for order, slot and flag, because the specification gives it no other field.
   * - ``cpt_data`` testbench
     - The ``tx_data`` element of a texel whose enable is clear is not specified, so only its ``tvalid`` bit is checked. A beat in the fill write stage when ``rst_n`` falls may or may not reach the banks, so the line is filled again before it is read.
   * - ``cpt_data_bank`` checker
     - ``a_read_decode`` states the read rule in the same form as the RTL, so it catches a change of the RTL but not a misreading of the rule that both share. The checker is in no formal file list, so no proof runs it, and ``cpt_data_line:prove`` states its column macro rule separately. Its cover point is not part of the coverage target.
   * - Feline ties
     - The widened LOD comes from log tables and the step length from a reciprocal table, as the specification states, so near a tie of the ceiling rule the two can take different branches. The model follows the same tables.
   * - R32F window
     - That the window cannot overflow rests on each lane's weights summing to at most 2^32, which a checker asserts and no proof covers. After cancellation a result can differ from the rounded exact sum in its last bit, because the specification's formula decides. Random stimulus rarely tells the extended float from the exact sum, so only ``test_r32f.test_r32f_sticky_after_cancellation`` and the -0 constants do.
   * - ``make test-long``
     - It writes into the result folders of ``make test``, so a ``make coverage-report`` after it reports the long lengths.
   * - ``make formal-long``
     - It is not run as a whole. It fails on ``cpt_tag_link:alloc``, whose induction step fails at depth 1 on the candidate list assertion, and on ``cpt_tag_link:alloc_bmc``, stopped by a 45-minute guard in step 3. Every other task of ``formal/long.txt`` passes when run alone with ``sby``.
   * - Formal sizes
     - Fill proofs run at four trackers and descriptor proofs at four read slots, because larger sizes do not close. The 20-cycle fill bound is for four trackers, and the bound at 96 is not proved.
   * - Bounded proofs
     - ``cpt_desc:prove``, ``cpt_probe:prove``, ``cpt_probe:progress``, ``cpt_addr:prove``, ``cpt_data:progress``, ``cpt_data:link`` and ``cpt_fill:desc`` are bounded, because ``abc pdr`` does not close the path proofs and the invariants for an induction (placing an item in a queue RAM, bounding the AR cycles of descriptor reads) are not written.
   * - Descriptor proofs
     - They cover the read slots, not the look-up results, which only simulation checks.
   * - Quad latency and progress
     - The hit-latency chain assumes, without proof, that a hitting pass finds its ``pend`` bits clear at the pending queue head. Progress with misses has no proved bound, only the 16,384-cycle guard, because no invariant ties reference counts to queued passes. The condition of ``cpt_tag_wait:bound`` is argued, not proved, and no checker asserts it.
   * - Request order
     - It is proved with a four-entry pending queue and bounded links, because no queue invariants are written.
   * - Mutant baseline
     - A test's unmutated result is taken from the test step when the results are newer than the sources, a check by file time only, so a result of other build options newer than the sources would be accepted.
   * - Mutant proofs
     - m21 and m57 are waived (Mutants). The proofs of m28, m66 and m90 rest on steps read in the RTL. A proof whose record matches is not rerun, so a tool rebuilt under the same version line goes unnoticed.
   * - Murphi models
     - The cycle model is cut down to run within five minutes, so a fill error at the fill write stage is checked only in simulation. The cache protocol chapter says what the models leave out.
