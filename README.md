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

Every unit of the block is in the RTL except the recall engine. Until it lands, `rcq_ready_o` stays low and no recall is accepted, so use case 4 is not served yet.

| Unit | RTL | Own test |
|---|---|---|
| ingress | `rtl/zam_ingress.sv` | top level only |
| tracker and combiner | `rtl/zam_tracker*.sv`, `rtl/zam_combiner*.sv` | `dv/unit/tracker` |
| line buffer | `rtl/zam_line_buffer.sv`, `rtl/zam_lb_*.sv` | `dv/unit/line_buffer` |
| integer ALU | `rtl/zam_int_alu.sv` | `dv/unit/int_alu` |
| FP ALU | `rtl/zam_fp_alu.sv` | `dv/unit/fp_alu` |
| fill and write-back engine | `rtl/zam_fill_*.sv` | `dv/unit/fill_engine` |
| barrier engine | `rtl/zam_barrier.sv` | `dv/unit/barrier` |
| watch table | `rtl/zam_watch_table.sv` | `dv/unit/watch_table` |
| response and events | `rtl/zam_response*.sv` | `dv/unit/response` |
| APB registers | `rtl/zam_csr.sv` | top level only |
| common library | `rtl/lib/` | `dv/unit/lib` |
| recall engine | not yet | |

The register map for software is `include/zam_regs.h`.

## Running the checks

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build), `make elab` (Yosys reads the whole design and finds no latch, combinational loop or multiply driven net, and slang's analysis finds no unassigned variable), `make test` (unit tests, the reference model's self-test and the top-level tests) and `make mutants` (the mutant rows of the units listed in `dv/mutants/ci_units.txt`). `make model` runs the two protocol models with rumur (Debian package `rumur`) outside CI, and `make synth` runs synthesis and timing.

The FP test vectors in `dv/tests/cases` were generated with softfloatpy from PyPI. It has no BF16 arithmetic, so BF16 sums are FP32 sums rounded once to BF16 by the generator, which is exact for addition. The committed vectors are checked without softfloatpy. Regenerating them needs it.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues
