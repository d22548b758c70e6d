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
- Feline anisotropic filtering with 1 to 16 probes per lane, round-to-nearest or ceiling probe counts with widening, symmetric probe patterns and a normalized Gaussian weight table.
- Bilinear or mip-mapped Gaussian 2x2 probes, and four writable parameter sets, of which sets 0 and 1 reset to the high-quality and high-efficiency presets.
- 2D textures, 2D arrays and cube maps up to 16384 texels on a side with 15 levels. Cube probes that leave a face are folded projectively onto the adjacent face at the 2D hit latency and rate.
- RGBA8 (unorm, snorm and sRGB), RGB10A2, RG16, RGBA16F, R32F, BC1, BC3, BC4 and BC5. R32F is accumulated in an extended float and rounded once.
- Repeat, mirror, clamp-to-edge and clamp-to-border wrapping, and depth compare with all eight functions in every format and filter mode.
- 64-entry texture and sampler descriptor caches with descriptor checks, invalidation under traffic and look-ahead over 16 quads.
- 32 KB 16-bank non-blocking texel cache with one pass per probe cycle, also at wrap seams and cube edges, and 96 fill trackers.
- SLVERR and DECERR handling on descriptor reads and fills, with every accepted quad answered.

## Running

CI calls `.ci/run`. It installs the pinned Python packages of `dv/requirements.txt` into `build/venv` (and `ccache` when it is missing), runs `make lint elab formal` beside `make -k test` on four or more cores and one after the other on fewer, then `make coverage-report` and `make mutants`, and fails at the end if any step failed. The test command, as `.ci/run` calls it, is `make -k test`.

| Target | Runs | CI |
|---|---|---|
| `make lint` | Verilator `-Wall`, with and without the bound checkers, and slang | yes |
| `make elab` | Yosys, failing on latches, loops, undriven and multiply driven nets | yes |
| `make test` | model, unit and top-level tests, and four modules on three random initial states | yes |
| `make formal` | the proofs of `formal/` not listed in `formal/long.txt` | yes |
| `make mutants` | each row of `dv/mutants.tsv` on a copy of the RTL | yes |
| `make coverage` | `make test`, then line, branch and cover-point counts | as `make coverage-report` |
| `make test-long`, `make formal-long` | the long random tests at their long lengths, the proofs of `formal/long.txt` | no |
| `make model` | the Murphi models of the texel cache protocol | no |
| `make synth`, `make synth-unit UNIT=<unit>` | synthesis for ASAP7, timed at both corners | no |
| `make pnr` | layout, one run per entry of `PNR_RUNS` | no |
| `make gl-reset`, `make gl-test GL_UNIT=<unit>` | a unit's netlist in Icarus through reset and `test_gl_stream` | no |
| `python3 scripts/planted_bugs.py` | the deliberate test bugs of `dv/planted_bugs.tsv` | no |

Verilator 5.052 (with `verilator_coverage`), slang, Yosys 0.69 with `yosys-smtbmc` and `yosys-abc`, SymbiYosys, `eqy`, `yices-smt2`, `bitwuzla`, `make`, `g++`, `python3`, `shuf` and `cksum` are expected on `PATH`, and `.ci/run` stops when one is missing. Synthesis and layout need the OpenROAD flow (`FLOW_HOME`), and the gate-level checks need Icarus Verilog.

## Measured results

Targets are those of the specification. Targets of latency, time and error are maxima, and the others minima. The test plan names the test behind each figure of `make test`, and the implementation chapter gives the method and the full figures of every synthesis, layout and gate-level run. Layout is done unit by unit, because the block is far past 40,000 cells, and `PNR_RUNS` has a whole-unit run for six units and part runs for the other seven. A layout run passes when every net is routed with no DRC violation and no setup, hold, recovery or removal slack is negative at WC or BC. A layout line gives the worst setup and hold slack of the two corners, and a gate-level line the results of `make gl-reset` and `make gl-test`. The 8-core CI run is of this revision's RTL, and commits after it change documents and the fp helpers that `test_length` takes from the model (the module passes after it). The 2-core run is of an earlier revision, before the 12-bit length setup, its tests and mutant rows.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hit latency, point to trilinear RGBA8 | 32 cycles | 32 cycles | `make test` |
| Hit throughput, point to trilinear RGBA8 | 1 quad per cycle | 1.000 | `make test` |
| Hit latency and throughput, BC1, BC3, BC4, BC5, R32F | 32, 1 | 32, 1.000 | `make test` |
| The same at repeat seams, sizes 3 to 13, RGBA8 and RGBA16F | 32, 1 | 32, 1.000 | `make test` |
| Anisotropic hit latency, Nmax 1, 2, 8, 16 | 32 + (Nmax - 1) | 32, 33, 39, 47 | `make test` |
| Anisotropic hit throughput, Nmax 1, 2, 8, 16 | 1 / Nmax | 1.0000, 0.5000, 0.1250, 0.0625 | `make test` |
| 16 probes on the u seam of a 12-wide repeat texture | 47, 1/16 | 47, 0.0625 | `make test` |
| Cube hits on edges and corners, Nmax 1, 8, 16 | 32 + (Nmax - 1), 1 / Nmax | 32, 39, 47, 1.0000, 0.1250, 0.0625 | `make test` |
| Cube hits, RGBA16F, R32F, BC1, BC3 | 32, 1 | 32, 1.000 | `make test` |
| Streaming 1:1 trilinear RGBA8, 160-cycle memory, 8x8-quad tiles, 2048 quads | 0.9 quads per cycle | 0.959 steady, 0.871 with the cold start | `make test` |
| The same in scanline order, 512 texels wide | 0.9 | 0.967 steady, 0.799 with the cold start | `make test` |
| The same in scanline order, 2048 texels wide | none | 0.600 steady, 56.1 bytes per quad | `make test` |
| 16 and 32 quads with new descriptors after an invalidate | one memory latency plus issue | 244 cycles (16), 446 cycles (32, missed) | `make test` |
| Textures 5, 69, 133, 197 alternated, and 64 then a 65th | 32, 1 | 32, 1.000, no descriptor read after warm-up | `make test` |
| Reads outstanding on AR | 96 fills, 32 descriptor reads | 96, 32 | `make test` |
| Mean error against the float EWA reference, 2D, maxProbes 16 | 0.02 (high quality), 0.03 (others) | high quality 0.0195 to 0.0233, others at most 0.0232 | `make test` |
| The same, maxProbes 8 and 4 | 0.02, 0.03 | high quality 0.0222 to 0.0306, high efficiency at most 0.0301, custom at most 0.0310 | `make test` |
| The same on cube maps, 64-texel faces, maxProbes 16 | 0.02, 0.03 | high quality 0.0172 to 0.0207, high efficiency at most 0.0237 | `make test` |
| Line and branch coverage of the shipped RTL | 90% of lines and branches, every cover point | 99.8% of lines (2,559 of 2,563), 100.0% of branches (2,906 of 2,906), every unit at 96.6% or more, 77 of 77 cover points, at the CI lengths, in the 8-core CI run below | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 69 rows in force: 57 killed, 10 proved equivalent, 2 waived | `make mutants` |
| CI run from a clean clone, 2 cores | 120 minutes | 2,628 s (44 minutes), passed on 2105f94 with no other job of the project running. Steps: lint 41 s, elab 31 s, formal 591 s, test 792 s, coverage 1 s, mutants 1,157 s | `env HOME= taskset -c 0,1 .ci/run` |
| CI run from a clean clone, 8 cores | about 30 minutes (aim) | 1,808 s (30 minutes), passed on e2ecbc2 with no other job of the project running. Steps: test 767 s, lint, elab and formal beside it 1,122 s, coverage 2 s, mutants 662 s | `env HOME= .ci/run` |
| Synthesis, cells of the whole block | none | 3,639,842 | `make synth` |
| Synthesis, RAM macros | none | 460 | `make synth` |
| Synthesis, worst setup slack at WC | 0 ps | +110.9 ps, `cpt_addr` stage 4 to stage 5 | `make synth` |
| Synthesis, worst hold slack at BC | 0 ps | -2.0 ps before hold repair, the delay RAM write register to its macro | `make synth` |
| Synthesis, worst setup slack at WC of the six units with a RAM-backed queue, each alone | 0 ps | +110.9 ps (`cpt_addr`), every unit positive | `make synth-unit UNIT=<unit>` |
| Layout `cpt_rst_sync` whole | pass | pass, +2,360.3 ps, +34.2 ps | `make pnr PNR_RUNS=cpt_rst_sync` |
| Layout `cpt_req` whole | pass | pass, +212.5 ps, +25.2 ps | `make pnr PNR_RUNS=cpt_req` |
| Layout `cpt_axi` whole | pass | pass, +810.1 ps, +22.7 ps | `make pnr PNR_RUNS=cpt_axi` |
| Layout `cpt_ret` whole | pass | pass, +684.2 ps, +18.0 ps | `make pnr PNR_RUNS=cpt_ret` |
| Layout `cpt_desc` whole | pass | failed in two attempts, detailed placement | `make pnr PNR_RUNS=cpt_desc` |
| Layout `cpt_probe` whole | pass | not finished, detailed routing outgrows the 23 GB of memory (one attempt) | `make pnr PNR_RUNS=cpt_probe` |
| Layout `cpt_filt`, a term of an R32F lane | pass | pass, +273.5 ps, +29.1 ps | `make pnr PNR_RUNS=cpt_filt/cpt_filt_term:EXP_W=8,MANT_W=23,KEEP_SUBNORMAL=0,LOW_W=17` |
| Layout `cpt_cube`, a cross-product block | pass | pass, +192.0 ps, +35.5 ps | `make pnr PNR_RUNS=cpt_cube/cpt_cube_cross` |
| Layout `cpt_cube`, cube queue | pass | pass, +679.9 ps, +15.7 ps | `make pnr PNR_RUNS=cpt_cube/cpt_fifo_ram:DEPTH=32,WIDTH=916` |
| Layout `cpt_aniso`, one of 8 centre dividers | pass | pass, +222.8 ps, +38.6 ps | `make pnr PNR_RUNS=cpt_aniso/cpt_aniso_centre` |
| Layout `cpt_aniso`, one of 4 setup lanes | pass | pass, +81.6 ps, +29.2 ps | `make pnr PNR_RUNS=cpt_aniso/cpt_aniso_lane` |
| Layout `cpt_aniso`, delay RAM | pass | failed in two attempts, global routing congestion, then macro placement | `make pnr PNR_RUNS=cpt_aniso/cpt_aniso_delay:WIDTH=1024` |
| Layout `cpt_data`, pending queue | pass | failed in two attempts, hold buffer limit at clock tree synthesis | `make pnr PNR_RUNS=cpt_data/cpt_fifo_sliced:DEPTH=192,WIDTH=1149,SLICES=3` |
| Layout `cpt_data`, one of 16 data banks | pass | pass, +345.2 ps, +15.0 ps | `make pnr PNR_RUNS=cpt_data/cpt_data_bank` |
| Layout `cpt_addr`, probe fold of one lane | pass | pass, +170.1 ps, +21.7 ps | `make pnr PNR_RUNS=cpt_addr/cpt_addr_probe_fold` |
| Layout `cpt_addr`, pass queue | pass | failed in two attempts, global routing congestion, then hold buffer limit | `make pnr PNR_RUNS=cpt_addr/cpt_fifo_sliced:DEPTH=8,WIDTH=2049,SLICES=3` |
| Layout `cpt_tag`, one of 8 tag banks | pass | failed, -1.1 ps at WC (the better of two runs), +37.3 ps | `make pnr PNR_RUNS=cpt_tag/cpt_tag_bank CPT_FLOW_ARGS="CORE_UTILIZATION=55 SETUP_SLACK_MARGIN=40"` |
| Layout `cpt_fmt`, one of 32 texel decoders | pass | pass, +121.0 ps, +32.7 ps | `make pnr PNR_RUNS=cpt_fmt/cpt_fmt_texel` |
| Gate level, each of the 13 units in place of its RTL | pass | every unit passes `make gl-reset` and `make gl-test` | `make gl-reset gl-test GL_UNIT=<unit>` |
| Gate level, whole `cpt_top` | pass | not run | `make gl-reset gl-test` |

## Release gate

Version 1.0 is released when every condition below holds on one revision. The layout condition does not hold yet.

| Condition | State on this revision |
|---|---|
| Every feature of the specification built and tested at the top level | met: the test plan's table of features names top-level tests for each, and the EWA error is measured on the model that every top-level test matches bit for bit |
| No data corruption or hang among the known issues | met: no known issue is one, and progress with misses is checked by a cycle guard, not proved |
| A clean-clone `.ci/run` passes | met, on 8 cores on the code of this revision and on 2 cores on an earlier one (Measured results) |
| `make synth`, and `make gl-reset` and `make gl-test` per unit, on the netlists of this revision | met |
| `make pnr` with every run of `PNR_RUNS` made, or listed as missed after two attempts | not met: `cpt_probe` whole has not finished |

## Known issues

Each line is a failing or missing check, a missed figure or a weakness, with its reason. The chapter named in a group's heading gives the detail.

### Design and targets (Test plan, Limits of the checks)

- Cube EWA error, high quality, bilinear probes, misses 0.02 at corners (0.0207), for a reason not yet traced (`test_ewa_cube`, expected failure).
- 2D EWA error, high quality, misses 0.02 at maxProbes 16 under repeat (0.0201) and clamp to edge (0.0233) and at maxProbes 8 and 4, because Feline itself misses (0.0202 in double precision).
- 2D EWA error at maxProbes 4 under clamp to edge misses 0.03 for high efficiency, Gaussian probes (0.0301), and a custom ceiling-rule set (0.0310), for the same reason.
- The length of the LOD and the Feline setup errs by up to +1.2129% against the true length of the fp32 parts (-1.1635% at the low end, on random fp32 vectors of every exponent), above the required 1.2%, because the coefficients that the specification takes from Feline alone reach +1.2134% (`test_length_within_stated_bound`, expected failure).
- A Feline radius lies up to 1.52% below the true length of its vector (x -1.5204%, thin parallelograms -1.33% in the minor radius), because radii keep the 9-bit mantissas of the setup and so lose up to 2^-8 more than the length.
- 32 quads with new descriptors take 446 cycles, not 304, because the look-ahead reaches 16 quads and 16 read slots per kind, as specified.
- After cancellation an R32F result can differ from the rounded exact sum in its last bit, because the specified formula decides.
- The R32F lanes of `cpt_filt` have no enable, because no operand gating is built, so they spend power on fp16 quads.
- The queue macros read their oldest row even while the head is full, because a read enable decided from `pop` would be the worst path of `cpt_probe`, so they spend read power.
- `cpt_desc` can replace an entry used two quads earlier, because its victim is not-recently-used, as allowed.
- A sampler read's wait is bounded only by the request queue, because texture reads go first on AR.
- Near a ceiling-rule tie the widened LOD and the step length can disagree, because separate tables are specified.

### Synthesis, layout and gate level (Implementation)

- `make synth` misses hold at BC by 2.0 ps, from the delay RAM write register to its macro, because hold is repaired only in layout.
- Units timed alone miss hold where a flop or port drives a macro data pin directly, by 10.7 ps in `cpt_desc` (port `dd_data`) and by 1.6 ps at the queue write registers (48.4 ps clock-to-output against the 50 ps hold of `fakeregfile_32x46`), because hold is repaired only in layout.
- Synthesis uses the area mapping, because the timing mapping does not finish `cpt_tag` or `cpt_filt` in 90 minutes.
- The synthesis reuse key finds sources by a text scan of instantiations, so a source read otherwise does not change it.
- `cpt_aniso` and `cpt_fmt` are large, because of eight exact centre dividers and of BC decode, sRGB tables and weight products.
- The `cpt_addr` pass queue leaves three quarters of its 45 macros' rows unused, because its 2,049-bit entry sets the count.
- Seven of the thirteen units are laid out only in parts, because they are too large to route here.
- `cpt_desc` whole fails detailed placement in two attempts, because its 42 macros stand close and each open mask pin has a tie cell beside it.
- `cpt_probe` whole does not finish, because its detailed routing with 8 threads outgrows the 23 GB here (stopped at 23.2 GB with nothing beside it).
- The pending queue of `cpt_data` fails hold repair in two attempts, because its macro write data pins miss hold by up to 186 ps between the separate clock trees of its macros and flops and repair reaches the flow's buffer limit.
- The pass queue of `cpt_addr` fails in two attempts, global routing between its 45 macros 4 um apart and then hold repair at the buffer limit with wider channels, because its 2,049-bit ports sit on the die edge under the port budgets of the SDC.
- The delay RAM part of `cpt_aniso` fails in two attempts, global routing between its closely packed macros and then macro placement with a wider halo, so the hold path of `make synth` is in no passing run.
- The tag bank misses setup at WC by 1.1 ps from the input `lk_set_oh` to the output `lk_vic_way`, because a part alone gives each port 30% of the cycle where its neighbours take less.
- No layout run holds the worst synthesis path of `cpt_addr` (stage 4 to 5) or of `cpt_tag`, because no part smaller than the unit holds them.
- The whole netlist is not simulated, because its Icarus build needs about 40 GB of the 23 GB here.

### Verification (Test plan, Limits of the checks, and Cache protocol, Murphi models)

- The mutant step reuses a test's unmutated result when it is newer than the sources, a check by file time only, so a result of other build options would be accepted.
- `make test-long` writes into the results of `make test`, so a later `make coverage-report` reports the long lengths.
- Mutant m21 is waived, because no proof follows a masked lane from `cpt_probe` to `cpt_fmt`.
- Mutant m57 is waived, because no equivalence check of `cpt_data` finishes.
- The proofs of m28, m66 and m90 rest on steps read in the RTL, because no proof of those steps is written.
- A mutant proof whose record matches is not rerun, so a tool rebuilt under the same version goes unnoticed.
- That the R32F window cannot overflow is asserted by a checker, not proved, because no proof harness holds a lane's weight sum.
- Fill and descriptor-slot proofs run at four trackers and four read slots, because larger sizes do not close.
- Fill completion beside descriptor reads is bounded, because the descriptor read invariants are not written.
- The descriptor proofs cover the read slots, not the look-up results, which only simulation checks.
- The quad progress links of `cpt_desc`, `cpt_probe`, `cpt_addr` and the issue of `cpt_data` are bounded, because `abc pdr` does not close them.
- The hit-latency chain assumes, unproved, that a hitting pass finds its `pend` bits clear at the pending queue head, because no invariant ties the `pend` bits to the queued passes.
- Progress with misses has only a 16,384-cycle guard, because no invariant ties reference counts to queued passes.
- The condition of `cpt_tag_wait:bound` is argued, not proved, and no checker asserts it, for the same reason.
- The read rule of the `cpt_data_bank` checker takes the form of the RTL, so it misses a misreading that both share, no proof runs the checker, and its cover point is outside the coverage target.
- Request order is proved at four pending entries with bounded links, because no queue invariants are written.
- `make formal-long` is not run as a whole, because it takes hours, and it fails on `cpt_tag_link:alloc` and `alloc_bmc`, whose proofs do not close.
- The cache replay can accept a way reused before its holder read, because the specification does not order reads.
- No test streams hitting quads whose probe counts differ from quad to quad, so the later-of rule of the specification's Performance section is argued from the design, not measured.
- No test replaces a descriptor entry while its read is in flight, so the second read of an index that the specification allows then is not exercised.
- The cache replay and the residency model accept any free way as a victim, not only the way after the rotating pointer, because they keep no pointers.
- `test_length_near_three_eighths` reads its LOD through levels that alternate black and white, so on its own it cannot tell an LOD two levels off, which only its model comparison sees.
- `test_cube_fill_error_per_copy` leaves out quads with over 64 victim outcomes (7 of 96), to bound its run time.
- Descriptor read counts are exact only up to 64 indices, because the model picks one allowed victim rule.
- Merging onto a failed descriptor read is not modelled, so tests accept any leading run of error responses.
- The `cpt_aniso` testbench checks an error quad's order, slot and flag only, because no other field is specified.
- The Murphi cycle model is cut to five minutes, so a fill error at the fill write stage is checked in simulation only.
- The Murphi cycle model takes 242 s of its five-minute limit, so a slower machine can time it out.
- The `cpt_data` testbench checks only `tvalid` of a disabled texel and either outcome of a beat cut by reset, because neither is specified.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` records and parameters, `common/` RAM wrapper, RAM-backed queues and reset synchronizer, `sim/` macro models, `checkers/` bound checkers and cover points, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/` | reference model (`model/`), top-level cocotb tests (`tests/`), unit testbenches (`units/`), and the mutant, deliberate test bug and coverage tables |
| `formal/` | SymbiYosys harnesses and proof files |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `syn/` | OpenROAD flow configuration, constraints, and the synthesis, layout and gate-level scripts |
| `scripts/` | elaboration, coverage, mutant and deliberate test bug scripts, and the table generators |
| `doc/` | specification (`interface.rst`), `architecture.rst`, `cache_protocol.rst`, `design_review.rst`, `test_plan.rst`, `implementation.rst` |
| `sw/cpt_regs.h` | register and descriptor header for software |
