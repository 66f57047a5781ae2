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

Every unit of the block is in the RTL and runs at the top level.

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
| `make lint` | Verilator `-Wall` and slang on the shipped build, no waiver |
| `make elab` | Yosys reads the whole design and finds no latch, combinational loop or multiply driven net, and slang's analysis finds no unassigned variable |
| `make test` | unit tests, the reference model's self-test and the top-level tests, on fixed seeds from random initial state with assertions on, built with coverage points |
| `make coverage` | line and branch coverage of the shipped RTL, at least 90 % per unit and in total, and every cover point of the test plan hit; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make formal` | SymbiYosys proofs of the ordering and once-only rules (`doc/formal.rst`); a proof that fails, times out or is undecided fails the target unless it is listed in `dv/formal/known_failures.txt` |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, deliberate test bugs applied one at a time to a copy of the tree, each against the test that must catch it |

Outside CI, `make model` runs the two protocol models with rumur (Debian package `rumur`), `make soak` runs the random test over every feature on more seeds and for longer, `make synth` synthesizes and times the whole block, and `make pnr` places and routes the units listed in `syn/pnr_units.txt`.

The FP test vectors in `dv/tests/cases` were generated with softfloatpy from PyPI. It has no BF16 arithmetic, so BF16 sums are FP32 sums rounded once to BF16 by the generator, which is exact for addition. The committed vectors are checked without softfloatpy. Regenerating them needs it.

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
| clock, whole block before placement | 450 MHz at the ASAP7 slow corner | not measured on this RTL: the full-block run was started and had not finished; -644.6 ps before the pipelining | `make synth` |
| coverage of the shipped RTL | 90 % of lines and branches per unit | lines 100.0 % and branches 99.8 % in total, every unit at 98.3 % or more, 150 of 151 cover bins hit and 1 excluded as unreachable | `make coverage` |
| formal proofs | every property proved | 3 of 5 property groups proved unbounded (k-induction), tracker order undecided, fill engine not written | `make formal` |
| mutants | every row killed | 31 of 32 rows killed (29 in the CI run, the 2 new integer ALU rows on their own), 1 waived (M24); 6 rows left the table as their lines were rewritten | `make mutants` |

The protocol models pass in `make model` (672,029 and 2,823,012 states); they were not rerun after the victim-choice change described under known issues. `make synth` gives pre-placement figures only (ideal clock, no wires), described in `doc/synthesis.rst`.

`make pnr` runs the stock OpenROAD flow unit by unit from `syn/config.mk` and `syn/constraints.sdc`, because the whole block is far past the 40,000 cells the flow routes in reasonable time. Each unit's ports get the same 30 % maximum and 5 % minimum delays as the block's, so a unit run is stricter than the unit inside the block. So far two units have been placed and routed:

| Unit | Cells after layout | Unrouted nets | Router DRC | Setup slack WC (ps) | Hold slack WC (ps) | Setup slack BC (ps) | Hold slack BC (ps) |
|---|---|---|---|---|---|---|---|
| `zam_fp_alu` | 15,949 | 0 | 0 | 120.1 | 33.8 | 904.1 | 39.7 |
| `zam_int_alu` | 15,475 | 0 | 0 | **-57.3** | 296.9 | 427.3 | 253.9 |

`zam_int_alu` has no register, so every path of its unit run goes from an input port to an output port and keeps 40 % of the cycle after both port budgets. It met timing at WC (0.9 ps) before its result select moved into the forwarding path and misses by 57.3 ps after, with three adders in parallel doubling its size. Inside the block its inputs and outputs are registers of the line buffer.

## Known issues

- The clock target is not yet shown. `make synth` of the whole block on this RTL was started and had not finished (abc alone ran over an hour), so its worst slack is unknown. The unit runs in `doc/synthesis.rst` show positive register-to-register slack in the tracker, combiner, line buffer, watch table, barrier engine, register block, MSHR pick and victim stage, but the victim stage fails its port-to-port path (next item). The last whole-block figure, -644.6 ps at WC, is of the RTL before the pipelining.
- Victim choice still has a long path in one cycle. The set named for the next snapshot depends on the grant of the current cycle, and the live read of the ways for a request without a snapshot is kept, so the unit run of `zam_fill_victim` has -524.5 ps from `req_line_addr_i` to `grant_o` (30 % port budgets on both sides). Snapshotting both candidate sets and removing the live read are not built.
- The pipeline protocol model still makes a recalled way ineligible for victim choice in the recall's acceptance cycle. The RTL makes it ineligible from the next cycle and orders a recall accepted in the cycle of the choice behind the eviction, so that ordering is covered by the fill engine unit test, the recall engine checker and `recall_meets_victim_choice`, but not by the model. `make model` was not rerun after the change.
- `make formal` proves the barrier, recall and watch-table properties. The tracker order proof (`tracker_order`) is undecided within its 420 s limit and is listed in `dv/formal/known_failures.txt`, and the fill engine proof (no ReadUnique for a held line or a line in the pending-write-back table) is not written.
- A RECALL or EVICT wake can wait behind a long run of store wakes on the event channel. In `wake_behind_store_wakes` a RECALL wake left about 200 cycles after the recall, because the wake unit's 8-cycle starvation limit is never reached. The specification sets no bound on wake latency, so no test fails on it.
- Layout (`make pnr`) has run on `zam_fp_alu` and `zam_int_alu` only, and `zam_int_alu` misses setup at WC by 57.3 ps in its unit run (port to port, see above), so `make pnr` fails. The other units, the top-level test on the synthesized netlist and the check that the netlist leaves reset with every control output known from X in Icarus are not done.
- Mutant row M24 (`zam_fill_wb_stage.sv`, an entry's send gated by the next entry's valid bit) survives its test since write-back staging began to carry the readout line address. It is waived, one of the two waivers allowed, until a test catches it or it is shown equivalent.
- CI time on two cores is not shown to be under 30 minutes. One `.ci/run` on a clean clone took about 50 minutes on eight cores shared with two synthesis runs and a layout. The test step is dominated by Verilator builds, and the known-failing tracker proof spends its full 420 s limit.
