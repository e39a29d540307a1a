# Turin-TM

Turin-TM is a 100 Gb/s egress hierarchical traffic manager for a broadband
gateway line card. Descriptors arrive on an AXI4-Stream port, are admitted or
dropped, and are linked into 32,768 class queues. A four-level scheduler (class,
subscriber, group, port) takes one decision every two cycles and sends
descriptors to 16 channelized MAC ports under per-port byte credits. Packet data
stays in an external buffer. The block runs on one clock at 400 MHz in ASAP7.

```
                 +-----------+   +-----------+   +-----------------+
 s_axis -------->| tu_admit  |-->|  tu_qm    |<->| tu_class_sched  |
 (descriptors)   | intake,   |   | desc/link |   | strict + DRR    |
                 | profiles, |   | free list |   | per subscriber  |
                 | drops     |   | queue rows|   +-----------------+
                 +-----------+   +-----------+            ^
                   |    ^  discard  |  dequeue            | S3/S4
                   |    | map       v                     v
                   |    |        +---------+   +-----------------+
                   |    +--------| tu_node |<->| lists, node DRR |
                   |             | _sched  |   | S1..S6, commit  |
                   |             +---------+   +-----------------+
                   v                  | credit check/charge
              +---------+        +---------+
 deq bus <----| tu_port |<-------|  pause  |<---- pause_i, credit return
              +---------+        +---------+
 APB4 ------> tu_cfg (registers, indirect tables) --> every unit
```

## Features

- 32,768 class queues (8 classes for each of 4,096 subscribers), 512 groups,
  16 ports and 65,536 shared descriptors, all sized from one configuration
  struct.
- Enqueue path of five two-cycle stages with length, queue, profile and
  descriptor checks, and a discard with its drop reason for every drop.
- Queue manager with linked lists in one-port SRAM, a free list that needs no
  initialization, speculative link reads and same-queue hazard forwarding.
- Class level: strict priority over deficit round robin with credit carry-over,
  the deficit cleared on empty, and empty rounds fast-forwarded in one decision.
- Subscriber and group levels: strict, committed and excess lists with node
  DRR charged after the choice, stale entries and revival, per-tier pause
  parking and a pause list per port.
- Port level: byte credits, credit hold with its three release conditions,
  per-class pause with a fixed reaction bound.
- APB4 registers and an indirect table window with a C register header
  (`sw/tu_regs.h`).

The meter bank, the buffer thresholds and WRED, the shaper engine, statistics
and the shadow batch are not in this release. Their struct fields, stage
positions and table numbers exist. See [Known issues](doc/known_issues.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL and `.f` file lists (`rtl/tu_tm.f` is the product build) |
| `rtl/macros/` | simulation models of the ASAP7 SRAM and register-file macros |
| `dv/tb/`, `dv/tests/` | top-level testbench and tests |
| `dv/model/` | transaction-level reference model |
| `dv/unit/` | unit testbenches (queue manager, node and class schedulers, port, configuration, shared cells) |
| `dv/formal/` | queue-manager proof at 16 descriptors and 4 queues |
| `doc/` | interface specification, microarchitecture, design review, test plan, known issues |
| `syn/` | OpenROAD flow configuration, SDC, elaboration script |
| `sw/` | register header |

## Build and test

The test command is

```
make ci
```

which runs, in order:

| Target | What it checks |
|---|---|
| `lint` | Verilator `-Wall` and slang on every shipped build (product, layout size, queue manager at proof size, macro-tiled RAMs) |
| `elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `test` | unit benches and the 17 top-level tests, assertions on, from random initial state, on fixed seeds |
| `formal-qm` | bounded check of the queue manager's lists and free list at 16 descriptors and 4 queues, depth 20 cycles |
| `coverage` | line and branch coverage of the RTL over every test, at least 90% each, and every cover point hit |
| `mutants` | 30 one-line faults drawn across the units (`dv/mutants/mutants.tsv`), each killed by its test or waived with a reason |

`.ci/run` runs `make ci` and ends with one line that sums every target. On
an 8-core machine a clean clone took 24.5 minutes and ended with
`149 passed, 0 failed`. `make
synth` and `make pnr` run the OpenROAD flow outside CI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Enqueue rate, 200,000 random 64 B packets, all queues active | 1 per 2 cycles | 1.000 per 2 cycles | `make test-top` (`throughput`) |
| Dequeue rate, same run | 1 per 2 cycles | 1.000 per 2 cycles | `make test-top` (`throughput`) |
| One queue sending back to back | 1 per 2 cycles | 1.000 per 2 cycles | `make test-top` (`one_queue_line_rate`) |
| Class DRR share at 1:3, mixed 64/500/1,500/9,216 B | 3.00 within 1% | 2.9945 | `make test-top` (`drr_class`) |
| Node DRR share at 1:3, mixed sizes | 3.00 within 1% | 2.9977 | `make test-top` (`drr_node`) |
| Strict-priority wait, strict class at 10% of a 32 B per cycle port, empty strict queue | 336 cycles (one 9,216 B packet at the port rate plus 48) | 30 cycles at most | `make test-top` (`strict_wait`) |
| 9,216 B packet behind a 64 B quantum, share | 3.00 within 1% | 3.0007 | `make test-top` (`jumbo_small_quantum`) |
| Shaping accuracy across the rate range | within 1% | not measured, no shaper engine | none |

The figures come from one run of every test on the fixed seeds in
`dv/tb/tb.mk`. Timing at 400 MHz has not been measured yet; see the known
issues.

