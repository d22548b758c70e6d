Test plan
=========

The block is verified at the top level against the Python reference model (``dv/model``), which predicts every response bit from the specification. The cocotb testbench (``dv/tests``) drives requests with random gaps, applies random response backpressure, serves memory through an AXI read model with a fixed latency, any-order returns and error injection by address and beat, and scores every response in order. Every test runs with the bound assertion checkers on and from random initial state. ``cpt_tag``, the hardest unit, has its own testbench (``dv/units/tag``) against a cycle-exact model of the cache protocol, and the protocol itself is model-checked in Murphi (``make model``).

Built features
--------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Filtering and numerics
     - ``test_constant.test_constant_colour_every_mode``, ``test_textures`` (checkerboard, curved lines, bricks, text, odd sizes, magnification, mirror corner, seams, LOD controls, array layers, special coordinates, formats), ``test_edges`` (LOD edge values, large textures, address wrap)
   * - Texel cache
     - ``test_cache`` (cold footprints across tile corners, hit under miss, four ways of a set, slot table and pending queue full, descriptor miss then back-to-back requests, output backpressure, AXI backpressure and interleave), ``dv/units/tag``
   * - Errors
     - ``test_errors`` (descriptor checks, descriptor read errors, fill errors on either beat)
   * - Ordering
     - ``test_invalidate`` (descriptor and texel invalidation in flight, table base and parameter writes under traffic, reads in flight not kept), ``test_mix.test_random_mix``
   * - Registers and reset
     - ``test_registers``, ``test_reset`` (every port offered an access in every cycle from reset release, reset in mid-traffic)
   * - Performance
     - ``test_perf`` (hit latency, hit throughput, seam pass cost, streaming trilinear in block and scanline order)

Features not built yet
----------------------

Each case below has its rule in the specification and becomes a test when its feature is built.

.. list-table::
   :header-rows: 1

   * - Feature
     - Planned tests
   * - Feline setup
     - derivatives (13,0) and (12,5) on a 64x64 texture with one level (three probes at level 0) and with a full chain past the 1x1 level (one probe); iProbes clamped to maxProbes with widening; a parameter set whose blurFactor times aliasFactor is 2 or more (probe count clamped to 1); the (16,0)/(0,1) 16-probe quad in one pass per probe cycle; the float EWA reference bounding the mean error of both presets
   * - Cube maps
     - a derivative parallel to the direction (zero after the quotient rule in fp32); a 64x64-face cube with an anisotropic lane reaching 88 texels past the face edge, checked to fold once and clamp to the adjacent face; footprints across face edges and corners; cube seams with invalidation in flight
   * - Clamp to border and depth compare
     - border colour at every edge in every format; every compare function against texels equal to, below and above the reference
   * - BC formats and R32F
     - every format in every filter mode with constant and random blocks; R32F exact rounding

Random initial state
--------------------

Every simulator build uses ``--x-initial unique --x-assign unique``, and every run starts with ``+verilator+rand+reset+2``, so flops and RAMs come up random. ``make test-top`` runs every module on the default seed. ``make test-init-seeds`` runs ``test_reset``, ``test_registers``, ``test_errors`` and ``test_mix`` again on three named seeds (``libeccio``, ``maestrale`` and ``scirocco``), each turned into a Verilator seed by its checksum. These modules cover reset release on every port, reset in mid-traffic, register reset values, the error paths and the long random mix. The other modules run on the default seed only, to keep CI within its time budget.

Verilator models an asynchronous clear as an edge on the reset. The reset synchroniser comes up random like every other flop, and when its output starts low no unit flop or checker sees a falling reset, so the checkers that are disabled through a flop cleared by reset fired at the first clock edge. The testbench therefore sets the two synchroniser flops high at time zero, before ``rst_n`` falls. The synchronised reset then falls and clears every unit flop at once, as the asynchronous clear does in silicon. No other state is set by the testbench.

Mutants
-------

The mutant table (``dv/mutants.tsv``) holds one-line faults in the RTL, drawn with ``shuf`` from a fixed random source across the units, half of them on control lines. Each row gives the file, the line, the old and the new text, the test that must catch the fault and its status. These are deliberate test bugs. Each is applied to a copy of ``rtl/`` and never to the design.

``make mutants`` builds the unmutated copy first and checks that every row's test passes on it. It then takes every row on its own copy, side by side on all cores (``MUTANT_ARGS="--jobs N"`` limits them). The synthesis front end (``read_slang`` in Yosys) reads the copy first, and a mutant it refuses does not build. The simulator is then built and the row's test is run. A row is killed when its test fails through the scoreboard, a bound assertion or the testbench's cycle watchdog. A build error, a missing results file or the wall-clock limit is no kill. A row marked equivalent is checked by an ``eqy`` proof of its module against the original instead of a simulation.

The run fails when a row's result differs from its status in the table, when a row does not build or has no result, when more than two rows are waived and when fewer than 30 rows are in force. A row that survives and is recorded as a survivor is reported and listed with the known issues in ``README.md``, like an expected test failure, and fails the run only when its result changes. With ``--budget`` (seconds), rows that cannot start in time are reported as not run and fail. ``MUTANT_ARGS=--update`` writes the results into the status column, and ``scripts/mutants.py prove --ids m22`` runs the ``eqy`` proof on a survivor and marks it equivalent when it holds.

Mutant builds are kept cheap without losing the assertions. Verilator keeps the modules apart (``-fno-inline``), the checkers are read from the worktree rather than the copy, and ``ccache`` compiles only the C++ of the mutated module. The rest comes from the cache filled by the unmutated build. Each mutant is compiled with one job at Verilator's default C++ optimisation, because only one module is recompiled and a model compiled at ``-O0`` simulated about eight times slower.

The last full ``make mutants`` gave the results below. It started from an empty compiler cache, and the unmutated build with its tests took 108 s. A top-level row then took 25 to 35 s to build and run (one took 145 s), a ``cpt_tag`` row up to 87 s and the ``eqy`` proof 121 s. The whole run took 681 s with two workers on a shared machine.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the row's test
     - 23
   * - proved equivalent by ``eqy`` (m22)
     - 1
   * - waived (m02, m16)
     - 2
   * - survived, listed with the known issues (m13, m21, m23, m28, m34)
     - 5
   * - removed because the synthesis read refuses them (m05, m19, m20, m30)
     - 4

Of the 31 rows in force, 15 are on control lines and 16 on data lines.

A row leaves the table only when its line is gone or it does not build, and new draws only add rows. After RTL changes, ``make mutants-refresh`` follows a line that moved when its old text occurs once in the file, marks rows whose line is gone as removed (kept in the table with the reason, so that ids are never reused) and draws one replacement of the same unit and kind for each. ``make mutants-draw MUTANT_UNITS=tag MUTANT_COUNT=2`` adds rows for changed units. A survivor gets a test that kills it, added to the test module of its unit, or an equivalence argument by ``eqy`` or ``mcy``. At most two rows are waived, each with its reason in the status column.
