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
 s_axil ──► rft_csr ──► control fields and the table access port to the table owners
                         (instruments: rft_recov, spreads: rft_syst, thresholds: rft_dec)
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
  comparison, exactly one start per channel from its first good frame or a
  snapshot, copies already below C dropped on arrival without taking queue
  room, gap timers and expiry, staging of ahead messages and per-channel
  reorder windows, which drain ahead of every line message once an apply
  closes their gap.
- 256 ten-level books in a master and one mirror per job slot, every level
  word with (72,64) SECDED, a read-modify-write pipeline at one operation per
  cycle with forwarding from every write in flight, integrity checks,
  correction with count and scrub, and a top-of-book readout.
- Speculative application with an undo journal: in-order retirement, the
  rollback walk (undo, rewind, redo of the other line's shadows), the kept S
  of every recovered instrument with held entries, clearing of integrity
  stale marks on undo, retract beats and the squash of exactly the
  decisions whose frame tag is bad. Waiting bad ends are rolled back in
  their order of arrival. Retracts are never lost under output
  back-pressure, and at most two per line wait.
- Snapshot ingest with the acceptance rules and a 256-message buffer,
  snapshot decisions that never wait for a replay, a replay queue, the stale
  map, the 1,024-entry replay pool with per-instrument lists and a drag
  sweep, and the replay from the pool and then along the instrument's chain
  in the journal with in-place conversion, whose entries go to the pool
  instead if the replay is abandoned.
- The systolic array of ten two-stage cells, one new spread per cycle:
  implied-in walks, the consolidated merge with the listed spread, the four
  implied-out walks of the calendar build, and the ratio build's three legs
  with signed ratios and quantity normalisation.
- Decisions at the head cell with the thresholds in force when the job
  issues, one-beat decision, retract and notification packets, a decision
  queue in which a squashed decision frees its slot at once, the ladder
  result RAM with versions and its valid-ready read port, whose validity
  check uses the definition that each row was built from.
- The AXI4-Lite register file with channel ports, timers, 40 counters and
  status, and one table access port to the tables kept in the units that
  read them: the spread table in `rft_syst` (a write republishes the
  spread), the thresholds in `rft_dec`, and the instrument map in
  `rft_recov` with a copy in each unit that reads it (disabling or moving an
  enabled instrument makes it stale). Every table access is answered within
  9 cycles whatever the traffic. The C header `sw/rft_regs.h` is checked
  against the RTL's map by a test.
- Row, ladder and table types built from the one configuration struct in
  `rft_top` and passed down as type parameters, so a reduced configuration
  shrinks every unit. Two builds ship, `rtl/rft_calendar.f` and
  `rtl/rft_ratio.f`, and `rtl/rft_reduced.f` (16 instruments, 4 levels, 8
  spreads) is simulated by its own test list.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the calendar and ratio builds |
| `make test` | the reference model's self-check, the register header check, the unit testbenches of `rft_book` and `rft_syst`, and the top-level tests of `dv/tests/cases/calendar.list`, `ratio.list` and, on the reduced build, `reduced.list` |
| `make elab` | Yosys reads each build and checks for latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | RTL line and branch coverage per build and unit and the test plan's cover points, from the counters of the last `make test` (every suite runs again first if the sources have changed since) |
| `make formal` | the SymbiYosys proofs and the Verilator runs with the same properties bound in |
| `make mutants` | the deliberate test bugs of `dv/tests/cases/mutants.tsv`, each on its own copy of the RTL against its own test |
| `make model` | the Murphi models of the sequencing protocol (outside CI; needs the Debian package rumur) |
| `make synth` | synthesis of every unit and of the whole block at full size, with slow-corner timing before placement (outside CI) |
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
| first decision beat after the end-of-event message's last byte, array idle | 20 (24 ratio) cycles | 18 (14 in most tests; 15 in `first_seq_high`, `seq_wrap`, `start_race` and the ECC tests; 16 in `event_span`, `inst_disable` and `ladder_race`; 18 in `tag_reuse`) | 20 (16 in most tests; 17 in `first_seq_high`, `inst_disable`, `seq_wrap` and `start_race`; 18 in `event_span` and `ladder_race`; 20 in `tag_reuse`) |
| every decision of an event on a leg in three spreads, both sides firing (`fanout3`) | 20 (24 ratio) cycles | 19 | 21 |
| recomputed ladder readable with its new version | 48 cycles | 36 | 39 |
| retract beat after the bad frame's `tlast` beat, `tready` high | 4 cycles | 3 (4 for the second of two bad ends in one cycle, `bad_end_pair`) | 3 (4 in `bad_end_pair`) |
| retracts lost during 5,000 cycles of `tready` low with bad frames on both lines (`retract_stall`) | none | none | none |
| instrument with 256 buffered incrementals valid after its snapshot's last message (`replay256`) | 600 cycles | 285 | 290 |
| 64 snapshots back to back, four instruments with 256 buffered incrementals each (`snap64`) | 600 cycles, no frame dropped | 298, 522, 731, 967; none dropped | 298, 531, 739, 988; none dropped |
| input loss and coalesced jobs at line rate, three spreads per leg (`line_rate`, `ratio_line_rate`) | 0 and 0 | 0 and 0 | 0 and 0 |
| 16 spreads on one leg at line rate (`fanout16`) | no loss, coalescing counted | 0 lost, 5,358 coalesced | 0 lost, 5,358 coalesced |
| register table access answered after its last handshake (`table_order`, 4,738 accesses, and the other table tests under traffic) | 9 cycles | 7 | 7 |

These figures come from the clean-clone run of commit 678f3fc below. The
table before it gave 17 (19) as the worst first decision, with 16 (18) in
`tag_reuse`, from an older commit. The same tests give 18 (20) in
`tag_reuse` on 3bd5a79 as well, so the rise came before the timing changes
of `rft_syst`, `rft_dec` and `rft_arb`, which keep every transfer at the
block's ports in the same cycle. What raised it has not been traced.

`reset_mid` used to report 23 cycles (28 in the ratio build) as its worst
first decision. A cycle trace showed that these came from events before the
reset, which the test sends while `m_axis_dec_tready` is low 60% of the time,
and that no republication was in the array. The test now starts its figures
at the reset and enforces the bound on the events after it, which take 14
cycles (16 in the ratio build).

`make test` runs 484 tests and all pass, with
`dv/tests/cases/known_failures.txt` empty: the reference model's self-check
(240), the register header check (5), the unit testbenches of `rft_book`
(17) and `rft_syst` (51), and the top-level lists of the calendar build (82),
the ratio build (82) and the reduced build (7). Each suite prints one line per test and a closing `N passed, N
failed` line. The decision scoreboard matches every live decision of the
block to one decision of the reference model. A copy of the RTL whose
`rft_dec` sends one decision twice fails `startup`, `book_ops`, `random`,
`fanout3` and `stress`.

Coverage, measured by `make coverage` from the counters of `make test`
(Verilator line and branch coverage of `rtl/`, assertion blocks and the
SECDED constant functions excluded, the other exclusions with their reasons
in `dv/tests/cases/coverage_exclusions`):

| build | lines | branches | cover-point bins hit |
| --- | --- | --- | --- |
| calendar | 507 of 507 (100%) | 1,255 of 1,292 (97.1%) | 92 of 95 |
| ratio | 523 of 523 (100%) | 1,273 of 1,318 (96.6%) | 88 of 91, 4 excluded |

The target is 90% of lines and branches. The three bins not hit (line queue
overflow on A and on B, and a snapshot frame dropped for lack of room) are
listed under known issues.

Formal proofs, `make formal`: 14 SymbiYosys runs and 12 Verilator runs with
the same properties bound in, run in parallel within `JOBS` (default:
every core), each failing at its own time limit. The ratio-build walk and
merge proofs are decided by k-induction with helper assertions at 16-bit leg
prices, and the classifier with the undo journal is proved to apply every
sequence exactly once and in order to a depth of 30 cycles. All 26 runs
pass, in 508 s on eight cores in the clean-clone run of 678f3fc below. The proofs and what they leave out are
described in `doc/verification.rst`. Murphi models, `make model` (outside
CI): all four runs pass.

Mutation, `make mutants`: 30 deliberate test bugs, each applied to a copy of
the RTL and run against its own test. The table started with 30 rows. Eight
left it because later RTL changes removed their lines (among them m09 when
`rft_book` was split and m30 when the read handshake of `rft_csr` took
`ar_fire`), and eight were drawn anew (m31 to m38). In the clean-clone run
of 678f3fc below all 30 rows were judged on that RTL: 28 were killed, 11 of
them through an assertion and 1 through the cycle watchdog, and m06 and m37
survived and are waived with their reasons (`doc/verification.rst` lists
every row). m38 in `rft_dec` did not die in `backpressure`, the first test
named for it, and its row now names `stress_long` with seed 12, which kills
it through an assertion.
Two more faults were planted by hand on copies for the checks that came with
the table move: a `rft_dec` that sends a wrong line tag fails the tag check
of `startup`, `event_span`, `tag_reuse` and `bad_frame`, and a job that keeps
its spread's previous definition fails the `syst_stale` proof in both
builds, which now runs to depth 20 because depth 16 ended before such a job
reached the tail in the ratio build.

`.ci/run` was timed on clean clones of the integration branch with an empty
HOME, twice on this eight-core machine with nothing else running (`JOBS=8`),
and twice pinned to two of its cores with `JOBS=2` (`taskset -c 0,1`) while
other work ran on the other six. Wall times in seconds:

| target | 8 cores, 678f3fc | 8 cores, 23f1115 | 2 cores, 65ae905 | 2 cores, 72d0c88 |
| --- | --- | --- | --- | --- |
| `make lint` | 12 | 12 | 10 | 16 |
| `make test` | 447 | 580 | 1,443 | 1,309 |
| `make elab` | 43 | 45 | 53 | 33 |
| `make coverage` (reads the counters of `make test`) | 15 | 17 | 16 | 542 |
| `make formal` | 508 | 566 | 1,843 | 1,383 |
| `make mutants` | 804 | 894 | 1,599 | 1,281 |
| whole run, with the installs | 1,836 (30.6 minutes) | 2,118 (35.3 minutes) | 4,967 (82.8 minutes) | 4,570 (76.2 minutes) |

The targets are 30 minutes on eight cores and 100 minutes on two. Both
eight-core runs passed every target, the one on 678f3fc 36 s over its aim
and the one on 23f1115 (9,977 s of CPU) 5 minutes over (see known issues).
The two-core runs have not been repeated on the current RTL, which has four
more top-level tests per build and mutant m38 with `stress_long` (985 s on
one slot). The two-core run on 65ae905 passed every target
with 8,615 s of CPU. The one on
72d0c88 failed `make test` on `table_order` and `inst_disable` in both builds,
because the reference model did not yet raise F when an instrument is
enabled again, so `make coverage` ran every suite a second time. Both
two-core runs had the journal order proof at its earlier time limit of 900
s, which it nearly reached (836 s in the second run, 702 s on a core of its
own beside other work, and 566 s in the eight-core run). The limit only stops
a hung run, so it is now 1,800 s, with the same engine and depth.

Most of Verilator's own time went into its DFG optimiser, which spent it
breaking combinational cycles. Every Verilator run now passes `-fno-dfg`.
On one core without the C++ cache, the top-level calendar build went from
300 s to 242 s (Verilator's conversion from 71 s to 14 s) and from 2.1 GB
to 1.4 GB, and the `rft_syst` unit build's conversion from 70 s to 9 s.
`random_long` (seed 11) ran in 65 s either way, and the short `random` (seed
1) in 1.5 s against 1.2 s. `make lint` went from 85 s to 10 s. `make formal`
starts a one-core job ahead of a two-core job that does not fit yet, so that
no core waits idle beside the long journal proof.

Nearly all of the earlier time went into C++ compiles. Verilator inlines
every test task of the top-level testbench into the coroutines of its initial
block, one of them about 90,000 lines long, and gcc spent most of each
top-level build optimising the one file that held them. The builds now
compile one object per generated file (`--output-groups 0`), those coroutines
without optimisation (`scripts/tb_cold.mk`), and through ccache, whose cache
is kept under the build folder. The mutant copies name their sources relative
to the copy, so that a top-level copy recompiles only the objects that its
changed line touches. `JOBS` (default: every core) sets the parallelism of
every target, and the top-level tests of all three builds run as one queue of
at most `JOBS` at a time. The table gives the CPU time of single steps on
the shared machine with two jobs, before and after these changes (user + sys
from `/usr/bin/time`, except for the mutant copies, which build with one job
and are given as Verilator's own CPU time plus its C++ build time).

| step | before (s) | after (s) |
|---|---|---|
| top-level calendar build with coverage counters | 1,196 | 358 |
| `dv/unit/book` build and run with coverage counters | 466 | 185 |
| `dv/model`, `dv/unit/regs` and `dv/unit/syst` builds and runs | 479 | 463 |
| mutant copy at -O0, top-level build of the unchanged design | 295 | 325 |
| mutant copy at -O0, top-level build with one fault (m02) | 295 | 124 |
| mutant copy at -O0, top-level build with one fault (m14) | 295 | 296 |

With DFG on, a copy with one fault spent 100 s to 115 s in Verilator itself, and
the cache serves the rest of its C++ only when the fault leaves the set of
signals that Verilator keeps alone (the fault of m14 does not, so that copy
compiles every object again). Top-level copies build with the testbench's
own options (the design at -O1), because m14's test ran for about 360 s at
-O0 before the cycle watchdog stopped it.

Synthesis before placement, measured by `make synth` on commit ab5de81 (Yosys
and ABC on ASAP7 RVT cells at the slow corner, each unit of the calendar build
on its own at full size, RAM arrays as macro black boxes, then OpenROAD
`repair_design` and timing against 2.56 ns), except where a row names another
commit. Every unit port has the budget of
`syn/rft.sdc`, which is half of the period less a 256 ps route and skew
reserve on each side. The boundary path is the worst path from an input port
or to an output port. Peak memory is the larger of the Yosys and OpenROAD
peaks, and the time covers both. Nets of high fan-out are left unbuffered
before placement, so these figures overstate the problem where such a net is
on the path.

| unit | cells | worst slack (ps) | worst boundary path | boundary slack (ps) | peak memory (MB) | time (s) |
| --- | --- | --- | --- | --- | --- | --- |
| rft_rx (lines A and B) | 8,542 | -1,055.9 | `table_req[40]` to a flop | -885.6 | 233 | 25 |
| rft_rx (snapshot line) | 8,314 | -1,098.9 | `table_req[40]` to a flop | -950.3 | 232 | 24 |
| rft_arb (61d9ca3) | 30,800 | -1,890.7 | `cls_ready` to the write enable of the line A queue RAM | -1,890.7 | 352 | 106 |
| rft_book | 210,079 | -49,271.0 | `cls_valid` to the read enable of the ask RAM of book copy 0 | -7,517.0 | 1,481 | 1,302 |
| rft_recov | 84,784 | -11,147.4 | `pool_push[111]` to the write enable of a pool link RAM | -11,147.4 | 663 | 1,008 |
| rft_syst (84b6779) | 338,122 | -2,225.4 | `table_req[40]` to a flop | -2,225.4 | not recorded | not recorded |
| rft_dec (84b6779) | 98,262 | -56,814.4 | `tail[5683]` to a flop | -56,814.4 | not recorded | not recorded |
| rft_csr | 10,099 | -865.6 | `s_axil_awaddr[15]` to a flop | +387.4 | 246 | 22 |
| rft_top, whole block | 797,590 | -57,618.4 | `ladder_rsp_ready` to a flop of `rft_dec` | -286.1 | 5,038 | 1,289 |

Flop names do not survive synthesis, so a path that ends at a flop names only
its start. The worst `rft_book` path is a single NOR2 cell that drives the
bank write enable of the ask RAM of book copy 0, 50 loads with no buffer, in
51.7 ns. The worst `rft_dec` path passes the bank write enable of the ladder
result RAM, an AND of `tail_valid` with 218 loads that takes 31.8 ns alone
without buffering. The worst `rft_recov` path ends at the write enable of a
pool link RAM, after two cells on unbuffered nets that take 5.0 ns and 2.8 ns.
In `rft_arb` the classifier's `cls_ready` reaches the write enable of the line
A queue RAM through seven cells, the last of which takes 1.6 ns on its
fan-out. The worst `rft_rx` and `rft_csr` paths start at a flop whose output
and first inverter drive unbuffered fan-outs and take 1.6 ns (`rft_rx`) and
2.9 ns (`rft_csr`) together. Every
AXI4-Lite output of `rft_csr` comes from a flop and the owners' table answer
goes only into flops. Its synthesis finds no path from an input port to an
output port (an earlier path from `table_rsp_valid` to `s_axil_rvalid` had
-430.1 ps), and its worst path to an output port, from a flop to
`s_axil_wready`, has +936.3 ps. The `rft_rx` rows predate the reset of the
IPv4 header sum (commit edb8308).

The `rft_arb` row is also older than its RTL. On commit 604b1a3 `make synth`
gives 30,334 cells and a worst slack of -1,052.2 ps, from `a_end[8]` through
the head verdict, the pick and the take to a flop. An OpenSTA check from
every input port to every output port of that netlist finds no path. On
commit 3bd5a79 the same check found paths to `journal_wait` from the frame
ends, `line_hold`, `drain_pending`, `rollback_active` and `redo_valid`
among others, and to `redo_ready` from `cls_ready` and `redo_valid`. The
worst path to an output port now starts at a flop and has +613.7 ps.

A path that crosses a unit with no flop has less than no time under the port
budget, because the external delays at its two ends add up to 2,816 ps, more
than the period. On 23352b6 the worst `rft_syst` path was such a path, from
`rollback_active` through the scheduler to `issue_valid`, 18 cells and 2.9 ns
of logic (-3,203.6 ps, 338,416 cells). The scheduler now picks without
`rollback_active` and sends the issue pulse to `rft_dec` from a flop. The
`rft_syst`, `rft_dec` and `rft_arb` rows above were measured with
`RFT_UNITS="rft_syst rft_dec rft_arb" scripts/synth.sh` on commit 61d9ca3,
which holds that change, and `rft_syst` gives the same cells and slacks as
on 706dd33. OpenSTA's
`report_checks -from [all_inputs] -to [all_outputs]` on the netlist of
`make synth` finds no path from an input port to an output port, where the
earlier netlist had paths to `issue_valid` and to every bit of
`issue_spread`. On 61d9ca3 the worst path to an output port of `rft_syst` still ran from a
flop through the round-robin pick to `issue_spread[0]` (-755.5 ps), and
`rft_dec` had paths from `m_axis_tready` to its counter increments
`counts[3:0]` (-872.9 ps through 14 cells). On commit 84b6779 `rft_syst`
sends the issued spread from a flop too (`issue_spread_q`), with the spread
delay lines of `rft_dec` a stage shorter, and `rft_dec` registers its counter
increments, so its counters move a cycle after their events. The `rft_syst`
and `rft_dec` rows above were measured there, with
`RFT_UNITS="rft_syst rft_dec" scripts/synth.sh` (peak memory and time were
not recorded). The OpenSTA check finds no path from an input port to an
output port in either netlist. The worst path to an output port now has
+1,025.7 ps in `rft_syst` (to `mirror_read[2]`) and +1,030.3 ps in `rft_dec`
(to `m_axis_tdata[63]`), and the worst paths of both units start at inputs
with unbuffered fan-outs (`table_req[40]` and `tail[5683]`).

The whole block is timed after the units. `rft_top` is read with its
hierarchy, every unit instance is replaced by a black box of the netlist that
the unit's own run wrote, and only the top's own logic (the two frame kill
filters and some glue, 299 cells) is synthesized. The snapshot receiver is
`rft_rx` with `SNAPSHOT` set, which gets its own run and row. OpenROAD links
the unit netlists and the top's own netlist into one flat design, runs
`repair_design` and times it with
`syn/rft.sdc` on the ports of `rft_top`, so the block's ports get the same
budget as a unit's. Because every unit is synthesized on its own, no logic
is optimized across a unit boundary. In the row above the peak memory is that
of OpenROAD (Yosys peaked at
4.2 GB, most of it for reading the unit netlists as black boxes), and the
time covers the top's own synthesis (159 s) and the timing of the whole
block. The whole `make synth` took 4,840 s and at most 5.0 GB, run in one
test slot under a 12 GB `ulimit -v` while layouts ran beside it, so its
times are longer than on an idle machine.

A path crosses units when its start and end cells lie in different units.
A cell belongs to the unit instance that its flattened name begins with (for
example `u_book/_1234_`), the top's own cells count as one more unit, and
ports belong to none, so port paths are the boundary paths of the table. The
timing script runs one search per receiving unit, from the cells of every
other unit, and reports the worst of them in full.

| receiving unit | worst sending unit | worst slack (ps) |
| --- | --- | --- |
| `u_dec` | `u_syst` | -57,618.4 |
| `u_recov` | `u_book` | -11,006.7 |
| `u_book` | `u_arb` | -6,099.7 |
| `u_arb` | `u_book` | -4,681.4 |
| `u_syst` | `u_book` | -845.7 |
| `u_rx_s` | `u_csr` | +285.7 |
| `u_rx_a`, `u_rx_b` | `u_csr` | +352.0 |
| `u_csr` | `u_book` | +1,084.4 |
| `rft_top` itself | `u_rx_a` | +1,777.9 |

The worst unit-crossing path starts at a flop of `rft_syst` and ends at a
flop of `rft_dec`. After an inverter in `rft_dec` it meets the AND of
`tail_valid` with 218 loads (31.8 ns) and then a NAND2 of 24.1 ns, the same
unbuffered nets as the worst `rft_dec` path in its own run, so it says more
about buffering before placement than about logic depth. The other crossing
paths have not been read cell by cell.

Placed timing, measured by `make pnr-place` (OpenROAD-flow-scripts on ASAP7,
each unit of the calendar build on its own at full size, RAMs over 4,096 bits
on the register-file macros, floorplan, global placement, `repair_design`,
detailed placement and `repair_timing`, setup at the slow corner against
2.56 ns with a quarter of the period outside each unit port). Logic depth
counts the cells of the worst path other than buffers and inverters. These
runs predate the table move and the latest RTL of every unit.

| unit | worst slack WC (ps) | logic depth | cells | RTL |
| --- | --- | --- | --- | --- |
| rft_rx | +948.9 | 15 | 7,716 | before the checksum reset |
| rft_arb | -2.8 | 28 | 45,262 | before the classifier rework |
| rft_dec | +279.3 after `repair_design`; detailed placement failed | 11 | 86,447 | before the decision queue change |
| rft_csr | +223.9 (reset recovery; worst data path about +1,000) | 0 | 128,135 | before the table move |

The detailed placement failure of `rft_dec` (DPL-0036) came from the tie
cells of macro write masks tied high, and the RAM wrapper now drives the
masks from the bank write enable. No placement has run since.

Layout, `make pnr` (OpenROAD-flow-scripts on ASAP7 through routing, 2.56 ns,
setup and hold at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) after
routing with extracted parasitics). The flow runs unit by unit, because the
block is far over 40,000 cells, and a unit past about 40,000 cells runs at a
reduced configuration in which only counts and depths shrink (`syn/config.mk`
gives each with its reason). `make pnr` calls `scripts/pnr.sh UNIT finish`
for all seven units. Each run below is that script on its own clean clone at
the commit named, on two cores (`NUM_CORES=2`), except `rft_rx`, which ran on
four. Cells are counted after routing without tap and filler cells, the time
covers the whole script, and the peak memory is the largest resident set of
one flow step (`/usr/bin/time -v`).

| unit | configuration | commit | cells | macros | setup WC / BC (ps) | hold WC / BC (ps) | unrouted nets | route DRC | time (min) | peak memory (GB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rft_rx | full size | 2dffe25 | 13,551 | 0 | +163.4 / +717.5 | +86.5 / +11.9 | 0 | 0 | 40 | 7.0 |
| rft_csr | full size | 1675a2d | 19,348 | 0 | +172.9 / +665.3 | +82.8 / +5.7 | 0 | 0 | 128 | 5.6 |

The clock pin is placed on its own in the middle of the bottom edge, halfway
between two M5 power stripes, and no other pin is placed within 2 um of it
on that edge (`syn/rft_pins.tcl`). With data pins one track away, the router
had left two M5 spacing violations between the clock pin and its neighbours.
The worst setup path of `rft_rx` runs from the control input `ctrl[266]` to
the frame end register, through 12 logic cells.

Four units did not reach the end of the flow:

| unit | configuration | commit | cells after synthesis | macros | stopped in | worst slack at the stop (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| rft_arb | two channels | 2dffe25 | 32,595 | 12 | clock tree synthesis, after 33 minutes (DPL-0036) | setup -756.7 WC |
| rft_csr, first attempt | full size | 3bd5a79 | 12,031 | 0 | clock tree synthesis, after 5 minutes (RSZ-0060) | hold -107.2 |
| rft_recov | reduced build | f7dbc26 | 25,891 | 19 | clock tree synthesis, stopped by hand after 52 minutes | setup -748.1 WC |
| rft_syst | reduced build, 2 levels | 6a2085d | 28,752 | 0 | global routing, stopped by hand after 52 minutes | setup -736.5 WC, hold -304.8 |

`rft_dec` (24,106 cells and 53 macros after synthesis, commit b44ab18) was
not laid out, because the two layout runs allowed at a time were taken by the
others until the time ran out. `rft_book` has no configuration under 40,000
cells, so `scripts/pnr.sh` stops it after synthesis.

### Reduced configurations

The layout's RAM wrapper (`syn/rft_ram_1r1w_macro.sv`) keeps an array of up
to 4,096 bits in flops and puts a larger one on register-file macros. At
reduced depths most RAMs fall under that limit, and the flow then builds
them from flops and read muxes at about five cells a bit. `rft_recov` at 32
instruments and 10 levels came to 70,740 cells that way, about 40,000 of
them in its staging, queue and link RAMs, which are on macros at full size.
A reduced layout therefore lowers the limit to 512 bits (`RFT_FLOP_BITS` in
`syn/config.mk`), so that the same arrays are on macros as at full size. The
product RTL is not touched. The cell counts come from the flow's synthesis
step alone (the first step of `scripts/pnr.sh`) on the RTL of 3bd5a79. The
reduced build is `rtl/rft_reduced.f` (16 instruments, 4 levels, 8 spreads,
a 64-entry journal, a 128-entry pool, 32-entry windows, 16 staging entries
and 64-entry line queues), and every other count is that of the calendar
build.

| unit | configuration | flop limit (bits) | cells | macros |
| --- | --- | --- | --- | --- |
| rft_recov | full size | 4,096 | 84,784 | |
| rft_recov | 32 instruments, 10 levels, the reduced build's depths | 4,096 | 70,740 | 10 |
| rft_recov | reduced build (chosen) | 512 | 25,891 | 19 |
| rft_book | full size | 4,096 | 210,079 | |
| rft_book | reduced build (chosen) | 512 | 92,720 | 65 |
| rft_dec | full size | 4,096 | 122,757 | |
| rft_dec | reduced build | 512 | 34,585 | 53 |
| rft_dec | reduced build, 4 spreads, 8-entry decision queue (chosen) | 512 | 24,106 | 53 |
| rft_syst | full size | 4,096 | 338,416 | 0 |
| rft_syst | reduced build | 4,096 | 71,637 | 0 |
| rft_syst | reduced build, 2 levels (chosen) | 4,096 | 28,752 | 0 |

The full-size counts are those of the earlier runs (`rft_book`, `rft_dec`
and `rft_syst` from `make synth`). `rft_syst` has no RAM, and its ladder
state, which each cell passes on to the next, grows with the square of the
levels, so only two levels bring it near the aim. Two levels still keep the
head cell, a cell behind it, the merge and every walk. In `rft_dec` the
decision queue, the threshold table and the row state of each spread make up
most of the cells once the ladder RAMs are on macros. `rft_book` has no
configuration under 40,000 cells yet. The largest part of it is the
journal's entry count per line and tag, 512 counters whose number the 8-bit
frame tags fix, and most of the rest are the SECDED decoders of the master
and the mirror copies, one per level and side. The configurations marked
chosen are those in `syn/config.mk`.

### Hold repair

An input that goes straight to a flop or a macro pin needs about 300 ps of
hold delay, because the port's minimum delay (-64 ps) is taken against an
ideal clock while the flops see 169 ps to 332 ps of clock tree. The first
`rft_csr` attempt stopped in clock tree synthesis when hold repair reached
its default limit of 20 % of the instances in buffers (RSZ-0060). 1,291 of
its 2,026 flops failed hold, and after 3,259 buffers the worst path, from
`increment` input bits to their flops, still had -107.2 ps. `syn/config.mk`
now gives `rft_csr`, `rft_syst` and `rft_dec`, which register over a
thousand input bits each, an allowance of 50 % (`syn/rft_hold_buffers.tcl`).
This bounds the repair only and changes no check.

The second `rft_csr` attempt, on 1675a2d with the larger allowance, placed
3,572 hold buffers in clock tree synthesis and left the worst hold path at
-25.1 ps (`increment[35]`), with no setup violation. It then routed with every
net routed, no DRC violation and no negative slack (the table above). Its
worst setup path runs from `s_axil_awaddr[14]` through 7 logic cells to the
register of the table target, and its worst hold path at BC from the
`recov_counts` input to its `increment` flop. The run took 128 minutes, about
100 of them in detailed routing, because it shared its two cores with the
`rft_recov` and `rft_syst` layouts and with synthesis runs for most of that
time.

`rft_syst` ran on the RTL of 3bd5a79, because no change of `rtl/syst` had
reached the integration branch when its layout started, so it still has the
combinational path from `rollback_active` to `issue_valid` and
`issue_spread`. After clock tree synthesis this path failed setup at 4
endpoints, worst -736.5 ps at `issue_spread[2]`, and hold at -304.8 ps from
`rollback_active` to its own flop in the scheduler (`u_sched.rollback_q`).
Hold repair left that path alone, since delay on the input would make the
failing setup path worse. 3,169 endpoints failed hold before the repair, which added 12.7 %
of area in buffers and left a total negative hold slack of 120.8 ns. The run
was stopped in global routing to keep to the end of the time available, so
it has no routed figures.

`rft_recov` was stopped by hand in the timing repair of clock tree
synthesis, so that `rft_syst` could start within the two layouts allowed at
a time. Setup repair had run for 26 minutes with the worst slack unchanged at
-748.1 ps (`drain_next[1]`) and 1,063 failing endpoints. A timing run of its
placement, with placement parasitics and an ideal clock, gives these worst
paths:

| path | logic cells | check | slack (ps) |
| --- | --- | --- | --- |
| `channel_state[261]` to the write mask of a window RAM macro | 21 | setup WC | -1,207.4 |
| `channel_state[229]` to `drain_next[1]` | 7 | setup BC | -550.9 |
| `pool_push[125]` to the write data of the pool RAM macro | 0 | hold BC | -95.4 |

`drain_next` is combinational from the arbiter's `channel_state` (the
expected sequence plus one, looked up in the window's slot map), so it runs
from an input port to an output port and fails even at BC. The window's
insert path compares each message with its channel's expected sequence
before it writes the window RAM. Both need a register, which changes the
timing of the drain handshake between `rft_recov` and `rft_arb` and is left
to the RTL.

`rft_arb` at two channels (32,595 cells and 12 macros after synthesis, die
138 um) stopped in clock tree synthesis after 33 minutes, so it has no routed
figures. A timing run of the stopped database, with placement parasitics,
gives these worst paths:

| path | check | slack at the stop (ps) |
| --- | --- | --- |
| `b_end[8]` to `journal_wait`, 10 logic cells | setup WC | -756.7 |
| `cls_ready` to `redo_ready` | setup WC | -722.3 |
| `a_end_valid` to the write mask of a line A queue macro | setup WC | -504.9 |
| `b_end[11]` to `u_channels.line_end[25]`, one input buffer | hold BC | -277.1 |

The first two are combinational paths from an input port to an output port.
The port budget of `syn/rft.sdc` leaves such a path no time at all (1,408 ps
outside on each side of a 2,560 ps period). The RTL has since removed both
with no added register, by forming the redo handshake in `rft_book` and
deciding the frame kill in `rft_arb` (the `make synth` notes above). Inputs that go straight to a flop need about 300 ps of hold delay,
because the port's minimum delay (-64 ps) is taken against an ideal clock
while the flops see 169 ps to 332 ps of clock tree. Hold repair added 15.8 %
of area in buffers, 3,852 endpoints failed hold before it and 188 after, and
detailed placement could not legalize 256 of the new buffers (DPL-0036),
which stopped the run.

The whole-block netlist, `make netlist`, is synthesized by the flow's own
synthesis step at 16 instruments, 4 levels, 8 spreads, a 64-entry journal, a
128-entry pool, a 32-entry window, 16 staging entries and 64-entry line
queues (channels, legs, book copies, the decision queue and every width at
full size). On commit 3bd5a79 it gives 445,391 cells with 76 register-file
macros in 36 minutes, with a peak of 1.8 GB (`dv/netlist/synth_top.sh`, on
a loaded machine). In Icarus, started from unknown values, 8 of its 12
control outputs are unknown before reset, and all 12 are known in each of
400 idle cycles after reset (`dv/netlist/run_top_x.sh`, 120 s and 4.9 GB to
compile, 194 s and 1.8 GB to run).

For the `startup` test (`dv/netlist/run_top.sh`) Verilator does not take the
netlist with its cells as module instances. Its module inlining grows faster
than linearly with the number of instances in one module. On the whole
block it was still inlining after 37 minutes (4.1 GB) with plain functional
models of the cells, and an earlier build with the PDK's models was stopped
inside Verilator after 31 minutes. With
inlining off, its scope and link passes grow in the same way. So the script
replaces every cell instance by the function of its cell in the ASAP7
Liberty files, an assignment for a gate and an always block for a flop, and
keeps the RAM macros. Before that, an Icarus testbench compares each of the
53 cell types of the netlist with the PDK's own model, over every input
combination for a gate and 4,000 random steps for a flop, and all 53 match.
On commit 2549cb2 Verilator got through inlining on the expanded netlist, but
it spent its last 18 minutes building the serial code of its NBA region, at
7.0 GB and growing, and was stopped after 31 minutes, so `startup` has not
run against the netlist.

`dv/netlist/run_rx.sh` runs the `rft_rx` netlist of the flow's synthesis
step (`1_2_yosys.v`) in Icarus from unknown values. On commit 3bd5a79 it
failed with 37 errors. Control outputs were unknown in four cycles near
1.36 us, because the header verdict of the first frame was unknown. That
frame and its three messages were lost, so each of the 31 messages seen was
compared with the one three places earlier in the expected list, and 11
frames ended good where 12 were expected. Every frame tag stayed unknown
after the first frame. The same testbench passes against the RTL in
Verilator (34 messages, 12 frames), and the same netlist passes when the 20
unreset flops of the IPv4 header sum start from random values instead of X
(eight seeds), so neither the testbench nor the function of the netlist was
at fault. The netlist folds the sum's clear at the type beat and its field
selects into XOR and majority cells, which pass an unknown input on where
the RTL selects zero. Resetting the sum alone was not enough, because the
next synthesis let the unknown previous beat into the sum while the first
beat was parsed, and then lost every frame (48 errors). Both registers are
now reset. On commit edb8308 the netlist of the synthesis step (10,472
cells) passes in 13 s of simulation, with every control output known after
reset, all 34 messages and 12 good frames. The routed `rft_rx` of the layout
table predates this change.

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason. Release 1.0 is not made, because the list below still has a missed
timing target, layouts that pass on two units only, and a netlist test that
has not run its top-level test. None of the items below corrupts a book or loses a
decision within the specification's bounds, and none hangs the block.

- Timing closure is not shown. This was the second attempt, so the miss is
  listed with its best figures. `make pnr` runs all seven units. `rft_rx`
  and `rft_csr` pass with every net routed, no router DRC violation and no
  negative setup or hold slack at WC and BC, but `make pnr` still fails on
  the others (the layout tables and their notes above). `rft_arb` at two
  channels stops in clock tree synthesis. `rft_recov` at the reduced build's
  counts was stopped in clock tree synthesis with setup at -748.1 ps, on its
  combinational path from `channel_state` to `drain_next` and on its window
  insert path (21 logic cells). `rft_syst` at two levels was laid out on the
  RTL before its pick stopped depending on `rollback_active`, and was
  stopped in global routing with setup at -736.5 ps and hold at -304.8 ps on
  that input. `rft_dec` has a configuration of 24,106 cells but has not been
  laid out, and `rft_book` has no configuration under 40,000 cells (92,720
  at the reduced build's counts), so `scripts/pnr.sh` stops it after
  synthesis. Under the port budget of `syn/rft.sdc` a combinational path
  from an input port to an output port cannot be met. `rft_arb`,
  `rft_syst` and `rft_dec` no longer have one, `rft_recov` has one from
  `channel_state` to `drain_next`, and `rft_book` and `rft_rx` have not
  been checked for them. Inputs that go straight to a flop need about 300 ps
  of hold delay against the clock tree, which hold repair could not place
  in `rft_arb`. The whole block is synthesized at full size only by linking
  the separately synthesized unit netlists (797,590 cells on ab5de81, before
  the `rft_syst`, `rft_dec`, `rft_rx` and `rft_arb` changes), so nothing is optimized
  across a unit boundary. Its worst unit-crossing path, from `rft_syst` into
  `rft_dec`, misses by 57.6 ns on the unbuffered `tail_valid` net, and the
  paths between `rft_arb` and `rft_book` miss by 4.7 ns and 6.1 ns. Before
  placement (`make synth`) every unit misses. `rft_dec` misses by 59.0 ns and
  `rft_book` by 49.3 ns, each on the unbuffered bank write enable of a RAM,
  `rft_recov` by 11.1 ns at the write enable of a pool link RAM, and
  `rft_arb` by 1.1 ns from `a_end[8]` to a flop (commit 604b1a3). The
  compare, take and expiry chain of `rft_arb` is still deep logic.
- The `startup` test has not run against the whole-block netlist, so `make
  netlist` fails. Its synthesis and its reset check from unknown values pass.
  Verilator does not finish the flat 445,391-cell netlist with its cells as
  module instances (stopped in module inlining), and with the cells expanded
  into their functions it was stopped after 31 minutes (7.0 GB) in the
  ordering of its NBA region. Icarus 13 cannot compile the testbench, which
  uses unpacked structures and classes of the reference model besides the
  structure literals of `rft_pkg`.
- The gate-level test of `rft_rx` (`dv/netlist/run_rx.sh`) passes on the
  synthesis netlist of commit edb8308, but the changed `rft_rx` has not been
  laid out, and the top-level tests have not been run on it. Its pass from X
  depends on how the netlist is built, because the input data register, the
  older beats and the UDP length are still not reset and a different
  synthesis could let their unknown values through in the same way.
- `.ci/run` misses the half-hour aim on eight cores. It took 30 minutes 36 s
  on commit 678f3fc, and 35 minutes 18 s on commit 23f1115. The miss was
  listed after the second attempt. On two cores it took 82.8 minutes on
  65ae905, within its 100, and has not been measured on the current RTL. The
  longest steps are `make mutants` (804 s) and `make formal` (508 s), which
  the single-threaded journal order proof sets while most cores are idle.
  Running the mutant copies beside the formal runs instead of after them,
  and judging more rows with their unit testbenches, would be the next steps.
- After a journal-full kill the number of spread jobs depends on how far the
  line queues have drained when the kill lands, and the reference model,
  which classifies each message on arrival, can kill at a different point of
  the message stream. In such tests (counter 24 nonzero) the decision check
  accepts a block decision that repeats the last one matched for its spread
  and direction, and prints it (`rollback_chain_a` shows 8). A fault that
  sends a decision twice would pass in those tests, though not in any other.
- Counters 12 to 15 depend on rollback timing and are checked against the
  bound that the specification gives (between N - T and N, where N is the
  count with instant rollbacks and T what later bad ends take back). They
  are exact only without bad frames. That the block never exceeds N is
  argued from the design, not proven.
- A journal-full kill that comes right after a rollback can still overflow a
  line queue, if the line keeps delivering messages at or above C through
  both walks (about 290 waiting for two 520-cycle walks). Copies below C no
  longer take queue room. No test reaches the overflow, so the two cover
  bins of line queue overflows are not hit.
- The cover-point bin of snapshot frames dropped for lack of room (counter
  39) is not hit in either build. Two rollbacks in a row stalled the
  snapshot checker for about 784 cycles in a trial, and filling the 256
  message buffer at the snapshot line's top rate takes about 950, so the bin
  needs three rollbacks back to back. The ECC tests run in the calendar
  build only. `bad_copy_storm`, `fault_mix` and `queue_drop` run in the
  calendar list only.
- Replays run one at a time in the order of their snapshots, so an
  instrument whose replay waits behind others is valid later than 600 cycles
  after its snapshot. In `snap64` the last two of four instruments with
  256 buffered incrementals each were valid after 731 and 967 cycles (739
  and 988 in the ratio build).
- When a snapshot and a channel's first good frame end within a few cycles
  of each other, the snapshot starts the channel only if its tlast comes at
  least m + 3 cycles before the frame's (m messages in the snapshot), where
  the reference model lets the snapshot win whenever its tlast is earlier.
  Books agree either way, so `start_race` does not compare counters 13 to
  15, and the timing was measured at m = 7 only. The assertions that a
  channel starts once are checked in simulation, not in the proofs.
- A converted journal entry retires as final only while the replay that
  converted it runs unfailed, which rests on C taking two cycles from a
  retirement to the raise of F and on errors in a stale instrument's rows
  being ignored. A change to either would need this argument again.
- After a replay succeeds, buffered entries at or below its S that retired
  into the pool during its scan stay listed. If a full pool later discards
  one, F rises to its sequence. The reference model does the same.
- The drag of F and R and the replay pool's drag discard act only 2^30
  sequences behind C, which no simulation reaches (mutant m06 is waived for
  this reason).
- With frame tags narrower than 8 bits, a line can reuse a bad frame's tag
  during its rollback and the forward walk can apply that frame's entries
  again. A bounded proof at 2-bit tags still finds a case at step 26. With
  the shipped 8-bit tags a line would need 255 frames (at least 2,040
  cycles) within one rollback of at most about 520 cycles. The squash's bad
  tag flags rely on the same gap, because a frame start that takes a tag
  again is not bypassed into the flag lookup (an assertion checks that no
  job then carries the tag).
- A decision that carries a good frame's tag but is numbered after a new
  frame of the line took that tag again counts as the new frame's, so it is
  squashed if the new frame ends bad. This matches the rule by which order
  entry applies a retract, but not the journal's view of the decision's
  frame. It can happen only while the line is held for tag reuse.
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
  among themselves and with the decision port. Where the block coalesced
  jobs, dropped decisions or met an uncorrectable error, its decision list
  may be shorter than the model's, and only its order and its last decision
  per spread and direction are checked.
- The decision check compares the tag of the line whose frame delivered the
  event, which the specification fixes. The other line's tag is free within
  the rule that the specification gives (zero, or a frame of that line that
  had a message applied or buffered), and whether that frame still had
  journal entries when the job started is not visible at the ports, so it
  is not checked.
- `rollback_order` cannot tell arrival order from the earlier line-A-first
  order at the ports: a frame whose bad end waits behind a rollback has no
  journal entries yet, so both orders give the same books, counters and
  decisions. The order itself is checked by the `rft_book` unit test
  `rollback_order` and the assertion `oldest_end_first`.
- `squash_good` would catch the earlier squash window only because its bad
  ends come 16 cycles apart, the length of that window, and
  `converted_retire` checks tops of book and ladders, not every level.
- Mutant m37 is waived as equivalent by reading, not by an eqy or mcy proof,
  so the table now holds the two waivers that are allowed (m06 and m37).
- The formal sequencing proof of the classifier with the journal is bounded
  (30 cycles, 3-bit tags, frames at least 10 cycles apart), the ratio-build
  array proofs use 16-bit leg prices, and the helper assertions of the walk
  proofs run only in the proofs.
- Tests with line skew, back-pressure, rollbacks, replays or heavy traffic
  measure decisions up to 100 cycles after the first arrival of the event's
  last message (`first_seq_high`, `bad_frame`), and retracts up to 32
  cycles after the bad end while `m_axis_dec_tready` toggles
  (`stress_long`), or up to 4,707 cycles in the tests that hold it low on
  purpose (`retract_stall`, `fault_mix`, `backpressure`, `squash_room`).
  These include waiting for a rollback, a replay, a gap to fill, a busy array
  or the consumer. They are recorded, not checked against the bounds, and
  have not been analysed one by one.
- The testbench is built with Verilator's lint and style warnings off; the
  RTL is lint-clean with `-Wall`.
- The array carries about 168,000 flops in the calendar build (112,000 in the
  ratio build), all of it ladder state passed from cell to cell. Its rows and
  ladders were already sized by the configuration inside the unit, so the
  reduced sizes shrink it less than the layout needs: a plain Yosys
  synthesis of `rft_syst` alone at 4 levels and 64 spreads gives 33,658
  flops (29,971 before the spread table and the job's definition moved in).
- A table write that meets a job of its own spread is not tested at the
  top level, because the specification leaves that order free per register.
  The read-back data of the threshold table is checked in simulation
  (`table_order`) but not by a committed proof, because an unbounded proof
  of it did not finish in 400 s.
