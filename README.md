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

RESULTS_PLACEHOLDER

## Layout

| Path | Contents |
|---|---|
| `rtl/` | units (`cpt_*.v`), `include/` record and parameter files, `common/` RAM wrappers, FIFOs and reset synchroniser, `sim/` macro simulation models, `checkers/` bound assertion checkers, file lists `cpt_top.f` (synthesis) and `cpt_sim.f` (simulation) |
| `dv/model/` | Python and NumPy reference model |
| `dv/tests/` | cocotb top-level testbench and tests, `cases/` generated test inputs |
| `dv/units/` | unit testbenches |
| `doc/` | `interface.rst` (specification), `architecture.rst`, `cache_protocol.rst`, `design_review.rst` |
| `model/murphi/` | Murphi models of the texel cache protocol |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/cpt_regs.h` | register and descriptor header for software |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the pinned Python packages into `build/venv` and runs `make lint test elab` and the mutant runs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, with the bound checkers |
| `make test` | model unit tests, unit testbenches and the cocotb top-level tests |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make model` | the Murphi models (outside CI, installs `rumur`) |
| `make synth` | OpenROAD flow synthesis for ASAP7 and OpenSTA at the slow corner (outside CI) |

Verilator 5.052, slang, Yosys 0.69 and the OpenROAD flow are expected on `PATH` (and `FLOW_HOME` for synthesis).
