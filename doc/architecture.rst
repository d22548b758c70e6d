Capraia-TMU microarchitecture
=============================

Capraia-TMU is an in-order texture pipeline with a non-blocking texel cache. Quads enter at ``cpt_req``, are expanded into probe cycles by ``cpt_probe``, are split into cache passes by ``cpt_addr`` where banks collide, and leave ``cpt_ret`` in the order they arrived. Only AXI read data completes out of order, and it only fills cache lines. The tag lookup runs a full memory latency ahead of the data read: a deep pending queue between ``cpt_tag`` and ``cpt_data`` hides the miss latency, and every line that a queued pass will read stays pinned by a reference count.

.. code-block:: text

    req -> cpt_req -> [request queue] cpt_desc -> cpt_aniso -> [quad queue] cpt_probe -> cpt_addr -> [pass queue] -> cpt_tag
           192 slots   descriptor and            setup, LOD     probe cycles     coordinates,            tag banks, references,
                       sampler caches                                            banks, passes           96 fill trackers
                          |                                                                                  |
                          +------------------------ cpt_axi (AR arbiter, R routing, APB registers) <---------+ fills
                                                          | R beats, any order
                                                          v
    resp <- cpt_ret <- cpt_filt <- cpt_fmt <- cpt_data <- [pending queue, 192 passes]
            return     accumulate   32 texel    16 banks x 4 read copies, fill write,
            queue      and round    decoders    pass assembly, reference release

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
   * - cpt_desc
     - request queue, 64-entry texture and sampler descriptor caches, blocking miss, checks
     - 1 quad/clk (hit)
     - 2
   * - cpt_aniso
     - per lane texture-space derivatives, LOD, layer, and later the Feline setup
     - 1 quad/clk
     - 9
   * - cpt_probe
     - quad queue, probe sequencing with per-lane counts, probe positions and weights
     - 1 probe cycle/clk
     - 2
   * - cpt_addr
     - texel coordinates and wrapping per level, tiled line addresses, banks, pass split, pass queue
     - 1 probe cycle/clk
     - 5
   * - cpt_tag
     - 8 tag banks of 16 sets by 4 ways, lookup and update per pass, reference counts, fill trackers
     - 1 pass/clk
     - 2
   * - cpt_data
     - pending queue, 16 data banks with one read copy per lane, fill writes, texel assembly
     - 1 pass/clk
     - 2
   * - cpt_fmt
     - 32 texel decoders (BC blocks reach 8-bit codes in the first stage and fp16 in the second), border colour, depth compare, bilinear or Gaussian axis weights, combined weight per texel. The compare sits in the second stage, beside the weight product, rather than ahead of the multipliers of cpt_filt.
     - 1 probe cycle/clk
     - 2
   * - cpt_filt
     - exact per-lane accumulation over all probes, one final rounding, with four fp16 channel accumulators and one 311-bit fp32 accumulator per lane for R32F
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

A quad is one request of four lanes. A probe cycle is one probe position for each active lane, and a quad produces Nmax of them, Nmax being its largest lane probe count. Each lane's probe reads a 2x2 footprint in its level and, when blending, another in the next level, so a probe cycle names at most 32 texels. A pass is the part of a probe cycle that the cache serves in one cycle: for each lane at most one line per tag bank and one row per data bank. The bank layout below makes every lane's footprint conflict free, so a probe cycle is one pass except at the wrap seams named in the specification. Each pass carries texel map entries for the texels it serves (lane, texel number, data bank, word half), and ``cpt_data`` gathers them into an assembly register, so a bank read in two passes of one probe cycle never overwrites a texel. Every pass carries the probe cycle's filter sideband.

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
     - 8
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

The cache holds 32 KB in 512 lines of 64 bytes, in two groups by mip level parity. A trilinear probe reads one even and one odd level, so its two levels never compete for a bank. Each group has 8 data banks and 4 tag banks of 16 sets by 4 ways.

A line is a 4x4 block of 4-byte elements, 4x2 of 8-byte elements or 2x2 of 16-byte BC blocks. Word i of a line (64 bits) sits in data bank i of its group, in row {tag bank, set, way}. Any 2x2 element neighbourhood then lands in distinct banks. The tag bank of a line within its group is {ly[0], lx[0]} of its line coordinates, so the lines of a footprint use distinct tag banks. The set is lx[4:1] ^ {ly[2:1], ly[4:3]} ^ level ^ layer[3:0]. The stored tag is the full 34-bit line address, so descriptors that alias one buffer share lines correctly.

Four lanes with disjoint footprints need up to 32 words a cycle. Each data bank is therefore kept as four identical copies, one read port per lane, each 256 x 64 bits in two ``fakeregfile_128x64`` macros. Fills write all four copies through their write ports, so fills never block reads. A fill is a two-beat burst and each beat writes four banks. Each tag bank has one lookup port per lane, and lanes that name the same line in one pass share one lookup and one reference. The per-lane copies cost area (128 macros for 32 KB) but make the hit timing independent of how the four footprints overlap.

Every line has ``hit``, ``pend`` and ``err`` bits and an 8-bit reference count. The protocol between lookups, fills, releases and invalidation is described in the cache protocol chapter, with what its Murphi models check.

Descriptor caches
-----------------

The texture and sampler caches each hold 64 descriptors, direct mapped on the index bits 5:0, with valid and tag bits in flops and data in ``fakeram7_64x256`` macros (two for textures, one for samplers). A miss blocks ``cpt_desc`` until the read returns, which keeps the descriptor path in order. Misses are rare once warm, and the request queue keeps ``req_ready`` honest while ``cpt_desc`` waits.

AXI and APB
-----------

The AR channel has one registered output stage. Descriptor reads take priority over fills. Fill IDs are the fill tracker numbers, so the R channel is routed by ID alone and needs no reorder buffer. ``m_axi_rready`` is high out of reset because fills have their own bank write ports. The APB block completes every access in one cycle and drives one-cycle invalidate pulses to ``cpt_desc`` and ``cpt_tag``.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Implementation
   * - Data banks
     - 16 x 256 x 64, x4
     - 128 ``fakeregfile_128x64``
   * - Pending queue
     - 192 passes
     - ``fakeregfile_128x64`` behind ``cpt_ram_1r1w``
   * - Request, quad, pass and return queues
     - 8 to 16 entries
     - ``fakeregfile`` macros behind ``cpt_ram_1r1w`` with a flop head
   * - Texture descriptor cache
     - 64 x 512
     - 2 ``fakeram7_64x256``
   * - Sampler descriptor cache
     - 64 x 256
     - 1 ``fakeram7_64x256``
   * - Tags, line state, trackers, slots
     - under 4,096 bits each
     - flops

.. include:: cache_protocol.rst
