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
- bilinear or mip-mapped Gaussian 2x2 probes per sampler, and four parameter sets (high-quality and high-efficiency presets from reset, two programmable)
- 2D textures, 2D arrays and cube maps, up to 16384 texels on a side with 15 levels
- cube maps with face selection per lane, the face coordinates rounded exactly, face-space derivatives by the quotient rule with exact products (from the quad's directions or from explicit 3-component vectors), probes stepped in face coordinates, and probes and texels folded across edges and corners onto the adjacent faces, at the hit latency and rate of 2D textures
- RGBA8 unorm, snorm and sRGB, RGB10A2, RG16, RGBA16F, R32F (filtered and returned in fp32), BC1, BC3, BC4 and BC5
- repeat, mirror, clamp-to-edge and clamp-to-border wrapping, with the border colour converted per format
- depth compare with all eight functions, filtered to fractional visibility in every filter mode
- 64-entry texture and sampler descriptor caches with descriptor checks, invalidation under traffic and error quads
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
| Streaming 1:1 trilinear RGBA8, 160-cycle memory, 8x8-quad tiles, 2048 quads | at least 0.9 quads per cycle | 0.963 in steady state, 0.875 including the cold start | `make test` (`test_perf.test_streaming_trilinear_throughput`) |
| The same stream in scanline order, 512 texels wide | at least 0.9 quads per cycle | 0.971 in steady state, 0.802 including the cold start | `make test` (`test_perf.test_streaming_trilinear_scanline_throughput`) |
| The same stream in scanline order, 2048 texels wide | none (outside the stated workload) | 0.600 in steady state, 56.1 bytes per quad, because a level's group holds 256 lines, fewer than one line row of level 0 | `make test` (`test_perf.test_streaming_trilinear_scanline_wide`) |
| Mean absolute error against the float EWA reference, per channel | 0.02 (high quality), 0.03 (high efficiency, custom) | worst 0.0201 (high quality, bilinear probes), 0.0195 (high quality, Gaussian), at most 0.0197 for the others | `make test` (`dv/model/tests/test_ewa.py`) |

### Synthesis

`make synth` synthesizes each of the thirteen units that `cpt_top` instantiates (`cpt_rst_sync` and `cpt_cube` included) as its own top, with the OpenROAD flow's synthesis and the one configuration and constraint file in `syn/`. Up to `SYN_JOBS` units run at once (three by default), and a unit starts only while enough memory is free. The top's own logic is then mapped with every unit as a black box, the units' netlists are linked into it, and OpenSTA times the linked netlist: setup at the slow corner (WC) and hold at the fast corner (BC), with the 2.5 ns clock. Paths between units are timed through the linked netlist, so no share of the cycle is assumed at a unit boundary. Arrays over 4,096 bits become RAM macros behind the project wrappers in every unit, and the report checks this per unit.

Every port of the block, and of a unit synthesized alone, has its own minimum and maximum delay (30% of the cycle outside at the slow end, a launch no earlier than 20 ps after the edge and 20 ps of hold at the fast end). The delays are taken from the clock at one register of the design, which is the ideal edge before clock tree synthesis and the tree's own insertion delay after it, because the neighbours sit on the same tree. Before placement only data pins are timed. Recovery and removal at the asynchronous reset pins are left out, and paths from `rst_n` and through the unbuffered `rst_sync_n` are false paths, because the reset tree is built only in layout.

A unit keeps the netlist of its last run when a hash of its sources (the files of `rtl/cpt_top.f` that it instantiates, and the include files), `syn/config.mk` and the constraints is unchanged, and the report names the units that were reused. `SYN_REUSE_FROM` names another build directory whose netlists of the same hash are copied. The report reader fails on a missing report, a missing section or a line that it cannot parse. `make synth-unit UNIT=cpt_tag` runs one unit's synthesis alone and times it against its own port delays.

Technology mapping uses the flow's area script (one mapping pass) rather than its timing script, which repeats resynthesis and mapping five times. With the timing script, mapping took 86% of the synthesis time of `cpt_data`, and the runs of `cpt_tag` and `cpt_filt` were stopped after about 90 minutes on this machine, shared with other jobs, having mapped 4 of the 9 modules of `cpt_tag` and 4 of the 16 channel modules of `cpt_filt`. Slack figures below are therefore those of the area mapping.

The full-size block was synthesized and timed by `make synth` on this revision, with every unit synthesized in the run (none reused). The thirteen unit runs took 63 minutes, at most seven at once, and `cpt_filt` was the last to finish. Linking and timing both corners took about 17 minutes more, one corner after the other (each OpenSTA run used about 7.5 GB). Figures are unplaced and before any buffer tree or hold repair, so nets of high fanout are buffered only by the mapper.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cells of the whole block | none | 3,536,054 (the top's own logic maps to no cell) | `make synth` |
| RAM macros | none | 452 | `make synth` |
| Worst setup slack, WC corner | at least 0 ps at 2.5 ns | -20,539 ps in `cpt_data`, and -737 ps in `cpt_filt`, the worst of the other units | `make synth` |
| Worst hold slack, BC corner | at least 0 ps | -1.9 ps, from `record_r_q` of `cpt_desc` to the write data of the delay RAM of `cpt_aniso`, a macro with a 50 ps hold requirement (hold repair belongs to layout) | `make synth` |

| Unit | Cells | Macros | Worst setup slack (WC) | Worst path |
|---|---|---|---|---|
| `cpt_rst_sync` | 5 | 0 | +2,361 ps | between its two synchroniser flops |
| `cpt_req` | 57,184 | 0 | +1,027 ps | lane coordinate register to the leading-zero stage of an implicit derivative subtract |
| `cpt_desc` | 28,243 | 32 | +532 ps | request queue output data to its RAM count |
| `cpt_cube` | 501,492 | 20 | +883 ps | lane stage 3 to the cube queue |
| `cpt_aniso` | 346,811 | 23 | +355 ps | delay pointer to the write address of the delay RAM |
| `cpt_probe` | 54,535 | 32 | +554 ps | quad queue head count to its read request |
| `cpt_addr` | 320,436 | 47 | +108 ps | pass queue head count to its RAM count |
| `cpt_tag` | 405,446 | 0 | +202 ps | input buffer read entry to the fill wait register |
| `cpt_data` | 279,486 | 292 | -20,539 ps (18,176 endpoints below 0) | `fw_beat` in `cpt_tag` through one INVx1 that drives the write enables of 520 macro pins, a net that the mapper cannot buffer across the RAM wrappers |
| `cpt_fmt` | 459,590 | 0 | +28 ps | `cpt_data` texel register to the first decode stage |
| `cpt_filt` | 1,073,009 | 0 | -737 ps (1,360 endpoints below 0) | R32F accumulator of lane 1, `s3_magnitude_q` to `s4_sticky_q` |
| `cpt_ret` | 5,674 | 6 | +1,050 ps | `resp_ready` (port) to the return queue write pointer |
| `cpt_axi` | 4,143 | 0 | +1,302 ps | `s_apb_paddr` (port) to a parameter register |

These are the figures of the first full-size run, so no earlier figures of the whole block exist to compare them with.

### Layout

`make pnr` runs the OpenROAD flow on ASAP7 from synthesis to the final report, with the RAM macros and the same configuration and constraints as `make synth`, one run at a time. The block is far past 40,000 cells, so it is laid out unit by unit, each unit with its own ports constrained as in synthesis. A run is named in `PNR_RUNS` (the small units by default), and `CPT_FLOW_ARGS` passes a flow setting to one run. After routing, the script times the routed design with its extracted parasitics at both corners and counts unrouted signal nets, and `syn/report_pnr.py` reads that report and the detailed router's violation count. It fails on a missing report or section, a line that it cannot parse, an unrouted net, a DRC violation or a negative slack.

The default runs are the small units, whole: `cpt_ret`, `cpt_axi`, `cpt_desc` and `cpt_req` (4,143 to 57,184 cells in synthesis). The other units (from 54,535 cells for `cpt_probe` to over a million for `cpt_filt`) are past what one layout run can take on this machine, and no reduced-size run of them is set up, because the sizes that would shrink them are project-wide constants of `rtl/include/cpt_defs.vh`, not unit parameters.

| Run | Size | Cells | Macros | Core area | Setup slack WC, BC | Hold slack WC, BC | DRC violations | Make target |
|---|---|---|---|---|---|---|---|---|
| `cpt_ret` | whole | 5,145 | 6 | 3,139 um2 | +843 ps, +926 ps | +33.5 ps, -2.4 ps | 0 (every net routed) | `make pnr` |
| `cpt_axi` | whole | not done (stopped in detailed routing, 997 violations after the first router iteration) | | | | | | `make pnr` |
| `cpt_desc` | whole | not done | | | | | | `make pnr` |
| `cpt_req` | whole | not done | | | | | | `make pnr` |

`cpt_ret` misses hold at the fast corner by 2.4 ps, from the input port `rs_data` through two buffers to the write data of a return queue RAM macro, whose hold requirement is 50 ps against the 20 ps minimum input delay. The clock tree step had repaired 248 such endpoints with 405 buffers, and the remaining margin was lost after routing. This run was synthesized with the flow's timing mapping script, before the configuration moved to the area script. With port delays taken from the ideal clock, the same step had found 1,081 hold endpoints at up to -167 ps and stopped at the flow's buffer limit, which is why the constraints take port delays from the clock at a register.

### Gate-level checks

`make gl-test GL_UNIT=...` runs `test_gl_stream` (trilinear and anisotropic quads that miss and then hit, with one fill that returns SLVERR on its first beat, every response compared with the reference model) in Icarus Verilog, with one unit's synthesized netlist and the asap7 cell models in place of that unit's RTL. The whole netlist of 3.5 million cells has not been simulated. The same test passes on the RTL in Icarus and in Verilator.

| Netlist in place of the RTL | Result | Make target |
|---|---|---|
| `cpt_ret` | pass | `make gl-test GL_UNIT=cpt_ret` |
| `cpt_desc` | pass | `make gl-test GL_UNIT=cpt_desc` |
| `cpt_req` | pass | `make gl-test GL_UNIT=cpt_req` |
| `cpt_probe` | pass | `make gl-test GL_UNIT=cpt_probe` |
| `cpt_axi` | pass | `make gl-test GL_UNIT=cpt_axi` |
| `cpt_rst_sync` | pass | `make gl-test GL_UNIT=cpt_rst_sync` |
| `cpt_cube`, `cpt_aniso`, `cpt_addr`, `cpt_tag`, `cpt_data`, `cpt_fmt`, `cpt_filt` | not run | `make gl-test` |

`make gl-reset` builds the whole linked netlist of `make synth` with `syn/gl_reset_tb.v`, which starts from unknown state, asserts `rst_n` with every other input idle and checks `req_ready`, `resp_valid`, `m_axi_arvalid`, `m_axi_rready` and `s_apb_pready` at every edge against the reset section of the specification (low in reset, and `req_ready`, `m_axi_rready` and `s_apb_pready` high from edge 3). It passed on the RTL in Icarus, built by hand with the same testbench. It has not been run on the netlist.

### Known issues

Each line is a failing or missing check, with its reason.

- The cube fold is linear: a probe that leaves its face by a depth d lands at depth d on the adjacent face (held to half a face), where the projection of the same point would land nearer the edge, at d / (1 + 2d) in face units. Anisotropic footprints that reach far past an edge are therefore placed too deep into the adjacent face. The specification states this, and no test bounds the error, because the float EWA comparison covers 2D textures only.
- The high-quality preset with bilinear probes misses its EWA error bound on one channel: 0.0201 on blue against 0.02 (`make test`, `dv/model/tests/test_ewa.py`, an expected failure). The other channels and every other preset and probe filter are within their bounds.
- The two-part length approximation exceeds the 1.2% error stated in the Feline paper by a little: its worst error is +1.213% at b = 5a/32. The model test `test_length_within_stated_bound` is an expected failure.
- Mutants (`dv/mutants.tsv`, each applied to a copy of the RTL, run by `make mutants` in CI): of the 37 rows in force, 32 are killed, m22 is proved equivalent by `eqy`, and m02 and m16 use both allowed waivers. Two survive and are listed here. m21 in `cpt_probe` gives a finished lane a wrong probe offset, which `cpt_addr` never reads because the lane is masked. m28 in `cpt_fp32_sub` changes only the sign of an exact zero derivative, which no unit reads. Neither has a test that kills it, and an `eqy` proof of its own module cannot hold because the module's output does change.
- `cpt_cube` is 501,492 cells (`make synth`, area mapping), mostly the 48 exact 24x24 multipliers that form every cross product before the face is known, and `cpt_aniso` with its eight exact centre dividers is 346,811 cells.
- The exact R32F accumulators (about 86,000 cells per lane) and the per-texel data select of `cpt_data` (279,486 cells for the unit in `make synth`, mostly the 32 texel selects, each choosing one of 16 rows of 256 bits) are large. Selecting the level's group first would roughly halve the data select and has not been done.
- The pass queue (8 entries of about 2,140 bits) occupies 47 `fakeregfile_32x46` macros with three quarters of their rows unused.
- Test weaknesses: the aliasing test (`test_cache.test_aliased_element_sizes`) also passes on the earlier bank layout and has not been shown to catch a tag without the element class; the placement model in `dv/model/cache.py` is valid only while nothing is evicted, so its tests invalidate texels between phases; the random fill-error test fails only lines that are fetched once in a burst; depth compare is tested in 7 of the 11 formats; the EWA comparison uses maxProbes 16 and repeat wrapping only.
- The Feline setup forms the LOD of the widened minor radius from log tables and the step length from a reciprocal table, as the specification states, so near a tie of the ceiling rule the two can take different branches.
- The Murphi cycle model of `cpt_tag` was cut to stay under five minutes (no fill errors, two tag banks with two trackers, one lane per tag bank), as the cache protocol chapter states.
- `cpt_data` and `cpt_aniso` (apart from its centre divider) have no testbench of their own. They are covered by the top-level tests and their bound checkers. The `cpt_addr` testbench (`dv/units/cubefold`) checks every pass record of random and edge probe cycles against the folding, layout and placement rules.
- `.ci/run` took 995 s in the last clean-clone run on an 8-core machine, of which the mutant rows took 410 s (the proofs run beside the tests). On a 2-core machine the mutant rows are not expected to fit in the 30-minute budget, and `make mutants` then reports the rows it could not start as not run, which fails the run.
- The coverage target is not set up.
- `make synth` misses hold at the fast corner by 1.9 ps before placement, from `record_r_q` of `cpt_desc` to a RAM macro of `cpt_aniso`.
- `make synth` (unplaced, area mapping) misses setup at the slow corner in two units. In `cpt_data`, 18,176 endpoints fail, worst -20,539 ps, because `fw_beat` of `cpt_tag` reaches 520 macro write-enable pins through one INVx1 that the mapper cannot buffer across the RAM wrappers. That net needs the buffer tree of placement, and `cpt_data` has no layout run. In `cpt_filt`, 1,360 endpoints fail, worst -737 ps, in the R32F accumulators (`s3_magnitude_q` to `s4_sticky_q` of lane 1), a logic depth that the RTL must split. `cpt_fmt` meets setup by only +28 ps, from the texel register of `cpt_data` to its first decode stage.
- `make synth` fits in two hours only with the flow's area mapping script. The timing script did not finish `cpt_tag` or `cpt_filt` in 90 minutes, so no slack of the timing mapping exists for the whole block.
- The reuse key of a unit in `make synth` covers the files that a text scan of module instantiations finds under the unit, the include files, the configuration and the constraints. A source that a unit reads some other way would not change its key.
- `make pnr` has one finished run. `cpt_ret` is routed with no DRC violation but misses hold at the fast corner by 2.4 ps, on a path from the input port `rs_data` to a RAM macro's write data (50 ps macro hold against a 20 ps minimum input delay). `cpt_axi`, `cpt_desc` and `cpt_req` were not laid out in time, and the larger units have neither a whole nor a reduced-size run.
- The whole netlist has not been simulated: `make gl-reset` has not been run on it, and `make gl-test` has passed only with `cpt_ret`, `cpt_desc`, `cpt_req`, `cpt_probe`, `cpt_axi` and `cpt_rst_sync` in place of their RTL, and has not been run with the eight large units.
- The fill proofs of `make formal` are bounded (14 cycles from reset for id reuse and beat routing, 10 cycles for the rows that beats land on), because the solver slows sharply past these depths at full size. They show that a fill keeps one row of its own, not that it is the row allocated to its tracker, which only the simulation checker covers. No formal proof covers progress (that a fill is requested or a response leaves within a bound). `cpt_fifo_ram` is proved alone at depths 4 and 6 and inside `cpt_ret` at 16. Its depths 8 and 192 are checked only by the simulation checker.


## Layout

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` record and parameter files, `common/` RAM wrappers, the RAM-backed FIFO and the reset synchroniser, `sim/` macro simulation models, `checkers/` bound assertion checkers, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/model/` | Python and NumPy reference model |
| `dv/tests/` | cocotb top-level testbench and tests, `cases/` generated test inputs |
| `dv/units/` | unit testbenches of `cpt_tag`, `cpt_cube`, the centre divider, the `cpt_addr` folding and address path, `cpt_fmt` and `cpt_filt` |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `cache_protocol.rst`, `design_review.rst`, `test_plan.rst` |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `formal/` | SymbiYosys harnesses and proof files, and the script behind `make formal` |
| `syn/` | OpenROAD flow configuration and constraints, the scripts behind `make synth`, `make pnr` and the gate-level checks, and their report readers |
| `sw/cpt_regs.h` | register and descriptor header for software |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the pinned Python packages into `build/venv` and `ccache` (with `apt-get`, when it is missing), runs `make lint test elab formal` and then `make mutants` with what is left of a 30-minute budget. Mutant rows that cannot start within the budget are reported as not run and fail CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, with the bound checkers |
| `make test` | model unit tests, unit testbenches, the cocotb top-level tests, and four top-level modules again on three named random initial states (`make test-init-seeds`) |
| `make mutants` | every row of `dv/mutants.tsv` against its test, on a copy of the RTL each (`make mutants-refresh` follows moved lines and replaces rows whose line is gone) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make model` | the Murphi models (outside CI, installs `rumur`) |
| `make formal` | the SymbiYosys proofs in `formal/` (FIFO order, in-order return, fill id reuse and beat routing), one line per proof, failing on any result but a pass |
| `make synth` | every unit by the OpenROAD flow's synthesis for ASAP7, the top with the units as black boxes, and OpenSTA on the linked netlist at the slow and fast corners (outside CI) |
| `make synth-unit UNIT=cpt_tag` | the same flow with one unit as the top, with the project's constraints on its ports (outside CI) |
| `make pnr` | the OpenROAD flow from synthesis to routing, one unit per run (`PNR_RUNS`), with slack at both corners, DRC and unrouted nets read from the routed design (outside CI) |
| `make gl-reset` | the netlist of `make synth` in Icarus, started from unknown state, through reset (outside CI) |
| `make gl-test GL_UNIT=cpt_ret` | `test_gl_stream` in Icarus with one unit's netlist in place of its RTL, or the whole netlist with `GL_UNIT=cpt_top` (outside CI) |

Verilator 5.052, slang, Yosys 0.69 and the OpenROAD flow are expected on `PATH` (and `FLOW_HOME` for synthesis).
