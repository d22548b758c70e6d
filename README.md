# Capraia-TMU

Capraia-TMU is an anisotropic texture mapping unit for the shader cluster of a headset GPU. It accepts one 2x2 pixel quad per clock on a valid/ready request port, filters each lane through a 32 KB non-blocking texel cache, and returns one response per quad in request order. Texels and descriptors are read over a 256-bit AXI4 read port with 96 line fills in flight. An APB4 slave holds the descriptor table bases, the invalidate command and the anisotropy parameter sets. The design is hand-written Verilog-2005 for one 400 MHz clock on ASAP7.

Version: 1.0 (release gate not yet met)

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

## Features

- Point, bilinear, trilinear and anisotropic filtering, with implicit or explicit derivatives, LOD bias, explicit LOD and sampler LOD clamps.
- Anisotropic filtering by the Feline algorithm with 1 to 16 probes per lane, round-to-nearest or ceiling probe counts with widening, symmetric probe patterns and a normalized Gaussian weight table.
- Bilinear or mip-mapped Gaussian 2x2 probes per sampler, and four writable parameter sets, of which sets 0 and 1 reset to the high-quality and high-efficiency presets.
- 2D textures, 2D arrays and cube maps up to 16384 texels on a side with 15 levels. Cube probes that leave a face are folded projectively onto the adjacent face at the hit latency and rate of 2D textures.
- RGBA8 (unorm, snorm and sRGB), RGB10A2, RG16, RGBA16F, R32F, BC1, BC3, BC4 and BC5. R32F is accumulated in an extended float and rounded once to fp32.
- Repeat, mirror, clamp-to-edge and clamp-to-border wrapping, with the border color converted per format.
- Depth compare with all eight functions in every format, filtered to fractional visibility in every filter mode.
- 64-entry texture and sampler descriptor caches with descriptor checks, invalidation under traffic and look-ahead over a 16-quad request queue.
- 32 KB 16-bank non-blocking texel cache with one pass per probe cycle, also at wrap seams and cube edges, and 96 fill trackers.
- SLVERR and DECERR handling on descriptor reads and fills, with every accepted quad answered.

## Running

CI calls `.ci/run`. It installs the pinned Python packages of `dv/requirements.txt` into `build/venv` (and `ccache` when it is missing), runs `make lint elab formal` beside `make -k test` on four or more cores and one after the other on fewer, then `make coverage-report` and `make mutants`. It prints the time of each step and fails at the end if any step failed. The test command, as `.ci/run` calls it, is `make -k test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on the simulation build with and without the bound checkers, and slang |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | model unit tests, unit testbenches, the cocotb top-level tests, and four top-level modules again on three named random initial states (`make test-init-seeds`), the long random tests at their CI lengths |
| `make test-long` | the same with the long random tests at twice their CI lengths (`CPT_TEST_LENGTH=long`, outside CI) |
| `make coverage` | every test, then line and branch coverage per unit and for the block, and the count of every cover point (`make coverage-report` reads existing counts) |
| `make formal` | the SymbiYosys proofs of `formal/` except those of `formal/long.txt`, one line per proof with its time |
| `make formal-long` | the proofs of `formal/long.txt`, too long for CI (outside CI) |
| `make mutants` | every row of `dv/mutants.tsv` against its test or proof, each on a copy of the RTL (`make mutants-refresh` follows moved lines and draws rows for changed units) |
| `make model` | the Murphi models of the texel cache protocol (outside CI, installs `rumur`) |
| `make synth` | every unit through the OpenROAD flow's synthesis for ASAP7, the linked netlist timed by OpenSTA at both corners (outside CI) |
| `make synth-unit UNIT=cpt_tag` | the same flow with one unit or part as the top (outside CI) |
| `make pnr` | the OpenROAD flow from synthesis to routing, one run per entry of `PNR_RUNS` (outside CI) |
| `make gl-reset`, `make gl-test GL_UNIT=cpt_ret` | a unit's netlist in Icarus, from unknown state through reset, and through `test_gl_stream` (outside CI) |
| `python3 scripts/planted_bugs.py` | each deliberate test bug of `dv/planted_bugs.tsv` on a copy of the RTL against its test (outside CI) |

Verilator 5.052 (with `verilator_coverage`), slang, Yosys 0.69 with `yosys-smtbmc` and `yosys-abc`, SymbiYosys, `eqy`, `yices-smt2`, `bitwuzla`, `make`, `g++`, `python3`, `shuf` and `cksum` are expected on `PATH`, and `.ci/run` stops when one is missing. Synthesis and layout need the OpenROAD flow (`FLOW_HOME`), and the gate-level checks need Icarus Verilog.

## Measured results

The targets are those of the specification. The test plan names the tests that measure them, and the implementation chapter gives the method and the per-unit detail of every synthesis, layout and gate-level run. A layout run meets its target when every net is routed with no DRC violation and no setup, hold, recovery or removal slack is negative at the WC or BC corner. Layout slacks below are the worst of the two corners.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hit latency, point to trilinear RGBA8 | at most 32 cycles | 32 cycles | `make test` (`test_perf.test_hit_latency`) |
| Hit throughput, point to trilinear RGBA8 | 1 quad per cycle | 1.000 | `make test` (`test_perf.test_hit_throughput`) |
| Hit latency and throughput, BC1, BC3, BC4, BC5, R32F | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 | `make test` (`test_perf.test_format_hit_latency`, `test_format_hit_throughput`) |
| Hit latency and throughput at repeat seams, sizes 3 to 13, RGBA8 and RGBA16F | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 | `make test` (`test_perf.test_seam_hits`) |
| Anisotropic hit latency, Nmax 1, 2, 8, 16 | 32 + (Nmax - 1) cycles | 32, 33, 39, 47 cycles | `make test` (`test_perf.test_aniso_hit_latency`) |
| Anisotropic hit throughput, Nmax 1, 2, 8, 16 | 1 quad per Nmax cycles | 1.0000, 0.5000, 0.1250, 0.0625 | `make test` (`test_perf.test_aniso_hit_throughput`) |
| 16-probe footprint on the u seam of a 12-wide repeat texture | 47 cycles, 1 quad per 16 cycles | 47 cycles, 0.0625 | `make test` (`test_perf.test_seam_sixteen_probes`) |
| Cube hit latency and throughput on edges and corners, Nmax 1, 8, 16 | 32 + (Nmax - 1) cycles, 1 quad per Nmax cycles | 32, 39, 47 cycles, 1.0000, 0.1250, 0.0625 | `make test` (`test_perf.test_cube_hit_latency`, `test_cube_hit_throughput`) |
| Cube hit latency and throughput, RGBA16F, R32F, BC1, BC3 | 32 cycles, 1 quad per cycle | 32 cycles, 1.000 | `make test` (`test_perf.test_cube_format_hits`) |
| Streaming 1:1 trilinear RGBA8, 160-cycle memory, 8x8-quad tiles, 2048 quads | at least 0.9 quads per cycle | 0.959 steady, 0.871 with the cold start | `make test` (`test_perf.test_streaming_trilinear_throughput`) |
| The same in scanline order, 512 texels wide | at least 0.9 quads per cycle | 0.967 steady, 0.799 with the cold start | `make test` (`test_perf.test_streaming_trilinear_scanline_throughput`) |
| The same in scanline order, 2048 texels wide | none (outside the stated workload) | 0.600 steady, 56.1 bytes per quad | `make test` (`test_perf.test_streaming_trilinear_scanline_wide`) |
| 16 and 32 quads with new descriptors after an invalidate | one memory latency plus issue | 244 cycles (16 quads), 446 cycles (32 quads, missed) | `make test` (`test_perf.test_descriptor_miss_run`) |
| Texture indices 5, 69, 133, 197 alternated, and 64 indices then a 65th | 32 cycles, 1 quad per cycle | 32 cycles, 1.000, no descriptor read after warm-up | `make test` (`test_perf.test_d1_alternating_indices`, `test_d1_sixty_four_then_another`) |
| Reads outstanding on AR | 96 fills and 32 descriptor reads | 96 and 32 | `make test` (`test_descriptors.test_all_ids_outstanding`) |
| Mean error against the float EWA reference, 2D, maxProbes 16 | 0.02 (high quality), 0.03 (high efficiency, custom) | high quality 0.0194 to 0.0233, others at most 0.0232 | `make test` (`dv/model/tests/test_ewa.py`) |
| The same, maxProbes 8 and 4 | 0.02, 0.03 | high quality 0.0221 to 0.0305, high efficiency at most 0.0300, custom at most 0.0310 | `make test` (`dv/model/tests/test_ewa.py`) |
| The same on cube maps, 64-texel faces, maxProbes 16 | 0.02, 0.03 | high quality 0.0171 to 0.0207, high efficiency at most 0.0237 | `make test` (`dv/model/tests/test_ewa_cube.py`) |
| Line and branch coverage of the shipped RTL | 90% of lines and branches, every cover point | 99.8% of lines (2,521 of 2,527), 99.9% of branches (2,880 of 2,883), every unit at 96.6% or more, 77 of 77 cover points, at the CI lengths, in the 8-core CI run below | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 61 rows in force: 50 killed, 9 proved equivalent, 2 waived | `make mutants` |
| CI run from a clean clone, 2 cores | within 120 minutes | 1,353 s (23 minutes), passed on 2486419 with no other job of the project running. Steps: lint 27 s, elab 19 s, formal 319 s, test 403 s, coverage 0 s, mutants 578 s | `env HOME= taskset -c 0,1 .ci/run` |
| CI run from a clean clone, 8 cores | about 30 minutes (aim) | 1,531 s, passed on 14ed248 with no other job running. Steps: test 656 s, lint, elab and formal beside it 1,038 s, mutants 468 s | `env HOME= .ci/run` |
| Synthesis, cells of the whole block | none | 3,533,597 (RTL before the queue write register) | `make synth` |
| Synthesis, RAM macros | none | 460 (the same run) | `make synth` |
| Synthesis, worst setup slack at WC, 2.5 ns clock | at least 0 ps | +110.9 ps, `cpt_addr` stage 4 texel index to stage 5 line address (the same run) | `make synth` |
| Synthesis, worst hold slack at BC | at least 0 ps | -1.9 ps, `cpt_desc` to a delay RAM macro of `cpt_aniso`, before hold repair (the same run) | `make synth` |
| Synthesis, worst setup slack at WC of the six units with a RAM-backed queue, each alone with the queue write register | at least 0 ps | +110.9 ps (`cpt_addr`), every unit positive | `make synth-unit UNIT=<unit>` |
| Layout, `cpt_rst_sync` whole | pass | pass, setup +2,360.3 ps, hold +34.2 ps, 0 DRC | `make pnr PNR_RUNS=cpt_rst_sync` |
| Layout, `cpt_req`, one of 12 subtracters | pass | pass, setup +103.8 ps, hold +41.2 ps, 0 DRC | `make pnr PNR_RUNS=cpt_req/cpt_fp32_sub` |
| Layout, `cpt_axi` whole | pass | pass, setup +667.1 ps, hold +27.9 ps, 0 DRC | `make pnr PNR_RUNS=cpt_axi` |
| Layout, `cpt_ret` whole | pass | pass on the RTL before the queue write register, setup +743.3 ps, hold +14.0 ps, 0 DRC, not laid out with it | `make pnr PNR_RUNS=cpt_ret` |
| Layout, `cpt_filt`, one term of an R32F lane | pass | pass, setup +273.5 ps, hold +29.1 ps, 0 DRC | `make pnr PNR_RUNS=cpt_filt/cpt_filt_term:EXP_W=8,MANT_W=23,KEEP_SUBNORMAL=0,LOW_W=17` |
| Layout, `cpt_cube`, one cross-product block | pass | pass, setup +192.0 ps, hold +35.5 ps, 0 DRC | `make pnr PNR_RUNS=cpt_cube/cpt_cube_cross` |
| Layout, `cpt_aniso`, one of 8 centre dividers | pass | pass, setup +222.8 ps, hold +38.6 ps, 0 DRC | `make pnr PNR_RUNS=cpt_aniso/cpt_aniso_centre` |
| Layout, `cpt_desc`, request queue | pass | failed on the RTL before the queue write register (routing congestion at 40%, hold repair at 20% utilization), not run with it | `make pnr PNR_RUNS=cpt_desc/cpt_fifo_sliced:DEPTH=16,WIDTH=1321,SLICES=3` |
| Layout, `cpt_probe`, quad queue | pass | failed on the RTL before the queue write register (routing congestion at 30%, detailed routing unfinished at 35%), not run with it | `make pnr PNR_RUNS=cpt_probe/cpt_fifo_ram:DEPTH=16,WIDTH=1429` |
| Layout, `cpt_data`, pending queue | pass | failed: clock tree synthesis stops at the flow's hold buffer limit (7,113 buffers inserted, 40% utilization) | `make pnr PNR_RUNS=cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3` |
| Layout, `cpt_addr`, probe fold of one lane | pass | pass, setup +170.1 ps, hold +21.7 ps, 0 DRC | `make pnr PNR_RUNS=cpt_addr/cpt_addr_probe_fold` |
| Layout, `cpt_tag`, one of 8 tag banks | pass | failed in two attempts, best setup -1.1 ps at WC (port `lk_set_oh` to port `lk_vic_way`), hold +37.3 ps, 0 DRC | `make pnr PNR_RUNS=cpt_tag/cpt_tag_bank` |
| Layout, `cpt_fmt`, one of 32 texel decoders | pass | pass, setup +121.0 ps, hold +32.7 ps, 0 DRC | `make pnr PNR_RUNS=cpt_fmt/cpt_fmt_texel` |
| Layout, `cpt_cube`, cube queue (32 x 916) | pass | pass, setup +679.9 ps, hold +15.7 ps, recovery +1,633.9 ps, removal +28.9 ps, 0 DRC, 24,207 cells, 20 macros | `make pnr PNR_RUNS=cpt_cube/cpt_fifo_ram:DEPTH=32,WIDTH=916` |
| Gate level, `cpt_rst_sync` netlist | pass | reset pass, stream pass | `make gl-reset gl-test GL_UNIT=cpt_rst_sync` |
| Gate level, `cpt_axi` netlist | pass | reset pass, stream pass | `make gl-reset gl-test GL_UNIT=cpt_axi` |
| Gate level, `cpt_ret` netlist | pass | reset pass, stream pass (netlist before the queue write register) | `make gl-reset gl-test GL_UNIT=cpt_ret` |
| Gate level, `cpt_desc` netlist | pass | reset pass, stream pass (netlist before the queue write register) | `make gl-reset gl-test GL_UNIT=cpt_desc` |
| Gate level, `cpt_probe` netlist | pass | reset pass, stream pass (netlist before the queue write register, the stream run on an earlier build with the same reuse key) | `make gl-reset gl-test GL_UNIT=cpt_probe` |
| Gate level, `cpt_req` netlist | pass | reset pass, stream pass (the stream run on an earlier build with the same reuse key) | `make gl-reset gl-test GL_UNIT=cpt_req` |
| Gate level, `cpt_data` netlist | pass | reset pass, stream pass (netlist before the queue write register) | `make gl-reset gl-test GL_UNIT=cpt_data` |
| Gate level, `cpt_aniso` netlist | pass | reset pass, stream pass (the stream run on an earlier build with the same reuse key) | `make gl-reset gl-test GL_UNIT=cpt_aniso` |
| Gate level, `cpt_addr` netlist | pass | reset pass, stream pass (netlist before the queue write register) | `make gl-reset gl-test GL_UNIT=cpt_addr` |
| Gate level, `cpt_cube` netlist | pass | reset pass, stream pass (netlist before the queue write register) | `make gl-reset gl-test GL_UNIT=cpt_cube` |
| Gate level, `cpt_tag` netlist | pass | reset pass, stream pass (the stream run on an earlier build with the same reuse key) | `make gl-reset gl-test GL_UNIT=cpt_tag` |
| Gate level, `cpt_fmt` netlist | pass | reset pass, stream pass | `make gl-reset gl-test GL_UNIT=cpt_fmt` |
| Gate level, `cpt_filt` netlist | pass | reset pass, stream pass | `make gl-reset gl-test GL_UNIT=cpt_filt` |
| Gate level, whole `cpt_top` netlist | pass | not run | `make gl-reset gl-test` |

Layout is done unit by unit, because the block is far past 40,000 cells. `cpt_rst_sync`, `cpt_axi` and `cpt_ret` are laid out whole, and every other unit as the parts that hold its worst synthesis path or its macros. In the gate-level runs each unit's netlist from `make synth` runs in place of its RTL in Icarus, one unit at a time, through reset from unknown state (`make gl-reset`) and through `test_gl_stream` (`make gl-test`).

The two CI runs differ in the mutant step, which on 14ed248 keeps each row's copy of the RTL only while the row runs. Commits after 14ed248 change documents and the layout list only.

## Known issues

Each line is a failing or missing check, a missed figure or a weakness, with its reason. The test plan (Limits of the checks) and the implementation chapter give the detail.

- Cube EWA error, high quality, bilinear probes, misses 0.02 on corners (0.0207), cause not traced (`test_ewa_cube`, expected failure).
- 2D EWA error, high quality, misses 0.02 at maxProbes 16 under repeat (0.0201) and clamp to edge (0.0233) and at maxProbes 8 and 4, because Feline itself misses (0.0202 in double precision).
- 2D EWA error at maxProbes 4, clamp to edge, misses 0.03 for high efficiency with Gaussian probes (0.0300) and a custom ceiling-rule set (0.0310), for the same reason.
- The two-part length approximation errs by up to 1.213%, above the stated 1.2%, because the coefficients that the specification takes from Feline reach it (`test_length_within_stated_bound`, expected failure).
- 32 quads with new descriptors take 446 cycles, not 304, because the look-ahead reaches 16 quads and 16 read slots per kind, as specified.
- The mutant step takes a test's unmutated result from the test step when the results are newer than the sources, a check by file time only, so a result of other build options newer than the sources would be accepted.
- `make test-long` writes into the results folders of `make test`, so a `make coverage-report` after it reports the long lengths.
- Mutant m21 is waived, because no proof follows a masked lane's position from `cpt_probe` to `cpt_fmt`.
- Mutant m57 is waived, because no equivalence check of `cpt_data` finishes.
- The proofs of m28 and m66 each rest on steps read in the RTL, not proved.
- A mutant proof whose record matches is not rerun, so a tool rebuilt under the same version goes unnoticed.
- `make synth` misses hold at BC by 1.9 ps, because hold is repaired only in layout, and no layout run holds that path.
- Units timed alone miss hold at macro data pins, for the same reason. On the RTL before the queue write register `cpt_data` misses by 15.6 ps, `cpt_addr` by 1.9 ps and `cpt_cube` by 1.4 ps, and with it `cpt_desc` misses by 10.7 ps (port `dd_data` to a descriptor cache macro).
- The hold of `cpt_addr` alone of -1.9 ps predates its present probe fold. With the present fold it is measured only with the queue write register (-1.6 ps).
- Synthesis uses the area mapping, because the timing mapping does not finish `cpt_tag` or `cpt_filt` in 90 minutes.
- The synthesis reuse key finds sources by a text scan of instantiations, so a source read otherwise does not change it.
- `cpt_aniso` and `cpt_fmt` are large (346,811 and 457,699 cells), because of eight exact centre dividers and of BC decode, sRGB tables and weight products.
- The pass queue of `cpt_addr` leaves three quarters of its 45 macros' rows unused, because the 2,049-bit entry sets the count.
- The R32F lanes of `cpt_filt` have no enable, so they spend power on fp16 quads whose R32F result is discarded.
- That the R32F window cannot overflow is asserted by a checker, not proved.
- After cancellation an R32F result can differ from the rounded exact sum in its last bit, because the specification's formula decides (`test_r32f_sticky_after_cancellation`).
- Layout covers each unit but three only in part, because the units are too large to route here, so the rest (the data banks among it) is not placed or routed.
- The queue runs of `cpt_desc` and `cpt_probe` fail, because a wide queue alone has over 2,300 edge pins and ports that drive macro data pins. Both ran on the RTL before the queue write register and have not been run with it.
- `cpt_desc`, `cpt_probe` and `cpt_req` are not laid out whole, the data bank, pending queue, pass queue and delay RAM are in no passing run, and `cpt_data_bank` and a module of the `cpt_aniso` delay RAM do not exist yet, because the layout of the block as parts is not finished.
- The tag bank run misses setup at WC by 1.1 ps after two attempts, on the combinational path from the input `lk_set_oh` to the output `lk_vic_way`, because a part laid out alone gives each port 30% of the cycle where its neighbours in `cpt_tag` take less.
- `make synth` of the whole block, `make gl-reset` and `make gl-test` have not been run on the six units with the queue write register, and `cpt_ret` has not been laid out again, because they need long runs that this revision has not had.
- The pending queue of `cpt_data` laid out alone fails hold repair at clock tree synthesis, because its 1,149 input ports take the port budgets of the SDC and repair reaches the flow's buffer limit. With the write register it has been run at one setting only.
- The write register drives each queue macro's write data from a flop with 48.4 ps clock-to-output against the 50 ps hold of `fakeregfile_32x46`, so the units alone miss hold by 1.6 ps before layout repairs it (`make synth-unit`).
- The queue macros read their oldest row in every cycle in which the RAM holds an entry, even while the head is full, so they spend read power that a read decided from `pop` would save.
- No layout run holds the worst synthesis path (`cpt_addr`, stage 4 to 5), because its part was chosen by an earlier worst path.
- The whole netlist is not simulated, because its Icarus build needs about 40 GB of the 23 GB here.
- Fill and descriptor-slot proofs run at four trackers and four read slots, because larger sizes do not close.
- Fill completion with descriptor reads beside it is a bounded proof, because the invariants for descriptor reads are not written.
- The descriptor proofs cover the read slots, not the look-up results, which only simulation checks.
- The links of `cpt_desc`, `cpt_probe`, `cpt_addr` and the issue of `cpt_data` in the quad progress chain are bounded proofs, because `abc pdr` does not close them.
- The hit-latency chain assumes, without proof, that a hitting pass finds its `pend` bits clear at the pending queue head.
- Progress with misses has no proved bound, only a 16,384-cycle guard, because no invariant ties reference counts to queued passes.
- The condition of `cpt_tag_wait:bound` is argued, not proved, and no checker asserts it.
- The read rule of the `cpt_data_bank` checker takes the form of the RTL, so it misses a misreading that both share, no proof runs the checker, and its cover point is outside the coverage target.
- Request order is proved with a four-entry pending queue and bounded links, because no queue invariants are written.
- `make formal-long` is not run as a whole and fails on `cpt_tag_link:alloc` and `alloc_bmc`, whose proofs do not close.
- The cache replay can accept a way reused before its holder read, because the specification does not order reads.
- The replay and placement model take four ways from the architecture, because the specification gives none.
- `test_cube_fill_error_per_copy` leaves out quads with over 64 victim outcomes (7 of 96), to bound its run time.
- Descriptor read counts are exact only up to 64 indices, because the model picks one allowed victim rule.
- Merging onto a failed descriptor read is not modelled, so tests accept any leading run of error responses, as allowed.
- `cpt_desc` can replace an entry used two quads earlier, because its victim is not-recently-used, as allowed.
- A sampler read's wait is bounded only by the request queue, because texture reads go first on AR.
- The `cpt_aniso` testbench checks an error quad only for order, slot and flag, because the specification gives no other field.
- Near a ceiling-rule tie the widened LOD and the step length can disagree, because the specification uses separate tables.
- The Murphi cycle model is cut to run in five minutes, so a fill error at the fill write stage is checked only in simulation.
- The Murphi cycle model takes 242 s under load, so it may pass five minutes on a busier machine.
- The `cpt_data` testbench checks only `tvalid` of a disabled texel and accepts either outcome of a beat cut by reset, because neither is specified.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` record and parameter files, `common/` RAM wrapper, RAM-backed FIFOs and the reset synchronizer, `sim/` macro simulation models, `checkers/` bound assertion checkers and cover points, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/model/` | Python and NumPy reference model and the float EWA reference |
| `dv/tests/` | cocotb top-level testbench and tests, `cases/` generated test inputs |
| `dv/units/` | unit testbenches of `cpt_tag`, `cpt_data`, `cpt_desc`, `cpt_aniso`, `cpt_cube`, the centre divider, the `cpt_addr` folding, `cpt_fmt`, `cpt_filt` and the RAM-backed queues (`cpt_fifo_ram`, `cpt_fifo_sliced`) |
| `dv/mutants.tsv`, `dv/planted_bugs.tsv` | the mutant table and the table of deliberate test bugs |
| `dv/coverage_exclusions.tsv`, `dv/coverage_misses.tsv` | coverage exclusions with their reasons, and the known coverage misses |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `cache_protocol.rst`, `design_review.rst`, `test_plan.rst`, `implementation.rst` (synthesis, layout and gate-level checks) |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `formal/` | SymbiYosys harnesses and proof files, and the script behind `make formal` |
| `syn/` | OpenROAD flow configuration and constraints, and the scripts behind `make synth`, `make pnr` and the gate-level checks |
| `sw/cpt_regs.h` | register and descriptor header for software |
