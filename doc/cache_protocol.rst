Cache protocol
--------------

``cpt_tag`` keeps the tags and line state of the texel cache, looks up one pass per clock, allocates lines and fill trackers on a miss, issues fill requests to ``cpt_axi``, turns fill beats into data bank writes, and writes each resolved pass into the pending queue of ``cpt_data``. ``cpt_data`` writes fill beats into its data banks one cycle after ``cpt_tag`` sends them, reads a pass only when none of its lines is pending or still being written, and then releases its references. This section gives the protocol between those parties, the timing of ``cpt_tag`` at its ports, and what the two Murphi models of the protocol check.

Line state
~~~~~~~~~~

Each of the 512 lines has a 36-bit tag, three state bits and an 8-bit reference count. The tag is the line address (byte address bits 39:6, including ``line_x[0]`` and ``line_y[0]``) together with the element-size class of the pass that allocated the line (``PS_ECLASS``: 4, 8 or 16 bytes). A line is numbered (tb * 16 + set) * 4 + way, where tb is its tag bank ({group, tag bank in group}), and this is also its bit in ``line_pend`` and ``line_err``.

.. list-table::
   :header-rows: 1

   * - Field
     - Set by
     - Cleared by
     - Meaning
   * - ``hit``
     - allocation
     - texel invalidate, failed fill completion
     - a lookup may match the line
   * - ``pend``
     - allocation
     - the edge at which the last beat leaves ``cpt_tag`` on ``fw_*``
     - a fill is outstanding, ``cpt_data`` must not read the line
   * - ``err``
     - failed fill completion
     - allocation
     - the fill returned SLVERR or DECERR on either beat
   * - count
     - 1 at allocation, +1 per matching lookup
     - -1 per release
     - passes that hold the line

A lookup matches only a line with ``hit`` set whose stored address and class both equal those of the lookup, and takes a reference whether or not ``pend`` is set (hit under miss). Two descriptors that alias one buffer with different element sizes therefore hold separate lines, each filled and read with its own row layout. A line is a victim only when its count is zero, ``pend`` is clear and no lookup of the same pass matches it in the same cycle. These rules together guarantee that a line is never reallocated while a pass holds it or while its fill is outstanding, so a late beat never lands in a new owner. Because ``cpt_data`` reads a pass only after its lines' fills have been written, a line with ``pend`` set always has a count of at least one. The ``pend`` term of the victim rule is therefore implied by the count, and it is kept as a second guard. The count cannot pass 193, because the pending queue holds at most 192 passes and the lookup stage one more, each holding a line once.

Copies in several tag banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A footprint that ``cpt_addr`` places by corner looks up the line of corner k in tag bank k of its group, whatever the line's natural tag bank. One line address can therefore be held in several tag banks at once, and every copy is a line of its own to the protocol. Each copy is allocated by its own miss, has its own tracker and fill, its own ``hit``, ``pend`` and ``err`` bits and its own count, and is released by the passes that looked it up in that tag bank. A copy held in one tag bank never satisfies a lookup in another, so the first corner-placed lookup of a line that is resident only in its natural tag bank misses. A texel invalidate clears ``hit`` on every copy. A failed fill sets ``err`` on the copy it filled and leaves the other copies readable. Lines are never written by the block, so copies cannot disagree.

Lookup and allocation
~~~~~~~~~~~~~~~~~~~~~

A pass carries up to 32 line entries, one per lane and tag bank, and one element class for all of them. Entries of one tag bank that name the same address and the same set share one lookup, and the lowest such lane owns the reference. The other lanes receive the owner's set and way with the release bit clear. Entries of a pass with ``PS_ERR`` set are ignored, and the pass goes through the lookup stage in its turn without lookups.

The pass at the lookup stage compares all of its unresolved owner entries in one cycle. Every match takes its reference at the edge that ends the cycle, so every hit of a pass is taken before or together with any allocation of that pass.

Misses allocate from one shared pool of 96 fill trackers, at most four per cycle (``CPT_FILLS_PER_CYCLE``) and at most one per tag bank per cycle, so a set never needs two victims in one cycle. The rule is the following.

1. Each tag bank offers its unresolved owner miss of the lowest lane for which the set has an eligible victim.
2. The offering tag banks are ranked in tag bank order 0 to 7.
3. The offers of rank 0 to 3 take the lowest, second lowest, third lowest and fourth lowest free tracker, as far as free trackers exist. Offers beyond rank 3, or beyond the number of free trackers, wait for the next cycle.

Any tracker can serve any tag bank, so the number of fills in flight is limited only by the pool and never by the tag-bank columns that a stream touches. A pass with more than four misses, or with n misses in one tag bank, spends at least ceil(misses / 4), or n, cycles at the lookup stage.

The victim in a set is the first eligible way in the order p, p + 1, p + 2, p + 3 (modulo 4), where p is the set's rotating pointer. After an allocation the pointer is the victim plus one. Pointers reset to zero, so an empty set fills ways 0, 1, 2 and 3 in turn. The victim receives the address and class, ``hit`` = 1, ``pend`` = 1, ``err`` = 0 and count 1.

The tracker number is the AXI ID of the fill. A tracker records the line's {tb, set, way}, its address and its class, and stays busy until the last beat of its fill has left on ``fw_*``.

A pass whose entries are not all resolved stays at the lookup stage with the lines it has already taken, and its remaining entries look up again in the next cycle. It also stays while ``cpt_tag`` holds no pending-queue credit. A pass needs at most four lines of one set (one per lane), so it never waits on itself. Every way it waits for is held by an older pass, which ``cpt_data`` drains while memory answers, and every busy tracker completes once memory answers.

Fills
~~~~~

A tracker waits to issue from the edge of its allocation. The fill request register is loaded when it is empty or accepted, with the lowest-numbered waiting tracker above the one granted last, or failing that the lowest-numbered waiting tracker. ``cpt_axi`` issues descriptor reads ahead of fills, so ``fr_ready`` may stay low for some cycles.

A beat arriving on ``fb_*`` in cycle c is sent to ``cpt_data`` on ``fw_*`` in cycle c + 1. ``fw_tbank`` and ``fw_setway`` name the line, ``fw_beat`` is 0 for line bytes 0 to 31 and 1 for bytes 32 to 63, and ``fw_eclass`` is the class stored in the tracker. ``cpt_data`` writes the element rows that the beat carries into the two data banks of tag bank ``fw_tbank``, at row ``fw_setway``, in the row layout of the class. A beat of the 4-byte class carries two element rows of 128 bits, one for each data bank. A beat of the 8-byte or 16-byte class carries one element row of 256 bits, for the even data bank (beat 0) or the odd one (beat 1). The column placement within a row belongs to ``cpt_data``.

At the edge that ends cycle c + 1 the last beat clears ``pend``, frees the tracker, and, when either beat carried an error, sets ``err`` and clears ``hit``. ``line_pend`` and ``line_err`` are flop outputs, so ``cpt_data`` sees ``pend`` clear and ``err`` set from cycle c + 2. ``err_fill`` is high for cycle c + 2 when the fill failed. Passes that hold a failed line read it and flag their quad, and a later lookup misses and allocates another way.

``cpt_data`` loads each beat into a fill write stage at the edge that ends cycle c + 1 and writes it into the macros at the edge that ends cycle c + 2. The stage holds one copy of the write (row, column enables and data) per data bank, so no flop drives the write pins of more than one data bank, and a line is ready for reads one cycle after ``pend`` clears. ``cpt_data`` treats a line as pending while ``pend`` is set or while the line is in its fill write stage, so a pass that waits for the fill is issued in cycle c + 3 at the earliest and reads the banks at the edge that ends it. A read never meets a write of its own row in one cycle, so the read-during-write behaviour of the macros is never used. A failed fill is written in the same way, and the pass that reads it sees ``err`` (set since cycle c + 2) together with the bytes of both beats. A lookup in cycle c + 2 or later finds ``pend`` clear and hits, and its pass cannot reach the head of the pending queue before cycle c + 4, after the macros are written, so a quad that hits is never delayed. A lookup in cycle c + 1 still sees ``pend`` and takes its reference under the miss, but its pass reaches the head in cycle c + 3 at the earliest and is not delayed either. A pass looked up in cycle c or earlier waits at the head and is issued in cycle c + 3 at the earliest.

The way can be reallocated only when its count is zero, and a line with ``pend`` set always has a count of at least one. Its count therefore falls to zero only when a pass that holds it has been read and released, which happens after the fill write stage has written the macros, so the last beat of the old owner is always in the banks before the way is allocated again. A way allocated at the edge that ends cycle a also receives its first beat on ``fw_*`` in cycle a + 6 at the earliest (the tracker waits a cycle, then the fill request register, the AR register of ``cpt_axi``, at least one cycle of memory, the R register of ``cpt_axi`` and the beat register), so it can never meet the old owner's beat in the fill write stage. A texel invalidate leaves ``pend`` and counts alone, so a fill in flight at the invalidate completes through the stage in the same way for the passes that hold its line.

Releases and invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~

``cpt_data`` releases a pass after reading it, one bit per owner entry on ``rel_valid`` with the entry's {set, way} on ``rel_setway``. The release names a line in the tag bank of its entry, so a pass that holds two copies of one address releases each copy once. A pass issued in cycle i reads the banks at the edge that ends cycle i, its ``rel_valid`` bits are high in cycle i + 1, and the counts drop at the edge that ends that cycle. A pass that waited for a fill whose last beat arrived on ``fb_*`` in cycle c is therefore released in cycle c + 4 at the earliest. A count that is raised by a lookup and lowered by a release in the same cycle is left unchanged. A release never targets a count of zero. A line released to zero in a cycle becomes a victim candidate in the next cycle, so a way whose fill completed in cycle c can be allocated again in cycle c + 5 at the earliest.

``inv_texel`` is a one-cycle pulse. At the edge that ends its cycle every ``hit`` bit, on every copy, is cleared except on the lines allocated in that cycle, whose fills are requested later. ``pend``, ``err``, counts and trackers are unchanged. A fill in flight completes for the passes that hold its line, and a later lookup of the same address allocates a second way.

Reset clears ``hit``, ``pend``, ``err``, counts, victim pointers, trackers, the input buffer, the held entries and the credits, and sets the credits to 192. Tags and tracker fields are not reset and are never used before they are written. Reset abandons every fill in flight, so the AXI interconnect and memory must be reset with the block.

Pipeline
~~~~~~~~

A pass is accepted into a two-entry input buffer, held as two registers. In the cycle of its arrival the owner lanes and one-hot set selects of its entries are computed from ``ps_data`` and stored with it. The head of the buffer is the pass at the lookup stage. In one cycle it reads the four ways of each entry's set from the tag and state flops, compares the tags, chooses victims, offers and trackers, and updates the tags, state, counts, pointers and trackers at the edge. The four lowest free trackers are held in flops, formed one cycle ahead from the candidates left unused, the next free trackers behind them and a tracker freed by a last beat, so the allocation grant needs no search over the busy flops in the lookup cycle. The input buffer's read pointer has one copy per line entry, to keep its fanout off the tag compare. The next pass reads the updated flops in the following cycle, so no bypass is needed. A pass that completes is written to the pending-queue register at that edge and ``pd_valid`` is high in the next cycle.

The second buffer entry fills only while the head waits, and ``ps_ready`` is low only while both entries are full. ``ps_ready`` comes from a flop. It is low during reset and rises at the first edge after reset is released.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles from the edge at which the pass arrives to the edge at which ``pd_valid`` is sampled
   * - All entries hit, or the pass is an error pass, with a credit held
     - 2
   * - Misses allocated over n lookup cycles
     - n + 1
   * - No credit
     - the above plus the cycles without a credit

Passes leave in the order they arrived, one per clock when they hit.

Ports
~~~~~

All signals are sampled at the rising edge of ``clk``. ``rst_n`` is the block's synchronised reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - ``ps_valid``, ``ps_data``, ``ps_ready``
     - in, in, out
     - 1, ``PS_W``, 1
     - Pass from ``cpt_addr``, transferred when ``ps_valid`` and ``ps_ready`` are high. ``ps_data`` must stay stable while ``ps_valid`` waits.
   * - ``pd_valid``, ``pd_data``
     - out
     - 1, ``PD_W``
     - One pass per cycle into the pending queue, without backpressure, sent only while a credit is held.
   * - ``pd_credit``
     - in
     - 1
     - One pulse per pass that has left the pending queue. There are 192 credits after reset.
   * - ``line_pend``, ``line_err``
     - out
     - ``CPT_LINES``, ``CPT_LINES``
     - ``pend`` and ``err`` of every line, from flops.
   * - ``rel_valid``, ``rel_setway``
     - in
     - ``CPT_PASS_LINES``, ``CPT_PASS_LINES * CPT_SETWAY_W``
     - Release of entry lane * 8 + tb, with its {set, way} at bits (lane * 8 + tb) * 6 +: 6.
   * - ``fr_valid``, ``fr_ready``, ``fr_id``, ``fr_line``
     - out, in, out, out
     - 1, 1, ``CPT_TRK_W``, ``CPT_LINE_ADDR_W``
     - Fill request from flops, held until accepted. ``fr_id`` is the tracker number.
   * - ``fb_valid``, ``fb_id``, ``fb_data``, ``fb_err``, ``fb_last``
     - in
     - 1, ``CPT_AXI_ID_W``, ``CPT_AXI_DATA_W``, 1, 1
     - Fill beat, always accepted. Each ID returns two beats in order, and IDs interleave in any order. The beat with ``fb_last`` = 0 carries line bytes 0 to 31.
   * - ``fw_valid``, ``fw_tbank``, ``fw_setway``, ``fw_beat``, ``fw_eclass``, ``fw_data``
     - out
     - 1, ``CPT_TBANK_W``, ``CPT_SETWAY_W``, 1, ``CPT_ECLASS_W``, ``CPT_AXI_DATA_W``
     - Fill beat for ``cpt_data`` from flops, one cycle after the beat on ``fb_*``. ``cpt_data`` registers it and writes its banks one cycle later. ``fw_beat`` is the beat's ``fb_last`` and ``fw_data`` is the beat's data unchanged.
   * - ``inv_texel``
     - in
     - 1
     - Texel invalidate pulse.
   * - ``err_fill``
     - out
     - 1
     - One-cycle pulse in the cycle after the last beat of a failed fill leaves on ``fw_*``, which is the cycle in which ``cpt_data`` writes that beat.

In ``pd_data`` the slot, error and quad flags, the texel entries (``PD_TEX`` from ``PS_TEX``) and the sideband are copied from the pass. Each PL entry has the valid bit of its line entry (clear for an error pass), the entry's set and the resolved way. The release bit of an entry is set only for owner entries. A beat whose ID is not an allocated tracker violates the protocol. It is dropped and the bound checker flags it.

Murphi models
~~~~~~~~~~~~~

The protocol is model-checked with Rumur at the smallest sizes at which requests collide. ``model/murphi/run.sh`` installs Rumur when it is missing, generates and compiles both verifiers (``cc -O2 -mcx16``), runs each with a limit of five minutes, and fails on a violation, a deadlock, a time-out or a missing tool. ``make model`` calls it. Idle fields are undefined after every step, so equal states compare equal.

The message model (``fill_protocol.m``) is per line. It has one set of two ways, three line addresses, two trackers, two lanes, a pending queue of two passes, a release channel of one pass and one invalidate. Ways, addresses and trackers are scalarsets. Lookups, allocations, fill requests, beats on any outstanding ID with or without an error, pending-queue reads, releases and the invalidate are separate events that interleave freely. A message that its receiver's state does not expect is an error: a beat for a free tracker or for a line without ``pend``, a request on an ID with a read outstanding, a release of a count of zero. A copy of a line in another tag bank, and a line of the same address under another element class, are other lines to this model, with their own state, so the model covers them as it stands. A last beat writes the bank and clears ``pend`` in one event, so the fill write stage of ``cpt_data`` is checked only by the cycle model.

The cycle model (``tag_pipeline.m``) fires one rule per clock and contains the input buffer with its registered ready, the lookup stage with its held entries, the victim pointers, the shared tracker pool with the offer, rank and lowest-free rule, the round-robin request register with ``fr_ready``, the beat register, the fill write stage of ``cpt_data``, the pending queue with ``cpt_data``'s read and release, the credits and the invalidate, with no other stall or bypass. Its size is two tag banks of one set of two ways sharing two trackers, with two allocations per cycle, two line addresses, a pass of up to two entries in which entry k looks up tag bank k (so one address can be looked up in both tag banks, as a corner-placed footprint does), an input buffer of one pass and a pending queue of one pass.

Both models check the following.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - Every count equals the number of references held by passes, and a held line keeps its tag. ``pend`` is set exactly while one busy tracker fills the line, and a pending line is referenced. A failed line never hits, and no two hitting ways of one tag bank share an address. No tracker is allocated while busy.
   * - Data
     - Each bank half holds the address of the fill that last wrote it, and a pass whose line has ``err`` clear reads the line it looked up, never a later owner's. A lookup after an invalidate never hits a line whose fill was requested before it.
   * - Order
     - Passes leave the pending queue in arrival order.
   * - Deadlock
     - In the message model a state with no pass or fill in flight is reachable from every state (Rumur liveness). In the cycle model, once new passes stop and memory answers every cycle, something moves at least every six cycles until everything has drained. Moves are finite, so every pass completes.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Run time
     - Outcome
   * - ``fill_protocol.m``
     - 1,595,801
     - 188 s
     - no violation, liveness proved
   * - ``tag_pipeline.m``
     - 367,132
     - 242 s
     - no violation

Run times are for ``make model`` with two threads. With the fill write stage left out of the issue rule (``DATA_STAGE_WAIT`` false) the cycle model fails as the findings below state.

The cycle model is cut down to run within five minutes. It leaves out the following.

- Two lanes in one tag bank. Lane k looks up only tag bank k, so lanes never share a lookup and a pass never needs two lines of one set. The owner rule and the victim that skips a way matched by the same pass are therefore not covered here. The unit tests ``test_lanes_share_one_reference``, ``test_same_pass_victim`` and ``test_counterexample_victim_matched_by_pass`` and the checker assertion on victims cover them in simulation.
- More than two trackers and the limit of four allocations per cycle. With two tag banks an offer never has a rank above 1, so the limit never binds here, and only the shortage of free trackers stops an offer. ``test_four_allocations_per_cycle`` and ``test_tracker_exhaustion`` cover the rank rule at full size, and the checker asserts at most four allocations per cycle, each to its own tracker.
- The second way of tag bank 1, which is never a victim. Tag bank 0 keeps two ways, so the victim pointer and a pass waiting for a way are covered there.
- Fill errors (``FILL_ERRORS`` is false), because they multiply the states about fourfold. The message model covers errors on either beat for every line, but it writes the bank and clears ``pend`` in one event, so a failed fill that meets the fill write stage of ``cpt_data`` is checked by neither model. It is covered only in simulation, by ``test_fill_timing.test_pass_waits_for_fill_write`` (a pass waiting at the head while the last beat of a fill with SLVERR on beat 0 or beat 1 arrives), ``test_errors.test_fill_errors`` and the ``cpt_data`` bound checker. ``test_line_in_two_tag_banks`` covers an error on one copy.
- A second input buffer entry, a pending queue deeper than one pass and a third line address. A run with two buffer entries, two ways in both tag banks and fill errors does not finish in five minutes. The unit testbench checks ``ps_ready`` in every cycle against its model.
- The first beat in the fill write stage. Only the last beat of a fill passes through the stage in the model, and the first beat is written at the edge that ends its cycle on ``fw_*``, one edge earlier than in the RTL. The line is still pending then, so no read can see the difference, and the last beat, which clears ``pend``, is staged as in the RTL. With both beats staged the run takes 535,824 states and 1,263 s.
- The address in the beat register and the stage. Each beat's read address is checked against the line's tag when the beat is captured, and the bank half is written with the line's tag, which cannot change while the line is pending or held.
- The pending-queue write register of ``cpt_tag`` and the release delay of ``cpt_data``. In the model ``cpt_data`` may read a pass in the cycle after its lookup completes and releases at the edge of its read, one cycle earlier than the RTL in each case, which makes the data and ownership checks stricter.
- The element class, which is part of the line address to both models.
- More than one invalidate, errors during the drain check, and reset.

Rumur's liveness check does not finish on the cycle model in a useful time, so its deadlock check is the bounded-progress invariant above.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

Each counterexample below is what the cycle model finds for a design alternative to the rule of this section. Each is a directed test of the ``cpt_tag`` unit testbench, given as stimulus and expected outcome.

.. list-table::
   :header-rows: 1

   * - Counterexample (state sequence)
     - Decision
     - Directed test: stimulus and expected outcome
   * - Victim may be a line that another lane of the same pass matches. Line A sits in way w with count zero. A pass names A on one lane and B on another lane of the same tag bank and set. The first lane matches w while the second lane's miss also picks w, so both lanes resolve to w, w is refilled with B, and the count no longer equals the references held.
     - The victim excludes every way matched by a lane of the same pass in that cycle.
     - ``test_counterexample_victim_matched_by_pass``. Fill four lines into one set so that the victim pointer returns to way 0, which holds A, and release them all. Send one pass with A on lane 0 and B on lane 1 of that tag bank and set. Expected: lane 0 resolves to way 0, lane 1 to way 1, one fill request (for B), count 1 on ways 0 and 1.
   * - ``pend`` cleared when the last beat is captured. The last beat arrives in cycle c and ``pend`` clears at the edge ending c, one edge before it leaves on ``fw_*``. ``cpt_data`` issues the head pass in cycle c + 1 and reads a half that is not yet written.
     - ``pend`` clears at the edge at which the last beat leaves ``cpt_tag`` on ``fw_*``. With the fill write stage of ``cpt_data`` that edge comes one edge before the macros are written, which the row on that stage below covers.
     - ``test_counterexample_pend_clears_at_bank_write``. One miss, then the two beats in cycles c - 1 and c. Expected: ``fw_valid`` with ``fw_beat`` = 1 in cycle c + 1, ``line_pend`` of the line high through cycle c + 1 and low from cycle c + 2.
   * - A lookup ignores lines with ``pend`` set. A pass allocates A. A second pass names A before the fill returns, misses, and allocates a second way with the same tag, so two hitting ways hold one address.
     - A match takes a reference whether or not ``pend`` is set.
     - ``test_counterexample_hit_while_pending``. Two passes naming A back to back with ``fb`` idle. Expected: one fill request, both passes resolve to the same way, count 2.
   * - The invalidate spares lines whose fill has not yet been requested. A is allocated, its request waits for ``fr_ready``, and the request is accepted in the cycle of the ``inv_texel`` pulse. A keeps ``hit`` although its data was requested before the invalidate took effect, and a pass accepted afterwards hits it.
     - Only lines allocated in the invalidate cycle keep ``hit``. Their requests leave at least two cycles later.
     - ``test_counterexample_invalidate_with_request``. Allocate A with ``fr_ready`` low, then raise ``fr_ready`` in the cycle of ``inv_texel``. Then send a pass naming A. Expected: a miss, a second way and a second fill request. Also: a pass whose miss on C is allocated in the ``inv_texel`` cycle, followed by a pass naming C. Expected: a hit on the allocated way and no second request.
   * - Only one of a lookup increment and a release decrement applies in a cycle. A pass holds A and is released in the cycle in which the next pass hits A, the count keeps the old value, and it later drops to zero while a pass still holds A.
     - Both apply in the same cycle.
     - ``test_release_with_lookup``. Hold A with count 1, send a pass naming A whose lookup cycle carries the release of A. Expected: count 1 afterwards, and the line is not reallocated until the second release.
   * - The tracker is freed at the first beat. The first beat of tracker t frees it, and the second beat then finds a free tracker, or a new miss reuses t while its read is still outstanding.
     - A tracker stays busy until the edge at which its last beat leaves on ``fw_*``.
     - ``test_counterexample_tracker_busy_until_last_beat``. One miss on tracker 0, its first beat, then another miss before the last beat. Expected: the second miss gets tracker 1, and the last beat of tracker 0 still writes the first line and clears its ``pend``.
   * - ``cpt_data`` issues on ``pend`` alone, ignoring its fill write stage (``DATA_STAGE_WAIT`` false). A pass waits for line A. The last beat of A leaves the beat register in cycle c + 1 and clears ``pend``, the pass is issued in cycle c + 2 and reads the bank half that the stage writes only at the edge that ends that cycle. The cycle model stops at "read of an unwritten line" in the eighth clock after its start state.
     - A line whose beat is in the fill write stage counts as pending for that cycle.
     - ``test_fill_timing.test_pass_waits_for_fill_write``. One point quad misses and its pass waits at the head of the pending queue while the last R beat of its fill arrives, with good beats, with SLVERR on beat 0 and with SLVERR on beat 1. Expected: the model's response (the error flag and zero data after SLVERR), first valid 13 edges after the last R beat. ``a_issue_after_write`` and ``a_tx_texels`` of the ``cpt_data`` bound checker check the same rule in every top-level test that waits for a fill.
   * - Message model without the ``pend`` term in the victim rule. No violation: ``pend`` already implies a non-zero count, because passes are read only after their fills complete.
     - The term is kept, and the checker asserts that no pending line has a count of zero.
     - No directed test. The bound checker asserts it in every unit and top-level test.

The shared pool is checked against one design alternative.

.. list-table::
   :header-rows: 1

   * - Counterexample (state sequence)
     - Decision
     - Directed test: stimulus and expected outcome
   * - Every offer takes the lowest free tracker. From reset, one pass names address A in tag bank 0 and A in tag bank 1. Both tag banks miss and offer in the same cycle, both take tracker 0, and the cycle model stops at "tracker allocated twice" after two steps.
     - The offer of rank k takes the k-th lowest free tracker.
     - ``test_four_allocations_per_cycle``. One pass with a miss in each of the eight tag banks, then one pass naming one line in tag banks 0 to 3. Expected: trackers 0 to 3 for tag banks 0 to 3 in one cycle, 4 to 7 for tag banks 4 to 7 in the next, and trackers 8 to 11 for the four copies in one cycle.

Decisions that go beyond the architecture, which this chapter states as rules of ``cpt_tag``:

- Lanes share a lookup only when tag bank, address and set are equal, because two descriptors aliasing one buffer can place one address in two sets.
- The stored tag includes the element class, and a line of another class never hits.
- The allocation rule above (offer per tag bank, rank in tag bank order, k-th lowest free tracker), the rotating victim pointer and the round-robin request order. The ``cpt_tag`` unit testbench needs them to predict ``fr_id`` and the resolved ways.
- A beat for an unallocated tracker is dropped.
- ``err_fill`` is high in the cycle after the last beat of a failed fill leaves on ``fw_*``.

Bound checker
~~~~~~~~~~~~~

``rtl/checkers/cpt_tag_chk.sv`` is bound into ``cpt_tag``. It asserts that ``ps_data`` and ``fr_*`` stay stable while waiting, that ``ps_ready`` is low only while two passes are held, that every beat names a busy tracker with its two beats in order, that every bank write names a pending line, that a victim has count zero, ``pend`` clear and no match in its pass, that no count passes 193, that no release targets a count of zero and releases of one cycle name distinct lines, that no pending line has a count of zero, that ``pend`` clears only at the edge at which the line's last beat leaves on ``fw_*``, that at most four trackers are allocated per cycle, each to exactly one line and none while busy, that a tag bank allocates at most one line per cycle, that the number of busy trackers equals the number of pending lines, that the credits never exceed 192, that passes leave in arrival order, and that ports are closed during reset.
