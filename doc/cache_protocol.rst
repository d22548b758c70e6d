Cache protocol
--------------

``cpt_tag`` keeps the tags and line state of the texel cache, looks up one pass per clock, allocates lines and fill trackers on a miss, issues fill requests to ``cpt_axi``, turns fill beats into data bank writes, and writes each resolved pass into the pending queue of ``cpt_data``. ``cpt_data`` reads a pass only when none of its lines is pending and then releases its references. This section gives the protocol between those parties, the timing of ``cpt_tag`` at its ports, and what the two Murphi models of the protocol checked.

Line state
~~~~~~~~~~

Each of the 512 lines has a 34-bit tag (the line address, byte address bits 39:6), three state bits and an 8-bit reference count. A line is numbered (tb * 16 + set) * 4 + way, where tb is its tag bank, and this is also its bit in ``line_pend`` and ``line_err`` and, as {tb, set, way}, its data bank row in its group (``fw_group`` = tb[2], ``fw_row`` = {tb[1:0], set, way}).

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
     - the edge of the last bank write of the fill
     - a fill is outstanding, ``cpt_data`` must not read the line
   * - ``err``
     - failed fill completion
     - allocation
     - the fill returned SLVERR or DECERR on either beat
   * - count
     - 1 at allocation, +1 per matching lookup
     - -1 per release
     - passes that hold the line

A lookup matches only a line with ``hit`` set whose tag equals the address, and takes a reference whether or not ``pend`` is set (hit under miss). A line is a victim only when its count is zero, ``pend`` is clear and no lane of the same pass matches it in the same cycle. These rules together guarantee that a line is never reallocated while a pass holds it or while its fill is outstanding, so a late beat never lands in a new owner. Because ``cpt_data`` reads a pass only after its lines' fills have completed, a line with ``pend`` set always has a count of at least one. The ``pend`` term of the victim rule is therefore implied by the count, and it is kept as a second guard (see the model findings below). The count cannot pass 193, because the pending queue holds at most 192 passes and the lookup stage one more, each holding a line once.

Lookup and allocation
~~~~~~~~~~~~~~~~~~~~~

A pass carries up to 32 line entries, one per lane and tag bank. Entries of one tag bank that name the same address and the same set share one lookup, and the lowest such lane owns the reference. The other lanes receive the owner's set and way with the release bit clear. Entries of a pass with ``PS_ERR`` set are ignored, and the pass goes through the lookup stage in its turn without lookups.

The pass at the lookup stage compares all of its unresolved owner entries in one cycle. Every match takes its reference at the edge that ends the cycle, so every hit of a pass is taken before or together with any allocation of that pass. Misses are allocated through four slots. Slot k serves tag banks k and k + 4 and allocates at most one line per cycle, so a tag bank allocates at most one line per cycle and four fills are allocated per cycle at most (``CPT_FILLS_PER_CYCLE``). Among the misses of its two tag banks that have an eligible victim, slot k takes the first in the order lane 0 bank k, lane 0 bank k + 4, lane 1 bank k, and so on to lane 3 bank k + 4. It allocates only if its tracker pool has a free tracker.

The victim in a set is the first eligible way in the order p, p + 1, p + 2, p + 3 (modulo 4), where p is the set's rotating pointer. After an allocation the pointer is the victim plus one. Pointers reset to zero, so an empty set fills ways 0, 1, 2 and 3 in turn. The victim receives the tag, ``hit`` = 1, ``pend`` = 1, ``err`` = 0 and count 1.

Tracker pool k holds the 24 trackers whose number is k modulo 4, and a slot takes the lowest free tracker of its pool. The tracker number is the AXI ID of the fill. A tracker records the line's {tb, set, way} and its address and stays busy until the last beat of its fill has been written.

A pass whose entries are not all resolved stays at the lookup stage with the lines it has already taken, and its remaining entries look up again in the next cycle. A pass with n misses in one tag bank therefore spends at least n cycles there. It also stays while ``cpt_tag`` holds no pending-queue credit. A pass needs at most four lines of one set, so it never waits on itself. Every way it waits for is held by an older pass, which ``cpt_data`` drains while memory answers.

Fills
~~~~~

A tracker waits to issue from the edge of its allocation. The fill request register is loaded when it is empty or accepted, with the lowest-numbered waiting tracker above the one granted last, or failing that the lowest-numbered waiting tracker. ``cpt_axi`` issues descriptor reads ahead of fills, so ``fr_ready`` may stay low for some cycles.

A beat arriving on ``fb_*`` in cycle c is written to the data banks through ``fw_*`` in cycle c + 1. ``cpt_data`` writes its banks at the edge that ends that cycle. At the same edge the last beat clears ``pend``, frees the tracker, and, when either beat carried an error, sets ``err`` and clears ``hit``. ``line_pend`` and ``line_err`` are flop outputs, so ``cpt_data`` sees ``pend`` clear from cycle c + 2, after the data is in the banks. ``err_fill`` is high for cycle c + 2 when the fill failed. Passes that hold a failed line read it and flag their quad, and a later lookup misses and allocates another way.

Releases and invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~

``cpt_data`` releases a pass after reading it, one bit per owner entry on ``rel_valid`` with the entry's {set, way} on ``rel_setway``. A count that is raised by a lookup and lowered by a release in the same cycle is left unchanged. A release never targets a count of zero. A line released to zero in a cycle becomes a victim candidate in the next cycle.

``inv_texel`` is a one-cycle pulse. At the edge that ends its cycle every ``hit`` bit is cleared except on the lines allocated in that cycle, whose fills are requested later. ``pend``, ``err``, counts and trackers are unchanged. A fill in flight completes for the passes that hold its line, and a later lookup of the same address allocates a second way.

Reset clears ``hit``, ``pend``, ``err``, counts, victim pointers, trackers, the input buffer, the held entries and the credits, and sets the credits to 192. Tags and tracker addresses are not reset and are never used before they are written. Reset abandons every fill in flight, so the AXI interconnect and memory must be reset with the block.

Pipeline
~~~~~~~~

A pass is accepted into a two-entry input buffer. In the cycle of its arrival the owner lanes and one-hot set selects of its entries are computed from ``ps_data`` and stored with it. The head of the buffer is the pass at the lookup stage. In one cycle it reads the four ways of each entry's set from the tag and state flops, compares the tags, chooses victims and trackers, and updates the tags, state, counts, pointers and trackers at the edge. The next pass reads the updated flops in the following cycle, so no bypass is needed. A pass that completes is written to the pending-queue register at that edge and ``pd_valid`` is high in the next cycle.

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
     - 512, 512
     - ``pend`` and ``err`` of every line, from flops.
   * - ``rel_valid``, ``rel_setway``
     - in
     - 32, 192
     - Release of entry lane * 8 + tb, with its {set, way} at bits (lane * 8 + tb) * 6 +: 6.
   * - ``fr_valid``, ``fr_ready``, ``fr_id``, ``fr_line``
     - out, in, out, out
     - 1, 1, 7, 34
     - Fill request from flops, held until accepted. ``fr_id`` is the tracker number.
   * - ``fb_valid``, ``fb_id``, ``fb_data``, ``fb_err``, ``fb_last``
     - in
     - 1, 7, 256, 1, 1
     - Fill beat, always accepted. Each ID returns two beats in order, and IDs interleave in any order. The beat with ``fb_last`` = 0 carries line bytes 0 to 31.
   * - ``fw_valid``, ``fw_group``, ``fw_half``, ``fw_row``, ``fw_data``
     - out
     - 1, 1, 1, 8, 256
     - Data bank write from flops, one cycle after the beat. ``fw_half`` is the beat's ``fb_last``, and ``fw_data[64k +: 64]`` is word 4 * ``fw_half`` + k of the line.
   * - ``inv_texel``
     - in
     - 1
     - Texel invalidate pulse.
   * - ``err_fill``
     - out
     - 1
     - One-cycle pulse in the cycle after the last bank write of a failed fill.

In ``pd_data`` the slot, error, quad and pass flags, bank entries, texel map and sideband are copied from the pass. Each PL entry has the valid bit of its line entry (clear for an error pass), the entry's set and the resolved way. The release bit of an entry is set only for owner entries. A beat whose ID is not an allocated tracker violates the protocol. It is dropped and the bound checker flags it.

Murphi models
~~~~~~~~~~~~~

The protocol was model-checked with Rumur before the RTL was written, at the smallest sizes at which requests collide. ``model/murphi/run.sh`` installs Rumur when it is missing, generates and compiles both verifiers (``cc -O2 -mcx16``), runs each with a limit of five minutes, and fails on a violation, a deadlock, a time-out or a missing tool. ``make model`` calls it. Idle fields are undefined after every step, so equal states compare equal.

The message model (``fill_protocol.m``) has one set of two ways, three line addresses, two trackers, two lanes, a pending queue of two passes, a release channel of one pass and one invalidate. Ways, addresses and trackers are scalarsets. Lookups, allocations, fill requests, beats on any outstanding ID with or without an error, pending-queue reads, releases and the invalidate are separate events that interleave freely. A message that its receiver's state does not expect is an error: a beat for a free tracker or for a line without ``pend``, a request on an ID with a read outstanding, a release of a count of zero.

The cycle model (``tag_pipeline.m``) fires one rule per clock and contains the input buffer with its registered ready, the lookup stage with its held entries, the victim pointer, the lowest-free tracker choice, the round-robin request register with ``fr_ready``, the beat register, the pending queue with ``cpt_data``'s read and release, the credits and the invalidate, with no other stall or bypass. Its size is one tag bank with one set of two ways, two line addresses, two trackers, two lanes, an input buffer of two passes and a pending queue of one pass.

Both models check the following.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - Every count equals the number of references held by passes, and a held line keeps its tag. ``pend`` is set exactly while one busy tracker fills the line, and a pending line is referenced. A failed line never hits, and no two hitting ways share an address.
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
   * - ``fill_protocol.m``
     - 1,595,801
     - 116 s
   * - ``tag_pipeline.m``
     - 805,822
     - 122 s

Times are for two threads on the shared development machine.

The cycle model was cut down to stay within five minutes. It leaves out the following.

- Other tag banks and slots. Each tag bank allocates at most one line per cycle and tag banks share only the completion of the pass and the credits, so one bank covers every meeting of requests on one set. The four tracker pools and the slot priority are covered by the bound checker and the unit testbench.
- A pending queue deeper than one pass. With a queue of two passes the model needed 4,021,454 states and six minutes. Two references to one line still meet, one from the queued pass and one from the pass at the lookup stage.
- A third line address. With three addresses and a queue of one pass the model had not finished after five minutes. Eviction with three addresses is covered by the message model.
- The pending-queue write register of ``cpt_tag`` and the release delay of ``cpt_data``. In the model ``cpt_data`` may read a pass in the cycle after its lookup completes and releases at the edge of its read, one cycle earlier than the RTL in each case, which makes the data and ownership checks stricter.
- A pass with one line on one lane, which behaves like a two-lane pass naming one line.
- More than one invalidate, errors during the drain check, and reset.

Rumur's liveness check did not finish on the cycle model in a useful time, so its deadlock check is the bounded-progress invariant above.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

Each counterexample below came from a design alternative that was run through the cycle model before the rule in this section was chosen. Each is a directed test of the ``cpt_tag`` unit testbench, given as stimulus and expected outcome.

.. list-table::
   :header-rows: 1

   * - Counterexample (state sequence)
     - Decision
     - Directed test: stimulus and expected outcome
   * - Victim may be a line that another lane of the same pass matches. Line A sits in way w with count zero. A pass names A on one lane and B on another lane of the same tag bank and set. The first lane matches w while the second lane's miss also picks w, so both lanes resolve to w, w is refilled with B, and the count no longer equals the references held.
     - The victim excludes every way matched by a lane of the same pass in that cycle.
     - Fill four lines into one set so that the victim pointer returns to way 0, which holds A, and release them all. Send one pass with A on lane 0 and B on lane 1 of that tag bank and set. Expected: lane 0 resolves to way 0, lane 1 to way 1, one fill request (for B), count 1 on ways 0 and 1.
   * - ``pend`` cleared when the last beat is captured. The last beat arrives in cycle c and ``pend`` clears at the edge ending c, one edge before the bank write. ``cpt_data`` issues the head pass in cycle c + 1 and reads a half that is not yet written.
     - ``pend`` clears at the edge of the last bank write.
     - One miss, then the two beats in cycles c - 1 and c. Expected: ``fw_valid`` with ``fw_half`` = 1 in cycle c + 1, ``line_pend`` of the line high through cycle c + 1 and low from cycle c + 2.
   * - A lookup ignores lines with ``pend`` set. A pass allocates A. A second pass names A before the fill returns, misses, and allocates a second way with the same tag, so two hitting ways hold one address.
     - A match takes a reference whether or not ``pend`` is set.
     - Two passes naming A back to back with ``fb`` idle. Expected: one fill request, both passes resolve to the same way, count 2.
   * - The invalidate spares lines whose fill has not yet been requested. A is allocated, its request waits for ``fr_ready``, and the request is accepted in the cycle of the ``inv_texel`` pulse. A keeps ``hit`` although its data was requested before the invalidate took effect, and a pass accepted afterwards hits it.
     - Only lines allocated in the invalidate cycle keep ``hit``. Their requests leave at least two cycles later.
     - Allocate A with ``fr_ready`` low, then raise ``fr_ready`` in the cycle of ``inv_texel``. Then send a pass naming A. Expected: a miss, a second way and a second fill request. Also: a pass whose miss on C is allocated in the ``inv_texel`` cycle, followed by a pass naming C. Expected: a hit on the allocated way and no second request.
   * - Only one of a lookup increment and a release decrement applies in a cycle. A pass holds A and is released in the cycle in which the next pass hits A, the count keeps the old value, and it later drops to zero while a pass still holds A.
     - Both apply in the same cycle.
     - Hold A with count 1, send a pass naming A whose lookup cycle carries the release of A. Expected: count 1 afterwards, and the line is not reallocated until the second release.
   * - The tracker is freed at the first beat. The first beat of tracker t frees it, and the second beat then finds a free tracker, or a new miss reuses t while its read is still outstanding.
     - A tracker stays busy until the edge of its last bank write.
     - One miss on tracker t, its first beat, then a miss in the same pool before the last beat. Expected: the second miss gets a different tracker, and the last beat of t still writes the first line and clears its ``pend``.
   * - Message model without the ``pend`` term in the victim rule. No violation: ``pend`` already implies a non-zero count, because passes are read only after their fills complete.
     - The term is kept, and the checker asserts that no pending line has a count of zero.
     - No directed test. Covered by the bound checker.

The first version of the cycle model's drain check reported the fully drained state as a deadlock, because in drain mode it had no successor but itself. The model now leaves drain mode once idle. This was an error in the model, not in the protocol.

Decisions that go beyond the architecture and should be stated in the specification:

- Lanes share a lookup only when both address and set are equal, because two descriptors aliasing one buffer can place one address in two sets.
- One allocation per tag bank and cycle through four slots, the slot priority, tracker pools by tracker number modulo 4, the rotating victim pointer and the round-robin request order, as given above. The testbench needs them to predict ``fr_id`` and the resolved ways.
- A beat for an unallocated tracker is dropped.
- ``err_fill`` is high in the cycle after the last bank write of a failed fill.

Bound checker
~~~~~~~~~~~~~

``rtl/checkers/cpt_tag_chk.sv`` is bound into ``cpt_tag``. It asserts that ``ps_data`` and ``fr_*`` stay stable while waiting, that ``ps_ready`` is low only while two passes are held, that every beat names a busy tracker with its two beats in order, that a victim has count zero, ``pend`` clear and no match in its pass, that no count passes 193, that no release targets a count of zero and releases of one cycle name distinct lines, that no pending line has a count of zero, that ``pend`` clears only at the edge of the line's last bank write, that no tracker is allocated while busy, that the credits never exceed 192, that passes leave in arrival order, and that ports are closed during reset.
