Design review
=============

The plan was reviewed twice before and during design. Reviewers who had no part in it worked concrete cases through it (operations meeting on one state, full queues, errors and resets in mid-operation) and recomputed its budgets. Every fault that could be shown with a failing case is listed here with the fix and the test or run that covers it. Tests are named as ``module.test`` under ``dv/tests``.

First review
------------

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
     - ``test_registers.test_register_access_rules`` (zero factor) and ``test_errors.test_descriptor_checks`` (reserved codes). The probe-count clamp comes with the Feline setup and has no test yet.
   * - ``rst_n`` rises and the synchroniser releases the internal reset two cycles later. ``req_ready`` and ``PREADY``, forced low only while ``rst_n`` is low, accept a transfer that the logic, still in synchronised reset, drops.
     - moderate
     - Every ready and valid comes from a flop cleared by the synchronised reset, and the specification gives the edge at which each port opens.
     - ``test_reset.test_reset_release_every_port``, ``test_reset.test_reset_mid_traffic``
   * - A 64x64 texture with one level and derivatives (13,0) and (12,5) passes the last stored level, and taking one probe there switches anisotropy off.
     - serious
     - The single-probe rule compares the LOD with the 1x1 level, and clamping to the last stored level is a separate step that keeps the probe count.
     - Comes with the Feline setup. No test yet.
   * - A probe cycle split into two passes reads one bank twice for different lines, and the second read overwrites the texels of the first.
     - serious
     - Each pass carries the texel map entries it serves and ``cpt_data`` gathers them into a per-texel assembly register.
     - ``test_textures.test_wrap_seams_non_tile_multiple``, ``test_perf.test_seam_pass_cost``. The cube-edge part comes with cube maps.
   * - Four cold lines of one footprint in four tag banks with the same set and way are written into one bank row, and three return another line's texels.
     - serious
     - The bank row is {tag bank, set, way}.
     - ``test_cache.test_cold_footprints_across_tile_corners``
   * - Bank conflicts break both timing targets for quads that hit everywhere (RGBA16F 1:1, the (16,0)/(0,1) 16-probe case, the (13,0)/(12,5) case).
     - serious
     - Each data bank has four read copies and each tag bank a lookup port per lane, so a hitting probe cycle is one pass in every format.
     - ``test_perf.test_hit_latency``, ``test_perf.test_hit_throughput`` in RGBA8 point, bilinear and trilinear. The other formats and the anisotropic cases come later.
   * - The quad and pass queues exceed the 4,096-bit flop limit.
     - moderate
     - Both are RAM-backed with a flop head and bypass.
     - ``test_perf.test_hit_latency``. The ``make synth`` memory check flagged the two-entry flop head of the pass queue (2 x 2,207 bits) as a memory. The head is two pipeline registers by design and is now written as two registers, which the check accepts. The full-size run has not completed yet.
   * - Three rounded weighted sums in ``cpt_filt`` overrun its 5-cycle budget.
     - moderate
     - One exact combined weight per texel and one rounding at the end.
     - ``test_perf.test_hit_latency``, ``test_constant.test_constant_colour_every_mode``, ``make synth`` timing of ``cpt_filt`` (not completed yet)

Second review
-------------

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
     - Not fixed. Serving any wrapped footprint in one pass would need a second lookup port per lane and tag bank and more bank read ports. The split and its cost are stated in the specification.
     - ``test_perf.test_seam_pass_cost`` measures the excess and the known-issues list carries it.
   * - An anisotropic cube probe 88 texels past a 64-texel face edge folds into the adjacent face outside its level.
     - serious
     - The specification clamps a probe and its texels to the adjacent face after one fold.
     - Comes with cube maps. No test yet.
   * - Cube derivatives by the quotient rule at 8-bit precision cancel to a value of about 10 texels where the true value is zero.
     - moderate
     - The specification evaluates the quotient-rule products and differences in fp32 and rounds only the resulting derivatives to setup precision.
     - Comes with cube maps. No test yet.
   * - A 40-bit table base written as two 32-bit halves, or a parameter set written field by field, is used half updated by a descriptor miss or a quad in flight.
     - serious
     - Each table base (address bits 39:8) and each parameter set is one 32-bit register, replaced whole in one cycle.
     - ``test_invalidate.test_table_base_write_under_traffic``, ``test_invalidate.test_parameter_write_under_traffic``
