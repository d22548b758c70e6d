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

Synthesis (`make synth`: the OpenROAD flow's synthesis for ASAP7 with the RAM macros, then OpenSTA at the slow and fast corners with a 2.5 ns clock and a per-unit report) is set up in `syn/`. A full-size run passed the flow's memory check (every array over 4,096 bits is a RAM macro behind a project wrapper) and was stopped in technology mapping after about 85 minutes, so no cell count or slack of the whole block is claimed. That run was on the RTL before cube maps (which add `cpt_cube`, the cube queue and the centre dividers) and before the timing changes in `cpt_tag` and `cpt_probe`, and the full size has not been run since.

`make synth-unit UNIT=cpt_tag` runs the same flow with one unit as the top. It reads the same file list, configuration and constraints, keeps the unit's own submodules as separate modules as the full run does, maps arrays over 4,096 bits to the same RAM macros, and gives every port of the unit the project's input and output delays (30% of the cycle at the slow end). The unit's `rst_n` port stands for the synchronised reset and is left untimed, as `rst_sync_n` is in the full run. The report has one row with the unit's cells, macros and worst setup slack, the failing endpoints and the memory check. Figures are unplaced, at the slow corner, before any buffer tree or hold repair, so nets of high fanout are buffered only by the mapper. The units below were measured with `make synth-unit` on this revision:

| Unit | Cells | Macros | Worst setup slack | Limiting path |
|---|---|---|---|---|
| `cpt_tag` | 265,976 | 0 | +460 ps | input buffer read pointer, tag compare, allocation grant, tracker address write |
| `cpt_probe` | 54,538 | 32 | +75 ps | `qa_data` (an input port, on the queue bypass) through the probe offset and its product with the step to the alignment register of the position add |
| `cpt_req` | 53,227 | 0 | +221 ps | second stage of an implicit derivative subtract (`cpt_fp32_sub`) to `rq_data` (an output port) |
| `cpt_desc` | 26,670 | 32 | +476 ps | request queue head to its read request |
| `cpt_ret` | 4,138 | 6 | +917 ps | `rs_data` to `tag_rd_slot`, port to port |
| `cpt_axi` (with `cpt_apb_regs`) | 3,662 | 0 | +823 ps | `dr_valid` to `fr_ready`, port to port |

Hold is checked at the fast corner in the same run. `cpt_probe`, `cpt_desc` and `cpt_ret` miss it by 21 ps on input ports that reach the write pins of a RAM macro without a gate between. Hold repair belongs to the flow's steps after clock tree synthesis, which have not been run. The other units meet hold.

The units below were synthesized by the same flow outside `make synth`, before `make synth-unit` existed, at the slow corner with the project's constraints:

| Unit | Cells | Worst setup path |
|---|---|---|
| `cpt_aniso` | 163,775 | +230 ps slack |
| `cpt_addr` | not recorded | +156 ps slack |
| `cpt_data` | about 285,000 | 0.70 ns for the texel select, with the unbuffered queue-head and fill-write nets failing until placement builds their buffer trees |
| `cpt_fmt` | about 240,000 for the 32 texel decoders | 1.88 ns arrival for the texel decode stage, 0.82 ns for the next stage |
| `cpt_filt` | about 86,000 per R32F lane accumulator | 2.07 ns arrival for the worst R32F stage |
| `cpt_cube`, one lane of four | 72,531 | 1.92 ns arrival for the worst stage (align and subtract of the numerators) |
| `cpt_aniso_centre`, one divider of eight | 11,705 | +672 ps slack |

### Known issues

Each line is a failing or missing check, with its reason.

- The cube fold is linear: a probe that leaves its face by a depth d lands at depth d on the adjacent face (held to half a face), where the projection of the same point would land nearer the edge, at d / (1 + 2d) in face units. Anisotropic footprints that reach far past an edge are therefore placed too deep into the adjacent face. The specification states this, and no test bounds the error, because the float EWA comparison covers 2D textures only.
- The high-quality preset with bilinear probes misses its EWA error bound on one channel: 0.0201 on blue against 0.02 (`make test`, `dv/model/tests/test_ewa.py`, an expected failure). The other channels and every other preset and probe filter are within their bounds.
- The two-part length approximation exceeds the 1.2% error stated in the Feline paper by a little: its worst error is +1.213% at b = 5a/32. The model test `test_length_within_stated_bound` is an expected failure.
- Mutants (`dv/mutants.tsv`, each applied to a copy of the RTL, run by `make mutants` in CI): of the 37 rows in force, 32 are killed, m22 is proved equivalent by `eqy`, and m02 and m16 use both allowed waivers. Two survive and are listed here. m21 in `cpt_probe` gives a finished lane a wrong probe offset, which `cpt_addr` never reads because the lane is masked. m28 in `cpt_fp32_sub` changes only the sign of an exact zero derivative, which no unit reads. Neither has a test that kills it, and an `eqy` proof of its own module cannot hold because the module's output does change.
- The full-size `make synth` has not completed in two attempts, so the whole block has no synthesized cell count or worst slack yet. The best figures are the single-unit runs above. `cpt_aniso`, `cpt_addr`, `cpt_data`, `cpt_fmt` and `cpt_filt` were timed before the cube change, and `cpt_cube` and the centre divider only in part (one lane, one divider).
- `cpt_cube` is about 290,000 cells (four lanes of the one synthesized), mostly the 48 exact 24x24 multipliers that form every cross product before the face is known, and the eight exact centre dividers add about 94,000 cells to `cpt_aniso`. Neither the whole `cpt_cube` nor `cpt_aniso` with its dividers has been synthesized.
- The exact R32F accumulators (about 86,000 cells per lane) and the per-texel data select of `cpt_data` (about 285,000 cells for 32 texels, each choosing one of 16 rows of 256 bits) are large. Selecting the level's group first would roughly halve the data select and has not been done.
- The pass queue (8 entries of about 2,140 bits) occupies 47 `fakeregfile_32x46` macros with three quarters of their rows unused.
- Hold fails by 21 ps at the fast corner in `cpt_probe`, `cpt_desc` and `cpt_ret` (`make synth-unit`), on input ports that reach RAM macro write pins with no gate between. Hold repair comes after clock tree synthesis in the flow, which has not been run. `cpt_probe` meets setup with only +75 ps on an input path that assumes 30% of the cycle outside the unit.
- Test weaknesses: the aliasing test (`test_cache.test_aliased_element_sizes`) also passes on the earlier bank layout and has not been shown to catch a tag without the element class; the placement model in `dv/model/cache.py` is valid only while nothing is evicted, so its tests invalidate texels between phases; the random fill-error test fails only lines that are fetched once in a burst; depth compare is tested in 7 of the 11 formats; the EWA comparison uses maxProbes 16 and repeat wrapping only.
- The Feline setup forms the LOD of the widened minor radius from log tables and the step length from a reciprocal table, as the specification states, so near a tie of the ceiling rule the two can take different branches.
- The Murphi cycle model of `cpt_tag` was cut to stay under five minutes (no fill errors, two tag banks with two trackers, one lane per tag bank), as the cache protocol chapter states.
- `cpt_data` and `cpt_aniso` (apart from its centre divider) have no testbench of their own. They are covered by the top-level tests and their bound checkers. The `cpt_addr` testbench (`dv/units/cubefold`) checks every pass record of random and edge probe cycles against the folding, layout and placement rules.
- `.ci/run` took 995 s in the last clean-clone run on an 8-core machine, of which the mutant rows took 410 s (the proofs run beside the tests). On a 2-core machine the mutant rows are not expected to fit in the 30-minute budget, and `make mutants` then reports the rows it could not start as not run, which fails the run.
- The coverage target and `make pnr` are not set up. The synthesized netlist has not been simulated.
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
