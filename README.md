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
| first decision beat after the end-of-event message's last byte, array idle | 20 (24 ratio) cycles | 16 (mostly 14) | 16 |
| every decision of an event on a leg in three spreads, both sides firing (`fanout3`) | 20 (24 ratio) cycles | 19 | 21 |
| recomputed ladder readable with its new version | 48 cycles | 38 | 39 |
| retract beat after the bad frame's `tlast` beat, `tready` high | 4 cycles | 3 | 3 |
| retracts lost during 5,000 cycles of `tready` low with bad frames on both lines (`retract_stall`) | none | none | none |
| instrument with 256 buffered incrementals valid after its snapshot's last message (`replay256`) | 600 cycles | 285 | 290 |
| 64 snapshots back to back, four instruments with 256 buffered incrementals each (`snap64`) | 600 cycles, no frame dropped | 299, 539, 767, 956; none dropped | 298, 538, 766, 955; none dropped |
| input loss and coalesced jobs at line rate, three spreads per leg (`line_rate`, `ratio_line_rate`) | 0 and 0 | 0 and 0 | 0 and 0 |
| 16 spreads on one leg at line rate (`fanout16`) | no loss, coalescing counted | 0 lost, 5,358 coalesced | 0 lost, 5,358 coalesced |

`make test` runs 395 tests, and all pass: the reference model's self-check
(215), the register header check (5), the unit testbenches of `rft_book` (14)
and `rft_syst` (43), the calendar build's top-level list (56 runs) and the
ratio build's (62 runs). Each suite prints one line per test and a closing
`N passed, N failed` line. The decision scoreboard matches every live
decision of the block to one decision of the reference model. A copy of the
RTL whose `rft_dec` sends one decision twice fails `startup`, `book_ops`,
`random`, `fanout3` and `stress`, which passed against the earlier
scoreboard.

Coverage, measured by `make coverage` (Verilator line and branch coverage of
`rtl/`, assertion blocks and the SECDED constant functions excluded, the
other exclusions with their reasons in `dv/tests/cases/coverage_exclusions`):

| build | lines | branches | cover-point bins hit |
| --- | --- | --- | --- |
| calendar | 456 of 456 (100%) | 1,159 of 1,225 (94.6%) | 91 of 95 |
| ratio | 472 of 472 (100%) | 1,177 of 1,251 (94.1%) | 87 of 91, 4 excluded |

The target is 90% of lines and branches. The bins not hit are listed under
known issues.

Formal proofs, `make formal`: 14 SymbiYosys runs and 12 Verilator runs with
the same properties bound in, run in parallel within `FORMAL_JOBS` (default:
every core), each failing at its own time limit. The ratio-build walk and
merge proofs are decided by k-induction with helper assertions at 16-bit leg
prices, and the classifier with the undo journal is proved to apply every
sequence exactly once and in order to a depth of 30 cycles. All 26 runs pass,
in 707 s on eight cores. The proofs and
what they leave out are described in `doc/verification.rst`. Murphi models,
`make model` (outside CI): all four runs pass.

Mutation, `make mutants`: 24 deliberate test bugs, each applied to a copy of
the RTL and run against its own test. The table started with 30 rows, and
six left it because the RTL changes that followed removed their lines. The
last full run killed 23 and left none surviving, and one row is waived with
its reason (`doc/verification.rst` lists every row's outcome).

A full run of `.ci/run` on this machine (eight cores) took 52 minutes:
`make lint` 75 s, `make test` 539 s, `make elab` 34 s, `make coverage` 527 s,
`make formal` 707 s and `make mutants` 1,259 s. In that run `make mutants`
failed on row m29, whose line was gone, and the row has since left the
table.

Synthesis before placement, measured by `make synth` (Yosys and ABC on ASAP7
RVT cells at the slow corner, each unit of the calendar build on its own, RAM
arrays as macro black boxes, then OpenROAD `repair_design` and timing against
2.56 ns with a quarter of the period assumed outside each unit port). Nets of
thousands of loads are left unbuffered before placement, so these figures
overstate the problem where such a net is on the path.

| unit | cells | worst slack (ps) | RTL |
| --- | --- | --- | --- |
| rft_rx | 5,081 | -775 | before the checksum reset |
| rft_arb | 28,872 | -298 | current |
| rft_book | 108,868 | -5,465 | before the kept S and the journal replay |
| rft_recov | 65,379 | -3,947 | before the replay queue |
| rft_syst | 322,893 | -710 | before the event-state change |
| rft_dec | 48,508 | -155 | current |
| rft_csr | 86,969 | -1,737 | current |

Placed timing, measured by `make pnr-place` (OpenROAD-flow-scripts on ASAP7,
each unit of the calendar build on its own at full size, RAMs over 4,096 bits
on the register-file macros, floorplan, global placement, `repair_design`,
detailed placement and `repair_timing`, setup at the slow corner against
2.56 ns with a quarter of the period outside each unit port). Logic depth
counts the cells of the worst path other than buffers and inverters.

| unit | worst slack WC (ps) | logic depth | cells | RTL |
| --- | --- | --- | --- | --- |
| rft_rx | +948.9 | 15 | 7,716 | before the checksum reset |
| rft_arb | -2.8 | 28 | 45,262 | before the classifier rework |
| rft_dec | +279.3 after `repair_design`; detailed placement failed | 11 | 86,447 | current but for the last squash change |
| rft_csr | +223.9 (reset recovery; worst data path about +1,000) | 0 | 128,135 | current |

`rft_book`, `rft_recov` and `rft_syst` have not been placed. `make pnr`
(routing, hold and the fast corner) has not been run. The netlist test has
been run for `rft_rx` alone: its synthesized netlist in Icarus, started from
unknown values, leaves reset with every control output known and passes 12
frames (`dv/netlist/run_rx.sh`).

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason.

- Timing closure is not shown. Placed figures exist for four units only, and
  the placed `rft_arb` figure (-2.8 ps) predates its classifier rework. The
  drain to `drain_ready` path of `rft_arb` is still combinational from port
  to port. `rft_book` and `rft_recov` fail by several nanoseconds before
  placement, and they and `rft_syst` have not been placed, because each run
  took 15 to 55 minutes on the shared machine. `make pnr` (routing, DRC,
  hold, the fast corner) has not been run, and the netlist test covers
  `rft_rx` only.
- Replays run one at a time in the order of their snapshots, so an
  instrument whose replay waits behind others is valid later than 600 cycles
  after its snapshot. In `snap64` the later three of four instruments with
  256 buffered incrementals each were valid after 539, 767 and 956 cycles.
- The last step of a replay scans the journal from its oldest entry, one
  entry per cycle, instead of following the instrument's chain, so it costs
  up to 256 cycles whatever the number of the instrument's entries.
- The drag of F and R and the replay pool's drag discard act only 2^30
  sequences behind C, which no simulation reaches (mutant m06 is waived for
  this reason).
- With frame tags narrower than 8 bits, a line can reuse a bad frame's tag
  during its rollback and the forward walk can apply that frame's entries
  again. A bounded proof at 2-bit tags still finds a case at step 26. The
  shipped 8-bit tags would need 255 frames within one rollback.
- A squashed decision keeps its decision-queue slot until it reaches the
  head, so during a long stall squashed entries behind a live head can make
  new live decisions drop (counted) although fewer than 16 live ones wait.
- In a probe with about 220 back-to-back bad frames, each with a good copy on
  the other line two beats later, the shadow and duplicate counters differed
  from the reference model (239 against 335). The cause has not been traced.
- Two new combinational paths cross units and have not been timed: a journal
  retirement into the pool holds back the end of the pool walk, and a gap
  expiry or stale request stops the journal scan in the same cycle.
- Line heads pause for one cycle whenever their channel has a first good
  frame, a snapshot start, a rewind or an expiry.
- The line queues stamp arrivals with 16 bits, so the older-first merge is
  lost if one line's head waits 32k cycles longer than the other's.
- The per-line tag hold for tag reuse holds the whole line, including queued
  messages of the previous frame, and the journal-full kill may come a few
  cycles earlier than the reference model's.
- Counters 16 to 19, 33 to 36 and 38 are not compared by the top-level
  testbench, because they depend on timing and the reference model makes
  jobs, replay and rollback instant. Where the block coalesced jobs, dropped
  decisions or met an uncorrectable error, its decision list may be shorter
  than the model's, and only its order and its last decision per spread and
  direction are checked.
- Cover-point bins not hit in either build: line-queue overflow on A and B,
  snapshot frames dropped for lack of room, and reorder window drops. The
  ECC tests run in the calendar build only.
- The mutation table holds 24 rows, not 30. No rows have been drawn to
  replace the six whose lines are gone, because the draw script has no mode
  that adds rows yet.
- The formal sequencing proof of the classifier with the journal is bounded
  (30 cycles, 3-bit tags, frames at least 10 cycles apart), the ratio-build
  array proofs use 16-bit leg prices, and the helper assertions of the walk
  proofs run only in the proofs.
- `rft_book` and `rft_book_journal` are past the guideline of about 600
  lines of logic.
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
