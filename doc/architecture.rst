Capraia-TMU microarchitecture
=============================

Capraia-TMU is an in-order texture pipeline with a non-blocking texel cache. Quads enter at ``cpt_req``, are expanded into probe cycles by ``cpt_probe``, are served by the cache one probe cycle per clock, and leave ``cpt_ret`` in the order they arrived. Only AXI read data completes out of order, and it only fills cache lines. The tag lookup runs a full memory latency ahead of the data read: a deep pending queue between ``cpt_tag`` and ``cpt_data`` hides the miss latency, and every line that a queued pass will read stays pinned by a reference count.

.. code-block:: text

    req -> cpt_req -> [request queue] cpt_desc -> cpt_aniso -> [quad queue] cpt_probe -> cpt_addr -> [pass queue] -> cpt_tag
           192 slots   descriptor and            setup, LOD     probe cycles     coordinates,            tag banks, references,
                       sampler caches                                            placement, passes       96 fill trackers
                          |                                                                                  |
                          +------------------------ cpt_axi (AR arbiter, R routing, APB registers) <---------+ fills
                                                          | R beats, any order
                                                          v
    resp <- cpt_ret <- cpt_filt <- cpt_fmt <- cpt_data <- [pending queue, 192 passes]
            return     accumulate   32 texel    16 banks x 4 read copies, fill write,
            queue      and round    decoders    texel select, reference release

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Rate
     - Budget
   * - cpt_req
     - request intake, quad slot table (192 entries, in order), fine implicit derivatives
     - 1 quad/clk
     - 2
   * - cpt_cube
     - per lane cube face (chosen from the request port in the handshake cycle), the centre operands and the four face-space derivatives of every quad, beside ``cpt_req`` and ``cpt_desc``, into the cube queue (32 quads) that ``cpt_aniso`` reads at its stage 2
     - 1 quad/clk
     - (4, beside the path)
   * - cpt_desc
     - request queue, look-ahead over it, 64-entry fully associative texture and sampler descriptor caches, 16 read slots of each kind, checks
     - 1 quad/clk (hit)
     - 2
   * - cpt_aniso
     - per lane Feline setup (radii, probe count and widening, LOD, stepping vector, weight row), layer, projection of the cube centre
     - 1 quad/clk
     - 9
   * - cpt_probe
     - quad queue, probe sequencing with per-lane counts up to 16, probe positions and Feline weights, lane masks
     - 1 probe cycle/clk
     - 2
   * - cpt_addr
     - texel coordinates per level with wrapping and border, tiled line addresses, placement by line or corner, texel entries, pass queue
     - 1 probe cycle/clk
     - 5
   * - cpt_tag
     - 8 tag banks of 16 sets by 4 ways, lookup and update per pass, reference counts, fill trackers
     - 1 pass/clk
     - 2
   * - cpt_data
     - pending queue, 16 data banks with one read copy per lane, fill writes by column, texel select, reference release
     - 1 pass/clk
     - 2
   * - cpt_fmt
     - 32 two-stage texel decoders, border colour, depth compare, bilinear or Gaussian axis weights, combined weight per texel. The first stage takes every format to one 16-bit slot per channel, holding either a code with its width (2, 7, 8, 10 or 16 bits) and sign, decided from the format and registered beside it, or a finished fp16 value. The second stage has one normalizer per channel that every format shares. A BC channel value is taken as the nearer endpoint moved by a rounded share of the endpoint distance, so its divides by 7 and 5 do not wait for the selector. The compare sits in the second stage, beside the weight product, rather than ahead of the multipliers of cpt_filt.
     - 1 probe cycle/clk
     - 2
   * - cpt_filt
     - exact per-lane accumulation over all probes and one final rounding for the fp16 formats, with four fp16 channel accumulators per lane, and for R32F a 64-bit extended-float window per lane with a sticky bit and special-value flags, rounded once
     - 1 probe cycle/clk
     - 5
   * - cpt_ret
     - return queue, in-order response, slot release
     - 1 quad/clk
     - 1
   * - cpt_axi
     - AR arbitration (descriptor reads first), R routing by ID, APB register block
     - 1 AR, 1 R/clk
     - off path

The budgets sum to 32 cycles, the latency of a quad that hits everywhere, measured from the request handshake to ``resp_valid``. Every unit is built to its budget, and the top-level hit latency measured by ``make test`` (``test_perf.test_hit_latency``) is 32 cycles. A unit's count runs from the edge at which its input record arrives to the edge at which its output is sampled by the next unit. Every queue is bypassed when empty, so a queue adds no cycle on the hit path.

Records between units are flat vectors whose fields are named in ``rtl/include/cpt_rec.vh``. After ``cpt_desc`` a quad carries its own decoded copy of every descriptor and sampler field it still needs (the texture and sampler contexts), so nothing downstream reads the descriptor caches.

Work items
----------

A quad is one request of four lanes. A probe cycle is one probe position for each active lane, and a quad produces Nmax of them, Nmax being its largest lane probe count. Each lane's probe reads a 2x2 footprint in its level and, when blending, another in the next level, so a probe cycle names at most 32 texels. The texel cache serves a probe cycle in one cycle as one pass, whatever the footprints, so pass and probe cycle are the same work item and the pass queue holds one entry per probe cycle.

A pass carries a line entry for each lane and tag bank (valid, 34-bit line address, set) and a texel entry for each lane and texel (enable, tag bank, element-row parity and 32-bit column within the data row), followed by the probe cycle's filter sideband. ``cpt_tag`` resolves each line entry to a way and passes the texel entries on unchanged, so ``cpt_data`` finds every texel from its lane, tag bank, parity and column alone.

The pass queue keeps each pass in an entry of 2,049 bits instead of the 2,143 of the record and rebuilds the record at its head. The entry drops what the texel entries and the format give back: the valid bit of each line entry (a line entry is valid exactly when an enabled texel entry names its tag bank), the group bit of each texel entry (one bit per lane names the group of the fine level), the border flags (a border texel has no enable and keeps its flag in its parity bit) and the element class. The line addresses are kept whole. At a repeat seam the lines of one footprint can lie a whole level apart, and at a cube edge or corner on up to three faces a layer stride apart, so a shared base with short per-corner offsets would not cover every footprint, and rebuilding the addresses after the queue would need the multiply and adds of stages 4 and 5 of ``cpt_addr`` again.

Flow control
------------

No pipeline stalls as a whole. Each unit runs a fixed-latency pipeline and issues downstream only while it holds a credit for the queue at the next stall point.

.. list-table::
   :header-rows: 1

   * - Queue
     - Where
     - Depth
     - Credit holder
   * - Slot table
     - cpt_req
     - 192
     - the request port (``req_ready``)
   * - Request queue
     - cpt_desc input
     - 16
     - cpt_req (``req_ready`` needs a credit)
   * - Quad queue
     - cpt_probe input
     - 16
     - cpt_desc
   * - Pass queue
     - cpt_addr output
     - 8
     - cpt_probe (one credit per probe cycle)
   * - Pending queue
     - cpt_data input
     - 192
     - cpt_tag
   * - Return queue
     - cpt_ret
     - 16
     - cpt_data (taken when a quad's first pass issues)

The back end never stalls, because ``cpt_data`` issues a pass only when all its lines are present and a return credit is held. Every queue except the small flop ones is a ``cpt_fifo_ram``: a ``cpt_ram_1r1w`` body behind a two-entry flop head. A push enters the head directly when the RAM holds nothing older, even in the cycle in which a RAM word lands, so a queue that holds entries never presents a bubble and an empty queue costs one cycle from push to output.

Texel cache
-----------

The cache holds 32 KB in 512 lines of 64 bytes, in two groups by mip level parity. A trilinear probe reads one even and one odd level, so its two levels never compete for a tag bank or a data bank. Each group has 4 tag banks of 16 sets by 4 ways and 8 data banks.

A line is a 4x4 block of 4-byte elements, 4x2 of 8-byte elements or 2x2 of 16-byte BC blocks, so it has four element rows of 128 bits or two of 256 bits. Each tag bank owns two data banks, one for the even and one for the odd element rows of its lines. A data bank has 64 rows of 256 bits, row {set, way} holding one line. For 4-byte elements the even bank holds element rows 0 and 2 of the line (row 0 in bits 127:0) and the odd bank rows 1 and 3. For 8- and 16-byte elements the even bank holds element row 0 and the odd bank row 1. An element then sits in 32-bit column r[1] * 4 + c of its row for 4-byte elements (element row r, column c), 2c for 8-byte and 4c for 16-byte elements.

Placement
~~~~~~~~~

``cpt_addr`` places the lines of each lane and level. Natural placement puts a line in tag bank {ly[0], lx[0]} of its group, where (lx, ly) are its line coordinates. An interior 2x2 footprint then touches at most a 2x2 neighbourhood of lines in four distinct tag banks, and the two element rows that it reads from one line are adjacent, so they have opposite parity and come from the two data banks of that tag bank. The set is lx[4:1] ^ {ly[2:1], ly[4:3]} ^ level ^ layer[3:0]. The stored tag is the full line address plus the element-size class, because the row layout of a line depends on its element size.

A repeat seam on a level whose width or height is an odd number of lines or not a whole number of lines can put two lines of one footprint in one tag bank, or two rows of one line at equal parity (element rows 2 and 0 of a 3-row level, for example). ``cpt_addr`` detects this among the texels that are read (non-zero weight, not border) and places that lane's level by corner instead: the line of corner k (0 top left, 1 top right, 2 bottom left, 3 bottom right) goes to tag bank k of the group. Each corner then has a tag bank and two data banks of its own, and nothing can collide. The rule is exact and is stated in the specification, because it decides which lines are fetched.

A line can therefore be held in several tag banks at once. Lines are only read by the block, so the copies cannot disagree, an invalidate clears them all, and each copy is simply another line with its own fill and its own ``err`` bit. A hit is defined per placement, so the first corner-placed footprint after interior sampling misses in the corners whose lines are resident only in their natural tag banks. Seams are a small part of a texture, so copies cost little capacity.

Ports and copies
~~~~~~~~~~~~~~~~

A lane reads at most one line per tag bank and at most one row per data bank in a pass, and four lanes with disjoint footprints need up to 32 elements in one cycle. Each data bank is therefore kept as four identical copies, one read port per lane, each copy a 64 x 256-bit one-read one-write memory of four ``fakeregfile_64x64`` columns behind ``cpt_ram_1r1w``. Each tag bank has one lookup port per lane. With these ports a pass never meets a bank conflict, so there is no conflict replay on the hit path and a probe cycle whose lines are all present leaves ``cpt_data`` in one cycle.

A fill beat of 256 bits is written to all four copies through their write ports, by 64-bit column, so fills never block reads and no fill needs a read-modify-write. A 4-byte beat b carries element rows 2b and 2b + 1, which are written to columns 2b and 2b + 1 of the even and the odd data bank. An 8- or 16-byte beat b carries element row b, the whole row of data bank b. Each copy is built from four column wrappers of one ``fakeregfile_64x64`` each, and a column's enable drives its macro's write enable with the mask pins tied open. The beat arrives from ``cpt_tag`` on ``fw_*`` and is first loaded into a fill write stage, one per data bank (row, column enables and data), which writes the macros at the next edge. The stage of a bank loads only for a beat that writes that bank. ``cpt_tag`` clears ``pend`` at the edge that loads the last beat into the stage, so the macros are written one edge after ``pend`` clears. ``cpt_data`` therefore counts a line as pending while its ``pend`` bit is set or while one of its beats is in the fill write stage, and issues a pass only when none of its lines is pending, so a read never meets a write of its own row.

Each data bank, with its fill write stage, the read enable decode of its four copies and their sixteen column wrappers, is one module, ``cpt_data_bank``, which ``cpt_data`` instantiates once per tag bank and parity. Its tag bank and parity arrive on ports that ``cpt_data`` ties off, so the 16 banks are one module and layout takes one part for all of them.

In the read stage each lane reads, for every tag bank that one of its texels names, the row {set, way} of its line in the parity banks that its texels name. In the next cycle each lane's sixteen rows are first split by level: a lane's fine level is in one group and its coarse level in the other, so the eight rows of the fine level's group go to texels 0 to 3 and the other eight to texels 4 to 7. Every texel then picks its 256-bit row among the eight of its level by bank in the group and parity, and its element from its column, and 4- and 8-byte elements are zero-extended to 128 bits. The group of the fine level is taken from the enabled texel entries of the pass, which the checkers of ``cpt_addr`` and ``cpt_data`` hold to one group per level and opposite groups for the two levels.

Every line has ``hit``, ``pend`` and ``err`` bits and an 8-bit reference count. The protocol between lookups, fills, releases and invalidation is described in the cache protocol chapter, with what its Murphi models check.

Clamp to border
~~~~~~~~~~~~~~~

On a clamp-to-border axis ``cpt_addr_axis`` keeps the coordinate signed, clamped to [-1, 2) in normalised units and offset by one level size so that the product stays unsigned. A texel whose index falls outside the level reads nothing (no texel entry, no line) and sets its bit in ``SB_BFLAG``. ``cpt_fmt`` puts the border colour in its place with the texel's own weight.

Descriptor caches
-----------------

``cpt_desc`` keeps three positions in its request queue: the tail where ``cpt_req`` writes, the look-ahead pointer, and the head that hands quads to ``cpt_aniso``. The full records sit in a ``cpt_fifo_ram`` that only the head reads. Beside it, flops hold each queued quad's two indices and, once it has been looked up, its two look-up results. Each kind of descriptor has its own ``cpt_desc_cache``, which owns the look-ahead tags, the read slots and the descriptor rows, and the two advance together one quad per cycle.

The look-ahead is two stages. Stage A compares the next quad's index with the 64 look-ahead tags (index and valid bit in flops) and registers the match vector. Stage B decides. A match is a hit and records the entry. Otherwise the quad records the victim entry and the lowest free slot, the look-ahead tag of the victim is rewritten at once, and the slot is queued for its AR request. The victim is the lowest-numbered entry without a valid tag, or else the lowest-numbered entry whose used bit is clear. Every look-up sets the used bit of its entry, and when that would set all 64 the others are cleared. A quad waits in stage B while either kind needs a slot and none is free. A match vector registered in the cycle when stage B rewrites a tag is corrected for that write (the victim's bit is cleared, and set again when the two quads use one index), so stage A never sees a stale tag. An invalidate clears the tags and the match vector of its kind. A quad that meets an empty queue is compared in stage A in the cycle when ``cpt_req`` presents it, and is in stage B when it reaches the head, so the head issues it from stage B's result and a hit costs no cycle.

Descriptors are held in 80 rows per kind: 64 that back the entries and 16 that the slots write into. Each entry and each slot points at its own row, and the pointers always form a permutation. R beats are written into the row of their slot, by 256-bit column, as they arrive. When the quad that owns a slot leaves the head with a good read, the entry and the slot swap rows, which installs the descriptor without copying it. A failed read leaves the rows alone and clears the entry's head-side valid bit, so quads merged onto it see an error. A hit reads the entry's row. The rows are ``cpt_ram_1r1w`` arrays of 80 x 512 and 80 x 256 bits (``fakeregfile_128x64`` macros, eight and four). The write port takes beats and the read port takes the head, and the two never address one row in one cycle, because a slot's row is written only while its read is in flight and read only after it completes, and an entry's row is never written. A failed read also clears its entry's look-ahead tag when the last beat arrives, unless a later miss has taken the entry since.

Installs happen only at the head, in queue order. Every quad that recorded a hit on an entry is therefore ahead of any later miss that overwrites the entry, which makes any victim safe and lets the choice stay free in the specification. Texture AR requests are queued in allocation order and sent before sampler requests, through one output register, with the table address formed from the slot's index and the current base.

AXI and APB
-----------

The AR channel has one registered output stage, with a holding register for a descriptor read and another for a fill beside it, so the ready signals to ``cpt_desc`` and ``cpt_tag`` never depend on ``m_axi_arready``. Descriptor reads take priority over fills. A descriptor read is held in its own register and loaded into the output stage ahead of a fill that waits in the other, so it is issued after the address already on AR and ahead of every fill behind it. Fill IDs are the fill tracker numbers and descriptor IDs are 96 plus the texture slot or 112 plus the sampler slot, so the R channel is routed by ID alone and needs no reorder buffer. ``m_axi_rready`` is high out of reset because fills have their own bank write ports. The APB block completes every access in one cycle and drives one-cycle invalidate pulses to ``cpt_desc`` and ``cpt_tag``.

Numerics
--------

The Feline setup reduces the texel-space parts to 12-bit mantissas and works on 9-bit radius mantissas from the lengths on, as the specification defines them, and only the probe centre and the stepping vector are fp32. The parts keep 12 bits through the length, because 8-bit parts, truncated twice before the coefficients are applied, take the worst error of the length approximation from -1.116% to about -1.99%, where 12-bit parts give -1.164%. The diagonal sums are formed from 24-bit parts and only then reduced to 12 bits, because a sum that nearly cancels would otherwise carry the truncation of its parts into a much shorter vector. There is no divide. The ratio of the radii and the minor-to-major ratio come from one 256-entry reciprocal table, the LOD of the widened minor radius is formed in the log domain from the LOG2 table and a table of log2(2 / (N + 1)), and the stepping vector is the major derivative component, truncated to 8 significant bits, times a 16-bit step factor, a product that fp32 holds exactly. The step is in normalised units, so no division by the texture size is needed.

Every lane runs the same nine stages in ``cpt_aniso_lane`` and ``cpt_aniso_count``. Values that depend only on the parameter set and maxProbes (the thresholds of the ceiling rule, the log2 of the factors, the widened ratio and step factor of a clamped ceiling count) are formed once per quad in ``cpt_aniso`` while the lanes work on the radii.

The request fields that only pass through (slot, u, v, shadow reference and the descriptor copies) wait in a 32-row delay RAM (``cpt_aniso_delay``), which writes each quad's row from a write register one cycle after the quad arrives and reads it eight cycles after arrival from a read row counter that runs eight rows behind the write pointer, so the read never meets the row being written.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work per lane
   * - 1
     - derivatives, sizes and parameter set registered
   * - 2
     - texel-space products with the level 0 size, reduced to setup values, array layer
   * - 3
     - lengths of the x and y vectors, signed sums for the two diagonals
   * - 4
     - lengths of the diagonals, major vector, lengthFactor product
   * - 5
     - minor radius (smallest of four, raised to one texel), reciprocal and log2 lookups
   * - 6
     - major radius, ratio Z, linear ratios m / M and bf * m / M
   * - 7
     - probe count under either rule, widening or clamping, weight row, lengthFactor times one minus each linear ratio
   * - 8
     - step factor for the case that applies, log2 of the widened minor radius
   * - 9
     - LOD bias and clamps, level and blend, single probe at the 1x1 level, fp32 step components

Both probe-count rules are evaluated without division. Round to nearest reads the count and the widening test straight from the bits of 2Z - 512. The ceiling rule compares 128Z with the 17 multiples of blurFactor * aliasFactor, so its count is a thermometer code. The step factor of each widening case is one multiply of a value ready at stage 7 by a table entry of the count, and stage 8 selects among them.

The constant tables are generated by ``scripts/gen_tables.py`` and committed: LOG2 and the reciprocals (256 entries each), 2 / (N + 1), its log2, 1 / (N - 1) and the widened step factor (16 entries each), and the probe weights (61 rows of up to 9 columns, 9 bits each). ``cpt_probe`` indexes the weight table by the lane's row and floor((\|n\| + 1) / 2), and every row sums to exactly 256 over its probes, so the combined weights and ``cpt_filt`` need no change for anisotropic lanes.

Cube maps
---------

The face and the derivatives of a cube lane are needed by the second stage of ``cpt_aniso``, four cycles after the request handshake, and forming them takes four cycles of fp32 work (exact products, one exact difference rounded once, and the reciprocal-square scaling). They therefore cannot follow ``cpt_desc``, which is the first unit that knows the texture type. ``cpt_cube`` starts at the request handshake and works on every quad as if it were a cube, beside ``cpt_req`` and ``cpt_desc``, so it adds no cycle to the path. Each lane chooses its face from the request port in the handshake cycle and registers it at the same edge as the request registers of ``cpt_req``, so that stage 1 can select the operands of each numerator by the face and start its multiplies at once:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work per lane
   * - 1
     - request fields and the face registered with the handshake, the operands of Ns and Nt selected by the face, their four products P[i] * Q[k] for each derivative pair, exact
   * - 2
     - the two products of each numerator aligned and subtracted exactly, GQ table lookup of the lane's A
   * - 3
     - numerators normalised and their rounding increment found, reciprocal-square interpolation q
   * - 4
     - the rounded numerator times q, truncated to fp32 as D (the increment is added inside the multiply), degenerate lanes cleared, record pushed into the cube queue

The cube queue is a ``cpt_fifo_ram`` of 32 records of 916 bits (per lane: face, sc, tc, A and four derivatives, and the quad's slot). The logic of stage 4 drives the push at edge 4 with no register of its own, so the record is at the queue output from edge 4 on, which is the cycle in which the quad sits in stage 1 of ``cpt_aniso`` when no queue in front of it holds anything. The stage 2 logic of ``cpt_aniso`` reads it there and pops it at edge 5, and its checker compares the record's slot with the slot of the quad in stage 1. A degenerate lane is written with sc = tc = +0, A = 1.0 and four +0 derivatives, so the centre divider needs no flag and gives exactly 0.5. Quads never pass one another between the handshake and ``cpt_aniso``, and every accepted quad, cube or not and error or not, pushes exactly one record and pops it when it leaves stage 1 of ``cpt_aniso``, so the queue head always belongs to the quad in stage 1. A quad reaches stage 1 of ``cpt_aniso`` at least four cycles after its handshake, and at most the request queue (16), ``cpt_req`` and ``cpt_desc`` (4) and stage 1 hold quads whose records wait, so 32 records never overflow.

For a cube quad, stage 2 of ``cpt_aniso`` takes the four derivatives of the record in place of the request derivatives, the level 0 width as the face size, and the face as the layer. The centre (sc + A) / (2A) is rounded exactly by a divider that runs from stage 2 to stage 9 beside the Feline setup (``cpt_aniso_centre``: sc aligned to A and added exactly with a sticky bit, the sum normalised, 28 iterations of a carry-save radix-2 SRT recurrence over five stages, and a final stage that finds the sign and exactness of the remainder without a carry chain and rounds one of the two quotient candidates), and the face coordinates s and t replace u and v in the quad record. ``cpt_probe`` places probes in face coordinates without change. ``cpt_addr`` folds each probe once onto a face and each texel that leaves the probe's face onto the adjacent face by the cube edge table, and it forms the line address of every texel from its own face, so a footprint reads up to three faces. Lines from different faces can share a tag bank, and such a footprint is placed by corner like a repeat seam, so cube edges and corners keep the hit latency and rate.

The fold and the per-texel addresses fit the five cycles of ``cpt_addr`` because its first stage works on the probe record straight from the output register of ``cpt_probe``:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work per lane
   * - 1
     - fp32 to fixed point, depth past the face, fold decision, reciprocal table entries of both depths
   * - 2
     - reciprocal interpolation, along-edge product in two halves, adjacent face of the fold
   * - 3
     - along-edge sum and clamp of the fold, product with the level sizes, edge table lookup for the probe's face, texel indices and fractions
   * - 4
     - wrapping of the texel indices, texel fold, tile row and line offset, tile row times lines per row plus the level base
   * - 5
     - face offset (face times layer stride), set, placement, pass queue push

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Implementation
   * - Data banks
     - 16 x 64 x 256, four read copies
     - 256 ``fakeregfile_64x64`` behind ``cpt_ram_1r1w``, 16 per ``cpt_data_bank``
   * - Pending queue
     - 192 passes of 1,149 bits
     - 36 ``fakeregfile_128x64`` in three slices of ``cpt_fifo_sliced``, each slice a ``cpt_fifo_ram`` with its own flop head
   * - Pass queue
     - 8 entries of 2,049 bits
     - 45 ``fakeregfile_32x46`` in three slices of ``cpt_fifo_sliced``, each slice a ``cpt_fifo_ram`` with its own flop head
   * - Request, cube, quad and return queues
     - 16 to 32 entries (the cube queue 32 x 916 bits)
     - ``fakeregfile`` macros behind ``cpt_ram_1r1w`` with a flop head
   * - Texture descriptor rows (64 entries and 16 read slots)
     - 80 x 512
     - 8 ``fakeregfile_128x64`` behind ``cpt_ram_1r1w``
   * - Sampler descriptor rows (64 entries and 16 read slots)
     - 80 x 256
     - 4 ``fakeregfile_128x64`` behind ``cpt_ram_1r1w``
   * - ``cpt_aniso`` delay RAM
     - 32 x 1,024
     - 23 ``fakeregfile_32x46`` behind ``cpt_ram_1r1w`` in ``cpt_aniso_delay``, written from a write register
   * - Tags, line state, trackers, slots
     - under 4,096 bits each
     - flops

A ``cpt_fifo_ram`` writes its macros one cycle after the push, from a write register (enable, row and data) placed beside them, so every macro write pin is driven from a flop. When the RAM read of the oldest row falls in the cycle in which the write register writes that row, the entry is captured in a forward register in the read cycle and taken from there, because a push in the same cycle reloads the write register. The read enable and row also come from flops. The macros read the oldest row in every cycle in which the RAM holds an entry, and the word is taken only when the flop head has room. Count and full include the entry in the write register, so a queue of DEPTH rows holds DEPTH entries. An empty queue passes a push straight into its flop head, so the hit path does not see the write register.

Macro pin fanout
~~~~~~~~~~~~~~~~

The technology mapper of the synthesis flow treats a macro input pin as an unloaded output of its logic, so it neither sizes nor buffers a flop or gate that drives macro pins directly. Each such pin adds about 5 fF, so a NOR2x1 that drives the write enables of 18 macros sees 90 fF and takes 583 ps with a 1,249 ps slew at the slow corner. A net that reaches many macro pins is therefore driven from registers or gates that are replicated per bank or per small group of macros, at the same latency and rate.

The table counts the macro pins that one flop or gate drives directly, at every place that has more than a few macros on one control net.

.. list-table::
   :header-rows: 1
   :widths: 20 25 35 20

   * - Place
     - Macros
     - Pins per net
     - Timing
   * - ``cpt_data`` fill write
     - 256 ``fakeregfile_64x64`` (16 banks, 4 read copies, 4 columns)
     - 4 write enables per column enable, 16 write-address pins per row register bit, 4 data pins per data bit, from a fill write stage in each data bank. Each stage loads only for a beat that writes its bank, which keeps synthesis from merging the row registers of two banks
     - see the synthesis table of the implementation chapter
   * - ``cpt_data`` read copies
     - the same 256
     - 8 read-address pins per head register bit, 4 read-enable pins per copy enable. The issue decision reaches the 64 copy enables through gates, which the mapper buffers
     - read enables +1,139 ps, read addresses +2,280 ps (``make synth-unit UNIT=cpt_data``)
   * - ``cpt_data`` pending queue
     - 36 ``fakeregfile_128x64`` in three slices of 12
     - 12 per pointer bit, 6 per row enable
     - +788 ps at a row write enable, a NOR2x1 that drives 6 pins (``make synth-unit UNIT=cpt_data``)
   * - ``cpt_addr`` pass queue
     - 45 ``fakeregfile_32x46`` in three slices of 15
     - 15 per read enable, write enable and pointer bit
     - see the synthesis table of the implementation chapter
   * - ``cpt_desc`` request queue
     - 30 macros in three slices
     - 10 per read enable, write enable and pointer bit
     - see the synthesis table of the implementation chapter
   * - ``cpt_desc`` descriptor rows
     - 8 ``fakeregfile_128x64`` for textures (two beat arrays of 4), 4 for samplers
     - 8 per read enable, read row bit and write row bit, 4 per write enable
     - few pins
   * - ``cpt_aniso`` delay RAM
     - 23 ``fakeregfile_32x46`` (32 x 1,024)
     - 23 per read enable (a stage 8 valid flop of ``cpt_aniso``), and 23 per write enable, read row bit and write row bit, which are flops of ``cpt_aniso_delay``. Each write data pin has a flop of the write register
     - about 0.75 ns from a flop at 32 ps per pin, which fits the cycle

The timing figures of the ``cpt_data`` rows are from ``make synth-unit UNIT=cpt_data`` on the RTL before the queue write register.

A queue slice of ``cpt_fifo_sliced`` is a whole ``cpt_fifo_ram`` over part of the entry width, with its own pointers, counts, enables and flop head. Every slice sees the same push and pop, so the slices hold the same entries, and slice 0 drives the valid, full and count outputs. The slices cannot be merged by synthesis, because each slice's control flops are fed from its own flops. A bound checker asserts that the slices agree on valid, full and count in every cycle, and the order checker of ``cpt_fifo_ram`` checks each slice.

The quad queue of ``cpt_probe`` (16 x 1,429 bits, 32 ``fakeregfile_32x46``, 32 pins per net) and the cube queue of ``cpt_cube`` (32 x 916 bits, 20 macros) are single ``cpt_fifo_ram`` queues of the same shape, and each can be sliced in the same way.

.. include:: cache_protocol.rst
