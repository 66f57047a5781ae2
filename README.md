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

The specification is in `doc/interface.rst`, the design in `doc/architecture.rst`.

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

It runs `make lint` (Verilator `-Wall` and slang on the shipped build), `make elab` (Yosys reads the whole design and finds no latch, combinational loop or multiply driven net, and slang's analysis finds no unassigned variable), `make test` (unit tests, the reference model's self-test and the top-level tests) and `make mutants` (the mutant rows of the units listed in `dv/mutants/ci_units.txt`). `make model` runs the two protocol models with rumur (Debian package `rumur`) outside CI.

The FP test vectors in `dv/tests/cases` were generated with softfloatpy from PyPI. It has no BF16 arithmetic, so BF16 sums are FP32 sums rounded once to BF16 by the generator, which is exact for addition. The committed vectors are checked without softfloatpy. Regenerating them needs it.

## Measured results

Each figure below was printed by the named test in `make test` (top-level run `dv/run_tests.sh`) on its fixed seed. The test fails when the figure misses its target.

| Figure | Target | Measured | Test |
|---|---|---|---|
| hot counter, 64 requesters, 20,000 fetch-and-add | 0.95 responses per cycle | 0.999 | `hot_counter` |
| scattered mix on resident lines | 0.95 ops per cycle | 1.000 | `scattered_mix` |
| miss stream, 40-cycle fills | 0.75 ops per cycle | 0.768 (889 set-full hold cycles, MSHR reuse 41.1 cycles) | `miss_stream` |
| recall, acceptance to last write-back beat | 48 cycles | 17 at most over 16 recalls | `recall_latency` |
| barrier release after the completing arrival | 8 cycles | 6 at most | `barrier_release_latency` |
| clock | 450 MHz at the ASAP7 slow corner | missed: worst setup slack -645 ps before placement (372,776 cells) | `make synth` |

The protocol models pass in `make model` (672,029 and 2,823,012 states). `make synth` gives pre-placement figures only (ideal clock, no wires), described in `doc/synthesis.rst`. No layout has been run.

## Known issues

- The forced issue bubbles for a recall that finds its slot's fill words still staged (rule 11 of the protocol model note) are not built. The line buffer's 8-cycle starvation bubble bounds that wait, so it costs recall latency but cannot hang.
- A victim choice can take a recalled line's way between the recall's acceptance and its drain (rule 8 of the protocol model note is not met as written). Ownership stays correct and the line is written back once, but its watchers get reason EVICT instead of RECALL.
- The line buffer reports one error per cycle. A second ECC error in the same cycle is dropped from the counters. A double-bit error found by a victim readout poisons the beat but is not logged.
- The clock target is missed before placement by 645 ps at the slow corner (`make synth`). The failing cones are the tracker's issue and chain pop feeding the combiner's merge decision in one cycle, the miss path from the ingress queue through victim choice into the directory, recall block and fill table, and the pass-valid path through the line buffer's in-flight vector into the watch table. They need pipelining in the RTL.
- Coverage, formal proofs and place and route (`make coverage`, `make formal`, `make pnr`) do not exist yet.
