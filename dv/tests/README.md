# Top-level testbench

The cocotb testbench drives `cpt_top` built with Verilator from `rtl/cpt_sim.f` and every bound checker in `rtl/checkers`. Each request is checked in order against the reference model in `dv/model`, which computes every response bit for bit from the memory image and the register state. An AXI read memory built on the cocotbext-axi channel classes returns bursts after a fixed latency (160 cycles unless a test sets another), in any order across IDs and optionally interleaved, with SLVERR and DECERR injected by address and beat. Registers are accessed through the cocotbext-apb host. A watchdog fails a test in which no request, response or AXI read moves for 4,000 cycles.

## Running

`make -C dv/tests` builds the simulator, runs every `test_*.py` module in its own simulator process and ends with a line `N passed, N failed` taken from the cocotb result files. It exits non-zero when a test fails or a module writes no results.

| Variable | Meaning |
| --- | --- |
| `TESTCASE=name` | run one test (or a regular expression of names) |
| `MODULES="test_perf"` | run the listed modules only |
| `RUN_XFAIL=1` | also run the tests listed in `xfail.txt` and report them apart, without failing the run |
| `DV_BUILD=dir` | build and result folder (default `build/dv` in the repository) |
| `RAND_RESET=2` | Verilator initial state (2 random, 0 zero) and `RAND_RESET_SEED` its seed |
| `INIT_SEED=name` | a named random initial state, turned into `RAND_RESET_SEED` by its checksum, with results in `results_name` |
| `ASSERT=0` | build without the concurrent assertions (default 1) |
| `BUILD_JOBS`, `CXX_OPT`, `VERILATOR_OPTS`, `OBJCACHE` | C++ compile jobs (default: the number of cores), one optimisation level for every C++ file, extra Verilator options and a compiler cache command, used by the mutant builds |
| `CHECKER_DIR=dir` | folder of the bound checkers (default `rtl/checkers` under `CPT_ROOT`) |
| `DV_SEED=suffix` | appended to every seed name, for extra random runs |
| `TEST_JOBS=n` | modules run side by side, each in its own simulator process on the one build (default: the number of cores); each module's output is printed when it ends |

Tests listed in `xfail.txt` (one `module.test` a line) are expected failures: the default run leaves them out and says so.

## Targets

Performance tests print lines such as `TARGET hit_latency cycles=32 min_cycles=32 limit=32`, collected again at the end of the run. Each fails when its figure misses the limit of the specification: 32 + (Nmax - 1) cycles from the request transfer to the first cycle with `resp_valid` for a quad that hits, one quad per Nmax cycles for hitting quads back to back, and 0.9 quads per cycle for the streaming workload. Hit tests warm the cache with the measured quads themselves, because a hit is defined per placement. The residency model (`model/cache.py`) checks that the warm-up evicts nothing, and a test fails when the block fetches a line during its measurement.

| Test | Figure |
| --- | --- |
| `test_hit_latency` | latency of interior quads in every filter mode |
| `test_hit_throughput` | quads per cycle of a back-to-back interior stream |
| `test_seam_hits` | worst latency and lowest rate per format of quads on the u seam, the v seam and the corner of both, repeat and mirror wrapping, widths and heights 3, 5, 9, 12 and 13, bilinear and trilinear, RGBA8 and RGBA16F |
| `test_seam_sixteen_probes` | the same for vertical 16-probe footprints on the u seam (limit 47 cycles and one quad per 16 cycles), including the 12-wide case |
| `test_cube_hit_latency` | worst latency of cube quads alone on the twelve edges and on the eight corners (each read two or three faces in the model), bilinear, trilinear and anisotropic with Nmax 1, 8 and 16, RGBA8 faces 16 texels wide, with the limit 32 + (Nmax - 1) cycles |
| `test_cube_hit_throughput` | quads per cycle of the same kinds of quads back to back, with the limit one quad per Nmax cycles |
| `test_streaming_trilinear_throughput` | steady quads per cycle of 1:1 trilinear RGBA8 in 8x8-quad tiles against the 160-cycle memory, the rate including the cold start, the cycles to the first response and the bytes fetched per quad |
| `test_streaming_trilinear_scanline_throughput` | the same in scanline order over a level 0 512 texels wide |
| `test_streaming_trilinear_scanline_wide` | the same 2048 texels wide, reported without a target: a level's group holds 256 lines, fewer than one line row of that level 0, so lines are fetched again and the AXI port sets the rate |
