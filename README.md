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
                                 busy_o   evb_csr, evb_spy <--> APB4, irq_o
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
- Monitoring copies: every Nth sent event of a class (`MON_PRESCALE`) is
  also sent to a monitoring destination (`MON_DEST`) from the same cells,
  which the primary reads without freeing while the copy is pending. Each
  copy is charged against a cap (`MON_CELLS`) in the free shared cells, so
  reservations and BUSY headroom are untouched, and a copy that finds no
  queue place or no room is skipped and counted per class.
- A spy: software arms it with an event ID, a class or a destination, and
  it freezes the first matching event as its primary is dispatched. The
  event is still sent, but its cells stay allocated until a release write,
  and the registers give its record, each fragment's descriptor and any
  payload word. The spy reads the buffer at the lowest priority, with a
  starvation guard, so every register access ends within 1,024 cycles. The
  freeze is charged against a cap (`SPY_CELLS`) in the free shared cells, as
  a copy is, and a match whose charge does not fit is counted as a miss.
- A header ID window in data-driven mode: a header more than `ID_WINDOW`
  ahead of the newest ID is dropped and recorded unless a header from another
  port confirms the jump, and a run starts once two ports agree.
- Timeouts from 1 us to 100 ms per class, with discard or partial forwarding.
- BUSY with six causes, hysteresis, headroom and a minimum time.
- APB4 registers with shadowed configuration, statistics, a 64-entry error
  record queue and one level interrupt. Software sees the registers through
  `sw/evb_regs.h`.

The specification of the ports and registers is `doc/interface.rst`. The
design is described in `doc/design.rst`, the review of the plan in
`doc/design_review.rst`, the protocol models in `doc/protocol_models.rst` and
the proofs in `doc/formal.rst`.


## Release 1.1

This is release 1.1 of Brandenburg-EVB. It contains:

- The RTL of every unit listed above at the full, reduced and formal sizes,
  with the register header `sw/evb_regs.h`.
- The interface specification, design description, design review, test plan,
  protocol models document and formal proofs document in `doc/`.
- The unit and top-level testbenches with the C reference model, the
  SymbiYosys proofs, the Murphi models and the mutant table in `dv/`.
- The constraints and layout settings of the reduced build in `syn/`, and the
  tool hooks in `tools/`.

Release 1.0 had every feature of the requirements except the later work.
Release 1.1 adds the header ID window against event IDs corrupted on a
link, and, on held events, monitoring copies of prescaled events and the
spy, each with its registers, statistics, tests, proofs and protocol models.
It has every feature of the requirements except the rest of the later work
(run-control partitions and per-link clock domains), and no known case in
which the block loses, duplicates or corrupts data of a correctly received
fragment. The targets it misses and the checks that did not complete are
listed in the known issues.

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
| `make mutants` | the planted test bugs of the units whose tests pass, with the eqy proofs of the ones equal to the design |
| `make formal` | the SymbiYosys proofs listed in `dv/formal/ci_proofs.txt`, at the formal build (`make formal-all` runs every proof) |
| `make model` | the Murphi protocol models |
| `make synth` | full-size synthesis with area and timing reports |
| `make coverage` | line and branch coverage of the RTL under Verilator from the unit tests and the top-level tests at the reduced build, with the exclusions of `dv/coverage/exclusions.txt` and the test plan's cover points |
| `make pnr` | the reduced build (4 ports, 64 KiB, 64 events) through synthesis, layout, the routed checks, equivalence and the gate-level smoke test |
| `make equiv` | the routed reduced netlist proved equal to the RTL, unit by unit (`make equiv-rtl` needs only `make pnr-synth`, `make equiv-layout` the routed netlist) |

`.ci/run` installs what the checks need and runs `make lint`, `test`, `elab`,
`coverage`, `formal` and `mutants` with an empty home folder, in three lanes
at once. Its last line gives the tests and proofs that passed and failed in
all targets together. From a fresh clone of revision b1540f4, on an 8-core
machine running nothing else, it took 1,770 s and counted 800 passed and
0 failed. The lane of `lint`, `test` and `mutants` took 1,767 s, the coverage
lane 1,530 s and the lane of `elab` and `formal` 679 s.

### Simulators and builds

| Build | Simulator | Target | Tests |
|---|---|---|---|
| Full (16 ports, 32,768 cells, 512 handles) and unit builds | the simulator | `make test` (in CI) | every unit folder and every top-level test in `dv/tb/tests.list` |
| Reduced (`EVB_BUILD_REDUCED`: 4 ports, 1,024 cells, 64 handles) and unit builds | Verilator | `make coverage` (in CI), `make test UNIT=tb_reduced SIM=verilator` | every unit folder and every top-level test, because `dv/tb_reduced/tests.list` takes the list of `dv/tb`, with line and branch coverage |
| Reduced | the simulator | `make test UNIT=tb_reduced` (not in CI) | every top-level test |

Each top-level test runs in an initial process of its own, so Verilator
compiles it as a function of its own. The full build is not compiled under
Verilator in CI, because its C++ takes far longer than the reduced one.

### Proofs in CI

`make formal` runs the SymbiYosys jobs listed in `dv/formal/ci_proofs.txt`.
The other jobs take longer than CI allows or end undecided, and run only with
`make formal-all`. The formal proofs document gives the time and outcome of
each job, and the chain from the block properties to the unit proofs.

## Measured results

Each figure below was printed by the make target named beside it. Every
figure was measured on the RTL of revision 5348a38, the last change to the
RTL (later commits change tests, the reference model, lists and documents
only). Figures
from the top-level testbench come from `make test`, whose tests print
`FIGURE` lines. The synthesis and layout figures are estimates of the tools
named in `tools/README.rst` at the slow ASAP7 corner unless said otherwise.

| Figure | Target | Measured | Test or target |
|---|---|---|---|
| Unit tests and top-level tests at the full build | all pass | 386 passed, 0 failed, and the 3 listed failed only on their listed figures | `make test` |
| Top-level tests at the reduced build under Verilator, from a random start | all pass | 119 passed, 0 failed | `make coverage` |
| Input `tready` duty, 16 ports at full rate, lengths uniform from 64 B to 16 KiB drawn independently per port, 200,000 cycles, one lossless class holding the whole buffer | at least 98% | 94.4% to 97.2% over seeds 28 to 31 (94.4% at seed 28, the seed of `make test`) | `tb/throughput` (seeds 29 to 31 run with the simulator hook and `+seed`) |
| The same with each port's lengths drawn in complementary pairs (L, 16,448 B - L) | at least 98% | 100.0% | `tb/throughput_pairs` |
| Last trailer taken to first header beat out, completion order, idle destination, ordinary fragments | at most 24 cycles | 11 cycles | `tb/latency` |
| The same, 16 empty fragments offered on all ports in one cycle | at most 24 cycles | 11 cycles | `tb/latency` |
| The same, 16 ports starting fragments of 17, 33 or 100 payload words in one cycle | at most 24 cycles | 11 cycles each | `tb/latency_cells` |
| The same, an empty or 2-word fragment of the next event right behind a fragment of 65 cells, on one port or on all | at most 24 cycles | 11 cycles each | `tb/latency_follow` |
| Close after the deadline, shortest timeout, discard and forward | at most 300 cycles | 254 and 265 cycles | `tb/timeout_discard`, `tb/timeout_forward` |
| Close after the deadline, 100,000-cycle timeout | at most 300 cycles | 250 cycles | `tb/timeout_long` |
| Lossless fragments dropped, reservations 0, 8,192, 16,384, 24,576 and 32,768 cells | 0 | 0 | `tb/lossless_headroom` |
| Header rate of the ID lane, short fragments, accepts at one per 16 cycles | 1 per cycle | 1.000 per cycle | `tb/header_rate` |
| One output, 16 events of 16 fragments of 16 KiB, output always ready, first beat to last | 32 B per beat cycle less framing (31.930) | 31.926 B per beat cycle, 15 idle cycles after the first header | `tb/egress_rate` |
| Four outputs busy at once, 32 events of 16 fragments of 4 KiB, every output ready | 128 B per cycle less framing (126.885) | 124.9 B per cycle (30.9 to 31.5 per output) | `tb/egress_rate` |
| Four outputs released together on twelve identical events of 16 fragments of 4 KiB, so that they walk the banks in step | for information | 124.2 B per cycle (31.0 to 31.7 per output) | `tb/egress_rate_lockstep` |
| Input `tready` duty as in `tb/throughput`, with `MON_DEST` and `MON_CELLS` set and every prescale 0 | at least 98% | 97.4% | `tb/throughput_monitor_idle` |
| Input `tready` duty, full rate on every port, every eighth event copied, half the buffer reserved, 50,000 cycles | for information | 97.4% | `tb/throughput_monitor` |
| Four outputs busy at once with every fourth event copied to one of them | for information | 125.1 B per cycle (30.9 to 31.7 per output) | `tb/egress_monitor` |
| Lossless fragments dropped with copies running near BUSY, trigger-driven, reservations 0 and 16,384 cells | 0 | 0 | `tb/mon_headroom` |
| Longest spy register access, four outputs busy with long events, jumps to the last and the first cells of a 16 KiB fragment | at most 1,024 cycles, the wait limit | 636 cycles (627 for the backward jump), 14.2 cycles per cell read | `tb/spy_busy_outputs` |
| Line and branch coverage of the RTL under Verilator, unit tests and top-level tests at the reduced build | 90% | 99.9% of lines (5,439 of 5,444), 99.8% of branches (1,401 of 1,404), 389 tests | `make coverage` |
| Cover points | all hit | 126 of 126 in the RTL, 42 of 42 of the test plan, 54 of 59 in the checkers. Four of the five missed are reached by the cover jobs: a walk done with no walk outstanding and a release in the cycle of a primary's done (`sched_hold_cover`), two copies made in one cycle (`sched_monitor_cover`), and a spy whose bank is blocked when its wait reaches the bound (`read_arb_spy_cover`). The walker never sends the first, and the top-level tests at the reduced build meet the other three too seldom. The fifth, a freeze and copies charged in one cycle, is driven by the admission unit test (`admit/admit_spy`), which does not bind that checker | `make coverage` |
| Mutants | every one killed, proved equal or waived (at most two) | 54 killed, 4 proved equal by eqy at the full build of their units (rows 27, 28, 30 and 52), 2 waived (rows 1 and 20), none surviving; rows 37 and 42 left the table because their lines were rewritten, and rows 41 and 66 replaced them | `make mutants` |
| Proofs run in CI | all pass | 25 of 25 (24 within the 600 s limit of the CI run, and `admit_room_charges` in 242 s alone under the present 1,200 s limit) | `make formal` |
| Protocol models | no error within five minutes each | no error, two verifier threads each: the message model in one run per class setup (6,291,151 states in 86 s and 6,522,187 in 80 s), the ID lane 2,745,624 states in 58 s, out-of-order opens 5,335,519 states in 50 s, held events with copies and the spy 429,736 states in 4 s with reset and 11 s without. The message model's liveness, run by hand outside the limit, holds in 426 s and 424 s | `make model` |
| Full build, 600 MHz (1.667 ns), layout estimate | no negative slack | -26 ps, from the widening flag of a class deficit to the deficit in the scheduler's deficit round robin; 996,601 cells (183,245 registers), area 1,114,414 | `make synth` |
| Full build, per-endpoint timing report (ideal clock, nets not buffered) | no negative slack | -241 ps, from a port's link queue to a bank queue of the link store | `make synth` |
| Reduced build, synthesis with the units kept apart, layout estimate | no negative slack | +21 ps; 507,402 cells (117,740 registers), area 101,878 | `make pnr-synth` |
| Reduced build after routing, unrouted nets and router DRC violations | 0 and 0 | 0 and 0 | `make pnr` (`pnr-check`) |
| Reduced build after routing, transition and capacitance limit violations, ports driven by a two-stage buffer and loaded with 4 fF under a 150 ps transition limit | 0 and 0 | 0 and 0 | `make pnr` (`pnr-check`) |
| Reduced build after routing, setup slack at the slow and fast corners | no negative slack | +124.9 ps and +632.7 ps | `make pnr` (`pnr-check`) |
| Reduced build after routing, hold slack at the slow and fast corners | no negative slack | +41.7 ps and +17.1 ps | `make pnr` (`pnr-check`) |
| Reduced netlist against the RTL, top level and each unit instance | every partition proved equal | 24 of 24 proved equal | `make equiv-rtl` |
| Routed reduced netlist against the synthesized netlist | proved equal | proved equal | `make equiv-layout` |
| Reduced netlist, smoke test and control outputs known after an X start | pass | pass (78 checks, no unknown control output in 210 cycles after reset) | `make gatesim` |

`make pnr` took 65 minutes on 4 cores at a low priority while a full-size
synthesis and a CI run shared the same machine.

## Known issues

Each line below is a test that fails, a target that is missed, a check that
could not be completed, or a case that is still open. The same items stand
one a line, in the same order, in `dv/known_issues.list`. A failing test
stands there with the figures it misses in a `figure=` field. It still runs in
every `make test`, and it is reported as a known issue without failing the run
only when its sole errors are misses of those figures. Any other failure, such
as a model mismatch, an assertion, a time-out or a compile failure, fails the
test and the run.

| Item | Reason |
|---|---|
| `tb/throughput` | Input `tready` duty 94.4% to 97.2% over seeds 28 to 31 against 98% (94.4% at seed 28, which `make test` runs). The figure moves by a few percent from seed to seed because it follows the random drift of the ports. Admission keeps every open event whole in the buffer, the fragments its ports have stored and the cells still owed to the others. With lengths drawn independently, the ports drift about 20 events apart, and those events need about 41,000 cells against 32,768, so the leading ports wait for opens. The design description gives this cell budget. With complementary lengths (`tb/throughput_pairs`) the duty is 100%. The admission rule is kept. |
| `tb/throughput_monitor_idle` | Input `tready` duty 97.4% against 98% with `MON_DEST` and `MON_CELLS` configured and every prescale 0, on the traffic and reservation of `tb/throughput` and for its reason. The caps take no cells while nothing is copied. |
| `tb/egress_rate` | One output is idle for 15 cycles after the first event's header while the first descriptor and cell are read, because the header leaves in the cycle the event is taken so as not to lengthen the latency, and the first descriptor can still be waiting for its fragment's last cells. Passing the first descriptor and cell straight on cut the wait but lowered the input duty of `tb/throughput`, so it was taken out again. With four outputs busy at once, two cell reads per cycle are shared by four outputs that each need one read every two cycles, so any read that meets a busy bank costs a beat. Each output offers its head read and the read behind it, and the arbiter grants two heads in different banks or one output's pair. The four-output figure is 124.9 B per cycle (126.9 needed), and it depends on where earlier traffic left the cells in the banks: the same RTL gave between 124.0 and 126.2 B per cycle when only the length of the test's first part changed. Four outputs that walk identical events in step give 124.2 B per cycle (`tb/egress_rate_lockstep`). Two attempts at the one-output start-up and two at the four-output case did not reach the figures. |
| Full-build timing | `make synth` misses 600 MHz by 26 ps by the layout estimate, on the path from the widening flag of a class deficit to the deficit in the scheduler's deficit round robin. Earlier attempts on that path (each deficit held less one, credits registered behind their shift, refilled balances as three-input sums) put it between -39 ps and -118 ps, and the spy's late charge path, which set the worst path of the previous revision (-66 ps), was attempted three times. In the per-endpoint report (ideal clock, unbuffered nets) the worst path is -241 ps, from a port's link queue to a bank queue of the link store, and such figures moved by about 100 ps between runs of the same RTL. The reduced build meets the clock after routing. |
| Formal | No property is proved on `evb_top`. The block jobs cut the payload out of the proof model and hold one configuration from reset with no register access. `top_block` (reset configuration) found no counterexample in 26 cycles within 4,800 s, and `top_block_free` (a free constant configuration with class timeouts of 1 to 12 cycles) none in 27 cycles within 3,600 s. The properties need 45 to 60 cycles, so both end undecided, and an unbounded attempt at the cell property with PDR reached frame 12 in 35 minutes. `top_reach` shows traffic in the free configuration. The unit proofs discharge every assumption of the cell property except the legal frees and the idle leak check, which only the block jobs check. The scheduler's ID-order proofs with out-of-order opens (`sched_order`, `sched_queue_order`) and `sched_records` end undecided. These run only with `make formal-all`. The block properties are also bound into the top-level testbench as concurrent assertions, and every top-level test runs with them. For monitoring copies and the spy, the total of the cell categories of admission (`admit_totals`) ends undecided after 300 s and runs as an assertion only, and no proof joins the class credits of the outputs to the charges of both holders: the held-cell bound, and that a kept cell is freed exactly once, are checked by assertions in the top-level tests only. The hold proof assumes that the walker reports only walks it has taken, because the hold counts a walk as outstanding from its pick, a few cycles before the walker takes it. |
| Free-list push buffers | The proof that a bank's push buffer never overflows under legal frees (`alloc_bank_owner`) holds at the formal size only. At the full build it is checked by its assertion in simulation. |
| Longest timeout | The 60,000,000-cycle timeout is not simulated. `tb/timeout_long` runs a 100,000-cycle timeout. |
| Header ID window | The window does not catch a header ID corrupted within `ID_WINDOW`, which opens an event that times out and moves the newest ID. At a run start, a first header that no other port agrees with within `ORPHAN_WAIT` (always so for a class with one expected port) sets the newest ID unchecked, so a stale or corrupted first header of such a run makes the real IDs late. A link whose event counter is off by a constant confirms its own jump when its class expects that port alone. A jump of the IDs by more than 2^30 is never followed and needs a run start. The interface specification states these cases. |
| Out-of-order places and retry | A lossless port answered retry for lack of an out-of-order place competes for freed places with other opens in the lookup, with no fairness order, once its class already holds its reserved place. Such a port can also wait for the timeout of another class, as the interface specification states. |
| Protocol model | The out-of-order model checks two classes in two separate runs, and leaves out tombstones, the table, late fragments and liveness, as the protocol models document states. |
| Reduced-build tests | At the reduced build `tb/header_rate` offers and checks 0.25 headers per cycle (four ports), and the input duty and output rate figures are printed for information only. One header per cycle and the figure targets are checked at the full build. |
| Interrupt causes at the top level | `CFG_REJECT` cannot meet its clear, and no stimulus at the ports makes the block free a cell twice, so these two causes are tested against their clear in the register unit test only. |
| Spy wait limit | The proofs bound each spy read's wait for a read slot to 4 cycles in which its bank is free (`read_arb_spy`) and every answer of the spy reader to 1,023 cycles (`spy_reader`), but no proof bounds how often link writes and waiting cell writes block the spy's bank. That the longest access stays within the 1,024-cycle limit rests on `tb/spy_busy_outputs`, whose longest access took 636 cycles with four outputs busy. |
| Spy read at the wait limit | A spy read that has not been granted when its access reaches the wait limit stays requested until the buffer grants it. After a release and the freeing of the event, that read can read a cell given to another event. Its data is dropped, but its ECC check can count an error of that cell. No working block reaches the limit. |
| Later work | The rest of the later work of the requirements is not built: run-control partitions with their own BUSY, and per-link clock domains with asynchronous ingress FIFOs. |
