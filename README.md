# Zagarolo-AMU

Zagarolo-AMU is a far-atomics and synchronization unit for one home-node slice of a coherent mesh. The home node hands it decoded atomic requests. The unit fetches each target line from the LLC slice once, keeps it in a 128-line buffer that it owns, executes every operation at home in arrival order and answers each request once, so a hot counter never ping-pongs between cores.

```
             req            rsp                 evt
              |              ^                   ^
              v              |                   |
        +-----------+   +-----------+     +-------------+
        |  ingress  |-->| response  |<----| event arb   |<---------+
        +-----------+   +-----------+     +-------------+          |
          |       |          ^  ^               ^                  |
          |       v          |  |               |                  |
          |   +---------+    |  |         +-------------+   +-------------+
          |   | barrier |----+  |         | watch table |   |     csr     |<--> APB4, irq
          |   +---------+       |         +-------------+   +-------------+
          v                     |               ^
    +-----------+  merge  +-----------+         |
    |  tracker  |<------->| combiner  |         |
    +-----------+         +-----------+         |
          | pass                 ^ split        |
          v                      |              |
    +-------------------------------------------------+
    | line buffer: directory, 8 SECDED banks,          |
    | RMW pipeline with int ALU and FP ALU             |
    +-------------------------------------------------+
          ^ fill / readout                 ^ readout
          |                                |
    +-----------+                    +-----------+
    |   fill    |<------------------>|  recall   |<--> rcq, rcs
    |  engine   |                    |  engine   |
    +-----------+                    +-----------+
          |
          v
    lrq, lrd0, lrd1, lwr0, lwr1, lwa (LLC slice)
```

## Features

- 64 requests in flight, one request accepted per cycle.
- AtomicStore and AtomicLoad with ADD, CLR, EOR, SET, SMAX, SMIN, UMAX and UMIN at 8 to 64 bits, AtomicSwap, AtomicCompare up to 128 bits.
- FADD, FMIN and FMAX on FP64, FP32, FP16 and BF16, round to nearest even, subnormals kept.
- Combining of up to four same-word operations per pass, with serial-prefix returns.
- 128-line, 8-way line buffer with SECDED per 64-bit word on ASAP7 register-file macros.
- 32 MSHRs, two fill lanes and two write-back lanes.
- Recall handling, 256 hardware barriers with generations, 128-entry wait-on-address table.
- APB4 registers with an error log, error injection, counters and one interrupt.

The specification is in `doc/interface.rst`, the design in `doc/architecture.rst`, the test plan in `doc/test_plan.rst`, and the sign-off checks in `doc/verification.rst`, `doc/formal.rst` and `doc/synthesis.rst`.

## Status

Every unit of the block is in the RTL and runs at the top level. The block is not released yet, because the unit layouts are not complete (Known issues).

| Unit | RTL | Own test |
|---|---|---|
| ingress | `rtl/zam_ingress.sv` | top level only |
| tracker and combiner | `rtl/zam_tracker*.sv`, `rtl/zam_combiner*.sv` | `dv/unit/tracker` |
| line buffer | `rtl/zam_line_buffer.sv`, `rtl/zam_lb_*.sv` | `dv/unit/line_buffer` |
| integer ALU | `rtl/zam_int_alu.sv` | `dv/unit/int_alu` |
| FP ALU | `rtl/zam_fp_alu.sv` | `dv/unit/fp_alu` |
| fill and write-back engine | `rtl/zam_fill_*.sv` | `dv/unit/fill_engine` |
| recall engine | `rtl/zam_recall_engine.sv` | `dv/unit/recall` |
| barrier engine | `rtl/zam_barrier.sv` | `dv/unit/barrier` |
| watch table | `rtl/zam_watch_table.sv` | `dv/unit/watch_table` |
| response and events | `rtl/zam_response*.sv` | `dv/unit/response` |
| APB registers | `rtl/zam_csr.sv` | top level only |
| common library | `rtl/lib/` | `dv/unit/lib` |

The register map for software is `include/zam_regs.h`. The top-level testbench (`dv/tb`) drives the block through bus-functional models of the home node, the LLC, the recall agent, the event sink and the APB host, and checks every response, write-back and event against the C reference model in `dv/model` over DPI.

## Running the checks

The test command, which CI runs, is:

```
make ci
```

It runs these targets in order:

| Target | What it checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with no waiver file; the RTL turns off only the unused-signal, unused-parameter and empty-pin warnings inline, 46 times, around the signal or port concerned |
| `make elab` | Yosys reads the whole design and finds no latch, combinational loop or multiply driven net, and slang's analysis finds no unassigned variable |
| `make test` | unit tests, the reference model's self-test and the top-level tests, on fixed seeds from random initial state with assertions on, built with coverage points |
| `make coverage` | line and branch coverage of the shipped RTL, at least 90 % per unit and in total, and every cover point of the test plan hit; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make formal` | SymbiYosys proofs of the ordering and once-only rules (Formal proofs); a proof that fails, times out or is undecided fails the target unless it is listed in `dv/formal/known_failures.txt` |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, deliberate test bugs applied one at a time to a copy of the tree, each against the test that must catch it |

Outside CI, `make model` runs the two protocol models with rumur (Debian package `rumur`), `make soak` runs the random test over every feature on more seeds and for longer, `make synth` synthesizes and times the whole block, `make synth-hier` does the same with the unit boundaries kept, `make gatesim` and `make gate-x` check the synthesized netlist (Synthesis, section Gate-level checks), `make formal-planted` runs the fill engine proofs on copies of the RTL with planted faults and expects each to fail, and `make pnr` places and routes the units listed in `syn/pnr_units.txt` (`PNR_JOBS` of them at once).

The FP test vectors in `dv/tests/cases` were generated with softfloatpy from PyPI. It has no BF16 arithmetic, so BF16 sums are FP32 sums rounded once to BF16 by the generator, which is exact for addition. The FP ALU unit test regenerates the vectors with softfloatpy and fails when they differ from the committed ones, so `make test` needs it. `.ci/run` installs it into a virtual environment in `build/venv` (Debian's system Python refuses pip installs) and passes that interpreter to the test as `ZAM_PYTHON`. Outside CI, point `ZAM_PYTHON` at any Python that has softfloatpy.

## Measured results

Each throughput and latency figure below was printed by the named test in `make test` (top-level run `dv/run_tests.sh`) on its fixed seed, and the test fails when the figure misses its target.

| Figure | Target | Measured | Source |
|---|---|---|---|
| hot counter, 64 requesters, 20,000 fetch-and-add | 0.95 responses per cycle | 0.999 | `hot_counter` |
| scattered mix on resident lines | 0.95 ops per cycle | 1.000 | `scattered_mix` |
| miss stream, 40-cycle fills | 0.75 ops per cycle | 0.774 (808 set-full hold cycles, MSHR reuse 41.0 cycles) | `miss_stream` |
| recall, acceptance to last write-back beat | 48 cycles | 16 at most over 16 recalls | `recall_latency` |
| recall of a slot whose fill is still staged, staging full, write lanes busy | 48 cycles | 21 at most over 12 recalls | `recall_forced_staging` |
| barrier release after the completing arrival, 4,096 participants | 8 cycles | 6 | `barrier_4096` |
| clock, whole block before placement | 450 MHz at the ASAP7 slow corner | missed: worst setup slack -114.0 ps at WC, total -28,943.3 ps, 1,082 failing endpoints (436,343 cells, 48,126 flops, 61,490.7 um2) in the hierarchical run; the flat run of the RTL before the victim snapshot gave -20.3 ps; -644.6 ps before the pipelining (flat) | `make synth-hier`, `make synth` |
| coverage of the shipped RTL | 90 % of lines and branches per unit | lines 100.0 % and branches 99.9 % in total, every unit at 98.4 % or more, 150 of 151 cover bins hit and 1 excluded as unreachable | `make coverage` |
| formal proofs | every property proved | 22 of 22 runs proved unbounded (k-induction): barrier release, recall answer, watch wake, tracker order at reduced traffic (two slots, five entries) and all 18 fill engine runs, so the fill ReadUnique property (once per miss, never for a held, filling or pending-write-back line) rests on proved helpers; the fill runs fail on three planted faults in copies of the RTL | `make formal`, `make formal-planted` |
| mutants | every row killed | 32 of 32 rows killed in a clean `.ci/run`, none waived (M24 now killed by the fill engine write-back cases); 6 earlier rows left the table as their lines were rewritten | `make mutants` |
| layout, unit by unit | every unit routed, no router DRC, no negative setup or hold slack at WC and BC | not met: 4 of the 21 listed units pass, 4 were stopped before the end and 13 have not been run | `make pnr` |
| gate-level netlist | one top-level test passes against the reference model; every control output known after reset from X | `directed_int` passes on the hierarchical netlist of the current RTL, and all 14 control outputs are known after both resets | `make gatesim`, `make gate-x` |

The protocol models pass in `make model` (672,029 and 2,841,528 states), with the pipeline model ordering a victim choice in a recall's acceptance cycle ahead of the recall, as the RTL does. `make synth` gives pre-placement figures only (ideal clock, no wires), described in Synthesis.

`make pnr` runs the stock OpenROAD flow unit by unit from `syn/config.mk` and `syn/constraints.sdc`, because the whole block is far past the 40,000 cells the flow routes in reasonable time. The line buffer and the fill engine are listed as their sub-units, and about a tenth of the block (the logic of `zam_top` and of `zam_fill_engine` outside their units) is in no run (Synthesis, section Layout). Each unit's ports get the same 30 % maximum and 5 % minimum delays as the block's, so a unit run is stricter than the unit inside the block. These units have been placed and routed, each run alone (`make pnr UNITS=<unit>`), and pass every limit:

| Unit | Cells after layout | Unrouted nets | Router DRC | Setup slack WC (ps) | Hold slack WC (ps) | Setup slack BC (ps) | Hold slack BC (ps) |
|---|---|---|---|---|---|---|---|
| `zam_fp_alu` | 15,949 | 0 | 0 | 120.1 | 33.8 | 904.1 | 39.7 |
| `zam_int_alu` | 15,929 | 0 | 0 | 6.5 | 301.5 | 443.7 | 255.5 |
| `zam_csr` | 14,452 | 0 | 0 | 398.4 | 18.5 | 791.3 | 37.5 |
| `zam_lb_wake` | 9,544 | 0 | 0 | 56.7 | 27.1 | 489.3 | 40.3 |

`zam_int_alu` has no register, so every path of its unit run goes from an input port to an output port and keeps 40 % of the cycle after both port budgets. Its first layout missed setup at WC by 57.3 ps. The ALU now clears the addend only below the lane and adds with one plain 64-bit add, which gave 106.8 ps at synthesis against 26.9 ps and passes after layout.

## Known issues

- The clock target is missed. In the hierarchical run of the whole block (`make synth-hier`) the worst setup slack at WC is -114.0 ps, and all 1,082 failing endpoints are chain registers of the tracker (`chain_head_o`, `members_q`, `next_q`, `tail_q`, `fp_q`, `chain_valid_o`). Every failing path starts at the registered `advance` of the victim stage, which selects one of the two set snapshots ahead of the victim choice, the link in A2, the merge decision and the chain write (48 cells). Choosing in both snapshots and selecting the result last would shorten it. The flat run (`make synth`), which is the measure, takes about three hours here and was started but not finished on this RTL. On the RTL just before the victim snapshot it gave -20.3 ps (-762.8 ps in the hierarchical run of that RTL), with every register-to-register path passing and 22 failing endpoints, 22 bits of the `ERRLOG_OVERFLOW` counter on a path from `psel_i` (30 % input delay) through the error log clear into the saturating add. That path did not change since. These are the best figures after two pipelining changes (-644.6 ps flat before them).
- A way released by a recall drain in the cycle its set is registered for victim choice is offered one cycle late, so a miss waiting on a full set holds one more cycle and `PERF_SET_FULL_HOLD` counts it (design review row 19). A way freed by its last pass or by a completed fill is offered at once.
- `make formal` proves the barrier, recall, watch-table, tracker order and fill engine properties. The tracker order proof runs the full-size unit with pushes to two fixed slots and five entries only, because no proof with free traffic finished. The fill engine proof runs as 18 runs of one harness, split so that none takes more than about three minutes, and the helper invariants of the fill proof have no concurrent twins in the fill engine checker yet.
- Layout (`make pnr`) is not complete, so `make pnr` on the whole list fails. Four units pass (table above). Four runs were stopped before the end, with these worst slacks after global routing (estimated parasitics, setup / hold): `zam_response` 407.0 / 2.6 ps, stopped by the kernel's out-of-memory killer in the second pass of the detailed router; `zam_watch_table` 11.6 / 12.6 ps, `zam_barrier` 258.3 / 7.3 ps and `zam_ingress` 428.8 / 9.4 ps, stopped in detailed routing for time. `zam_recall_engine`, `zam_combiner`, `zam_tracker` and every sub-unit of the line buffer and the fill engine except `lb_wake` have not been run, and `fill_stage` (52,702 cells) is above the size of a unit run. A start of `lb_bank_sched` stopped in pin placement because its 5,030 ports need a larger die, so its utilization in the list is now 8 %, not yet run. The first run of `zam_response` failed hold after the clock tree, because the flow balanced a separate tree for the register file macros with delay buffers. One tree for macros and flops (`-no_insertion_delay` in `CTS_ARGS`) cleared every hold violation through global routing, but no run with it has finished, and `zam_barrier` and `zam_watch_table` were run before that setting.
- `make gatesim` (a top-level test replayed into the netlist in Icarus and checked against the reference model) and `make gate-x` (reset from X in Icarus, every control output known) pass on the hierarchical netlist of the current RTL (`make synth-hier`) with `directed_int`. The flat netlist of the current RTL was not finished, so the checks ran on a hierarchical netlist, and the longer `perf_counters` test has passed only on the flat netlist of an earlier RTL. On the hierarchical netlist of the RTL before the integer ALU change, `make gatesim` stopped with `irq_o` unknown: the RMW register `new_q[ZAM_STAGE_EXEC+1]` has no reset, and that netlist combined its X with its own complement, so an X bit reached bank 0 in simulation (Synthesis, section Gate-level checks). The current netlist maps the ALU differently, but the register still has no reset.
- CI time on two cores is not under 30 minutes. From CPU times measured on a loaded machine, `make ci` is estimated at about 60 minutes on two dedicated cores. A clean `.ci/run` of this tree took 25 minutes on eight cores with 100 minutes of CPU time, about 50 minutes on two dedicated cores. Most of the rest is the seven fill engine mutant rows, each of which rebuilds a large bench, the top-level and fill engine test scripts, and the 22 proofs (Verification, section CI run time).
