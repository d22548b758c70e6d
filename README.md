# Capraia-TMU

Capraia-TMU is a texture mapping unit for the shader cluster of a headset GPU. It takes one 2x2 pixel quad per clock on a valid/ready request port, filters each lane through a 32 KB non-blocking texel cache, and returns one response per quad in request order. Texels and descriptors are read over a 256-bit AXI4 read port with 96 line fills in flight, and an APB4 slave holds the descriptor table bases, the invalidate command and the anisotropy parameter sets. The design is hand-written Verilog-2005 for one 400 MHz clock on ASAP7.

```
 req --> cpt_req --> cpt_desc --> cpt_aniso --> cpt_probe --> cpt_addr --> cpt_tag ---------+
         slots       descriptor   LOD, layer    probe         coordinates, tags, refs,     | fills
                     caches                     cycles        banks, passes 96 trackers    v
                        |                                                         cpt_axi <--> AXI4 read
                        +------------------ descriptor reads ------------------>  APB regs <--> APB4
                                                                                       | R beats
 resp <-- cpt_ret <-- cpt_filt <-- cpt_fmt <-- cpt_data <-- pending queue (192) <-----+
          in order    accumulate   decode      16 banks x 4 read copies
```

## Status

Every unit is built and wired, and the point, bilinear and trilinear path runs end to end through the texel cache with real misses, fills, hit under miss and in-order return. The top-level tests compare every response bit for bit with the Python reference model.

Features that work:
- point, bilinear and trilinear filtering with implicit or explicit derivatives, LOD bias, explicit LOD and sampler LOD clamps
- 2D textures and 2D arrays, up to 16384 texels on a side with 15 levels
- RGBA8 unorm, snorm and sRGB, RGB10A2, RG16 and RGBA16F
- repeat, mirror and clamp-to-edge wrapping, with multi-pass probe cycles at wrap seams
- 64-entry texture and sampler descriptor caches with descriptor checks, invalidation under traffic and error quads
- 32 KB 16-bank non-blocking texel cache, 96 fill trackers, SLVERR and DECERR handling on descriptor reads and fills
- APB4 register block (table bases, invalidate, status, sticky errors, four anisotropy parameter sets)

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hit latency, one probe per lane, one pass | at most 32 cycles | 32 cycles | `make test` (`test_perf.test_hit_latency`) |
| Hit throughput, one probe per lane | 1 quad per cycle | 1.000 quads per cycle | `make test` (`test_perf.test_hit_throughput`) |
| Streaming 1:1 trilinear RGBA8, 160-cycle memory, 2048 quads | at least 0.9 quads per cycle | 0.961 in steady state, 0.878 including the cold start | `make test` (`test_perf.test_streaming_trilinear_throughput`) |
| The same stream in scanline order | at least 0.9 quads per cycle | 0.778 (expected failure) | `make test` (`test_perf.test_streaming_trilinear_scanline_throughput`) |
| Wrap seam, two passes per probe cycle | 32 cycles, 1 quad per cycle | 33 cycles, 0.5 quads per cycle | `make test` (`test_perf.test_seam_pass_cost`) |
| Wrap seam, four passes per probe cycle | 32 cycles, 1 quad per cycle | 35 cycles, 0.25 quads per cycle | `make test` (`test_perf.test_seam_pass_cost`) |

Synthesis (`make synth`: the OpenROAD flow's synthesis for ASAP7 with the RAM macros, then OpenSTA at the slow corner with a 2.5 ns clock and a per-unit report) is set up in `syn/`. The full-size run had not finished when this revision was committed, so no cell count or slack is claimed here. Unplaced synthesis of single units outside `make synth` gave worst stages of 1.8 ns to 2.5 ns for `cpt_req`, `cpt_aniso`, `cpt_probe` and `cpt_addr`, with the fp32 probe-position adder in `cpt_probe` at the limit. The other units have not been timed.

### Known issues

Each line is a failing or missing check, with its reason.

- Anisotropic filtering is not built. The Feline setup (radii, probe counts with widening, stepping vector, weight table rows) is missing, so a sampler in anisotropic mode filters as trilinear with one probe, and maxProbes, the parameter sets and the Gaussian probe filter have no effect yet. The float EWA reference comparison has nothing to measure until then.
- Cube maps are not built. A cube descriptor that passes the checks is sampled like a 2D texture at layer 0.
- Clamp to border behaves as clamp to edge, and the border colour is not used.
- Depth compare is not built. The compare enable and function are ignored.
- BC1, BC3, BC4, BC5 and R32F texels decode to zero.
- A wrap seam on a texture whose size in cache lines is odd or not a whole number of tiles splits a probe cycle into up to four passes, so such quads miss the 32-cycle latency and the one-quad-per-cycle rate (33 and 35 cycles, 0.5 and 0.25 quads per cycle, measured by `make test`). Serving any wrapped footprint in one pass needs more lookup and bank read ports per lane.
- Scanline-order streaming of 1:1 trilinear RGBA8 against the 160-cycle memory reaches 0.778 quads per cycle against the 0.9 target (`make test`, `test_perf.test_streaming_trilinear_scanline_throughput`, run as an expected failure). The fill trackers are split into four pools of 24, one per allocation slot, and a slot serves two fixed tag banks. A row of tiles touches lines of only two tag-bank columns, so such a stream can be held to 48 fills in flight. The workload in which each quad advances over fresh texels in 8x8-pixel blocks reaches 0.961.
- The two-part length approximation exceeds the 1.2% error stated in the Feline paper by a little: its worst error is +1.213% at b = 5a/32. The model test `test_length_within_stated_bound` is an expected failure.
- Mutants (`dv/mutants.tsv`, each applied to a copy of the RTL, run by `make mutants` in CI): rows m13, m21 and m23 in `cpt_probe` survive because their lines act only when a lane has more than one probe, which needs the Feline setup. Row m28 in `cpt_fp32_sub` survives because it changes only the sign of an exact zero derivative, which no unit reads, and it has no proof of equivalence at the top level. Row m34 in `cpt_fmt_half` survives because it acts only on the border colour, which is not used yet. Both allowed waivers are used (m02, m16).
- The coverage and formal (SymbiYosys) targets and `make pnr` are not set up. The synthesized netlist has not been simulated.


## Layout

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` record and parameter files, `common/` RAM wrappers, the RAM-backed FIFO and the reset synchroniser, `sim/` macro simulation models, `checkers/` bound assertion checkers, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/model/` | Python and NumPy reference model |
| `dv/tests/` | cocotb top-level testbench and tests, `cases/` generated test inputs |
| `dv/units/` | unit testbenches |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `cache_protocol.rst`, `design_review.rst`, `test_plan.rst` |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/cpt_regs.h` | register and descriptor header for software |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the pinned Python packages into `build/venv` and `ccache` (with `apt-get`, when it is missing), runs `make lint test elab` and then `make mutants` with what is left of a 30-minute budget. Mutant rows that cannot start within the budget are reported as not run and fail CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, with the bound checkers |
| `make test` | model unit tests, unit testbenches, the cocotb top-level tests, and four top-level modules again on three named random initial states (`make test-init-seeds`) |
| `make mutants` | every row of `dv/mutants.tsv` against its test, on a copy of the RTL each (`make mutants-refresh` follows moved lines and replaces rows whose line is gone) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make model` | the Murphi models (outside CI, installs `rumur`) |
| `make synth` | OpenROAD flow synthesis for ASAP7 and OpenSTA at the slow corner (outside CI) |

Verilator 5.052, slang, Yosys 0.69 and the OpenROAD flow are expected on `PATH` (and `FLOW_HOME` for synthesis).
