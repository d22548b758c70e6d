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
| `BUILD_JOBS`, `CXX_OPT`, `VERILATOR_OPTS`, `OBJCACHE` | C++ compile jobs (default 2), one optimisation level for every C++ file, extra Verilator options and a compiler cache command, used by the mutant builds |
| `CHECKER_DIR=dir` | folder of the bound checkers (default `rtl/checkers` under `CPT_ROOT`) |
| `DV_SEED=suffix` | appended to every seed name, for extra random runs |

Tests listed in `xfail.txt` (one `module.test` a line) are expected failures: the default run leaves them out and says so.

## Targets

Performance tests print lines such as `TARGET hit_latency cycles=32 min_cycles=32 limit=32 passes=1`, collected again at the end of the run. Each fails when its figure misses the limit of the specification.

| Test | Figure |
| --- | --- |
| `test_hit_latency` | cycles from the request transfer to the first cycle with `resp_valid`, all hits |
| `test_hit_throughput` | quads per cycle of a back-to-back hitting stream |
| `test_seam_pass_cost` | latency and rate of quads split into 2 and 4 passes at repeat seams of a 12-texel texture |
| `test_streaming_trilinear_throughput` | quads per cycle of 1:1 trilinear RGBA8 over fresh texels against a 160-cycle memory, with the fetched bytes per quad |
