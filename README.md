# Capraia-TMU

Capraia-TMU is a texture mapping unit for the shader cluster of a headset GPU. It takes one 2x2 pixel quad per clock on a valid/ready request port, filters each lane through a 32 KB non-blocking texel cache, and returns one response per quad in request order. Texels and descriptors are read over a 256-bit AXI4 read port with 96 line fills in flight, and an APB4 slave holds the descriptor table bases, the invalidate command and the anisotropy parameter sets. The design is hand-written Verilog-2005 for one 400 MHz clock on ASAP7.

```
 req --> cpt_req --> cpt_desc --> cpt_aniso --> cpt_probe --> cpt_addr --> cpt_tag ---------+
         slots       descriptor   Feline setup, probe         coordinates, tags, refs,     | fills
                     caches       LOD, layer    cycles        placement    96 trackers     v
                        |                                                         cpt_axi <--> AXI4 read
                        +------------------ descriptor reads ------------------>  APB regs <--> APB4
                                                                                       | R beats
 resp <-- cpt_ret <-- cpt_filt <-- cpt_fmt <-- cpt_data <-- pending queue (192) <-----+
          in order    accumulate   decode,     16 banks x 4 read copies
                                   weights
```

## Status

Every unit is built and wired, and every filter mode runs end to end through the texel cache with real misses, fills, hit under miss and in-order return, in 2D textures, 2D arrays and cube maps. The top-level tests compare every response bit for bit with the Python reference model. Every feature of the first release is built, and what is still missing or missed is in the known-issues list below.

Features that work:
- point, bilinear, trilinear and anisotropic filtering with implicit or explicit derivatives, LOD bias, explicit LOD and sampler LOD clamps
- anisotropic filtering by the Feline algorithm: longer-vector major and shortest side-or-diagonal minor radius, two-part length approximation, radii clamped to one texel, lengthFactor, round-to-nearest or ceiling probe counts with widening, 1 to 16 probes, a single probe at the 1x1 level, a stepping vector from a 1/(N-1) table, symmetric probe patterns and a normalised Gaussian weight table
- bilinear or mip-mapped Gaussian 2x2 probes per sampler, and four writable parameter sets, of which sets 0 and 1 reset to the high-quality and high-efficiency presets
- 2D textures, 2D arrays and cube maps, up to 16384 texels on a side with 15 levels
- cube maps with face selection per lane, the face coordinates rounded exactly, face-space derivatives by the quotient rule with exact products (from the quad's directions or from explicit 3-component vectors), probes stepped in face coordinates, a probe that leaves its face folded projectively onto the adjacent face (depth past the edge and offset along it scaled by 1/(1+d) through an interpolated reciprocal table, a corner probe across its deeper edge) and texels folded across edges and corners, at the hit latency and rate of 2D textures
- RGBA8 unorm, snorm and sRGB, RGB10A2, RG16, RGBA16F, R32F (accumulated in an extended float with a 64-bit window and rounded once to fp32), BC1, BC3, BC4 and BC5
- repeat, mirror, clamp-to-edge and clamp-to-border wrapping, with the border colour converted per format
- depth compare with all eight functions in all eleven formats, filtered to fractional visibility in every filter mode
- 64-entry fully associative texture and sampler descriptor caches with descriptor checks, invalidation under traffic and error quads, with misses looked up ahead of the head of a 16-quad request queue and read on 16 texture and 16 sampler read slots (AXI IDs 96 to 127)
- 32 KB 16-bank non-blocking texel cache: one pass per probe cycle at wrap seams too (footprints whose lines collide are placed by corner), four read copies per data bank, one shared pool of 96 fill trackers, SLVERR and DECERR handling on descriptor reads and fills
- APB4 register block (table bases, invalidate, status, sticky errors, four anisotropy parameter sets)

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hit latency, point to trilinear RGBA8 | at most 32 cycles | 32 cycles | `make test` (`test_perf.test_hit_latency`) |
| Hit throughput, point to trilinear RGBA8 | 1 quad per cycle | 1.000 quads per cycle | `make test` (`test_perf.test_hit_throughput`) |
| Hit latency and throughput, BC1, BC3, BC4, BC5, R32F | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 quads per cycle | `make test` (`test_perf.test_format_hit_latency`, `test_format_hit_throughput`) |
| Hit latency and throughput at repeat seams, sizes 3, 5, 9, 12, 13, RGBA8 and RGBA16F | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 quads per cycle | `make test` (`test_perf.test_seam_hits`) |
| Anisotropic hit latency, Nmax 1, 2, 8, 16 and mixed lane counts | 32 + (Nmax - 1) cycles | 32, 33, 39, 47 cycles | `make test` (`test_perf.test_aniso_hit_latency`) |
| Anisotropic hit throughput, same quads | 1 quad per Nmax cycles | 1.0000, 0.5000, 0.1250, 0.0625 quads per cycle | `make test` (`test_perf.test_aniso_hit_throughput`) |
| 16-probe vertical footprint on the u seam of a 12-wide repeat texture | 47 cycles, 1 quad per 16 cycles | 47 cycles, 0.0625 quads per cycle | `make test` (`test_perf.test_seam_sixteen_probes`) |
| Cube hit latency and throughput, quads on an edge and on a corner, bilinear, trilinear and anisotropic with Nmax 1, 8 and 16 | 32 + (Nmax - 1) cycles, 1 quad per Nmax cycles | 32, 39 and 47 cycles, 1.0000, 0.1250 and 0.0625 quads per cycle, at edges and corners alike | `make test` (`test_perf.test_cube_hit_latency`, `test_cube_hit_throughput`) |
| Cube hit latency and throughput at edges and corners, RGBA16F, R32F, BC1, BC3 | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 quads per cycle | `make test` (`test_perf.test_cube_format_hits`) |
| Streaming 1:1 trilinear RGBA8, 160-cycle memory, 8x8-quad tiles, 2048 quads | at least 0.9 quads per cycle | 0.959 in steady state, 0.871 including the cold start | `make test` (`test_perf.test_streaming_trilinear_throughput`) |
| The same stream in scanline order, 512 texels wide | at least 0.9 quads per cycle | 0.967 in steady state, 0.799 including the cold start | `make test` (`test_perf.test_streaming_trilinear_scanline_throughput`) |
| The same stream in scanline order, 2048 texels wide | none (outside the stated workload) | 0.600 in steady state, 56.1 bytes per quad, because a level's group holds 256 lines, fewer than one line row of level 0 | `make test` (`test_perf.test_streaming_trilinear_scanline_wide`) |
| Descriptor misses: 32 quads after an invalidate, each with a texture and a sampler not cached | one memory latency plus issue | 16 quads with new descriptors: 244 cycles, within one memory latency plus issue (256 in this test). 32 quads: 446 cycles, about two memory latencies, against 304 for one latency plus issue, because the request queue holds 16 quads and each kind has 16 read slots | `make test` (`test_perf.test_descriptor_miss_run`) |
| Alternating texture indices 5, 69, 133 and 197 after warm-up, and 64 distinct indices then a 65th | 32 cycles, 1 quad per cycle | 32 cycles and 1.000 quads per cycle in all three cases, with no descriptor read after warm-up | `make test` (`test_perf.test_d1_alternating_indices`, `test_d1_sixty_four_then_another`) |
| Reads outstanding at once | 96 fills and 32 descriptor reads (all 128 IDs) | 96 fills and 32 descriptor reads outstanding at once, seen on the AR channel | `make test` (`test_descriptors.test_all_ids_outstanding`) |
| Line and branch coverage of the shipped RTL, whole block | 90% of lines, 90% of branches, every cover point hit | 99.8% of lines (2,508 of 2,514) and 99.9% of branches (2,864 of 2,867) over the unit and top-level tests of the clean-clone CI run of this revision; every unit at 96.6% or more (`cpt_data` 100% with its own testbench); all 77 cover points hit | `make coverage` |
| CI run from a clean clone | about 30 minutes on 8 cores (aim), within the 120 minutes CI allows on 2 cores | 2 cores: 7,630 s (127 minutes), passed, in a clean-clone run of the code of this revision (4dcc96c; the later commits change documents, comments in `formal/long.txt` and the `Makefile`, and the summary line of `formal/run.sh`) with an empty HOME, held to two cores by `taskset -c 0,1` while other jobs used the other six cores of this machine: lint 90 s, elab 64 s, formal 1,188 s (56 proofs), test 2,783 s, coverage 2 s, mutants 3,480 s (60 rows, of which the unmutated copy took 591 s, every proof taken from its record, and the four rows whose mutated unit recompiles a large model 548 to 614 s each). The 120 minutes are missed by 7. 8 cores: not measured on this revision. An earlier revision took 5,308 s (88 minutes) in a clean-clone run beside layout runs, of which the m66 proof took 2,732 s, which its record now spares | `env HOME= .ci/run`, and `env HOME= taskset -c 0,1 .ci/run` for 2 cores |
| Mean absolute error against the float EWA reference, per channel, 2D textures, maxProbes 4, 8 and 16, repeat, mirror and clamp-to-edge wrapping | 0.02 (high quality), 0.03 (high efficiency, custom) | maxProbes 16: high quality 0.0201 with bilinear and 0.0195 with Gaussian probes under repeat, 0.0200 and 0.0194 under mirror, 0.0233 and 0.0228 under clamp to edge, and at most 0.0232 for the other sets. maxProbes 8: high quality 0.0221 to 0.0263, the other sets at most 0.0265. maxProbes 4: high quality 0.0261 to 0.0305, high efficiency 0.0255 to 0.0300 (with Gaussian probes under clamp to edge, above 0.03 in the fifth decimal), the custom sets at most 0.0310 (ceiling rule, clamp to edge) | `make test` (`dv/model/tests/test_ewa.py`) |
| The same on cube maps (64-texel faces, maxProbes 16), footprints inside faces, on edges, far along edges and on corners | 0.02 (high quality), 0.03 (high efficiency) | high quality with bilinear probes: 0.0192 inside faces, 0.0194 on edges, 0.0188 far along edges, 0.0207 on corners. With Gaussian probes: 0.0180, 0.0171, 0.0192 and 0.0194. High efficiency: at most 0.0237 anywhere (corners, bilinear probes) | `make test` (`dv/model/tests/test_ewa_cube.py`) |

### Synthesis

`make synth` synthesizes each of the thirteen units that `cpt_top` instantiates (`cpt_rst_sync` and `cpt_cube` included) as its own top, with the OpenROAD flow's synthesis and the one configuration and constraint file in `syn/`. Up to `SYN_JOBS` units run at once (three by default), and a unit starts only while enough memory is free. The top's own logic is then mapped with every unit as a black box, the units' netlists are linked into it, and OpenSTA times the linked netlist: setup at the slow corner (WC) and hold at the fast corner (BC), with the 2.5 ns clock. Paths between units are timed through the linked netlist, so no share of the cycle is assumed at a unit boundary. Arrays over 4,096 bits become RAM macros behind the project wrappers in every unit, and the report checks this per unit.

Every port of the block, and of a unit synthesized alone, has its own minimum and maximum delay (30% of the cycle outside at the slow end, a launch no earlier than 20 ps after the edge and 20 ps of hold at the fast end). The delays are taken from the clock at one register of the design, which is the ideal edge before clock tree synthesis and the tree's own insertion delay after it, because the neighbours sit on the same tree. Before placement only data pins are timed. Recovery and removal at the asynchronous reset pins are left out, and paths from `rst_n` and through the unbuffered `rst_sync_n` are false paths, because the reset tree is built only in layout.

A unit keeps the netlist of its last run when a hash of its sources (the files of `rtl/cpt_top.f` that it instantiates, and the include files), `syn/config.mk` and the constraints is unchanged, and the report names the units that were reused. `SYN_REUSE_FROM` names another build directory whose netlists of the same hash are copied. The report reader fails on a missing report, a missing section or a line that it cannot parse. `make synth-unit UNIT=cpt_tag` runs one unit's synthesis alone and times it against its own port delays.

Technology mapping uses the flow's area script (one mapping pass) rather than its timing script, which repeats resynthesis and mapping five times. With the timing script, mapping took 86% of the synthesis time of `cpt_data`, and the runs of `cpt_tag` and `cpt_filt` were stopped after about 90 minutes on this machine, shared with other jobs, having mapped 4 of the 9 modules of `cpt_tag` and 4 of the 16 channel modules of `cpt_filt`. Slack figures below are therefore those of the area mapping.

The full-size block was synthesized and timed by `make synth`. Every unit but `cpt_fmt` was synthesized in one earlier `make synth` from a clean clone, with no netlist reused, and `SYN_JOBS=2`, in 93.6 minutes on a machine shared with other work (3,515,347 cells and +27.5 ps with the earlier `cpt_fmt`). Its unit run times were `cpt_filt` 30.5 minutes, `cpt_fmt` 21.0, `cpt_tag` 18.5, `cpt_addr` 18.0, `cpt_aniso` 16.5, `cpt_cube` 14.3, `cpt_data` 4.3, `cpt_probe` 4.0 and the others 2 or less, each in at most 2.3 GB. A later run took those netlists (`SYN_REUSE_FROM`, same reuse key) and the `cpt_fmt` netlist of the unit run of `make synth` on the changed `cpt_fmt` (23.3 minutes, 1.6 GB). The run of this revision took the twelve other netlists of that build in the same way and synthesized `cpt_addr` again after the change of its probe fold (13.2 minutes, 0.9 GB). Other jobs left too little memory to link and time both corners in that run, so the linked netlist of the same build was timed at the slow corner by `syn/synth_block.py --relink` (6.0 minutes) and at the fast corner alone by the same timing function (6.0 minutes, 8.8 GB), and the figures below come from its report. Figures are unplaced and before any buffer tree or hold repair, so nets of high fanout are buffered only by the mapper.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cells of the whole block | none | 3,533,597 (the top's own logic maps to one cell) | `make synth` |
| RAM macros | none | 460 | `make synth` |
| Worst setup slack, WC corner | at least 0 ps at 2.5 ns | +110.9 ps, in `cpt_addr`, from the texel index of stage 4 to the line address of the second level in stage 5 (no endpoint below 0) | `make synth` |
| Worst hold slack, BC corner | at least 0 ps | -1.9 ps, from `record_r_q` of `cpt_desc` to the write data of the delay RAM of `cpt_aniso`, a macro with a 50 ps hold requirement (hold repair belongs to layout) | `make synth` |

| Unit | Cells | Macros | Worst setup slack (WC) | Worst path |
|---|---|---|---|---|
| `cpt_rst_sync` | 5 | 0 | +2,361 ps | between its two synchroniser flops |
| `cpt_req` | 57,068 | 0 | +1,030 ps | request queue credit of `cpt_desc` to `req_ready` |
| `cpt_desc` | 48,019 | 42 | +591 ps | head position to the write pointer of a request queue slice |
| `cpt_cube` | 398,185 | 20 | +641 ps | registered face to a stage 1 product |
| `cpt_aniso` | 346,811 | 23 | +355 ps | delay pointer to the write address of the delay RAM |
| `cpt_probe` | 54,535 | 32 | +554 ps | quad queue head count to its read request |
| `cpt_addr` | 382,535 | 45 | +111 ps | texel index of stage 4 to the line address of the second level in stage 5 |
| `cpt_tag` | 405,446 | 0 | +202 ps | input buffer read entry to the fill wait register |
| `cpt_data` | 218,383 | 292 | +1,270 ps | pending queue head data to the write enable of a slice macro |
| `cpt_fmt` | 457,699 | 0 | +509 ps | `cpt_data` element select register to the code register of a texel decoder |
| `cpt_filt` | 1,155,154 | 0 | +1,240 ps | `cpt_fmt` output to a term of the R32F lane of lane 3 |
| `cpt_ret` | 5,674 | 6 | +1,050 ps | `resp_ready` (port) to the return queue write pointer |
| `cpt_axi` | 4,082 | 0 | +1,269 ps | `s_apb_paddr` (port) to a table base register |

Against the first full-size run, made on the RTL before the R32F extended-float accumulation, the texel select, the descriptor look-ahead, the projective cube fold and the changes below (3,536,054 cells, 452 macros, -20,539 ps in `cpt_data` and -737 ps in `cpt_filt`), these units changed:

| Unit | Before | After | What changed |
|---|---|---|---|
| `cpt_data` | 279,486 cells, -20,539 ps | 218,383 cells, +1,270 ps | the fill write registered once per data bank, one wrapper per 64-bit column, the pending queue in three slices |
| `cpt_addr` | 320,436 cells, 47 macros, +108 ps | 362,394 cells, 45 macros, +96 ps | the projective fold with its reciprocal table, the pass queue shortened and cut into three slices |
| `cpt_addr` (later) | 362,394 cells, 45 macros, +96 ps | 382,535 cells, 45 macros, +111 ps | the fold reciprocal looked up in stage 1 for both depths and selected after the across compare, so stage 2 starts at the interpolation (the fold path now +559 ps) |
| `cpt_cube` | 501,492 cells, +883 ps | 398,185 cells, +641 ps | the face chosen at the request handshake, four products per derivative pair instead of six |
| `cpt_desc` | 28,243 cells, 32 macros, +532 ps | 48,019 cells, 42 macros, +591 ps | the descriptor look-ahead, the request queue in three slices (before the slices the same run missed by 204.5 ps on the read enable of its 32 macros) |
| `cpt_filt` | 1,073,009 cells, -737 ps | 1,155,154 cells, +1,240 ps | the R32F extended-float accumulation in place of the exact accumulator |
| `cpt_fmt` | 459,590 cells, +28 ps (the run before this change) | 457,699 cells, +509 ps | one set of four normalizers per texel decoder shared by every format, the code widths registered in stage 0, each BC interpolant as the nearer endpoint moved by a share of the endpoint distance, and a copy of the decoded format per decoder |

### Layout

`make pnr` runs the OpenROAD flow on ASAP7 from synthesis to the final report, with the RAM macros and the same configuration and constraints as `make synth`, one run at a time. `CPT_FLOW_ARGS` passes a flow setting to one run. Hold is repaired to a margin of 20 ps at clock tree synthesis and again after global routing, because the routed wires take a few picoseconds from paths that were repaired to exactly zero. After routing, the script times the routed design with its extracted parasitics at both corners and counts unrouted signal nets, and `syn/report_pnr.py` reads that report and the detailed router's violation count. It fails on a missing report or section, a line that it cannot parse, an unrouted net, a DRC violation or a negative slack. The constraints leave the synchronised reset untimed until its tree is built, so the layout timing removes those exceptions on the routed design: through `rst_sync_n` where the design holds the synchroniser, and from `rst_n` where a unit or part is laid out alone, because that port then stands for the synchronised reset and takes the port budgets. The two flops of `cpt_rst_sync` take the raw `rst_n`, which has no timing relation to the clock, and stay untimed. The reset flop of the library (`DFFASRHQNx1_ASAP7_75t_R`) has recovery and removal arcs at both corners, and the script reports the worst recovery and removal slack at each corner with its path. The reader fails on a negative slack, and on any asynchronous reset pin that is not tied off and lacks either check at a corner. Setup and hold are taken over the data path groups only. `make pnr PNR_STA_ONLY=1 PNR_RUNS=...` repeats only this timing and report on a run that is already laid out in `BUILD`, with the constraints that the run was laid out with.

The block is far past 40,000 cells, so it is laid out unit by unit, and `PNR_RUNS` (the default of `make pnr`) holds one run for every unit. `cpt_rst_sync`, `cpt_axi` and `cpt_ret` are laid out whole. The other units are past the roughly 30,000 cells that route in an hour on this machine, and none has a size parameter that would bring it under that, so each is laid out as one part of it, with the parameters that the part has inside the unit and its own ports constrained by the same SDC (`unit/module:PARAM=value,...` in `PNR_RUNS`). The part is the one that holds the unit's worst path in synthesis, and its macros where one part holds them: the request queue of `cpt_desc` (30 of its 42 macros), the quad queue of `cpt_probe` (all 32), the pending queue of `cpt_data` (36 of 292), a term of an R32F lane of `cpt_filt`, a stage 1 cross-product block of `cpt_cube`, the probe fold of one lane of `cpt_addr` and one texel decoder of `cpt_fmt`. In `cpt_aniso` the worst path and the 23 macros sit in the shared delay RAM logic, so its run is one of the eight centre dividers, the largest replicated part. The probe fold held the worst path of `cpt_addr` until it was changed after its first layout. The worst path of the unit is now from the texel index of stage 4 to the line address of stage 5 in each lane (+110.9 ps in `make synth`), which no layout run holds. `cpt_tag` runs as one of its eight tag banks, and `cpt_req` as one of its twelve fine-difference subtracters, which together are over half of the unit. A part's ports get the block's port budgets (30% of the cycle outside at the slow end), which is more than its neighbours inside the unit take. `cpt_rst_sync` has a fixed 20 x 20 um die, because a core sized by utilization for two flops leaves no room between the tap cells.

| Run | Size | Cells | Macros | Core area | Setup slack WC, BC | Hold slack WC, BC | Recovery, removal slack WC, BC | DRC violations | Flow time, peak memory | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| `cpt_rst_sync` | whole | 12 | 0 | 249 um2 | +2,360.3 ps, +2,437.5 ps | +74.4 ps, +34.2 ps | not timed: both reset pins take the raw `rst_n` | 0 (every net routed) | 5.0 min, 1.1 GB | `make pnr PNR_RUNS=cpt_rst_sync` |
| `cpt_req/cpt_fp32_sub` | one of 12 subtracters | 2,621 | 0 | 673 um2 | +103.8 ps, +1,006.2 ps | +64.6 ps, +41.2 ps | no asynchronous reset pin in its RTL (laid out before the check) | 0 (every net routed) | 27.0 min, 2.0 GB | `make pnr PNR_RUNS=cpt_req/cpt_fp32_sub` |
| `cpt_axi` | whole | 5,284 | 0 | 1,431 um2 | +667.1 ps, +828.7 ps | +43.0 ps, +27.9 ps | +1,267.3 ps, +1,527.0 ps; +16.7 ps, +15.1 ps (386 reset pins) | 0 (every net routed) | 24.4 min, 2.8 GB | `make pnr PNR_RUNS=cpt_axi` |
| `cpt_ret` | whole | 6,823 | 6 | 3,379 um2 | +743.3 ps, +903.7 ps | +41.2 ps, +14.0 ps | +1,593.0 ps, +1,688.7 ps; +26.3 ps, +22.0 ps (30 reset pins) | 0 (every net routed) | 49.7 min, 3.3 GB | `make pnr PNR_RUNS=cpt_ret` |
| `cpt_filt/cpt_filt_term` (R32F parameters) | one term of an R32F lane | 8,489 | 0 | 2,271 um2 | +273.5 ps, +1,078.1 ps | +40.3 ps, +29.1 ps | no asynchronous reset pin in its RTL (laid out before the check) | 0 (every net routed) | 57.2 min, 3.2 GB | `make pnr PNR_RUNS=cpt_filt/cpt_filt_term:EXP_W=8,MANT_W=23,KEEP_SUBNORMAL=0,LOW_W=17` |
| `cpt_cube/cpt_cube_cross` | one stage 1 cross-product block | 14,876 | 0 | 3,773 um2 | +192.0 ps, +1,048.6 ps | +65.8 ps, +35.5 ps | no asynchronous reset pin in its RTL (laid out before the check) | 0 (every net routed) | 66.7 min, 4.4 GB | `make pnr PNR_RUNS=cpt_cube/cpt_cube_cross` |
| `cpt_aniso/cpt_aniso_centre` | one of 8 centre dividers | 14,150 | 0 | 4,067 um2 | +222.8 ps, +1,088.8 ps | +71.3 ps, +38.6 ps | none: no asynchronous reset pin (timed again with `PNR_STA_ONLY=1`) | 0 (every net routed) | 18.3 min, 5.7 GB | `make pnr PNR_RUNS=cpt_aniso/cpt_aniso_centre` |
| `cpt_desc/cpt_fifo_sliced` | request queue | failed in two attempts (40% and 20% utilization), see the known issues | | | | | | | | `make pnr PNR_RUNS=cpt_desc/cpt_fifo_sliced:DEPTH=16,WIDTH=1321,SLICES=3` |
| `cpt_probe/cpt_fifo_ram` | quad queue | failed in two attempts (30% and 35% utilization), see the known issues | | | | | | | | `make pnr PNR_RUNS=cpt_probe/cpt_fifo_ram:DEPTH=16,WIDTH=1429` |
| `cpt_data/cpt_fifo_sliced` | pending queue | failed in two attempts (30% and 40% utilization), see the known issues | | | | | | | | `make pnr PNR_RUNS=cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3` |
| `cpt_addr/cpt_addr_probe_fold` | probe fold of one lane | 25,183 | 0 | 6,483 um2 | +170.1 ps, +1,096.2 ps | +34.4 ps, +21.7 ps | none: no asynchronous reset pin | 0 (every net routed) | 84.8 min, 7.2 GB | `make pnr PNR_RUNS=cpt_addr/cpt_addr_probe_fold` |
| `cpt_tag/cpt_tag_bank` | one of 8 tag banks | not run | | | | | | | | `make pnr PNR_RUNS=cpt_tag/cpt_tag_bank` |
| `cpt_fmt/cpt_fmt_texel` | one of 32 texel decoders | 9,816 | 0 | 2,506 um2 | +121.0 ps, +1,014.4 ps | +49.7 ps, +32.7 ps | none: no asynchronous reset pin (timed again with `PNR_STA_ONLY=1`) | 0 (every net routed) | 44.1 min, 6.9 GB | `make pnr PNR_RUNS=cpt_fmt/cpt_fmt_texel` |

Cells are the placed standard cells less fillers, tap cells and decaps, so they include the buffers of layout. The flow time is the sum of the steps' wall-clock times on a machine shared with other jobs (load average between about 15 and 38), except the `cpt_aniso` run, which had the machine to itself with `NUM_CORES=8`, so the times say little about the flow itself. The detailed router's violations fell from 1,005 after its first iteration to none after its fourth in `cpt_axi`, and from 1,200 to none after its sixth in `cpt_ret`. The worst setup path of `cpt_axi` is the combinational path from the input `dr_valid` to the output `fr_ready`, which spends 60% of the cycle in the two port budgets.

An earlier `cpt_ret` run, on a netlist of the flow's timing mapping script, missed hold at the fast corner by 2.4 ps, from the input port `rs_data` to the write data of a return queue RAM macro, whose hold requirement is 50 ps against the 20 ps minimum input delay. Hold had been repaired to exactly zero at clock tree synthesis, and the routed wires took the rest. With the 20 ps margin, clock tree synthesis repaired 262 such endpoints with 504 buffers and global routing 9 more, and the worst hold slack of the routed design is +14.0 ps on the same kind of path (`rs_data[196]` to a return queue macro). With port delays taken from the ideal clock, clock tree synthesis had found 1,081 hold endpoints at up to -167 ps and stopped at the flow's buffer limit, which is why the constraints take port delays from the clock at a register.

### Gate-level checks

The whole netlist of the block cannot be simulated on this machine, so each unit's synthesized netlist runs in place of its RTL instead, one unit at a time, with the asap7 cell models and the simulation models of the RAM macros, in Icarus Verilog. `GL_SYN_BUILD` takes the unit's netlist from the unit runs of a `make synth` build, and both targets refuse a netlist whose sources, configuration or constraints differ from the tree's.

`make gl-test GL_UNIT=...` runs `test_gl_stream` (trilinear and anisotropic quads that miss and then hit, with one fill that returns SLVERR on its first beat, every response compared with the reference model). The same test passes on the RTL in Icarus and in Verilator. It simulates 651.25 ns with every netlist.

`make gl-reset GL_UNIT=...` starts from unknown state, asserts `rst_n` with every other input idle and checks the valid and ready outputs of the block (`req_ready`, `resp_valid`, `m_axi_arvalid`, `m_axi_rready` and `s_apb_pready`) at every edge against the reset section of the specification. They must be low in reset, `req_ready`, `m_axi_rready` and `s_apb_pready` must be high from edge 3 to edge 40, and `s_apb_pslverr` must be known while `s_apb_pready` is high. The testbench also checks that the valid, ready, credit, invalidate, error and register outputs of every unit instance have no unknown bit at any edge from the assertion of reset on, so an unknown handshake between units is reported at the unit that drives it, whether that unit is RTL or netlist. It does not check data outputs, state inside a unit that reaches none of those outputs within 40 idle cycles, or unknown values that appear only with traffic, which `make gl-test` covers in part. Without `GL_UNIT` it builds the whole linked netlist. The testbench passes on the RTL in Icarus. It simulates 87.5 ns.

The runs below took their netlists from the full-size `make synth` builds of this revision described in the synthesis section (the `cpt_fmt` netlist from its unit run), except the `make gl-test` rows marked as from an earlier build, whose netlists have the same reuse key. Peak memory is the largest resident set of the run, which for the large units is the Icarus compile. Wall times were taken on a machine shared with a synthesis, layouts and other builds (load average about 25 to 30 on 8 cores), and most of each run is the compile.

| Unit | Cells | `make gl-reset GL_UNIT=...` | `make gl-test GL_UNIT=...` |
|---|---|---|---|
| `cpt_rst_sync` | 5 | pass, 11.0 min, 0.4 GB | pass, 10.6 min, 0.4 GB |
| `cpt_axi` | 4,082 | pass, 11.1 min, 0.4 GB | pass, 7.1 min, 0.4 GB |
| `cpt_ret` | 5,674 | pass, 9.7 min, 0.4 GB | pass, 10.6 min, 0.4 GB |
| `cpt_desc` | 48,019 | pass, 7.6 min, 0.9 GB | pass, 2.6 min, 1.0 GB |
| `cpt_probe` | 54,535 | pass, 12.7 min, 0.9 GB | pass, 2.2 min, 0.9 GB (earlier build) |
| `cpt_req` | 57,068 | pass, 8.3 min, 0.9 GB | pass, 2.0 min, 0.9 GB (earlier build) |
| `cpt_data` | 218,383 | pass, 1.1 min, 2.3 GB | pass, 2.0 min, 2.3 GB |
| `cpt_aniso` | 346,811 | pass, 14.4 min, 3.7 GB | pass, 11.5 min, 3.9 GB (earlier build) |
| `cpt_addr` | 382,535 | pass, 8.0 min, 4.3 GB | pass, 7.6 min, 4.3 GB |
| `cpt_cube` | 398,185 | pass, 10.8 min, 4.5 GB | pass, 6.4 min, 4.7 GB |
| `cpt_tag` | 405,446 | pass, 8.8 min, 4.6 GB | pass, 35 min, 4.7 GB (earlier build) |
| `cpt_fmt` | 457,699 | pass, 8.6 min, 5.0 GB | pass, 18.9 min, 5.0 GB |
| `cpt_filt` | 1,155,154 | pass, 27.1 min, 12.6 GB | pass, 31.2 min, 12.6 GB |

The whole linked netlist (3,533,597 cells) has not been simulated. The Icarus builds of the `cpt_filt`, `cpt_tag` and `cpt_cube` netlists took about 11 kB of memory per cell (12.6 GB at the peak for `cpt_filt`), so the whole netlist would need about 40 GB, against 23 GB on this machine.

### Known issues

Each line is a failing or missing check, with its reason.

- The high-quality preset with bilinear probes misses its cube EWA error bound on corners: 0.0204 on green and 0.0207 on blue against 0.02 (`make test`, `test_ewa_cube.test_cube_mean_error_against_ewa`, an expected failure). In a scratch run of the same test that split the footprints by what the model did with them, those that neither fold a probe past two edges nor clamp a corner texel had the highest error (0.0231 on blue, 81 of the 160), so the miss has not been traced to the corner rules of the fold. The other places and probe filters are within their bounds with the projective fold, where the linear fold missed on edges (0.0208), far along edges (0.0216) and on corners (0.0280 with bilinear, 0.0262 with Gaussian probes). The cube comparison uses the two presets only, maxProbes 16 and 64-texel faces.
- The 2D EWA comparison (`make test`, `dv/model/tests/test_ewa.py`, each miss an expected failure) misses the 0.02 bound of the high-quality preset at maxProbes 16 with bilinear probes under repeat (0.0201 on blue) and with both probe filters under clamp to edge (0.0233 and 0.0228), and at maxProbes 8 and 4 with both probe filters in every wrap mode (0.0221 to 0.0305). At maxProbes 4 under clamp to edge it misses the 0.03 bound of the high-efficiency preset with Gaussian probes (0.0300, above the bound in the fifth decimal) and of the custom ceiling-rule set with both probe filters (0.0310). One attempt at the 0.0201 miss raised the precision of the arithmetic in a scratch copy of the model and its EWA test, which is not in the repository and has no make target. Against 0.02013 before the change, the step from the full 24-bit significand of the major component gave 0.02016, K with 8 more fraction bits and an exact 1/(iProbes - 1) 0.02013, probe weights with 8 more bits 0.02015, texel fractions with 6 more bits 0.02013, the weight row from fProbes with 9 fraction bits 0.02013, and all of them together 0.02018. Feline in double precision (`float_setup` of `dv/model/feline.py`, with exact lengths, probe positions, weights and LOD, and a float trilinear filter) gives 0.0202 on blue (`make test`, `test_ewa.test_double_precision_feline_against_ewa`, an expected failure), so the miss does not come from the precision of the arithmetic, and no change was made.
- The two-part length approximation exceeds its stated 1.2% error bound (Feline: Fast Elliptical Lines for Anisotropic Texture Mapping) by a little: its worst error is +1.213% at b = 5a/32. The model test `test_length_within_stated_bound` is an expected failure.
- CI takes 127 minutes on 2 cores (7,630 s, `taskset -c 0,1` on this machine beside other jobs), past the 120 minutes CI allows, and was not timed on 8 cores on this revision (88 minutes on an earlier one, against an aim of about 30). On 2 cores the mutant step takes 58 minutes (the unmutated copy's top-level build and unit runs 10 minutes, then 49 rows killed by simulation at about 70 s each, except four rows whose mutated unit recompiles a large part of the model in about 10 minutes each), the tests 46 minutes and the 56 proofs 20 minutes. The mutant proofs no longer run while their inputs match their records, and the per-bank `cpt_tag` proofs beyond banks 0 and 4 run outside CI, but no further cut has been made.
- Mutants (`dv/mutants.tsv`, each applied to a copy of the RTL, run by `make mutants` in CI): of the 60 rows in force (30 on control lines, 30 on data lines, 78 rows in all), 49 are killed (m78 and m79 were drawn for the changed `cpt_addr`), m22 and m50 are proved equivalent by `eqy`, and m48, m28, m02, m16, m72, m56 and m66 by SymbiYosys miters of `dv/mutant_proofs/` (`sby:filt_single_window`, `sby:zero_sign`, `sby:ret_error_reset`, `sby:fill_row_reset`, `sby:desc_entry_reset`, `sby:fill_valid_reset`, `sby:fill_columns_reset`). No row survives. Two proofs have steps that were read, not proved. In m28 (three parts: the subtract in `cpt_req`, the request queue of `cpt_desc` and the Feline lane, with the lane's multipliers cut to free values that agree when their operands agree) it is the register of `cpt_desc` between the queue and the lane. In m66 (a `cpt_data` miter and one `cpt_tag` task per tag bank, the other banks cut to free values) it is the carry of the line state from the passes that `cpt_tag` writes to the head of the pending queue, which rests on the queue order that `make formal` proves for `cpt_fifo_ram` only at depths 4 and 6, and the consistency of the head pass record (texels and level groups), which the bound checkers assert in every top-level test. The rule that the last beat of an AXI read is its second is an assumption on the memory. m21 and m57 take the two waivers. m21 gives a finished lane a wrong probe offset, and the miter `masked_lane` proves that the mutated `cpt_probe` differs only in the positions of lanes that the lane mask clears, but no proof covers `cpt_addr`, the queues, `cpt_tag`, `cpt_data` and `cpt_fmt`, which carry those positions as texel fractions until `cpt_fmt` clears them with the lane mask. m57 widens the zeros above an 8-byte element in `cpt_data`, which elaboration cuts to the element width either way, and neither `eqy` nor a Yosys equivalence check of the whole unit finished. m77 restores m07, which was taken out of the table without a run in an early change, and it is killed. The `sby:fill_columns_reset` check, nine tasks, took 2,732 s with two solver processes at a time in an earlier CI run and 3,096 s with three (`scripts/mutants.py prove --ids m66`, on a machine at a load of 10 to 37). `make mutants` does not run a proof again while its inputs match the record of its passing run (`dv/mutant_proofs/records.tsv`, keyed on the files the proof reads, the mutation, the configuration and the tool versions), so CI runs the nine proofs only when one of the files they read changes. A tool rebuilt under the same version line would not be noticed, and `MUTANT_ARGS=--reprove` runs every proof.
- `make synth` (unplaced, before any hold repair) misses hold at the fast corner by 1.9 ps, from `record_r_q` of `cpt_desc` to the write data of a delay RAM macro of `cpt_aniso` (50 ps macro hold). Units timed alone against their own port delays miss hold the same way where a port or flop drives a macro's data pin with no gate between: `cpt_data` -15.6 ps (`make synth-unit UNIT=cpt_data`), `cpt_addr` -1.9 ps and `cpt_cube` -1.4 ps. Hold is repaired in layout, which has laid out `cpt_rst_sync`, `cpt_axi` and `cpt_ret` whole and one part each of other units, none of which holds the paths above. `cpt_addr` meets setup by 110.9 ps (`make synth`), on the path from the texel index of stage 4 to the line address of stage 5. The hold of `cpt_addr` timed alone (-1.9 ps, `make synth-unit UNIT=cpt_addr`) was not measured again after the change of its probe fold.
- `make synth` fits in two hours only with the flow's area mapping script. The timing script did not finish `cpt_tag` or `cpt_filt` in 90 minutes on a shared machine, so no slack of the timing mapping exists for the whole block.
- The reuse key of a unit in `make synth` covers the files that a text scan of module instantiations finds under the unit, the include files, the configuration and the constraints. A source that a unit reads some other way would not change its key.
- `cpt_aniso` with its eight exact centre dividers is 346,811 cells (`make synth`). The 32 texel decoders of `cpt_fmt` share one normalizer per channel across formats, but the unit is only 1,891 cells smaller (457,699, `make synth`), because most of it is the BC decoders, the sRGB tables and the weight products, not normalizers. A first design of the sharing was reverted: its decoder missed by 138.4 ps through the BC interpolation (`make synth-unit UNIT=cpt_fmt_texel`), and three runs of `make synth` stopped with "ABC failed with status B" (a segmentation fault of ABC) while mapping one decoder. The present design mapped in both of its runs, and its decoder alone meets setup by 352.8 ps (`make synth-unit UNIT=cpt_fmt_texel`), but why ABC crashed on the first design is not known.
- The pass queue keeps 8 entries of 2,049 bits (the pass record less the fields rebuilt at its head) in 45 `fakeregfile_32x46` macros, still with three quarters of their rows unused. A one-read one-write macro takes one row per cycle, so the macro count follows the entry width, and the line addresses (1,088 of the bits) cannot share a base, because the lines of one footprint can be a level apart at a repeat seam and a layer stride apart at a cube edge.
- The R32F lanes of `cpt_filt` compute on every quad and their results are discarded for the fp16 formats, with no gating. The window cannot overflow only because each lane's weights sum to at most 2^32, which a checker asserts and no proof covers.
- The Filter section says the sticky half unit is never taken for an exact tie, but after cancellation W + s/2 can itself be a tie, so an R32F result can differ from the correctly rounded exact sum in its last bit (`test_r32f.test_r32f_sticky_after_cancellation`). The specification's formula decides the result, and model and RTL follow it. Only that test and the -0 constants tell the extended float from the exact sum, because random R32F stimulus rarely does.
- `make pnr` covers every unit only in part. `cpt_desc`, `cpt_probe` and `cpt_data` are laid out as their queues, `cpt_filt`, `cpt_cube`, `cpt_aniso`, `cpt_addr`, `cpt_tag`, `cpt_fmt` and `cpt_req` as one replicated part each, so the rest of each unit (including the 256 data bank macros of `cpt_data`, the pass queue of `cpt_addr`, the delay RAM of `cpt_aniso` and the cube queue of `cpt_cube`) has not been placed or routed at any size. The queue runs of `cpt_desc`, `cpt_probe` and `cpt_data` do not pass. Each is a wide queue laid out alone (1,321, 1,429 and 1,149 bits), so over 2,300 of its port pins sit on the die edge and most of its input ports drive macro data pins with a 20 ps minimum input delay against the 50 ps hold of the macros. The request queue of `cpt_desc` failed in two attempts: at 40% core utilization global routing ended with 409 overflowing edges (worst 9 horizontal and 6 vertical) beside the port pins, and at 20% clock tree synthesis stopped at the flow's buffer limit while repairing hold from the ports to the macro data pins (worst -25.8 ps after 4,672 buffers). The pending queue of `cpt_data` failed in two attempts: at 30% clock tree synthesis stopped at the buffer limit (-36.1 ps after 5,404 buffers), and at 40% with a hold margin of 10 ps it routed globally with no overflow but the repair after global routing could not place its buffers (detailed placement failed). The quad queue of `cpt_probe` failed at 30% (global routing left 917 overflowing edges), and its second attempt at 35% with a hold margin of 10 ps did not finish detailed routing. The router left 9,253 violations after its first iteration, 2,213 after its second and 2,009 at 80% of its third, when the run was stopped after 133 minutes of detailed routing to free memory for other jobs (it had been resumed from its global routing result after a first run of the same attempt stopped at 71 minutes, in the same state). With two attempts made, the quad queue is listed as failed. The probe fold of `cpt_addr` missed setup at the slow corner by 11.3 ps in its first layout, on the stage-2 path from the fold depth through the reciprocal table to the along-edge product, and after the reciprocal lookup was moved into stage 1 its second layout passes with +170.1 ps. `cpt_tag_bank` has not been laid out, because it needs about 18 GB and over an hour beside other work. Alone, synthesized by `make synth-unit UNIT=<run>` and timed against the port budgets, these parts meet setup at the slow corner (the request queue of `cpt_desc` +973.7 ps, the quad queue of `cpt_probe` +295.1 ps, the pending queue of `cpt_data` +1,176.1 ps, `cpt_addr_probe_fold` +476.5 ps, `cpt_tag_bank` +342.0 ps). A fix for the queues would register the push data inside the queue before the macros or give the parts port budgets closer to what their neighbours inside the unit take, and neither has been made. Recovery and removal are checked in every layout run from the revision that added the check on, and pass in `cpt_axi` and `cpt_ret` (the runs with reset flops that passed), and the parts of `cpt_req`, `cpt_filt` and `cpt_cube`, laid out before the check, have no asynchronous reset pin in their RTL.
- The whole netlist has not been simulated, because its Icarus build would need about 40 GB (11 kB per cell, measured with the `cpt_filt` netlist by `make gl-reset GL_UNIT=cpt_filt`) on a machine of 23 GB. `make gl-reset` and `make gl-test` run each unit's netlist in place of its RTL instead, one at a time, and have passed with every unit's netlist.
- Formal (`make formal`): the fill proofs run `cpt_axi` and `cpt_tag_fill` at a small size (four trackers, eight AXI ids, eight rows) and the descriptor proofs run `cpt_desc_cache` with four read slots (at 16 slots they did not close in 23 minutes), and `cpt_desc_ready` runs `cpt_desc` with both descriptor caches at four entries and four read slots, so the full-size fill and descriptor logic is checked against the same properties only by the simulation checkers. Fill completion is proved unbounded (within 20 cycles of allocation) only with the descriptor port idle. With descriptor reads beside the fills it is a BMC to 50 cycles (within 22 cycles, with `ARREADY` always high), because the induction would need invariants for the descriptor reads that have not been written. With `ARREADY` stalls as well, descriptor reads (which take priority on the AR channel) hold fills back longer: a bound of 36 fails, and a bound of 40 held in a BMC to 64 cycles run once outside `make formal`, because it took 26 minutes. `cpt_tag_fill` cannot be proved below four trackers. The descriptor proofs cover the read slots (each miss read once, in order, for its own index, and reaching the head only after its read), not the look-up results themselves, including the correction of a stale look-up hit, which have only the unit testbench and bound checkers. Progress of a whole quad is proved only as a chain of per-unit bounds (test plan, Formal): `cpt_aniso` (9 cycles), `cpt_fmt` (2), `cpt_filt` (5 after a quad's last probe cycle), the order and lookup rule of `cpt_tag`, the line wait and issue rule of `cpt_data` for any head pass (`cpt_data_line:prove`) and the exact latency of `cpt_ret` (one cycle through an empty return queue, `cpt_ret:prove`) are proved unbounded at full size, the readiness of the head of `cpt_desc` unbounded at four read slots (`cpt_desc_ready:ready`), the order and credits of `cpt_data` unbounded with its pending queue at four entries (`make formal-long`), and `cpt_desc`, `cpt_probe` (15 cycles), `cpt_addr` (16 cycles, `make formal-long`), the issue rule of `cpt_data` and the issue of a tracked pass of `cpt_data` with no cut point (`cpt_data:link`, 14 cycles, `make formal-long`) only as BMCs, because `abc pdr` did not close them in 20 to 30 minutes and no queue invariants have been written. That a pass whose lines all hit is all-held in its first lookup cycle in `cpt_tag` is proved at full size per tag bank (`cpt_tag_hit`, banks 0 and 4 and the task that combines them in `make formal`, the other six banks in `make formal-long`), and so is the timing of `pend` (`cpt_tag_pend`, the same split). For a quad that hits everywhere, with no quad ahead, the proved bounds add up to the 32 + (Nmax - 1) cycles of the specification, under one condition that no proof covers in full: the `pend` bits of its lines are clear at the head of the pending queue of `cpt_data`. With misses, the waits for victim ways, `pend`, descriptor read slots and return credits have no proved bound. The per-cycle victim and tracker rules of `cpt_tag` are proved unbounded at full size (`cpt_tag_wait`), and a pass is proved all-held within 28 cycles of its first lookup cycle only under the condition that, from its 21st lookup cycle on, every line it does not hold hits or has a victim and four trackers are offered (`cpt_tag_wait:bound`). That condition is argued from fills completing within 20 cycles and references released within 20 cycles of their pass leaving `cpt_tag`, not proved, because no invariant ties the reference counts to the passes in the pending queue and fill completion is proved only at four trackers. A missed descriptor's read is proved to be on `dr` within 10 (texture) or 26 (sampler) cycles of its look-up only at four read slots and with `dr_ready` never low two cycles in a row (`cpt_desc_ready:read_texture`, `read_sampler`). So progress of a quad with misses is checked only by the 16,384-cycle guard of `cpt_top_formal_chk.sv`, and the conditional bound of `cpt_tag_wait:bound` has no concurrent assertion in the checkers. Request order is proved link by link from `cpt_req` to `cpt_ret`, with the pending queue of `cpt_data` at four entries and `cpt_desc` and `cpt_probe` bounded at 15 cycles and `cpt_addr` at 16 (the `cpt_addr` and `cpt_data` order proofs in `make formal-long` only), and `cpt_top_formal_chk.sv` checks it at the ports in every top-level test. `make formal-long` has not been run as a whole, and it fails on `cpt_tag_link:alloc`, whose k-induction does not close (its induction step fails at depth 1 on the candidate list, a rule that `cpt_tag_pend:free` and `cpt_tag_wait:trackers` prove), and on `cpt_tag_link:alloc_bmc`, which did not finish. Every other task of `formal/long.txt` has passed when run on its own with `sby`, `cpt_tag_hit:need1` to `need7` (417 to 563 s each) and the covers of `cpt_tag_hit:need0` and `cpt_tag_link:alloc` among them. The per-proof hang guard is 5,400 s.
- The replay of the texel cache (`dv/tests/cache_replay.py`), which checks the fills and error flags of `test_cache.test_long_random_stream_with_evictions` and `test_errors.test_random_fill_errors`, bounds the read of a pass only by the fills that the pass found, because the specification does not say that passes read in request order, and where the sets of a pass are replayed apart it takes the least bound over the outcomes of each group of sets. It can therefore still accept a way reused before its holder read. The Cache placement section gives neither the number of ways nor a victim rule, so the replay and the placement model take four ways from the architecture.
- `test_cube.test_cube_fill_error_per_copy` leaves out a quad that would raise the victim outcomes of its burst past 64 (7 quads in the last run, beside the 96 sent), because following more outcomes quadruples its run time for two more quads.
- The descriptor model replaces the least recently used entry once 64 indices are held, one of the outcomes that the specification allows, so read counts are checked exactly only up to 64 distinct indices. Which quads are merged onto a failed read depends on timing and is not modelled; the tests accept any leading run of error responses, as the specification allows.
- A run of 32 quads that each use a texture and a sampler not cached, after an invalidate, takes 446 cycles (`test_perf.test_descriptor_miss_run`), about two memory latencies, where one memory latency plus issue would be 304 cycles. The request queue holds 16 quads and each kind has 16 read slots, so the look-ahead reaches only 16 new descriptors of a kind per memory latency, as the specification states. Sixteen such quads take 244 cycles, within one latency plus issue. The test asserts ceil(quads / 16) memory latencies plus issue (480 cycles for the 32-quad run), so no check fails on the missed figure.
- The victim of `cpt_desc` is a not-recently-used approximation, not the least recently used entry, so after its used bits are cleared an entry used two quads earlier can be replaced (the specification only forbids the previous quad's). Texture descriptor reads go ahead of sampler reads on AR, and a sampler read's wait is bounded only because every read slot belongs to a quad in the request queue.
- The `cpt_aniso` testbench checks the record of an error quad only for its order, slot and error flag, because the specification gives an error quad no probe, level or coordinate.
- The Feline setup forms the LOD of the widened minor radius from log tables and the step length from a reciprocal table, as the specification states, so near a tie of the ceiling rule the two can take different branches.
- The Murphi cycle model of `cpt_tag` was cut to stay under five minutes (no fill errors, two tag banks with two trackers, one lane per tag bank, and only the last beat of a fill passing through the fill write stage of `cpt_data`, with no address), as the cache protocol chapter states. It took 242 s for 367,132 states (`make model`) at a load of about 15 to 20, so it may take longer than five minutes on a busier machine. A fill error that meets the fill write stage is covered only by simulation (`test_fill_timing`, `test_errors.test_random_fill_errors`).
- The `cpt_data` unit testbench (`make -C dv/units UNITS=data`) takes about 3 minutes from a cold compiler cache on one core (its build 2.5 minutes), above the two minutes aimed at for a unit testbench. With a warm cache it takes about 30 s. The specification gives no value for the `tx_data` element of a texel whose enable is clear (such a texel reaches no port, because a texel with zero weight takes no part and a border texel is replaced by the border colour), so the testbench checks only that its `tvalid` bit is clear. The specification does not say whether a fill beat that is in the fill write stage when `rst_n` falls reaches the data banks, so the testbench accepts either and fills such a line again before reading it.
- `cpt_ram_sp` and the `fakeram7_64x256` model are no longer instantiated by any unit.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` record and parameter files, `common/` RAM wrappers, the RAM-backed FIFO and the reset synchroniser, `sim/` macro simulation models, `checkers/` bound assertion checkers and cover points, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/model/` | Python and NumPy reference model and the float EWA reference |
| `dv/tests/` | cocotb top-level testbench and tests, `cases/` generated test inputs |
| `dv/units/` | unit testbenches of `cpt_tag`, `cpt_data`, `cpt_desc`, `cpt_aniso`, `cpt_cube`, the centre divider, the `cpt_addr` folding and address path, `cpt_fmt` and `cpt_filt` |
| `dv/mutants.tsv`, `dv/planted_bugs.tsv` | the mutant table and the table of deliberate test bugs |
| `dv/coverage_exclusions.tsv`, `dv/coverage_misses.tsv` | coverage exclusions with their reasons, and the known coverage misses |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `cache_protocol.rst`, `design_review.rst`, `test_plan.rst` |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `formal/` | SymbiYosys harnesses and proof files, and the script behind `make formal` |
| `syn/` | OpenROAD flow configuration and constraints, the scripts behind `make synth`, `make pnr` and the gate-level checks |
| `sw/cpt_regs.h` | register and descriptor header for software |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs `ccache` (with `apt-get`, when it is missing) and the pinned Python packages into `build/venv`, then runs `make lint elab formal`, `make -k test`, `make coverage-report` on the counts of those test runs, and `make mutants`. On four or more cores, lint, elab and formal run beside the tests. Every step runs to its end, and the run fails at the end if any step failed. There is no time budget, so every mutant row runs to its result on every run. One compiler cache (`build/ccache`) serves every Verilator build of the run. The run prints the time of each step and the total.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on the simulation build with and without the bound checkers, and slang on the simulation build |
| `make test` | model unit tests, unit testbenches, the cocotb top-level tests, and four top-level modules again on three named random initial states (`make test-init-seeds`) |
| `make coverage` | every test as `make test` does, then `make coverage-report`: line and branch coverage of the shipped RTL per unit and for the block, and the count of every cover point, against the 90% target |
| `make mutants` | every row of `dv/mutants.tsv` against its test or proof, on a copy of the RTL each, where a proof whose inputs match the record of its passing run in `dv/mutant_proofs/records.tsv` is not run again (`MUTANT_ARGS=--reprove` runs it) (`make mutants-refresh` follows moved lines, replaces rows whose line is gone and draws one control and one data row for each unit whose files changed since the table was last committed) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make model` | the Murphi models (outside CI, installs `rumur`) |
| `make formal` | the SymbiYosys proofs in `formal/` (FIFO order, request intake and the slot table, in-order return and its progress, fill ownership, fill fairness and fill progress at a small size, descriptor read slots at a small size, the per-unit order and progress bounds of the quad path, the lookup, `pend`, victim and tracker rules of `cpt_tag` per tag bank) except those of `formal/long.txt`, one line per proof with its time, failing on any result but a pass |
| `make formal-long` | the proofs of `formal/long.txt` (the order and credits of `cpt_data`, the order and offer bound of `cpt_addr` and its covers, the issue of a tracked pass of `cpt_data` with no cut point, the per-bank tasks of `cpt_tag` for the tag banks that CI leaves out, and the tasks that have not been run), too long for CI (outside CI) |
| `make synth` | every unit by the OpenROAD flow's synthesis for ASAP7, the top with the units as black boxes, and OpenSTA on the linked netlist at the slow and fast corners (outside CI) |
| `make synth-unit UNIT=cpt_tag` | the same flow with one unit as the top, with the project's constraints on its ports (outside CI) |
| `make pnr` | the OpenROAD flow from synthesis to routing, one unit per run (`PNR_RUNS`), with slack at both corners, DRC and unrouted nets read from the routed design (outside CI) |
| `make gl-reset` | the netlist of `make synth` in Icarus, started from unknown state, through reset (outside CI) |
| `make gl-test GL_UNIT=cpt_ret` | `test_gl_stream` in Icarus with one unit's netlist in place of its RTL, or the whole netlist with `GL_UNIT=cpt_top` (outside CI) |
| `python3 scripts/planted_bugs.py` | each deliberate test bug of `dv/planted_bugs.tsv` on a copy of the RTL against its test (outside CI) |

Verilator 5.052 (with `verilator_coverage`), slang, Yosys 0.69 with `yosys-smtbmc` and `yosys-abc`, SymbiYosys (`sby`), `eqy`, `yices-smt2`, `bitwuzla`, `make`, `g++`, `python3`, `shuf` and `cksum` are expected on `PATH`, and `.ci/run` stops when one is missing. `ccache` is installed by `.ci/run` when it runs as root. Synthesis and layout need the OpenROAD flow (`FLOW_HOME`), and the gate-level checks need Icarus Verilog.
