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

The documents are in `doc`: the specification (Zagarolo-AMU interface), the design (Architecture, Design review, Line ownership model check), the test plan (Test plan), and the sign-off checks (Verification, Formal proofs, Synthesis).

## Status

Every unit of the block is in the RTL and runs at the top level. The block is not released. The placed run of the whole block fails setup and its repair has not run to the end, two of the 23 layout units have no counted run and one misses, and the whole-block synthesis, the placed run and the gate-level checks have not been repeated on the RTL with the registered force match of write-back staging (Known issues).

| Unit | RTL | Own test |
|---|---|---|
| ingress | `rtl/zam_ingress.sv` | top level only |
| tracker and combiner | `rtl/zam_tracker*.sv`, `rtl/zam_combiner*.sv` | `dv/unit/tracker` |
| line buffer | `rtl/zam_line_buffer.sv`, `rtl/zam_lb_*.sv` | `dv/unit/line_buffer` |
| integer ALU | `rtl/zam_int_alu.sv` | `dv/unit/int_alu` |
| FP ALU | `rtl/zam_fp_alu.sv` | `dv/unit/fp_alu` |
| fill and write-back engine | `rtl/zam_fill_*.sv` | `dv/unit/fill_engine`, `dv/unit/fill_poison` |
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

Outside CI, `make model` runs the two protocol models with rumur (Debian package `rumur`), `make soak` runs the random test over every feature on more seeds and for longer, `make soak-fill` does the same for the fill engine unit test, `make synth` synthesizes and times the whole block, `make synth-hier` does the same with the unit boundaries kept, `make place` places the flat netlist of `make synth` and times it with placement parasitics, `make gatesim` and `make gate-x` check the synthesized netlist (Synthesis, section Gate-level checks), `make formal-planted` runs the fill engine proofs on copies of the RTL with planted faults and expects each to fail, and `make pnr` places and routes the units listed in `syn/pnr_units.txt` (`PNR_JOBS` of them at once).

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
| clock, whole block before placement | 450 MHz at the ASAP7 slow corner | met: worst setup slack 309.0 ps at WC, no failing endpoint (382,154 cells, 49,830 flops, 57,536.2 um2); 233.1 ps with the unit boundaries kept | `make synth`, `make synth-hier` |
| clock, whole block after placement | 450 MHz at WC | not met: worst setup slack -1,636.9 ps and 24,326 failing endpoints after placement with buffer trees; the setup repair was stopped after 20 minutes at -428.6 ps, far from its end | `make place` |
| coverage of the shipped RTL | 90 % of lines and branches per unit | lines 100.0 % (2,210 of 2,210) and branches 99.9 % (1,045 of 1,046) in total, every unit at 98.5 % or more, 150 of 151 cover bins hit and 1 excluded as unreachable | `make coverage` |
| formal proofs | every property proved | 22 of 22 runs proved unbounded (k-induction): barrier release, recall answer, watch wake, tracker order at reduced traffic and the 18 fill engine runs; the fill runs fail on three planted faults in copies of the RTL | `make formal`, `make formal-planted` |
| mutants | every row killed | 34 of 34 killed by the test of their row, none waived | `make mutants` |
| CI run time on two cores | about 30 minutes | 13 min 58 s for `.ci/run` from a clean clone with an empty HOME under `taskset -c 0,1`, on an earlier tree with two fewer mutant rows; the shipped tree took 5 min 32 s on eight cores (Verification, section CI run time) | `.ci/run` |
| layout, unit by unit | every unit routed, no router DRC, no negative setup or hold slack at WC and BC | not met: 20 of the 23 listed units pass, `fill_stage_wide` on the staging RTL before its room and wait flags were restructured; `fill_table` missed setup at WC by 16.1 ps on its RTL before the kept compare submodules, and `lb_directory` and `fill_victim` have no counted run | `make pnr` |
| gate-level netlist | one top-level test passes against the reference model; every control output known after reset from X | on the flat netlist of the shipped RTL before write-back staging registered its force match, `directed_int` (240 ops, 578 cycles) and `perf_counters` (2,816 ops, 3,622 cycles) pass, checked against the reference model, and all 14 control outputs are known after both resets | `make gatesim`, `make gate-x` |

The protocol models pass in `make model` (672,029 and 3,666,534 states). `make synth` gives figures before placement (ideal clock, no wires), described in Synthesis, section Whole block.

`make pnr` runs the stock OpenROAD flow unit by unit from `syn/config.mk` and `syn/constraints.sdc`, because the whole block is far past the 40,000 cells that the flow routes in reasonable time. The line buffer and the fill engine are listed as their sub-units, and every cell of the block is in a listed unit except the own level of `zam_top`. `fill_stage` runs twice, with 16 buffers of 16-bit words and with four buffers of 64-bit words, and every other unit runs at full size. Each unit's ports get the block's 30 % maximum and 5 % minimum delays, launched and captured at the clock pin of one of the unit's registers (Synthesis, section Constraints). `make place` takes the whole block through floorplan and placement with buffer trees on nets over 24 loads, times it, repairs setup with placement parasitics and times it again, which shows the paths between units with wires (Synthesis, section Whole block, placed).

## Known issues

- The placed run of the whole block fails setup at WC by 1,636.9 ps on 24,326 endpoints, with buffer trees on every net over 24 loads. Its setup repair takes the endpoints one at a time and was stopped after 20 minutes at -428.6 ps, far from the end of its first pass, so no figure after repair exists. Paths inside units that pass their own layouts fail there too. The worst groups are the line-port inputs into the directory's poison bits, fill staging and the MSHR file, a buffer's valid flag into the full-width data registers of fill staging, the recall engine into the tracker through the lookup's release correction, and the tracker into its issue and chain units. Of these, only the staging data registers have been restructured since, to load from registered buffer picks (Synthesis, sections Whole block, placed and Register paths).
- Layout is not complete, so `make pnr` on the whole list fails. Twenty of the 23 listed units pass. `fill_table` missed setup at WC by 16.1 ps on `commit_line_addr_i` to `commit_blocked_o`, an input-to-output path, and its shipped RTL, with each line compare in a kept submodule (397.5 ps in unit synthesis against 275.9 ps), has not been laid out. A register on that flag cost the fill engine bench its 0.78 miss-stream floor and was taken out (Design review, row 29). `lb_directory` has no counted run on its shipped RTL: one run was stopped as the third layout at once, and the next was killed for memory in its detailed route beside the recall engine's, after the clock tree step had left -0.18 ps of setup slack at WC. `fill_victim` has had no run with the current SDC, and the passing run of `fill_stage_wide` is of the staging RTL before its room and wait flags were restructured (Synthesis, section Units without a pass).
- `make gatesim` and `make gate-x` ran on the flat netlist of the shipped RTL before write-back staging registered its force match. The directory lookup and the combiner's sign extension changed since, and both were proven equal to their earlier form. `make synth` and `make synth-hier` have not run on the RTL with the registered force match (Synthesis, section Not run).
- Two units without a passing layout keep less than 400 ps of setup slack in unit synthesis on port-to-port paths, `lb_directory` 331.6 ps and `fill_table` 397.5 ps, while layout cost the units with both figures 63.2 to 330.3 ps (Synthesis, section Unit synthesis).
- abc's mapping of the long paths from the directory and the victim stage moves by more than 100 ps between flat runs of nearly equal RTL, so the 309.0 ps margin before placement is no bound for a small change (Synthesis, section Whole block).
- The forced write-through budget of write-back staging assumes that the victim readout of a forced slot is already in staging. A readout still queued ahead of a full staging is not covered by that budget. The worst recall write-back measured with staging full is 21 cycles of the 48 allowed (`recall_forced_staging`).
- A way released by a recall drain is first offered in the second cycle after the release, one cycle later than a way freed by its last pass or by a completed fill, so a miss waiting on a full set holds one more cycle and `PERF_SET_FULL_HOLD` counts it (Design review, rows 19 and 22).
- An op in the third append cycle opens a new group instead of merging when its slot asks to issue its tail group and the issue goes to another slot or is gated by a bubble or a refill read. Results are exact, and groups are smaller in those cycles (Design review, row 25).
- The tracker order proof covers pushes to two fixed slots and five entries only, because a proof with free traffic over all slots was undecided after five minutes, so the full size rests on the concurrent checker in simulation (Formal proofs, section Open items).
