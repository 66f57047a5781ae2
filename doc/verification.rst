============
Verification
============

The block is checked by unit testbenches for the hardest units, by the top-level testbench against the C reference model, and by the bound checkers, which are compiled into every simulation. Two further checks measure how much of that work actually reaches the design: coverage and mutants. Both run in CI after the tests.

Coverage
========

Every unit testbench and the top-level testbench are built once by ``make test`` with Verilator line, branch and user coverage (``--coverage-line --coverage-user``). Each run writes its own data file. ``make coverage`` merges them with ``verilator_coverage``, writes an lcov file, and checks the figures with ``dv/coverage/check.py``. The target fails when:

- a unit testbench or a top-level test has left no data file,
- a unit has no line or branch points in the merged data,
- the lines or the branches of a unit, or of the whole design, are under 90 %,
- a cover point bin has not been hit,
- an exclusion has no reason or matches nothing.

Only the shipped RTL is measured, which is the files of ``rtl/zam.f``. The checkers, the macro models and the testbench are switched off in ``dv/coverage/rtl_only.vlt``. The units are those of the mutant draw, plus ``zam_top``, which also holds the package and the interfaces. Verilator places line points on procedural statements only, so continuous assignments are not counted. Their logic is reached through the mutants and the checkers.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason. The one cover point left out is described under Cover points below. The lines left out are case items that end in a ``return`` inside a function. Verilator 5.052 places their increment after the return, so they read 0 however often they run. We confirmed this on a small module that calls such a function with every selector value, where all of its case items read 0. The functions concerned (``logic_operand``, ``sign_extend``, ``output_mask``, ``place`` and ``extract``) run on every op of their kind.

Results
-------

The figures below were measured by ``make test`` followed by ``make coverage`` in the last run of ``.ci/run``, on a clean clone of the tree before the compare match change of the combiner and the lookup change of the directory (Synthesis, section Unit synthesis). Points are counted per source line and summed over instances and parameter sets, so a point is hit when any testbench reaches it.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26

   * - Unit
     - Lines
     - Branches
   * - lib
     - 47 / 47, 100.0 %
     - 29 / 29, 100.0 %
   * - fp_alu
     - 176 / 176, 100.0 %
     - 55 / 55, 100.0 %
   * - int_alu
     - 28 / 28, 100.0 %
     - 14 / 14, 100.0 %
   * - line_buffer
     - 308 / 308, 100.0 %
     - 160 / 160, 100.0 %
   * - tracker
     - 401 / 401, 100.0 %
     - 190 / 190, 100.0 %
   * - fill_engine
     - 414 / 414, 100.0 %
     - 250 / 250, 100.0 %
   * - ingress
     - 139 / 139, 100.0 %
     - 40 / 40, 100.0 %
   * - response
     - 94 / 94, 100.0 %
     - 38 / 38, 100.0 %
   * - csr
     - 184 / 184, 100.0 %
     - 64 / 65, 98.5 %
   * - barrier
     - 136 / 136, 100.0 %
     - 62 / 62, 100.0 %
   * - watch_table
     - 77 / 77, 100.0 %
     - 28 / 28, 100.0 %
   * - recall
     - 136 / 136, 100.0 %
     - 69 / 69, 100.0 %
   * - zam_top
     - 5 / 5, 100.0 %
     - 2 / 2, 100.0 %
   * - total
     - 2145 / 2145, 100.0 %
     - 1001 / 1002, 99.9 %

One branch point is not reached. It is the saturation of the error counters and ``ERRLOG_OVERFLOW`` in ``zam_csr.sv``, which needs 2\ :sup:`32` errors and is out of reach in simulation. The wake starvation limit of ``zam_lb_wake.sv`` is reached by the line buffer unit test, which holds a leave wake behind 40 store wakes in a row.

Cover points
------------

The cover points are covergroups in ``dv/tb/zam_tb_coverage.sv``, instantiated in the top-level testbench. They sample the top-level ports and, where the port alone cannot tell, signals inside the DUT. Verilator's ``get_coverage()`` returns 0 in this version, so the bins are read from the coverage data file.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Covergroup
     - Bins
     - Sampled
   * - ``request_cg``
     - every opcode and every size, each on a hit and on a miss
     - when an op links in the second append stage. The hit is the registered directory lookup of that op.
   * - ``function_cg``
     - every function, on a hit and on a miss
     - as above, for AtomicStore and AtomicLoad
   * - ``merge_cg``
     - groups of one to four members in each mergeable class (ADD, LOGIC for CLR, SET and EOR, each max or min kind, SWAP, and compare with equal compare values)
     - on each pass from the tracker
   * - ``store_load_cg``
     - merged groups of loads only, of stores only, and of both
     - on each pass of two or more members
   * - ``compare_cg``
     - compare succeeds or fails, single or merged, up to 64 or 128 bits
     - on each compare result with status OK
   * - ``recall_cg``
     - the line is absent, needs a fill, is filling, is valid with or without a chain, is draining, or is in the pending-write-back table
     - when the recall engine looks the line up
   * - ``barrier_cg``
     - a release of each generation, a generation wrap (a release of generation 0 after one of generation 1 on the same barrier) and a BARRIER_BUSY response
     - on each release event and each response
   * - ``watch_cg``
     - the watch table full, and a WAIT refused while it is full
     - every cycle the table is full
   * - ``response_cg``
     - every response status
     - on each response
   * - ``wake_cg``
     - every wake reason
     - on each wake event

The top-level tests hit 150 of the 151 bins. One bin is excluded: a recall never finds its line draining, because only a recall of the line drains it and the home node has at most one recall outstanding per line. The merge bins of the min and max kinds and the merged compares of 8 to 64 bits are hit by ``merged_minmax_compare``.

Mutants
=======

The table of record is ``dv/mutants/mutants.tsv``. Each row is a one-line fault: the unit, the file and line, the kind (control or datapath), the old text, the new text and the test that must catch it. ``make mutants`` applies each row to a copy of the tree and runs its test there. The tree itself is never changed. A row is killed when its test fails on the copy and passes on the unchanged tree. A failure of the testbench's cycle watchdog is a kill. A row that reaches the wall-clock limit of a row (``MUTANT_TIMEOUT``), or whose test bench fails to build after the changed module has elaborated (a Verilator or compiler error, or a build stopped by the out-of-memory killer), is reported as ``timeout`` or ``build error`` and fails the run.

``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a fixed random source and picks each fault from the operators of ``dv/mutants/operators.py``. Units without rows share a draw of 30 rows by their logic lines, alternating control and datapath. A unit left with fewer than two rows then gets the rest, each of the kind it has fewer of, on a line that has no row yet. Later draws only add rows.

- The integer ALU had one control row (M05) and got one datapath row (M37). Both lines were later rewritten, and a draw of two gave it M38 (control) and M39 (datapath).
- The tracker unit covers the combiner files as well. Four of its rows (M12, M14, M15 and M16) are on the combiner.

RTL changes move lines. The runner looks for the old text within 40 lines of the recorded line and runs the row there, noting the new line in its report. When the text is not found, or the changed module no longer elaborates, the row is reported as ``line gone`` or ``no build`` and the run fails. Such a row leaves the table, and its id and reason go into ``dv/mutants/removed.tsv``.

A surviving row gets a new test, or is shown equivalent with eqy or mcy. At most two rows may be waived, each with its reason in ``dv/mutants/waivers.tsv``.

Results
-------

In the last run of ``.ci/run``, on a clean clone, the unchanged tree passed all 13 test scripts and 26 of the 32 rows were killed. The six fill engine rows M17 to M22 reached the 1,200 s limit of a row (``MUTANT_TIMEOUT``) on a loaded machine before their test had finished, so that run failed. The seven fill engine rows, run again on the same tree with ``dv/mutants/run.sh``, were all killed. An earlier clean run, of the tree before the fill engine checker gained its proof twins, killed all 32 rows, with M35 and M36 found a few lines below their recorded lines. The rows have the following history. In an earlier run of ``.ci/run``, of the 36 rows then in the table:

- 29 were killed.
- Six lines had been rewritten by the pipelining and error-reporting changes (M05, M07, M09, M13, M23 and M37), so those rows left the table with their reasons in ``dv/mutants/removed.tsv``. That left the integer ALU without rows, and a draw of two (``dv/mutants/draw.sh 2``) gave it M38 (control) and M39 (datapath). Their result is given below.
- M24 (``zam_fill_wb_stage.sv``, the send of a write-back entry gated by the next entry's valid bit) survived. It had been killed before write-back staging began to carry the readout line address. The mutant leaves the highest staged write-back unsent once traffic stops, so its line can never be requested again and a recall of it waits for an acknowledge that never comes. Two fill engine cases now check that every write-back is acknowledged after the traffic drains and that a lone write-back leaves with staging empty. The mutant fails both on seed 1, the unchanged tree passes, and the waiver was dropped. No row is waived.

We ran the two new rows on their own with ``dv/mutants/run.sh build/mut-int int_alu``. Both were killed by the integer ALU unit test, and the unchanged tree passed it.

The top-level rows now name the test that catches them instead of the whole list: M25 runs ``backpressure``, M26 ``directed_int``, M29 ``poison_errlog`` and M30 ``perf_counters``. Each was checked on a mutated copy with the named test, and all four were killed.

CI run time
===========

``make ci`` must run in about 30 minutes on two cores, and it does not yet. We now estimate about 60 minutes on two dedicated cores, against 73 minutes for the tree before the changes below. The estimate was 54 minutes before the fill engine proof was split into 18 runs that all finish, which added about six minutes to ``formal``. A clean run of ``.ci/run`` of the tree before the victim-choice change took 25 minutes of wall time on eight cores with little other load and 100 minutes of CPU time (user and system), which is about 50 minutes on two dedicated cores. A clean run of the shipped tree, from a fresh clone with an empty HOME, also took 25 minutes, on eight cores that also ran two layouts and a synthesis.

We timed each target with ``/usr/bin/time -v taskset -c 6,7 make <target>`` (``ZAM_TEST_JOBS=2``, ``MUTANT_JOBS=2``) on a copy of the tree before the changes and on the tree after them. ``dv/run_all.sh`` now records the CPU time of every test script it runs. The host was shared with layouts and synthesis runs, and its one-minute load average was 13 to 36 on eight cores throughout. Wall times are therefore well above what two dedicated cores would give. The estimate for two dedicated cores is the CPU time (user and system, every child process) divided by two. Per-script CPU times moved by about a tenth between runs on this host, and smaller differences below are noise.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 40

   * - Target
     - Before, wall / CPU
     - After, wall / CPU
     - Two dedicated cores, before / after
   * - ``lint``
     - 64 s / 16 s
     - unchanged
     - 16 s
   * - ``elab``
     - 166 s / 44 s
     - unchanged
     - 44 s
   * - ``test``
     - 2,556 s / 2,327 s
     - 1,804 s / 1,408 s, with ``coverage``
     - 1,165 s / 705 s
   * - ``coverage``
     - 4 s / 2 s
     - in the ``test`` figure
     - 2 s
   * - ``formal``
     - about 460 s wall, with two fill engine proofs at their 420 s limit
     - 840 s wall, about 1,600 s of proof time in 22 runs, two at a time
     - about 460 s / about 800 s
   * - ``mutants``
     - estimated, 5,360 s CPU
     - estimated, 3,970 s CPU
     - 2,680 s / 1,990 s

``lint`` and ``elab`` were timed once, because nothing they run has changed. The after figure of ``test`` is one ``make test coverage`` run from an empty build folder, as CI runs it.

Test scripts
------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Script
     - CPU before
     - CPU after
   * - ``dv/run_tests.sh`` (top level, 64 tests at the time)
     - 377 s
     - 396 s
   * - ``dv/unit/lib/run.sh``
     - 574 s
     - 151 s
   * - ``dv/unit/recall/run.sh``
     - 369 s
     - 102 s
   * - ``dv/unit/fill_engine/run.sh``
     - 327 s
     - 330 s
   * - ``dv/unit/line_buffer/run.sh``
     - 174 s
     - 77 s
   * - ``dv/unit/tracker/run.sh``
     - 155 s
     - 93 s
   * - ``dv/unit/watch_table/run.sh``
     - 100 s
     - 63 s
   * - ``dv/unit/barrier/run.sh``
     - 95 s
     - 119 s
   * - ``dv/unit/response/run.sh``
     - 67 s
     - 37 s
   * - ``dv/unit/fp_alu/run.sh``
     - 43 s
     - 13 s
   * - ``dv/unit/int_alu/run.sh``
     - 40 s
     - 18 s
   * - ``dv/model/run_selftest.sh``
     - 5 s
     - 6 s

The top-level and barrier scripts start together and both compile the Verilator run-time library into the empty object store, which is why they did not get cheaper. Every script reported the same number of checks before and after, and the coverage report of that tree gave the same figures before and after (2,082 of 2,082 lines, 971 of 972 branches, 150 of 151 cover bins).

Mutant rows
-----------

As before, we measured the cost of each script once and multiplied it by its rows. Each script was run unchanged in a copy of the tree, as a mutant job runs it (``OPT_FAST=-O0``, no coverage, the top-level script with one test), and it was counted in full for every row. The stop at the first failure line is left out of this estimate, so the before figure is higher than the 66 minutes estimated earlier from measured rows.

.. list-table::
   :header-rows: 1
   :widths: 40 10 25 25

   * - Rows
     - Count
     - CPU before
     - CPU after
   * - lib, fp_alu, line_buffer, recall, int_alu
     - 11
     - 1,900 s
     - 510 s
   * - top level (ingress, csr)
     - 4
     - 616 s
     - 621 s
   * - barrier
     - 2
     - 158 s
     - 158 s
   * - fill_engine
     - 7
     - 1,882 s
     - 1,882 s, not run again
   * - tracker
     - 4
     - 525 s
     - 525 s, not run again
   * - response, watch_table
     - 4
     - 279 s
     - 279 s, not run again
   * - All
     - 32
     - 5,360 s
     - 3,970 s

The after figure of the first group is one run of its 11 rows with ``MUTANT_BASE`` set to the test run (``bash dv/mutants/run.sh build/mut lib line_buffer int_alu fp_alu recall``), which took 340 s wall and 510 s CPU. All 11 rows were killed. The stop at the first failure saves little in these scripts, because the build is nearly all of their cost.

Changes
-------

- Verilator's make is given ``dv/objcache.sh`` as ``OBJCACHE`` by ``dv/run_all.sh`` and ``dv/mutants/run.sh``. Objects whose source lies outside the generated folder (the Verilator run-time library, the reference model and its DPI layer) are kept in ``ZAM_OBJ_CACHE``, keyed by the compiler, its flags and the preprocessed source, and copied into every later build. An empty bench took 20 s of CPU to build without the store and 6 s with it.
- ``dv/unit/lib/run.sh`` keeps each configuration's binary in the same store, keyed by its flags and the contents of its files. In a mutant run the 14 configurations that do not contain the changed file take the binaries of the test run, so a lib row builds once instead of 15 times. A binary built with coverage can serve a run without coverage, but a coverage run only takes a binary built with coverage in the same tree, because the coverage points name the source paths.
- The lib, recall, line buffer, FP ALU and integer ALU benches compile their C++ at ``-O0``. All of their runs take seconds. The recall build had compiled everything at ``-O1``, including code that runs once.
- The earlier changes stay in place. A mutant run takes the result of an unchanged script from ``make test`` while the tree digest (``dv/mutants/digest.sh``) matches, top-level rows run the one test that catches them, a mutant run stops at its first failure line, and the longest jobs start first.

ccache is not installed on this machine, and ``.ci/run`` does not install it. No test, seed, row, cover point or proof was dropped, and no threshold was changed.

The twins of the fill proof helpers in ``zam_fill_engine_chk`` (Formal proofs, section Fill proof helpers) came after these figures. We ran the fill engine script and the top-level script (``ZAM_TEST_JOBS=2``) with and without them, one after the other, with a load average of 12 to 14 on eight cores. The fill engine script went from 321 s to 464 s of CPU. The top-level script took 274 s without them and 310 s with them. A second run with them, on the final checker while the load average rose to 25, took 415 s, so the top-level cost of the twins is within the spread that load gives on this host. Each fill engine mutant row rebuilds the larger bench, so those rows will cost more as well, which was not measured.

Most of the remaining time is in three places. The seven fill engine rows cost about 1,880 s of CPU, because each rebuilds a bench that Verilator turns into about 42 MB of C++ (150 s of compiling at ``-O0``). The test run costs about 705 s on two cores, of which the top-level script and the fill engine script take 396 s and 330 s. The four top-level rows and the four tracker rows add about 620 s and 525 s. Formal takes about 800 s, with no run above 181 s.

Coverage instrumentation is cheap. The top-level suite with coverage took 262 s wall and 221 s CPU against 257 s and 205 s without it (three jobs on three other cores), which is about 2 % of wall time and 8 % of CPU time. ``make test`` therefore always builds with coverage, and ``make coverage`` only merges and checks the data.

Random soak
===========

``random_everything`` runs rounds of random traffic with every feature of the block at once, and the CI list runs it on four seeds with 30 rounds each. Before release we ran it on 36 fresh seeds (201 to 236) with 500 rounds each. The testbench was built once with the Verilator command of the soak target, at two jobs, and every seed ran the binary with the plusargs of ``make soak SEEDS=<seed> ROUNDS=500``:

.. code-block:: none

   Vtb_top +test=random_everything_<seed> +seed=<seed> +rounds=500 +budget=20000000 \
     +verilator+rand+reset+2 +verilator+seed+<seed>

Two seeds ran at a time on a shared host, with a load average of 20 to 28 on eight cores. The cycle counts are the simulated time of the end-of-run report of each seed (its speed times its wall time) at 2 ns a cycle.

The other random tests of the list ran once on four fresh seeds each (301 to 304) with the same binary and the plusargs of ``dv/run_tests.sh``.

Results
-------

Every run passed. No scoreboard or testbench error and no assertion was reported, so no test was added to the list. These runs used the RTL before the plain add of the integer ALU and before watch entries were held until their wake is accepted (Design review, row 20), and they were not repeated after those changes.

.. list-table::
   :header-rows: 1
   :widths: 20 14 40 26

   * - Test
     - Seeds
     - Simulated
     - Wall time
   * - ``random_everything``, 500 rounds
     - 201 to 236
     - 53.7 million cycles in all (1.44 to 1.55 million a seed), 32,295,765 requests, 5,326 resets, 747,011 recalls, 5,997 ECC injections and 4,899 poisoned lines
     - 11,095 s in all, 206 to 475 s a seed
   * - ``scattered_mix``
     - 301 to 304
     - 20,000 ops each, 1.000 ops per cycle on every seed
     - under 6 s each
   * - ``miss_stream``
     - 301 to 304
     - 4,000 ops each, 0.764 to 0.779 ops per cycle
     - under 2 s each
   * - ``backpressure``
     - 301 to 304
     - 20,000 ops each in 44,419 to 44,658 cycles, 843 to 935 recalls
     - under 6 s each
   * - ``hot_line_mix``
     - 301 to 304
     - 8,000 ops each in 11,534 to 11,646 cycles
     - under 3 s each
   * - ``fp_hot_word``
     - 301 to 304
     - 6,000 ops each in 18,178 to 18,192 cycles
     - under 3 s each
   * - ``perf_counters``
     - 301 to 304
     - 2,820 to 2,835 ops each, 74 to 96 recalls
     - under 1 s each
   * - ``reset_mid_traffic``
     - 301 to 304
     - four resets each, every one with a recall in the first cycle
     - under 2 s each
   * - ``reset_one_cycle``
     - 301 to 304
     - twelve resets each, every one with a recall in the first cycle
     - under 3 s each
