# rft implied spread book engine

rft is a cut-through implied spread book engine for exchange-traded futures.
It takes two redundant 25GbE market-data lines and a snapshot line, keeps 256
instrument books ten levels deep, recombines 64 spreads in a pipelined systolic
array and sends one-beat trading decisions while the frame that caused them is
still arriving. Messages are applied before the frame check sequence is known,
and a frame that ends bad is rolled back and its decisions retracted.

```
 s_axis_a ──► rft_rx(A) ──┐                        ┌──► rft_syst ──► rft_dec ──► m_axis_dec
 s_axis_b ──► rft_rx(B) ──┼──► rft_arb ──► rft_book ┘       ▲            │      ◄── ladder read
                          │      ▲  │        │  ▲         mirror         │
 s_axis_snap ► rft_rx(S) ─┼──────┼──┼──► rft_recov ◄┘       reads        │
                          │      └──┴── (ahead, drain, redo)             │
                          └── frame start and end events ────────────────┘
 s_axil ──► rft_csr ──► configuration to every unit, counters and status back
```

The block runs on one clock of 390.625 MHz with one active-low asynchronous
reset. The specification of the ports and registers is in
`doc/interface.rst`, the unit structure and the timing contract between units
are in `doc/design.rst`, and the register header for software is
`sw/rft_regs.h`.

## Features

- Three receivers (lines A and B, snapshot) with every Ethernet II, 802.1Q,
  IPv4 and UDP check, the UDP checksum, frame length and duration limits,
  realignment of 32-byte messages across 64-bit beats, and 8-bit frame tags.
- A/B arbitration message by message (older first, A on a tie), the
  classifier with apply, shadow, drop and ahead working from compare flags
  prepared as each line head loads, per-channel E, C, F and R with serial
  comparison, start from the first good frame or a snapshot, gap timers and
  expiry, staging of ahead messages and per-channel reorder windows.
- 256 ten-level books in a master and one mirror per job slot, every level
  word with (72,64) SECDED, a read-modify-write pipeline at one operation per
  cycle with forwarding from every write in flight, integrity checks,
  correction with count and scrub, and a top-of-book readout.
- Speculative application with an undo journal: in-order retirement, the
  rollback walk (undo, rewind, redo of the other line's shadows), the kept S
  of every recovered instrument with held entries, clearing of integrity
  stale marks on undo, retract beats and the squash of decisions with a
  retracted tag. Retracts are never lost under output back-pressure, and at
  most two per line wait.
- Snapshot ingest with the acceptance rules and a 256-message buffer,
  snapshot decisions that never wait for a replay, a replay queue, the stale
  map, the 1,024-entry replay pool with per-instrument lists and a drag
  sweep, and the replay from the pool and then along the instrument's chain
  in the journal with in-place conversion.
- The systolic array of ten two-stage cells, one new spread per cycle:
  implied-in walks, the consolidated merge with the listed spread, the four
  implied-out walks of the calendar build, and the ratio build's three legs
  with signed ratios and quantity normalisation.
- Decisions at the head cell with thresholds fetched when the job issues,
  one-beat decision, retract and notification packets, a decision queue in
  which a squashed decision frees its slot at once, the ladder result RAM
  with versions and its valid-ready read port.
- The AXI4-Lite register file with the spread table, thresholds, channel
  ports, timers, instrument map, 40 counters and status, and the C header
  `sw/rft_regs.h`, which a test checks against the RTL's map.
- Two builds from one configuration struct: `rtl/rft_calendar.f` and
  `rtl/rft_ratio.f`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the calendar and ratio builds |
| `make test` | the reference model's self-check, the register header check, the unit testbenches of `rft_book` and `rft_syst`, and the top-level tests of `dv/tests/cases/calendar.list` and `ratio.list` |
| `make elab` | Yosys reads each build and checks for latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | RTL line and branch coverage per build and unit and the test plan's cover points, from the counters of the last `make test` (every suite runs again first if the sources have changed since) |
| `make formal` | the SymbiYosys proofs and the Verilator runs with the same properties bound in |
| `make mutants` | the deliberate test bugs of `dv/tests/cases/mutants.tsv`, each on its own copy of the RTL against its own test |
| `make model` | the Murphi models of the sequencing protocol (outside CI; needs the Debian package rumur) |
| `make synth` | per-unit synthesis and slow-corner timing before placement (outside CI) |
| `make pnr-place`, `make pnr` | OpenROAD-flow-scripts per unit, to placement with timing repair, or through routing (outside CI) |
| `make netlist` | the flow's synthesis of the whole block at a reduced configuration, `startup` against that netlist in Verilator, and the reset from unknown values in Icarus (outside CI) |

Tools used: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
yices, bitwuzla and abc, OpenROAD-flow-scripts with the ASAP7 platform,
Icarus Verilog for the netlist test, and rumur for `make model`.

## Measured results

Latency and recovery, measured by `make test` in the top-level testbench. The
latency figures are the worst over every event of the directed tests that run
with the array idle and `m_axis_dec_tready` held high, where the testbench
also enforces the bound. The targets are those of the interface
specification.

| figure | target | calendar build | ratio build |
| --- | --- | --- | --- |
| first decision beat after the end-of-event message's last byte, array idle | 20 (24 ratio) cycles | 16 (mostly 14; 17 in `reset_mid`) | 16 (18 in `tag_reuse`, `event_span` and `ladder_race`, 20 in `reset_mid`) |
| every decision of an event on a leg in three spreads, both sides firing (`fanout3`) | 20 (24 ratio) cycles | 19 | 21 |
| recomputed ladder readable with its new version | 48 cycles | 38 | 39 |
| retract beat after the bad frame's `tlast` beat, `tready` high | 4 cycles | 3 | 3 |
| retracts lost during 5,000 cycles of `tready` low with bad frames on both lines (`retract_stall`) | none | none | none |
| instrument with 256 buffered incrementals valid after its snapshot's last message (`replay256`) | 600 cycles | 285 | 290 |
| 64 snapshots back to back, four instruments with 256 buffered incrementals each (`snap64`) | 600 cycles, no frame dropped | 299, 539, 772, 961; none dropped | 298, 538, 771, 960; none dropped |
| input loss and coalesced jobs at line rate, three spreads per leg (`line_rate`, `ratio_line_rate`) | 0 and 0 | 0 and 0 | 0 and 0 |
| 16 spreads on one leg at line rate (`fanout16`) | no loss, coalescing counted | 0 lost, 5,358 coalesced | 0 lost, 5,358 coalesced |

`make test` runs 414 tests. 406 pass, and the 8 runs listed in
`dv/tests/cases/known_failures.txt` fail as known (see known issues): the
reference model's self-check (215), the register header check (5), the unit
testbenches of `rft_book` (14) and `rft_syst` (43), the calendar build's
top-level list (68 runs, 5 known failures) and the ratio build's (69 runs, 3
known failures). Each suite prints one line per test and a closing `N
passed, N failed` line. The decision scoreboard matches every live decision
of the block to one decision of the reference model. A copy of the RTL whose
`rft_dec` sends one decision twice fails `startup`, `book_ops`, `random`,
`fanout3` and `stress`, which passed against the earlier scoreboard.

Coverage, measured by `make coverage` from the counters of `make test`
(Verilator line and branch coverage of `rtl/`, assertion blocks and the
SECDED constant functions excluded, the other exclusions with their reasons
in `dv/tests/cases/coverage_exclusions`):

| build | lines | branches | cover-point bins hit |
| --- | --- | --- | --- |
| calendar | 480 of 481 (99.8%) | 1,203 of 1,266 (95.0%) | 94 of 95 |
| ratio | 496 of 497 (99.8%) | 1,218 of 1,292 (94.3%) | 90 of 91, 4 excluded |

The target is 90% of lines and branches. The one bin not hit is listed under
known issues.

Formal proofs, `make formal`: 14 SymbiYosys runs and 12 Verilator runs with
the same properties bound in, run in parallel within `FORMAL_JOBS` (default:
every core), each failing at its own time limit. The ratio-build walk and
merge proofs are decided by k-induction with helper assertions at 16-bit leg
prices, and the classifier with the undo journal is proved to apply every
sequence exactly once and in order to a depth of 30 cycles. All 26 runs
pass, in 1,116 s on eight cores shared with a layout run. The proofs and
what they leave out are described in `doc/verification.rst`. Murphi models,
`make model` (outside CI): all four runs pass.

Mutation, `make mutants`: 29 deliberate test bugs, each applied to a copy of
the RTL and run against its own test. The table started with 30 rows, six
left it because later RTL changes removed their lines, six were drawn anew
(m31 to m36), and m09 left when `rft_book` was split. On the current RTL all
29 rows were run by `scripts/mutants_run.sh` in three runs that shared the
machine (one row set each): 28 killed, 8 of them through an assertion and 3
through the cycle watchdog, and m06 survived and is waived with its reason
(`doc/verification.rst` lists every row).

A clean-clone run of `.ci/run` on this machine (eight cores), with layout
runs beside it, gave `make lint` 91 s, `make test` 1,053 s, `make elab` 85 s,
`make coverage` 17 s (it reads the counters of `make test`) and `make
formal` 1,116 s. Its `make mutants` step was stopped when builds of a second
mutation runner on the same machine were killed for lack of memory, so the
mutation figures above come from separate runs of the same rows. The last
full run of `.ci/run` with the machine to itself took 52 minutes, when
`make coverage` still ran every suite again.

Synthesis before placement, measured by `make synth` (Yosys and ABC on ASAP7
RVT cells at the slow corner, each unit of the calendar build on its own, RAM
arrays as macro black boxes, then OpenROAD `repair_design` and timing against
2.56 ns with a quarter of the period assumed outside each unit port). Nets of
thousands of loads are left unbuffered before placement, so these figures
overstate the problem where such a net is on the path.

| unit | cells | worst slack (ps) | RTL |
| --- | --- | --- | --- |
| rft_rx | 5,081 | -775 | before the checksum reset |
| rft_arb | 30,037 | -622 | current |
| rft_book | 151,264 | -15,215 | before the journal chain |
| rft_recov | 65,379 | -3,947 | before the replay queue and the journal chain |
| rft_syst | 322,893 | -710 | before the event-state change |
| rft_dec | 41,246 | -2,501 | current |
| rft_csr | 86,969 | -1,737 | current |

The worst `rft_book` path is now ten cells from a row-select register with
1,283 unbuffered loads (before the rework it was 26 cells of logic through
the read-modify-write loop, at -9,449 ps). The worst `rft_dec` path runs
from `m_axis_dec_tready` through the decision admission to the queue slot
write enables, about 550 ps of logic and three unbuffered nets.

Placed timing, measured by `make pnr-place` (OpenROAD-flow-scripts on ASAP7,
each unit of the calendar build on its own at full size, RAMs over 4,096 bits
on the register-file macros, floorplan, global placement, `repair_design`,
detailed placement and `repair_timing`, setup at the slow corner against
2.56 ns with a quarter of the period outside each unit port). Logic depth
counts the cells of the worst path other than buffers and inverters. These
runs predate the latest RTL of each unit but `rft_csr`.

| unit | worst slack WC (ps) | logic depth | cells | RTL |
| --- | --- | --- | --- | --- |
| rft_rx | +948.9 | 15 | 7,716 | before the checksum reset |
| rft_arb | -2.8 | 28 | 45,262 | before the classifier rework |
| rft_dec | +279.3 after `repair_design`; detailed placement failed | 11 | 86,447 | before the decision queue change |
| rft_csr | +223.9 (reset recovery; worst data path about +1,000) | 0 | 128,135 | current |

The detailed placement failure of `rft_dec` (DPL-0036) came from the tie
cells of macro write masks tied high, and the RAM wrapper now drives the
masks from the bank write enable. No placement has run since.

Layout, `make pnr` (OpenROAD-flow-scripts on ASAP7 through routing, 2.56 ns,
setup and hold at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) after
routing with extracted parasitics). The flow runs unit by unit, because the
block is far over 40,000 cells, and a unit past about 40,000 cells runs at a
reduced configuration that keeps every kind of path (`syn/config.mk` gives
each with its reason, and `doc/design.rst` the cell counts).

| unit | configuration | cells | macros | setup WC / BC (ps) | hold WC / BC (ps) | unrouted nets | route DRC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| rft_rx | full size | 9,057 | 0 | +954.3 / +1,511.9 | +82.6 / +36.8 | 0 | 2 |

The two DRC violations of `rft_rx` are metal spacing on M5 at the die edge,
between the clock pin and its neighbouring input pins, which the pin placer
put one track apart. A second run with pins two tracks apart, on a die
doubled to 278 um, stopped in clock tree synthesis at the flow's buffer
limit (RSZ-0060). `rft_arb` at two channels is set up for `make pnr`, but
its route was stopped unfinished to free the machine. The other units have
not been routed (see known issues).

The whole-block netlist, `make netlist`, is synthesized by the flow's own
synthesis step at 16 instruments, 4 levels, 8 spreads, a 64-entry journal, a
128-entry pool, a 32-entry window, 16 staging entries and 64-entry line
queues (channels, legs, book copies, the decision queue and every width at
full size), giving 348,304 cells with 196 register-file macros in 73
minutes. In Icarus, started from unknown values, 8 of its 12 control outputs
are unknown before reset, and all 12 are known in each of 400 idle cycles
after reset (`dv/netlist/run_top_x.sh`). The `startup` test against this
netlist (`dv/netlist/run_top.sh`) has not run, because its Verilator build
was stopped by the kernel's out-of-memory killer. The `rft_rx` netlist of a
layout run, started from unknown values in Icarus, leaves reset with every
control output known and passes 12 frames (`dv/netlist/run_rx.sh`).

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason. Release 1.0 is not made, because the list below still has a missed
timing target, a layout that covers one unit, a netlist test that has not run
its top-level test, and a duplicated decision (`rollback_chain_a` and
`rollback_chain_b`).

- Timing closure is not shown. This was the second attempt, so the miss is
  listed with its best figures. `make pnr` routed `rft_rx` alone, with every
  net routed and no negative setup or hold slack at WC and BC, but with two
  router DRC violations between the clock pin and its neighbours, so `make
  pnr` fails (the table above). `rft_arb` at two channels is configured for
  `make pnr`, but its route did not finish on the shared machine.
  `rft_dec`, `rft_syst`, `rft_book` and `rft_recov` have no configuration
  under about 40,000 cells, because their rows and ladders are typed with ten
  levels whatever `CFG.levels` is, and `rft_csr` drives the whole register
  block of over 13,000 output bits at any configuration, so none of them is
  routed. Before placement (`make synth`) `rft_book` misses by 15.2 ns on
  nets of over 1,200 unbuffered loads, `rft_dec` by 2.5 ns on the new
  decision admission path to the queue slot write enables, and `rft_arb` by
  622 ps from `a_end` through the dead-head compare. The compare, take and
  expiry chain of `rft_arb` is still deep logic.
- The whole-block netlist (`make netlist`) has passed only its reset check.
  The Verilator build for `startup` against it was stopped by the kernel's
  out-of-memory killer, and `make netlist` has not run from start to end.
  The netlist that passed was synthesized from the RTL before the last book
  and journal changes.
- `rollback_chain_a` and `rollback_chain_b` fail on both builds. After a
  journal-full kill that follows a rollback, one spread runs two jobs with
  equal results, so one decision pair is sent twice. The cause is in the
  `rft_syst` scheduler, where the requeue after the rollback and the ready
  bit from the undo touch both queue the spread.
- In the same tests each line loses 156 queued messages to a full line
  queue. The specification's bound that no message is lost to a rollback
  holds for one rollback, not for a journal-full kill right after another.
  The lost messages in these tests are copies of applied ones.
- `rollback_overlap` fails on both builds. When a second bad end arrives
  during a rollback, the forward walk also drops the entries of that frame,
  where the reference model redoes them first. Counters 12 and 15 then
  differ from the model, while books, sequences and decisions agree. The
  specification does not yet say which is right.
- `fault_mix` (seeds 1 and 2) fails on counter 12 and on the sum of counters
  13 and 14, which depend on rollback timing in runs with many bad frames.
  Seed 2 also differs by one in counters 26 and 29, which has not been
  reduced. Books, ladders, decisions, retracts and sequences agree. The
  generator sends recovery snapshots only on quiet lines, because a snapshot
  that races live traffic can give the block one more job than the model,
  which the decision check does not allow.
- Replays run one at a time in the order of their snapshots, so an
  instrument whose replay waits behind others is valid later than 600 cycles
  after its snapshot. In `snap64` the later three of four instruments with
  256 buffered incrementals each were valid after 539, 772 and 961 cycles
  (538, 771 and 960 in the ratio build).
- Entries that a replay has converted in the journal retire as final, even
  when the replay is cancelled afterwards. A later snapshot of the same
  instrument with S below them would then be replayed without them. This was
  found by reading the design and has no test yet.
- While a squash window is open, decisions of good frames of the same line
  with tags at or after its base are squashed too. The squash base follows
  the newest bad end within four tags, which assumes that the bad ends of
  one line come at least a frame apart.
- The drag of F and R and the replay pool's drag discard act only 2^30
  sequences behind C, which no simulation reaches (mutant m06 is waived for
  this reason).
- With frame tags narrower than 8 bits, a line can reuse a bad frame's tag
  during its rollback and the forward walk can apply that frame's entries
  again. A bounded proof at 2-bit tags still finds a case at step 26. With
  the shipped 8-bit tags a line would need 255 frames (at least 2,040
  cycles) within one rollback of at most about 520 cycles.
- Line heads pause for one cycle whenever their channel has a first good
  frame, a snapshot start, a rewind or an expiry.
- The line queues stamp arrivals with 16 bits, so the older-first merge is
  lost if one line's head waits 32k cycles longer than the other's.
- The per-line tag hold for tag reuse holds the whole line, including queued
  messages of the previous frame, and the journal-full kill may come a few
  cycles earlier than the reference model's.
- Counters 16, 17 and 34 are not compared by the top-level testbench,
  because they depend on timing and the reference model makes jobs, replay
  and rollback instant. Counters 33, 35, 36 and 38 are checked by relations
  among themselves and with the decision port. Counters 18, 19, 29 and 39 are
  compared exactly, except in the two tests that fill a line queue on
  purpose, which compare the sums 13 + 14 + 18 + 19 and 29 + 39. Where the
  block coalesced jobs, dropped decisions or met an uncorrectable error, its
  decision list may be shorter than the model's, and only its order and its
  last decision per spread and direction are checked.
- The cover-point bin of snapshot frames dropped for lack of room (counter
  39) is not hit in either build. The ECC tests run in the calendar build
  only. `bad_copy_storm` and `fault_mix` run in the calendar list only.
- `first_cycle` and `snapshot_headers` pass, but the stricter decision
  checks added last counted a different number of decisions in them than
  before. This has not been traced.
- The mutation table holds 29 rows, not 30. Row m09 left when its line went
  in the split of `rft_book`, and no row has been drawn to replace it yet.
- The formal sequencing proof of the classifier with the journal is bounded
  (30 cycles, 3-bit tags, frames at least 10 cycles apart), the ratio-build
  array proofs use 16-bit leg prices, and the helper assertions of the walk
  proofs run only in the proofs.
- Tests with line skew, back-pressure, rollbacks, replays or heavy traffic
  measure decisions up to 100 cycles after the first arrival of the event's
  last message (`bad_frame`, `held_entry_replay`), and retracts up to 20
  cycles after the bad end while `m_axis_dec_tready` toggles (`stress`).
  These include waiting for a rollback, a replay, a gap to fill, a busy array
  or the consumer. They are recorded, not checked against the bounds, and
  have not been analysed one by one.
- The testbench is built with Verilator's lint and style warnings off; the
  RTL is lint-clean with `-Wall`.
- The array carries about 168,000 flops in the calendar build (112,000 in the
  ratio build), all of it ladder state passed from cell to cell.
