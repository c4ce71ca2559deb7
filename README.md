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
| `make coverage` | line and branch coverage of the RTL under Verilator, from the unit tests and the reduced top-level build, with the exclusions and unhit cover points of `dv/coverage/exclusions.txt` |
| `make pnr` | the reduced build (4 ports, 64 KiB, 64 events) through synthesis, layout, the routed checks, equivalence and the gate-level smoke test |
| `make equiv` | the routed reduced netlist proved equal to the RTL, unit by unit (`make equiv-rtl` needs only `make pnr-synth`, `make equiv-layout` the routed netlist) |

`.ci/run` installs what the checks need and runs `make lint`, `test`, `elab`,
`coverage`, `formal` and `mutants` with an empty home folder, in three lanes
at once. Its last line gives the tests and proofs that passed and failed in
all targets together.

### Simulators and builds

The top-level testbench runs in two builds. The simulator runs the full build,
and Verilator runs the reduced build, because the Verilator compile of the
full build takes longer than CI allows.

| Build | Simulator | Target | Tests |
|---|---|---|---|
| Full (16 ports, 32,768 cells, 512 handles) | the simulator | `make test` | every unit folder and every top-level test in `dv/tb/tests.list` |
| Reduced (`EVB_BUILD_REDUCED`: 4 ports, 1,024 cells, 64 handles) | Verilator | `make coverage`, or `make test UNIT=tb_reduced SIM=verilator` | every top-level test, because `dv/tb_reduced/tests.list` takes the list of `dv/tb` |
| Unit builds | Verilator | `make coverage` | every unit folder |

The Verilator build of the full top level can still be run by hand with
`make test UNIT=tb SIM=verilator`. Its C++ is compiled at `-O1` in
`VERILATOR_JOBS` jobs (3 by default), except the testbench's main process,
which becomes one very long function and is compiled at `-O0`.

### Proofs in CI

`make formal` runs the SymbiYosys jobs listed in `dv/formal/ci_proofs.txt`.
The other jobs take longer than CI allows or end undecided, and run only with
`make formal-all`. The formal proofs document gives the time and outcome of
each job.

## Measured results

Each figure below was printed by the make target named beside it. Figures
from the top-level testbench come from `make test UNIT=tb`, whose tests print
`FIGURE` lines. The synthesis and layout figures are estimates of the tools
named in `tools/README.rst` at the slow ASAP7 corner unless said otherwise.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Input `tready` duty, 16 ports at full rate, lengths uniform from 64 B to 16 KiB drawn independently per port, 200,000 cycles, one lossless class holding the whole buffer | at least 98% | 95.8% | `tb/throughput` |
| The same with each port's lengths drawn in complementary pairs (L, 16,448 B - L) | at least 98% | 100.0% | `tb/throughput_pairs` |
| Last trailer beat in to first header beat out, completion order, idle destination | at most 24 cycles | 31 cycles (16 events of normal length: 16 cycles) | `tb/latency` |
| Close after the deadline, shortest timeout, discard and forward | at most 300 cycles | 259 and 261 cycles | `tb/timeout_discard`, `tb/timeout_forward` |
| Close after the deadline, 100,000-cycle timeout | at most 300 cycles | 33 cycles | `tb/timeout_long` |
| Lossless fragments dropped, reservations 0, 8,192, 16,384, 24,576 and 32,768 cells | 0 | 0 | `tb/lossless_headroom` |
| Header rate of the ID lane, short fragments, accepts at one per 16 cycles | 1 per cycle | 1.000 per cycle | `tb/header_rate` |
| One destination, 16 events of 16 fragments of 16 KiB, output always ready | 32 B per cycle less framing (31.93) | 31.926 B per cycle | `tb/egress_rate` |
| Line and branch coverage of the RTL by the unit tests, on an earlier RTL revision (the top-level testbench was not measured) | 90% | 99.8% of lines, 99.4% of branches | `make coverage` |
| Mutants | every one killed, proved equal or waived (at most two) | 25 killed, 1 proved equal by eqy, 2 waived, 2 surviving (listed below) | `make mutants` |
| Full build, 600 MHz (1.667 ns), layout estimate | no negative slack | -23 ps; 860,591 cells (158,220 registers), area 1,093,052 | `make synth` |
| Full build, per-endpoint timing report (ideal clock, nets not buffered) | no negative slack | -910 ps | `make synth` |
| Reduced build after routing, slow corner setup | no negative slack | -332.9 ps (1,576 endpoints), measured on an earlier RTL revision | `make pnr` |
| Reduced build after routing, hold at both corners, fast corner setup, same revision | no negative slack | +53.2 ps, +5.5 ps, +558.3 ps | `make pnr` |
| Reduced build, unrouted nets and router DRC violations, same revision | 0 | 0 and 0 | `make pnr` |
| Reduced build, synthesis with the units kept apart, layout estimate | no negative slack | -8 ps, from the egress done record to the scheduler deficit; 480,327 cells (113,633 registers), area 97,284 | `make pnr-synth` |
| Reduced netlist, smoke test and control outputs known after an X start | pass | pass (78 checks, no unknown control output in 212 cycles after reset) | `make gatesim` |
| Reduced netlist against the RTL, top level and each unit instance | every partition proved equal | 24 of 24 proved equal in 412 s, the longest 76 s (`u_event_table`) | `make equiv-rtl` |

## Known issues

Each line below is a test that fails, a target that is missed, a check that
could not be completed, or a case that is still open. Failing tests and
surviving mutants are also listed in `dv/known_issues.list`, so they run in
every `make test` and `make mutants` but do not fail them.

| Item | Reason |
|---|---|
| `tb/throughput` | Input `tready` duty 95.8% against 98%. Admission reserves the class maximum event at open and holds a share for every expected port until its header arrives. With lengths drawn independently, the ports drift about ten events apart, and the holds of the leading events need more than the 32,768 cells, so the leading ports wait for opens. With complementary lengths (`tb/throughput_pairs`) the duty is 100%. |
| `tb/latency` | 31 cycles against 24 when 16 empty fragments end in the same cycle, because the ID lane takes one header per cycle and the last of the 16 headers is looked up 16 cycles after the first. Events of ordinary fragments take 16 cycles. Two attempts to shorten that path did not bring it below 31 cycles. |
| `tb/egress_rate` | 31.926 B per cycle against 31.93: about 12 cycles of start-up before the first event's payload. Two attempts did not remove them. |
| `tb/id_order_lost` | An ID-ordered class in data-driven mode drops the other ports' fragments of event 10 as late once a lost fragment has let port 0 open event 11, as the interface specification states. The second review asks for event 10 to open, time out and be sent first, which needs the scheduler to order the queue by ID rather than by opening. |
| Full-build timing | `make synth` misses 600 MHz by 23 ps by the layout estimate, on the path from the ID lane's decide stage to the per-handle seen mask. The per-endpoint timing report, with an ideal clock and unbuffered nets, is worse (-910 ps, from the write steering to the enable of a data bank macro). |
| Reduced-build layout | The routed figures above are of an earlier RTL revision, before the scheduler queues were retimed. A later layout, with the units kept apart, was stopped during global routing: on the shared machine it took 100 minutes to get through the clock tree. Its hold repair after the clock tree stopped at the buffer limit with 121 endpoints short by up to 91 ps (`u_csr.reject_q`), on paths from the APB inputs. The input delays are counted from the ideal clock edge, while the registers see a clock tree of about 560 ps, so the minimum input delay does not model a launching register on a tree of its own. |
| Equivalence | `make equiv-layout` has not run on a routed netlist, because no layout of the current flow finished routing, so `make equiv` is not complete. The same check of a netlist taken after floorplanning passed. |
| Top-level tests under Verilator | The top-level tests run under Verilator on the reduced build in `make coverage`. On the shared machine (load average 20 to 90, 3 build jobs) the reduced model was generated in 197 s, and every generated file but the testbench's main process compiled within 5 minutes. That one file, a function of about 315,000 lines, had not finished at `-O1` after 36 minutes of processor time, and is now compiled at `-O0`. No complete Verilator run of the top-level tests on the final RTL was obtained there. The full build took 24.5 minutes (4.4 minutes of processor time) to generate and was stopped while compiling. |
| Top-level coverage | `make coverage` now includes the reduced top-level build, but no run of it finished on the shared machine, so `evb_top` and the RTL cover points have no figure yet. The last figures, above, are from the unit tests on an earlier RTL revision. |
| Formal | The ID order proof of the scheduler and two earlier proofs (free-list lazy initialization, timeout bound) ended undecided within 900 s, and several proofs take longer than five minutes. These run only with `make formal-all`. No property is proved on `evb_top`. See the formal proofs document. |
| Mutants 27 and 28 | Both survive their tests and are equal to the design by construction, but neither has a finished eqy proof at the full build. The proofs keep the RAM wrappers as black boxes, and row 28 leaves the unread pick index unmatched. The proof of row 27 spends most of its time on the 4,096-bit allocation map of a bank, and that of row 28 splits the timeout unit into 926 partitions, several of which took half a minute each. Row 28's line has moved from line 377 to line 406 by later edits of the timeout unit, with its text unchanged. Rows 1 and 20 are waived with their reasons in `dv/mutants/waived.txt`. |
| Mutant 30 | Its eqy proof was made on earlier sources. A proof counts only while its key matches the sources it was made on, and the general package has changed since, so row 30 counts as a survivor until `MUTANT_PROVE=1 bash dv/mutants/run.sh 30` proves it again and its new key is entered in `dv/mutants/equivalent.txt`. |
| Leaked cells | The leak check and the reinitialization when drained are tested in the unit tests only (`buffer/buffer_leak`, `csr/csr_all`), because the top-level testbench cannot place a link error. |
| Interrupt against its clear | An interrupt cause raised in the same cycle as the write that clears it has no test. |
| Longest timeout | The 60,000,000-cycle timeout is not simulated. `tb/timeout_long` runs a 100,000-cycle timeout. |
| Event-table random seeds | The event-table unit test fails "free handles below the model" for a few cycles on 6 of 39 extra random seeds (not in the test list). The testbench model's 12-cycle allowance for a burst of handle releases looks too tight. This was not resolved. |
| FIFO of six entries | Synthesis warns that the read of a six-entry FIFO store (`evb_fifo`) can pass its end. The read pointer never reaches those values, but the warning and the unknown value in the reference model remain. |
| Tombstones after ID wrap | A tombstone can alias an ID 2^32 later, as the protocol models document describes. |
