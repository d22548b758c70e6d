Implementation
==============

The block is implemented with the stock OpenROAD flow on ASAP7 at one 2.5 ns clock, using the PDK's one-read one-write register file macros behind ``cpt_ram_1r1w``. One configuration (``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) serve synthesis, layout and the gate-level checks. Every figure in this chapter names the make target that measured it. A figure measured on the RTL before the write register of ``cpt_fifo_ram`` (the queue write register, described under Storage in the microarchitecture) says so.

Constraints
-----------

Every port of the block, and of a unit or part synthesized or laid out alone, has its own minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock
     - 2.5 ns
   * - Maximum input and output delay (slow end)
     - 30% of the cycle outside the port
   * - Minimum input delay (fast end)
     - 20 ps after the edge
   * - Hold outside an output (fast end)
     - 20 ps
   * - Setup corner
     - WC
   * - Hold corner
     - BC

Port delays are taken from the clock at one register of the design, which is the ideal edge before clock tree synthesis and the insertion delay of the tree after it, because the neighbours of the block sit on the same tree. Port delays taken from the ideal clock would leave the hold of every input path short by the insertion delay, which hold repair at clock tree synthesis cannot buy back within the flow's buffer limit. Before placement only data pins are timed. Recovery and removal at the asynchronous reset pins are left out of synthesis, and paths from ``rst_n`` and through the unbuffered ``rst_sync_n`` are false paths, because the reset tree is built only in layout.

Synthesis
---------

``make synth`` synthesizes each of the thirteen units that ``cpt_top`` instantiates (``cpt_rst_sync`` and ``cpt_cube`` included) as its own top with the flow's synthesis. Up to ``SYN_JOBS`` units run at once (three by default), and a unit starts only while enough memory is free. The top's own logic is then mapped with every unit as a black box, the unit netlists are linked into it, and OpenSTA times the linked netlist at both corners. Paths between units are timed through the linked netlist, so no share of the cycle is assumed at a unit boundary. Arrays over 4,096 bits become RAM macros behind the wrapper in every unit, and the report checks this per unit. ``make synth-unit UNIT=cpt_tag`` runs one unit or part alone against its own port delays.

Technology mapping uses the flow's area script (one mapping pass) rather than its timing script, which repeats resynthesis and mapping five times. The timing script does not finish ``cpt_tag`` or ``cpt_filt`` within 90 minutes, so the slack figures below are those of the area mapping.

A unit keeps the netlist of its last run while a hash of its sources, the include files, ``syn/config.mk`` and the constraints is unchanged, and the report names the units that were reused. The sources of a unit are the files of ``rtl/cpt_top.f`` that a text scan of module instantiations finds under it. ``SYN_REUSE_FROM`` names another build directory whose netlists of the same hash are copied. The report reader fails on a missing report, a missing section or a line that it cannot parse.

The block figures come from one ``make synth`` build of this revision. Every unit was synthesized in it, and no netlist was reused. It took 52.1 minutes with three units at a time. The figures are unplaced and before any buffer tree or hold repair, so nets of high fanout are buffered only by the mapper.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Cells of the whole block
     - none
     - 3,639,842 (the top's own logic maps to one cell)
     - ``make synth``
   * - RAM macros
     - none
     - 460
     - ``make synth``
   * - Worst setup slack, WC
     - at least 0 ps
     - +110.9 ps, in ``cpt_addr``, from the texel index of stage 4 to the line address of the second level in stage 5, with no endpoint below 0
     - ``make synth``
   * - Worst hold slack, BC
     - at least 0 ps
     - -2.0 ps, from ``wr_data_q`` of ``cpt_aniso_delay`` to the write data of a delay RAM macro, 48.0 ps of clock-to-output against its 50 ps hold requirement
     - ``make synth``

The units of the same build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (WC)
     - Worst path
   * - ``cpt_rst_sync``
     - 5
     - 0
     - +2,361 ps
     - between its two synchronizer flops
   * - ``cpt_req``
     - 57,068
     - 0
     - +1,049 ps
     - a request register to the leading-zero count of a fine-difference subtracter
   * - ``cpt_desc``
     - 59,032
     - 42
     - +673 ps
     - ``la_valid_q`` of the texture cache to the read address of its descriptor RAM macro
   * - ``cpt_cube``
     - 404,824
     - 20
     - +641 ps
     - registered face to a stage 1 product
   * - ``cpt_aniso``
     - 392,115
     - 23
     - +329 ps
     - a setup exponent of stage 2 of a lane to the exponent of a diagonal part in stage 3
   * - ``cpt_probe``
     - 67,413
     - 32
     - +572 ps
     - quad queue head count to the position logic of lane 3
   * - ``cpt_addr``
     - 402,134
     - 45
     - +111 ps
     - texel index of stage 4 to the line address of the second level in stage 5
   * - ``cpt_tag``
     - 405,446
     - 0
     - +202 ps
     - input buffer read entry to the fill wait register
   * - ``cpt_data``
     - 227,074
     - 292
     - +1,356 ps
     - a head flop of pending queue slice 0 to the write pointer of slice 1
   * - ``cpt_fmt``
     - 457,699
     - 0
     - +515 ps
     - ``cpt_data`` element select register to the code register of a texel decoder
   * - ``cpt_filt``
     - 1,155,154
     - 0
     - +1,240 ps
     - ``cpt_fmt`` output to a term of the R32F lane of lane 3
   * - ``cpt_ret``
     - 7,508
     - 6
     - +1,036 ps
     - ``resp_ready`` (port) to a return queue head flop
   * - ``cpt_axi``
     - 4,369
     - 0
     - +1,284 ps
     - ``s_apb_paddr`` (port) to a table base register

The six units that hold a RAM-backed queue are also synthesized alone with the queue write register (``make synth-unit UNIT=<unit>``, ``NUM_CORES=2``). A unit alone takes the port budgets on every port, so its worst path can start or end at a port where the linked netlist has a neighbour's flop. The register-to-register slack is given beside it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup slack WC, worst and register to register
     - Worst path
     - Hold slack BC
   * - ``cpt_ret``
     - 7,470
     - 6
     - +908.1 ps, +1,596.9 ps
     - ``rs_data`` (port) to ``tag_rd_slot`` (port)
     - -1.6 ps
   * - ``cpt_desc``
     - 57,998
     - 42
     - +673.0 ps, the request queue +815.8 ps
     - ``la_valid_q`` of the texture cache to the read address of its descriptor RAM macro
     - -10.7 ps (port ``dd_data`` to a descriptor cache macro)
   * - ``cpt_probe``
     - 67,253
     - 32
     - +111.4 ps, +574.4 ps
     - ``qa_data`` (port, the empty-queue bypass) to the position logic of lane 3
     - -1.6 ps
   * - ``cpt_data`` (before ``cpt_data_bank``)
     - 226,671
     - 292
     - +850.9 ps, +1,333.0 ps
     - ``line_pend`` (port) through ``pop`` to a head flop of the pending queue
     - +1.7 ps
   * - ``cpt_cube``
     - 403,927
     - 20
     - +251.0 ps, +640.5 ps, the queue +862.8 ps
     - ``cr_deriv_explicit`` (port) to a cross product of lane 1
     - -1.6 ps
   * - ``cpt_addr``
     - 398,451
     - 45
     - +110.9 ps, the pass queue +1,165.3 ps
     - stage 4 texel index to stage 5 line address
     - -1.6 ps

Every input pin of every queue macro in these six units has one start point, ``rd_en_q``, ``rd_ptr_q``, ``wr_en_q``, ``wr_addr_q`` or ``wr_data_q`` of its wrapper, with at most an inverter or a row select gate between, and the write masks are constants (traced with OpenSTA on the netlists). The read enable of the quad queue of ``cpt_probe`` has +1,336.7 ps. A write register flop drives its macro's write data pin directly, with 48.4 ps clock-to-output against the 50 ps hold of ``fakeregfile_32x46``, so four of the six units miss hold by 1.6 ps before layout repairs it, and ``cpt_data`` meets it. In ``cpt_desc`` alone the port ``dd_data`` drives a descriptor cache macro with no gate between and misses hold by 10.7 ps.

Most of ``cpt_aniso`` is its eight exact centre dividers. The 32 texel decoders of ``cpt_fmt`` share one set of normalizers per decoder across formats, but most of the unit is the BC decoders, the sRGB tables and the weight products.

The pass queue of ``cpt_addr`` keeps 8 entries of 2,049 bits (the pass record less the fields rebuilt at its head) in 45 ``fakeregfile_32x46`` macros, with three quarters of their rows unused. A one-read one-write macro takes one row per cycle, so the macro count follows the entry width. The line addresses (1,088 of the bits) cannot share a base, because the lines of one footprint can be a level apart at a repeat seam and a layer stride apart at a cube edge.

Layout
------

``make pnr`` runs the flow from synthesis to the final report, with the RAM macros and the same configuration and constraints as ``make synth``, one run at a time. ``CPT_FLOW_ARGS`` passes a flow setting to one run. Hold is repaired to a margin of 20 ps at clock tree synthesis and again after global routing, because the routed wires take a few picoseconds from paths repaired to exactly zero.

After routing, the script times the routed design with its extracted parasitics at both corners and counts unrouted signal nets, and ``syn/report_pnr.py`` reads that report and the detailed router's violation count. It fails on a missing report or section, a line that it cannot parse, an unrouted net, a DRC violation or a negative slack. Setup and hold are taken over the data path groups only. ``make pnr PNR_STA_ONLY=1 PNR_RUNS=...`` repeats only this timing and report on a run that is already laid out in ``BUILD``, with the constraints that the run was laid out with.

The constraints leave the synchronized reset untimed until its tree is built, so the layout timing removes those exceptions on the routed design: through ``rst_sync_n`` where the design holds the synchronizer, and from ``rst_n`` where a unit or part is laid out alone, because that port then stands for the synchronized reset and takes the port budgets. The two flops of ``cpt_rst_sync`` take the raw ``rst_n``, which has no timing relation to the clock, and stay untimed. The reset flop of the library (``DFFASRHQNx1_ASAP7_75t_R``) has recovery and removal arcs at both corners, and the script reports the worst recovery and removal slack at each corner with its path. The reader fails on a negative slack, and on any asynchronous reset pin that is not tied off and lacks either check at a corner.

Parts
~~~~~

The block is far past 40,000 cells, so it is laid out unit by unit, and ``PNR_RUNS`` (the default of ``make pnr``) holds at least one run for every unit. ``PNR_RUNS`` lays out six units whole (``cpt_rst_sync``, ``cpt_axi``, ``cpt_ret``, ``cpt_req``, ``cpt_desc`` and ``cpt_probe``), so the queues of ``cpt_ret``, ``cpt_desc`` and ``cpt_probe`` have their producer and consumer inside the run and their macro pins are driven from the unit's own logic. A whole-unit run of about 60,000 cells takes about 17 GB of the 23 GB of this machine for about an hour (``cpt_req`` peaks at 16.6 GB in detailed routing), so it runs with nothing large beside it. The detailed routing of ``cpt_req`` was resumed from its global routing result after a first try was stopped by the out-of-memory killer with a synthesis beside it, and its flow time counts the steps of the run that finished. The detailed routing of ``cpt_probe`` (67,413 cells in synthesis) with ``NUM_CORES=8`` outgrows the machine and is stopped by the out-of-memory killer at 23.2 GB, with nothing beside it. The other units are past 200,000 cells and none has a size parameter that would bring it under what routes here, so each is laid out as parts, with the parameters that a part has inside the unit and its own ports constrained by the same SDC (``unit/module:PARAM=value,...`` in ``PNR_RUNS``). The parts are chosen so that every RAM array of the block is in a run, and each unit's worst synthesis path where a part can hold it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parts laid out
   * - ``cpt_filt``
     - a term of an R32F lane
   * - ``cpt_cube``
     - a stage 1 cross-product block, and the cube queue (all 20 macros)
   * - ``cpt_aniso``
     - one of the eight centre dividers, one of the four setup lanes (``cpt_aniso_lane``, with its length and diagonal blocks), which holds the unit's worst path, and the delay RAM (``cpt_aniso_delay``, all 23 macros)
   * - ``cpt_data``
     - the pending queue (36 of its 292 macros), and one of its 16 data banks (``cpt_data_bank``, 16 macros), the module that all 16 instantiate with their tag bank and parity on tied ports
   * - ``cpt_addr``
     - the probe fold of one lane, and the pass queue (all 45 macros)
   * - ``cpt_tag``
     - one of its eight tag banks
   * - ``cpt_fmt``
     - one texel decoder

A part's ports get the block's port budgets, which is more than its neighbours inside the unit take. ``cpt_rst_sync`` has a fixed 20 x 20 um die, because a core sized by utilization for two flops leaves no room between the tap cells. The worst synthesis path of ``cpt_aniso`` lies inside a setup lane, in the diagonal sums. Those of ``cpt_filt``, ``cpt_cube`` and ``cpt_fmt`` start outside their part (at the unit's input or a stage register) and end in it, so the part's run holds the end of each with a port budget for its start. The worst path of ``cpt_data`` lies inside the pending queue, whose runs fail. Those of ``cpt_addr`` (stage 4 to stage 5 of a lane) and ``cpt_tag`` (the input buffer to the fill wait register of ``cpt_tag_fill``) are in no run, because no part smaller than the unit holds them. The macros of ``cpt_desc``, the pending queue, the pass queue and the delay RAM are in runs that fail (Runs that fail), those of ``cpt_probe`` in a run that has not finished, and the other 15 data banks are instances of the one laid out.

One of the twelve fine-difference subtracters of ``cpt_req`` also passes alone (``make pnr PNR_RUNS=cpt_req/cpt_fp32_sub``, measured on an earlier revision): 2,621 cells on 673 um2, setup +103.8 ps and +1,006.2 ps, hold +64.6 ps and +41.2 ps at WC and BC, no asynchronous reset pin, 0 DRC, 27.0 min and 2.0 GB.

Runs
~~~~

The table has one row for each entry of ``PNR_RUNS``.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cells
     - Macros
     - Core area
     - Setup slack WC, BC
     - Hold slack WC, BC
     - Recovery, removal slack WC, BC
     - DRC violations
     - Flow time, peak memory
     - Make target
   * - ``cpt_rst_sync``
     - pass
     - 12
     - 0
     - 249 um2
     - +2,360.3 ps, +2,437.5 ps
     - +74.4 ps, +34.2 ps
     - not timed: both reset pins take the raw ``rst_n``
     - 0 (every net routed)
     - 5.0 min, 1.1 GB
     - ``make pnr PNR_RUNS=cpt_rst_sync``
   * - ``cpt_req``
     - pass
     - 58,953
     - 0
     - 17,091 um2
     - +212.5 ps, +590.5 ps
     - +42.4 ps, +25.2 ps
     - +1,536.0 ps, +1,653.6 ps; +43.2 ps, +22.8 ps (32 reset pins)
     - 0 (every net routed)
     - 48.3 min, 16.6 GB
     - ``make pnr PNR_RUNS=cpt_req``
   * - ``cpt_axi``
     - pass
     - 5,571
     - 0
     - 1,499 um2
     - +810.1 ps, +941.6 ps
     - +32.5 ps, +22.7 ps
     - +1,378.3 ps, +1,576.5 ps; +18.7 ps, +15.7 ps (393 reset pins)
     - 0 (every net routed)
     - 10.5 min, 2.3 GB
     - ``make pnr PNR_RUNS=cpt_axi``
   * - ``cpt_ret``
     - pass
     - 8,782
     - 6
     - 4,175 um2
     - +684.2 ps, +928.5 ps
     - +43.2 ps, +18.0 ps
     - +1,561.9 ps, +1,664.2 ps; +26.4 ps, +19.2 ps (33 reset pins)
     - 0 (every net routed)
     - 28.8 min, 5.5 GB
     - ``make pnr PNR_RUNS=cpt_ret``
   * - ``cpt_desc``
     - failed in two attempts: detailed placement (see Runs that fail)
     -
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr PNR_RUNS=cpt_desc``
   * - ``cpt_probe``
     - failed in one attempt: global routing passes, and the out-of-memory killer stops detailed routing at 23.2 GB with 8 threads and nothing beside it
     -
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr PNR_RUNS=cpt_probe``
   * - ``cpt_filt/cpt_filt_term`` (R32F parameters)
     - pass
     - 8,489
     - 0
     - 2,271 um2
     - +273.5 ps, +1,078.1 ps
     - +40.3 ps, +29.1 ps
     - none: no asynchronous reset pin in its RTL
     - 0 (every net routed)
     - 57.2 min, 3.2 GB
     - ``make pnr PNR_RUNS=cpt_filt/cpt_filt_term:EXP_W=8,MANT_W=23,KEEP_SUBNORMAL=0,LOW_W=17``
   * - ``cpt_cube/cpt_cube_cross``
     - pass
     - 14,876
     - 0
     - 3,773 um2
     - +192.0 ps, +1,048.6 ps
     - +65.8 ps, +35.5 ps
     - none: no asynchronous reset pin in its RTL
     - 0 (every net routed)
     - 66.7 min, 4.4 GB
     - ``make pnr PNR_RUNS=cpt_cube/cpt_cube_cross``
   * - ``cpt_cube/cpt_fifo_ram``
     - pass
     - 24,207
     - 20
     - 11,963 um2
     - +679.9 ps, +1,230.7 ps
     - +51.8 ps, +15.7 ps
     - recovery +1,633.9 ps, +1,702.5 ps; removal +67.9 ps, +28.9 ps
     - 0 (every net routed)
     - 37.9 min, 8.9 GB
     - ``make pnr PNR_RUNS=cpt_cube/cpt_fifo_ram:DEPTH=32,WIDTH=916``
   * - ``cpt_aniso/cpt_aniso_centre``
     - pass
     - 14,150
     - 0
     - 4,067 um2
     - +222.8 ps, +1,088.8 ps
     - +71.3 ps, +38.6 ps
     - none: no asynchronous reset pin
     - 0 (every net routed)
     - 18.3 min, 5.7 GB
     - ``make pnr PNR_RUNS=cpt_aniso/cpt_aniso_centre``
   * - ``cpt_aniso/cpt_aniso_lane``
     - pass
     - 57,749
     - 0
     - 15,865 um2
     - +81.6 ps, +966.9 ps
     - +44.9 ps, +29.2 ps
     - none: no asynchronous reset pin
     - 0 (every net routed)
     - 72.1 min, 14.3 GB
     - ``make pnr PNR_RUNS=cpt_aniso/cpt_aniso_lane``
   * - ``cpt_aniso/cpt_aniso_delay``
     - failed in two attempts: global routing congestion, then macro placement (see Runs that fail)
     -
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr PNR_RUNS=cpt_aniso/cpt_aniso_delay:WIDTH=1024``
   * - ``cpt_data/cpt_fifo_sliced`` (pending queue)
     - failed in two attempts: clock tree synthesis stops at the flow's hold buffer limit (see Runs that fail)
     -
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr PNR_RUNS=cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3``
   * - ``cpt_data/cpt_data_bank``
     - pass
     - 5,144
     - 16
     - 9,883 um2
     - +345.2 ps, +696.6 ps
     - +53.1 ps, +15.0 ps
     - +1,703.7 ps, +1,727.7 ps; +30.1 ps, +17.7 ps (4 reset pins)
     - 0 (every net routed)
     - 14.6 min, 4.8 GB
     - ``make pnr PNR_RUNS=cpt_data/cpt_data_bank``
   * - ``cpt_addr/cpt_addr_probe_fold``
     - pass
     - 25,183
     - 0
     - 6,483 um2
     - +170.1 ps, +1,096.2 ps
     - +34.4 ps, +21.7 ps
     - none: no asynchronous reset pin
     - 0 (every net routed)
     - 84.8 min, 7.2 GB
     - ``make pnr PNR_RUNS=cpt_addr/cpt_addr_probe_fold``
   * - ``cpt_addr/cpt_fifo_sliced`` (pass queue)
     - failed: global routing ends with 1,243 overflowing edges at 40% (see Runs that fail)
     -
     -
     -
     -
     -
     -
     -
     -
     - ``make pnr PNR_RUNS=cpt_addr/cpt_fifo_sliced:DEPTH=8,WIDTH=2049,SLICES=3``
   * - ``cpt_tag/cpt_tag_bank``
     - failed: setup at WC, the better of two runs (see Runs that fail)
     - 40,282
     - 0
     - 8,637 um2
     - -1.1 ps, +485.3 ps
     - +83.3 ps, +37.3 ps
     - +953.1 ps, +1,357.1 ps; +22.1 ps, +15.5 ps (736 reset pins)
     - 0 (every net routed)
     - 38.2 min, 11.0 GB
     - ``make pnr PNR_RUNS=cpt_tag/cpt_tag_bank CPT_FLOW_ARGS="CORE_UTILIZATION=55 SETUP_SLACK_MARGIN=40"``
   * - ``cpt_fmt/cpt_fmt_texel``
     - pass
     - 9,816
     - 0
     - 2,506 um2
     - +121.0 ps, +1,014.4 ps
     - +49.7 ps, +32.7 ps
     - none: no asynchronous reset pin
     - 0 (every net routed)
     - 44.1 min, 6.9 GB
     - ``make pnr PNR_RUNS=cpt_fmt/cpt_fmt_texel``

Cells are the placed standard cells less fillers, tap cells and decaps, so they include the buffers of layout. The flow time is the sum of the wall-clock times of the steps, which depend on the other load of the machine, so it is only a rough guide to the flow itself. The ``cpt_aniso/cpt_aniso_centre`` run used ``NUM_CORES=8`` and the ``cpt_aniso/cpt_aniso_lane`` run ``NUM_CORES=4``. The lane run was made from a text of ``cpt_aniso_lane``, ``cpt_aniso_length`` and ``cpt_aniso_diag`` whose widths were then written as names. ``make synth-unit UNIT=cpt_aniso/cpt_aniso_lane`` on this revision gives the netlist that the run placed, line for line apart from the source attributes (57,831 cells, +200.0 ps setup at WC before placement). The parts of ``cpt_filt``, ``cpt_cube/cpt_cube_cross``, ``cpt_aniso/cpt_aniso_centre``, ``cpt_aniso/cpt_aniso_lane``, ``cpt_addr/cpt_addr_probe_fold`` and ``cpt_fmt`` have no asynchronous reset pin in their RTL. The worst setup path of ``cpt_axi`` runs from the APB address input to a parameter register.

Runs that fail
~~~~~~~~~~~~~~

``cpt_desc`` whole, the pending queue of ``cpt_data``, the pass queue of ``cpt_addr``, the delay RAM of ``cpt_aniso`` and the tag bank fail. In ``cpt_desc`` the 42 macros stand close together and the wrappers tie every open mask pin of a macro high through a tie cell of its own beside the pin, and the legalizer finds no site within its reach for some of those cells and, with a longer reach, for some clock buffers. Each queue part is a wide queue laid out alone (1,149 and 2,049 bits), so thousands of port pins sit on its die edge and its input ports take the port budgets of the SDC. The macro placer packs the macros of the queue parts and of the delay RAM 4 um apart, and global routing overflows in and beside those arrays. The table lists every run of these parts on this revision. Each runs as ``make pnr PNR_RUNS=<run>``, with the utilization and margins of its row passed as ``CPT_FLOW_ARGS`` (``CORE_UTILIZATION``, ``HOLD_SLACK_MARGIN``, ``SETUP_SLACK_MARGIN``), except the legalizer reach of ``cpt_desc`` and the macro halo of the delay RAM, which were set in ``syn/run_pnr.sh`` for their run, and the macro halo of the pass queue (``CPT_MACRO_HALO="4 2"``).

.. list-table::
   :header-rows: 1

   * - Run
     - Utilization and settings
     - Result
   * - ``cpt_desc``
     - 40%
     - detailed placement leaves 162 tie cells of macro mask pins unplaced (66,473 cells, 9.3 min, 1.4 GB)
   * - ``cpt_desc``
     - 40%, legalizer reach 2,000 sites and 400 rows
     - placement passes, and the detailed placement of clock tree synthesis leaves 4 clock leaf buffers unplaced (67,745 cells, 13.9 min, 1.4 GB)
   * - ``cpt_data/cpt_fifo_sliced`` (pending queue)
     - 40%
     - clock tree synthesis stops at the flow's buffer limit after 7,113 hold buffers
   * - ``cpt_data/cpt_fifo_sliced`` (pending queue)
     - 50%, hold margin 5 ps
     - clock tree synthesis stops at the flow's buffer limit after 6,958 hold buffers. All 1,840 endpoints short of hold are macro write data pins, -185.9 ps at worst before repair and -88.8 ps after it, with separate clock trees for the 72 macro clock pins and the 4,713 flops (32,335 cells, 5.7 min, 0.9 GB)
   * - ``cpt_addr/cpt_fifo_sliced`` (pass queue)
     - 40%
     - global routing ends with 1,243 overflowing edges (worst 6 horizontal, 10 vertical), inside and at the inner edges of its two macro arrays, after 6,982 hold buffers at clock tree synthesis (58,884 cells, 49.2 min, 1.6 GB)
   * - ``cpt_addr/cpt_fifo_sliced`` (pass queue)
     - 30%, 4 um horizontal macro halo
     - clock tree synthesis stops at the flow's buffer limit after 12,393 hold buffers for 2,252 endpoints short of hold (7.5 min, 1.2 GB)
   * - ``cpt_aniso/cpt_aniso_delay``
     - 40%
     - global routing ends with 438 overflowing edges in the two rows of macros, after 1,399 hold buffers at clock tree synthesis (7,934 cells, 5.8 min, 0.6 GB)
   * - ``cpt_aniso/cpt_aniso_delay``
     - 30%, 4 um horizontal macro halo
     - the macro placer finds no valid tiling of the 23 macros (MPL-0003)
   * - ``cpt_tag/cpt_tag_bank``
     - 40%
     - every net routed with 0 DRC, 40,649 cells on 11,869 um2, setup -24.0 ps at WC (60.7 min, 12.2 GB)
   * - ``cpt_tag/cpt_tag_bank``
     - 55%, setup repair margin 40 ps
     - every net routed with 0 DRC, setup -1.1 ps at WC (the row of the table above)

The data bank part is laid out with a 4 um horizontal macro halo, which ``syn/run_pnr.sh`` sets for it. At the default 2 um halo its macro placement leaves no rows between the macros, a row of macros along the die edge is deeper than the reach of the legalizer that follows global routing, and that legalizer cannot place the buffers of slew repair beside the macro pins.

Synthesized alone by ``make synth-unit UNIT=<run>`` and timed against the port budgets, these parts and the tag bank meet setup at the slow corner. The queue figures are from the RTL before the queue write register.

.. list-table::
   :header-rows: 1

   * - Part
     - Setup slack WC
     - Make target
   * - request queue of ``cpt_desc``
     - +973.7 ps
     - ``make synth-unit UNIT=cpt_desc/cpt_fifo_sliced:DEPTH=16,WIDTH=1321,SLICES=3``
   * - quad queue of ``cpt_probe``
     - +295.1 ps
     - ``make synth-unit UNIT=cpt_probe/cpt_fifo_ram:DEPTH=16,WIDTH=1429``
   * - pending queue of ``cpt_data``
     - +1,176.1 ps
     - ``make synth-unit UNIT=cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3``
   * - ``cpt_addr_probe_fold``
     - +476.5 ps
     - ``make synth-unit UNIT=cpt_addr/cpt_addr_probe_fold``
   * - ``cpt_tag_bank``
     - +342.0 ps
     - ``make synth-unit UNIT=cpt_tag/cpt_tag_bank``

The tag bank misses setup at the slow corner in both of its runs, on the combinational path from the input ``lk_set_oh`` (the one-hot set of a lookup) through the victim choice to the output ``lk_vic_way``. In the run at 40% utilization a quarter of that path is the fanout buffers of the set input. Inside ``cpt_tag`` the set comes from the lookup buffer registers and the victim way goes on into stage 1 logic, so the part's two port budgets of 750 ps each stand for neighbours that take less. A fix in the RTL would place a register at the bank boundary on this path without adding a cycle to the lookup, and none has been made.

Gate-level checks
-----------------

The whole netlist cannot be simulated on this machine, so each unit's synthesized netlist runs in place of its RTL instead, one unit at a time, with the asap7 cell models and the simulation models of the RAM macros, in Icarus Verilog. ``GL_SYN_BUILD`` takes the unit's netlist from the unit runs of a ``make synth`` build, and both targets refuse a netlist whose sources, configuration or constraints differ from the tree's.

``make gl-test GL_UNIT=<unit>`` runs ``test_gl_stream``: trilinear and anisotropic quads that miss and then hit, with one fill that returns SLVERR on its first beat, every response compared with the reference model. The same test passes on the RTL in Icarus and in Verilator. It simulates 651.25 ns.

``make gl-reset GL_UNIT=<unit>`` starts from unknown state, asserts ``rst_n`` with every other input idle and checks the valid and ready outputs of the block (``req_ready``, ``resp_valid``, ``m_axi_arvalid``, ``m_axi_rready`` and ``s_apb_pready``) at every edge against the Reset section of the specification. They must be low in reset, ``req_ready``, ``m_axi_rready`` and ``s_apb_pready`` must be high from edge 3 to edge 40, and ``s_apb_pslverr`` must be known while ``s_apb_pready`` is high. The testbench also checks that the valid, ready, credit, invalidate, error and register outputs of every unit instance have no unknown bit at any edge from the assertion of reset on, so an unknown handshake between units is reported at the unit that drives it, whether that unit is RTL or netlist. It does not check data outputs, state inside a unit that reaches none of those outputs within 40 idle cycles, or unknown values that appear only with traffic, which ``make gl-test`` covers in part. Without ``GL_UNIT`` it builds the whole linked netlist. The testbench passes on the RTL in Icarus. It simulates 87.5 ns.

The ``cpt_aniso`` runs take its netlist from the ``make synth`` build of Synthesis. The runs of the other units took theirs from an earlier ``make synth`` build of the same unit sources, whose cell counts are those of Synthesis. Peak memory is the largest resident set of the run, which for the large units is the Icarus compile, and most of each wall time is the compile. Up to four runs shared the machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - ``make gl-reset GL_UNIT=<unit>``
     - ``make gl-test GL_UNIT=<unit>``
   * - ``cpt_rst_sync``
     - 5
     - pass, 0.4 min, 0.4 GB
     - pass, 0.5 min, 0.4 GB
   * - ``cpt_axi``
     - 4,369
     - pass, 0.5 min, 0.4 GB
     - pass, 0.5 min, 0.4 GB
   * - ``cpt_ret``
     - 7,508
     - pass, 0.5 min, 0.5 GB
     - pass, 0.6 min, 0.5 GB
   * - ``cpt_req``
     - 57,068
     - pass, 0.7 min, 0.9 GB
     - pass, 0.9 min, 0.9 GB
   * - ``cpt_desc``
     - 59,032
     - pass, 0.8 min, 1.1 GB
     - pass, 1.1 min, 1.1 GB
   * - ``cpt_probe``
     - 67,413
     - pass, 0.6 min, 1.0 GB
     - pass, 0.8 min, 1.0 GB
   * - ``cpt_data``
     - 227,074
     - pass, 0.7 min, 2.4 GB
     - pass, 0.9 min, 2.4 GB
   * - ``cpt_aniso``
     - 392,115
     - pass, 3.7 min, 4.2 GB
     - pass, 4.0 min, 4.2 GB
   * - ``cpt_addr``
     - 402,134
     - pass, 3.0 min, 4.5 GB
     - pass, 2.5 min, 4.5 GB
   * - ``cpt_cube``
     - 404,824
     - pass, 2.8 min, 4.6 GB
     - pass, 3.4 min, 4.6 GB
   * - ``cpt_tag``
     - 405,446
     - pass, 4.0 min, 4.6 GB
     - pass, 5.2 min, 4.6 GB
   * - ``cpt_fmt``
     - 457,699
     - pass, 3.4 min, 5.0 GB
     - pass, 4.2 min, 5.0 GB
   * - ``cpt_filt``
     - 1,155,154
     - pass, 6.2 min, 12.6 GB
     - pass, 7.6 min, 12.6 GB (run alone)

The whole linked netlist (3,639,842 cells) is not simulated. The Icarus builds of the ``cpt_filt``, ``cpt_tag`` and ``cpt_cube`` netlists take about 11 kB of memory per cell (12.6 GB at the peak for ``cpt_filt``), so the whole netlist would need about 40 GB, against 23 GB on this machine.
