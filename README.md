# Brandenburg-EVB

Brandenburg-EVB is an event builder with a shared cell buffer for a detector
readout ASIC. It takes fragments from 16 front-end links, collects the
fragments of each event in a 2 MiB SECDED-protected cell buffer, and sends each
built event to one of four destinations. It carries four traffic classes, each
lossless or lossy, throttles the trigger with BUSY, and closes incomplete
events on timeout. The block is written in SystemVerilog for one 600 MHz core
clock on ASAP7.

```
 frag 0..15 (AXIS 32b)                                          evt 0..3 (AXIS 256b)
   |                                                                 ^
   v                                                                 |
 +-------------+  headers   +-------------------+  closed   +-----------+   +------------+
 | evb_ingress |--arbiter-->| evb_event_table   |---------->| evb_sched |-->| evb_egress |
 |    x16      |<--answers--| ID lane, handles  |<--commit--|           |   |     x4     |
 +-------------+            +-------------------+           +-----------+   +------------+
   | cells, links,            ^     |  ^                                       | reads
   | descriptors     trigger  |     |  | complete, expiries                    v
   v                 FIFO  ---+     v  |                              +----------------+
 +----------------+          +-------------+  +-------------+         |   evb_buffer   |
 | evb_frag_store |<-------->| evb_admit   |  | evb_timeout |         | 8 banks, ECC   |
 | links, walker  |  frees   | evb_busy    |  | close commit|         +----------------+
 +----------------+          +-------------+  +-------------+              ^
                                   |                                 evb_cell_alloc
                                 busy_o          evb_csr <--> APB4, irq_o
```

## Features

- 16 fragment inputs, AXI4-Stream, 32 bits, with a three-word header, a CRC-8
  header check, payload and CRC-32 trailer.
- One trigger-accept input, AXI4-Stream, 64 bits, into a four-entry FIFO.
- Four event outputs, AXI4-Stream, 256 bits, with event header, fragment
  headers, payload and a trailer with the event CRC-32 and status.
- 32,768 cells of 64 bytes in eight single-port banks, SECDED per 64-bit word,
  two cell writes and two cell reads per cycle.
- 512 events in flight, a four-stage event-ID lookup over 128 sets of four
  ways and an eight-entry overflow table, with forwarding.
- Trigger-driven and data-driven building, ID-ordered and completion-ordered
  output per class, destination by hint, ID modulo or least-loaded, and
  deficit round robin between classes.
- ID order kept when a lost fragment lets a newer event open first: the older
  event opens out of order into one of 8 places and leaves in its place.
- Admission with per-class reservations and a dynamic threshold on the shared
  cells, so a fragment of an admitted event never waits for space.
- Timeouts from 1 us to 100 ms per class, with discard or partial forwarding.
- BUSY with six causes, hysteresis, headroom and a minimum time.
- APB4 registers with shadowed configuration, statistics, a 64-entry error
  record queue and one level interrupt. Software sees the registers through
  `sw/evb_regs.h`.

The specification of the ports and registers is `doc/interface.rst`. The
design is described in `doc/design.rst`, the review of the plan in
`doc/design_review.rst`, the protocol models in `doc/protocol_models.rst` and
the proofs in `doc/formal.rst`.

## Use

The tools are listed in `tools/README.rst`, which also says which tool runs
each step. The checks of every change, which CI runs, are:

```
make lint test elab coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make test` | every unit and top-level test in the simulator (`UNIT=<folder>` for one folder, `SIM=verilator` for Verilator) |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted test bugs of the units whose tests pass |
| `make formal` | the SymbiYosys proofs listed in `dv/formal/ci_proofs.txt`, at the formal build (`make formal-all` runs every proof) |
| `make model` | the Murphi protocol models |
| `make synth` | full-size synthesis with area and timing reports |
| `make coverage` | line and branch coverage of the RTL under Verilator from the unit tests (`COVERAGE_TOP=1` adds the reduced top-level build), with the exclusions and unhit cover points of `dv/coverage/exclusions.txt` |
| `make pnr` | the reduced build (4 ports, 64 KiB, 64 events) through synthesis, layout, the routed checks, equivalence and the gate-level smoke test |
| `make equiv` | the routed reduced netlist proved equal to the RTL, unit by unit (`make equiv-rtl` needs only `make pnr-synth`, `make equiv-layout` the routed netlist) |

`.ci/run` installs what the checks need and runs `make lint`, `test`, `elab`,
`coverage`, `formal` and `mutants` with an empty home folder, in three lanes
at once. Its last line gives the tests and proofs that passed and failed in
all targets together. From a fresh clone of revision d4d1949 it passed in
1,541 s on an 8-core machine, with 332 passed and 0 failed. The coverage lane
is the long one (1,536 s), and the lane of `lint`, `test` and `mutants` took
1,474 s.

### Simulators and builds

| Build | Simulator | Target | Tests |
|---|---|---|---|
| Full (16 ports, 32,768 cells, 512 handles) | the simulator | `make test` | every unit folder and every top-level test in `dv/tb/tests.list` |
| Unit builds | Verilator | `make coverage` | every unit folder, with line and branch coverage |
| Reduced (`EVB_BUILD_REDUCED`: 4 ports, 1,024 cells, 64 handles) | Verilator | `make test UNIT=tb_reduced SIM=verilator`, or `make coverage COVERAGE_TOP=1` | every top-level test, because `dv/tb_reduced/tests.list` takes the list of `dv/tb` |

The top-level testbench does not run under Verilator in CI (see the known
issues). Every top-level test runs in the simulator in CI.

### Proofs in CI

`make formal` runs the SymbiYosys jobs listed in `dv/formal/ci_proofs.txt`.
The other jobs take longer than CI allows or end undecided, and run only with
`make formal-all`. The formal proofs document gives the time and outcome of
each job.

## Measured results

Each figure below was printed by the make target named beside it, on the RTL
of the revision named in the last column unless said otherwise. Figures from
the top-level testbench come from `make test UNIT=tb`, whose tests print
`FIGURE` lines. The synthesis and layout figures are estimates of the tools
named in `tools/README.rst` at the slow ASAP7 corner unless said otherwise.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Unit and top-level tests | all pass | 183 passed, 0 failed, and the 2 listed failed as listed; revision d4d1949 | `make test` |
| Input `tready` duty, 16 ports at full rate, lengths uniform from 64 B to 16 KiB drawn independently per port, 200,000 cycles, one lossless class holding the whole buffer | at least 98% | 97.1% | `tb/throughput` |
| The same with each port's lengths drawn in complementary pairs (L, 16,448 B - L) | at least 98% | 100.0% | `tb/throughput_pairs` |
| Last trailer taken to first header beat out, completion order, idle destination, ordinary fragments | at most 24 cycles | 16 cycles | `tb/latency` |
| The same, 16 empty fragments offered on all ports in one cycle | at most 24 cycles | 11 cycles | `tb/latency` |
| Close after the deadline, shortest timeout, discard and forward | at most 300 cycles | 259 and 261 cycles | `tb/timeout_discard`, `tb/timeout_forward` |
| Close after the deadline, 100,000-cycle timeout | at most 300 cycles | 33 cycles | `tb/timeout_long` |
| Lossless fragments dropped, reservations 0, 8,192, 16,384, 24,576 and 32,768 cells | 0 | 0 | `tb/lossless_headroom` |
| Header rate of the ID lane, short fragments, accepts at one per 16 cycles | 1 per cycle | 1.000 per cycle | `tb/header_rate` |
| One output, 16 events of 16 fragments of 16 KiB, output always ready, first beat to last | 32 B per beat cycle less framing (31.930) | 31.927 B per beat cycle, 12 idle cycles after the first header | `tb/egress_rate` |
| Four outputs busy at once, 32 events of 16 fragments of 4 KiB, every output ready | 128 B per cycle less framing (126.885) | 123.6 B per cycle (30.7 to 31.0 per output) | `tb/egress_rate` |
| Line and branch coverage of the RTL under Verilator, `evb_top` included through the top-level smoke unit test | 90% | 99.8% of lines (4,036 of 4,045), 99.3% of branches (1,033 of 1,040), 31 of 31 RTL cover points hit; revision d4d1949 | `make coverage` |
| Mutants | every one killed, proved equal or waived (at most two) | 25 killed, 2 waived (rows 1 and 20), 3 surviving and listed (rows 27, 28 and 30); revision d4d1949 | `make mutants` |
| Proofs run in CI | all pass | 12 of 12, each within 300 s on a loaded machine | `make formal` |
| Full build, 600 MHz (1.667 ns), layout estimate | no negative slack | -89 ps, from an output's cell walk to the class ledgers' free sum; 872,402 cells (163,754 registers), 436 macros, area 1,094,554; revision 6108b5c of the memory path, before the later changes of the out-of-order counters and the link ECC statistics | `make synth` |
| Full build, per-endpoint timing report (ideal clock, nets not buffered) | no negative slack | -1,116 ps, from the ID lane's row write to the class watermarks; same revision | `make synth` |
| Reduced build, synthesis with the units kept apart, layout estimate | no negative slack | +18 ps; 482,644 cells (113,649 registers), area 97,544; revision 82620aa | `make pnr-synth` |
| Reduced netlist, smoke test and control outputs known after an X start | pass | pass (78 checks, no unknown control output in 212 cycles after reset); revision 82620aa | `make gatesim` |
| Reduced netlist against the RTL, top level and each unit instance | every partition proved equal | 24 of 24 proved equal in about 7 minutes; revision 82620aa | `make equiv-rtl` |
| Reduced build after routing: setup and hold at both corners, unrouted nets, router DRC violations | no negative slack, 0, 0 | not measured on the current RTL (see the known issues) | `make pnr` |

## Known issues

Each line below is a test that fails, a target that is missed, a check that
could not be completed, or a case that is still open. Failing tests and
surviving mutants are also listed in `dv/known_issues.list`, so they run in
every `make test` and `make mutants` but do not fail them.

| Item | Reason |
|---|---|
| `tb/throughput` | Input `tready` duty 97.1% against 98%. Admission keeps every open event whole in the buffer, the fragments its ports have stored and the cells still owed to the others. With lengths drawn independently, the ports drift about 20 events apart, and those events need about 41,000 cells against 32,768, so the leading ports wait for opens. The design description gives this cell budget. With complementary lengths (`tb/throughput_pairs`) the duty is 100%. The admission rule is kept. |
| `tb/egress_rate` | One output is idle for 12 cycles after the first event's header while the first descriptor and cell are read, because the header leaves in the cycle the event is taken so as not to lengthen the latency. Passing the first descriptor and cell straight on cut that to 9 cycles but lowered the input duty of `tb/throughput` from 97.1% to 93.9%, so it was taken out again. With four outputs busy at once, the outputs are idle inside events while two cell reads per cycle are shared by four outputs that each need one read every two cycles, so any read that meets a busy bank costs a beat. Two attempts at the one-output start-up and one at the four-output case did not reach the figure. |
| Full-build timing | `make synth` misses 600 MHz by 89 ps by the layout estimate, on the path from an output's cell walk to the class ledgers' free sum, and by 1,116 ps in the per-endpoint report (ideal clock, unbuffered nets), where one inverter of the ID lane's row write drives 33 pins of the watermark compare. The memory macros are now driven from registers, which removed the earlier worst path. Two attempts did not reach the clock. |
| Reduced-build layout | No layout of the current RTL finished routing. The last one, with the units kept apart, was stopped during global routing after 100 minutes to the clock tree on a shared machine with 4 cores. A timing run by hand after the clock tree (placement parasitics, no make target) gave -0.6 ps setup at the slow corner and -67.9 ps and -91.7 ps hold at the slow and fast corners, on input paths whose minimum delay is counted from the ideal clock edge while the registers see about 560 ps of clock tree. The routed figures of an earlier revision were -332.9 ps setup at the slow corner, hold met, 0 unrouted nets and 0 DRC violations. |
| Equivalence of the routed netlist | `make equiv-layout` has not run on a routed netlist, because no layout of the current flow finished routing. The synthesized reduced netlist proves equal to the RTL in every partition (`make equiv-rtl`), and a netlist taken after floorplanning passed the same check. |
| Top-level tests under Verilator | Verilator compiles the top-level testbench's main process, into which it inlines every test task, as one C++ function of about 300,000 lines. At `-O1` that file had not compiled after 36 minutes of processor time. Compiled at `-O0`, a coverage build of the reduced top level took 30 minutes (14 minutes of processor time) on a loaded machine, on revision 67d30ad. Run by hand from that build, 33 of the 47 top-level tests passed and 14 failed at the reduced size. The failures were not examined, and several of those tests assume the 16 ports of the full build. So the top-level tests do not run under Verilator in CI. Every top-level test runs in the simulator. Moving the test bodies into class methods, which Verilator does not inline, should shrink that function. |
| Top-level coverage | `make coverage` measures the unit tests only, for the same reason. `evb_top` is reached by the top-level smoke unit test, but the cover points of the top-level tests in the test plan have no figure. `make coverage COVERAGE_TOP=1` adds the reduced top level. `egress_reduced/egress_reduced_gapless` passes in the simulator but does not finish under Verilator, and the coverage run leaves it out. |
| Formal | No property is proved on `evb_top`. The block job (`top_block`), which checks the cell totals, every accepted lossless fragment leaving once, no stall for space, ID order per destination and the bound from completion to emission, ended undecided at 27 of 64 cycles after more than 4,500 s. The scheduler's ID order proofs with out-of-order opens (`sched_order`, `sched_queue_order`) and `sched_records` ended undecided. These and the other long jobs run only with `make formal-all`. The block properties are also bound into the top-level testbench as concurrent assertions and hold in every top-level test. |
| Mutants 27, 28 and 30 | All three survive their tests and are equal to the design by construction, but none has an eqy proof on the current sources. Row 30's earlier proof no longer counts, because its key covers the write steering, which has changed. The proofs of rows 27 and 28 did not finish (the 4,096-bit allocation map of a bank, and 926 partitions of the timeout unit). Rows 1 and 20 are waived with their reasons in `dv/mutants/waived.txt`. |
| Longest timeout | The 60,000,000-cycle timeout is not simulated. `tb/timeout_long` runs a 100,000-cycle timeout. |
| Tombstones after ID wrap | A tombstone can alias an ID 2^32 later, as the protocol models document describes. |
| Out-of-order places and retry | A lossless port answered retry for lack of an out-of-order place competes for freed places with other opens in the lookup, with no fairness order, once its class already holds its reserved place. Such a port can also wait for the timeout of another class, as the interface specification states. |
| Protocol model | The out-of-order model checks two classes in two separate runs, and leaves out tombstones, the table, late fragments and liveness, as the protocol models document states. `make model` was not run end to end on the final sources. |
| Interrupt causes at the top level | `CFG_REJECT` cannot meet its clear, and no stimulus at the ports makes the block free a cell twice, so these two causes are tested against their clear in the register unit test only. |
