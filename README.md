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
  closes their gap. A staged message that E has reached by its frame's good
  end is counted as a duplicate when it is below C and is otherwise
  classified again, so a rollback of the copy that moved E redoes it. A line
  apply on an instrument of at most three spreads waits at the classifier
  while one of them is queued, so that its job is not coalesced.
- 256 ten-level books in a master and one mirror per job slot, every level
  word with (72,64) SECDED, a read-modify-write pipeline at one operation per
  cycle with forwarding from every write in flight, integrity checks,
  correction with count and scrub, and a top-of-book readout whose copy is
  checked, counted and rewritten like the others.
- Speculative application with an undo journal: in-order retirement, the
  rollback walk (undo, rewind, redo of the other line's shadows, which then
  give jobs their open frame's tag as line applies do), the kept S
  of every recovered instrument with held entries, clearing of integrity
  stale marks on undo, retract beats and the squash of exactly the
  decisions whose frame tag is bad. Waiting bad ends are rolled back in
  their order of arrival, however many there are. Retracts are never lost under output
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

Latency and recovery, measured by `make test` in the top-level testbench, in
the clean-clone run of commit 2007a0d below (the run of 06e1257 passed the same checks). The testbench keeps a record of
every event and, at the end of each test and at each reset, fails every event
of a strict-timing test (array idle, `m_axis_dec_tready` high up to the
bound) whose first decision beat is late or missing. The first-decision
figures are the worst of those enforced events. The targets are those of the
interface specification.

| figure | target | calendar build | ratio build |
| --- | --- | --- | --- |
| first decision beat after the end-of-event message's last byte, array idle (enforced on every strict-timing event) | 20 (24 ratio) cycles | 15 (`ab_dup 1`, `seq_wrap`; 14 in the other 12 tests) | 17 (`ab_dup 1`, `seq_wrap`; 16 in the other 15 tests) |
| every decision of an event on a leg in three spreads, both sides firing (`fanout3`) | 20 (24 ratio) cycles | 19 | 21 |
| recomputed ladder readable with its new version | 48 cycles | 37 (`bad_end_pair`) | 39 |
| retract beat after the bad frame's `tlast` beat, `tready` high | 4 cycles | 3 (4 for the second of two bad ends in one cycle, `bad_end_pair`) | 3 (4 in `bad_end_pair`) |
| retracts lost during 5,000 cycles of `tready` low with bad frames on both lines (`retract_stall`) | none | none | none |
| instrument with 256 buffered incrementals valid after its snapshot's last message (`replay256`) | 600 cycles | 285 | 290 |
| 64 snapshots back to back, four instruments with 256 buffered incrementals each (`snap64`) | 600 cycles, no frame dropped | 298, 522, 731, 967; none dropped | 298, 531, 739, 988; none dropped |
| input loss and coalesced jobs at line rate, three spreads per leg, one message per event (`line_rate`, `ratio_line_rate`) | 0 and 0 | 0 and 0 | 0 and 0 |
| input loss and coalesced jobs at line rate, up to three spreads per leg, events of 1 to 46 messages (`line_rate_events`) | 0 and 0 | 0 lost, 0 of 1,071 coalesced | 0 lost, 0 of 1,071 coalesced |
| first decision of an event on another channel while 4 to 42 staged copies of one channel go back, array idle (`staged_dup_latency`, 49 rounds) | 20 (24 ratio) cycles | 14 | 16 |
| bad ends counted and rolled back when one to four come during a rollback (`bad_end_burst`, 16 rounds) | every one | 56 of 56 | 56 of 56 |
| 16 spreads on one leg at line rate (`fanout16`) | no loss, coalescing counted | 0 lost, 5,358 coalesced | 0 lost, 5,358 coalesced |
| register table access answered after its last handshake (`table_order`, 4,738 accesses, and the other table tests under traffic) | 9 cycles | 7 | 7 |

A deliberate test bug on a copy of the RTL that holds every decision 120
cycles at the head of the decision queue fails `startup` with 21 errors.

`make test` runs 524 tests: the reference model's self-check (252), the
register header check (5), the unit testbenches of `rft_book` (20) and
`rft_syst` (53), and the top-level lists of the calendar build (94), the
ratio build (93) and the reduced build (7). 518 pass, and the six that fail
are listed in `dv/tests/cases/known_failures.txt` and under known issues
(`staged_redo`, `bad_both_long` and `staged_lag_bad` in both builds). Each
suite prints one line per test and a closing `N passed, N failed` line. The
decision scoreboard matches every live decision of the block to one decision
of the reference model. A copy of the RTL whose `rft_dec` sends one decision
twice fails `startup`, `book_ops`, `random`, `fanout3` and `stress`.

Coverage, measured by `make coverage` from the counters of `make test`
(Verilator line and branch coverage of `rtl/`, assertion blocks and the
SECDED constant functions excluded, the other exclusions with their reasons
in `dv/tests/cases/coverage_exclusions`):

| build | lines | branches | cover-point bins hit |
| --- | --- | --- | --- |
| calendar | 547 of 547 (100%) | 1,341 of 1,380 (97.2%) | 92 of 95 |
| ratio | 563 of 563 (100%) | 1,359 of 1,406 (96.7%) | 88 of 91, 4 excluded |

The target is 90% of lines and branches, measured in the clean-clone run of
06e1257. The three bins not hit (line queue overflow on A and on B, and a
snapshot frame dropped for lack of room) are listed under known issues.

Formal proofs, `make formal`: 15 SymbiYosys runs and 12 Verilator runs with
the same properties bound in, run in parallel within `JOBS` (default:
every core), each failing at its own time limit. The ratio-build walk and
merge proofs are decided by k-induction with helper assertions at 16-bit leg
prices, and the classifier with the undo journal is proved to apply every
sequence exactly once and in order to a depth of 30 cycles. Its speculative
tags are checked to a depth of 21 cycles: while the journal holds an apply of
a line's open frame, the line's tag names that frame. All 27 runs
pass, in 616 s with six jobs in the clean-clone run of 06e1257 below. The
proofs and what they leave out are
described in `doc/verification.rst`. Murphi models, `make model` (outside
CI): all four runs pass.

Mutation, `make mutants`: 30 deliberate test bugs, each applied to a copy of
the RTL and run against its own test. The table started with 30 rows. Eight
left it because later RTL changes removed their lines (among them m09 when
`rft_book` was split and m30 when the read handshake of `rft_csr` took
`ar_fire`), and eight were drawn anew (m31 to m38). In the clean-clone run
of 06e1257 below all 30 rows were judged on that RTL: 28 were killed, 11 of
them through an assertion and 1 through the cycle watchdog, and m06 and m37
survived and are waived with their reasons (`doc/verification.rst` lists
every row). The `rft_book` unit testbench has a cycle watchdog of its own,
because m08 left one of its tests waiting until the runner's wall-clock
limit, which is no kill. With the watchdog its `ecc` test fails.
Two more faults were planted by hand on copies for the checks that came with
the table move: a `rft_dec` that sends a wrong line tag fails the tag check
of `startup`, `event_span`, `tag_reuse` and `bad_frame`, and a job that keeps
its spread's previous definition fails the `syst_stale` proof in both
builds, which now runs to depth 20 because depth 16 ended before such a job
reached the tail in the ratio build.

`.ci/run` was timed on a clean clone of commit 06e1257 with an empty HOME
and `JOBS=6` on this eight-core machine, while `make synth` shared it. The
run on 2007a0d had `JOBS=4`, with the synthesis of `rft_book` and of the
whole-block netlist and some test runs beside it. The run on
dd9ca02 had two layouts (about four cores and up to 15 GB) beside it. The
earlier runs below were on older commits: one with `JOBS=8` beside three
layouts and two synthesis runs, two on eight cores with nothing else
running, and two pinned to two of the cores with `JOBS=2` (`taskset -c
0,1`) while other work ran on the other six. Wall times in seconds:

| target | 6 jobs shared, 06e1257 | 4 jobs shared, 2007a0d | 4 jobs shared, dd9ca02 | 8 cores shared, 5d9169a | 8 cores, 678f3fc | 2 cores, 65ae905 | 2 cores, 72d0c88 |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `make lint` | 12 | 9 | 9 | 15 | 12 | 10 | 16 |
| `make test` | 1,336 | 1,192 | 886 | 1,323 | 447 | 1,443 | 1,309 |
| `make elab` | 39 | 32 | 22 | 34 | 43 | 53 | 33 |
| `make coverage` (reads the counters of `make test`) | 14 | 17 | 8 | 13 | 15 | 16 | 542 |
| `make formal` | 616 | 521 | 339 | 772 | 508 | 1,843 | 1,383 |
| `make mutants` | 943 | 957 | 628 | 940 | 804 | 1,599 | 1,281 |
| whole run, with the installs | 2,966 (49.4 minutes) | 2,734 (45.6 minutes) | 1,895 (31.6 minutes) | 3,106 (51.8 minutes) | 1,836 (30.6 minutes) | 4,967 (82.8 minutes) | 4,570 (76.2 minutes) |

The targets are 30 minutes on eight cores and 100 minutes on two. Every run
passed every target, though the runs beside other work missed the
eight-core aim. The run on 06e1257 took 13,257 s of CPU beside `make synth`
(9,979 s on 2007a0d and 6,849 s on dd9ca02). At that figure a two-core run
would need about 110 minutes, over the 100-minute aim and close to CI's
120-minute limit, and it has not been measured on the current RTL. Part of the rise is the load beside it. Run
alone and side by side on an idle machine, `random_long 11` took 77.5 s of
CPU against 76.1 s on 5215940, and `bad_both_long 1` 366 s against 323 s. The newer build adds the
model's sources of the jobs that a rollback holds back and the assertion
`open_frame_tag`, and which of them costs the time was not measured. The one on 72d0c88 failed `make test`
on `table_order` and `inst_disable` in both builds, because the reference
model did not yet raise F when an instrument was enabled again, so `make
coverage` ran every suite a second time.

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

Synthesis before placement, measured by `make synth` (Yosys and ABC on ASAP7
RVT cells at the slow corner, each unit on its own at full size, RAM arrays as
macro black boxes, then OpenROAD `repair_design` and timing against 2.56 ns).
Each row names the commit it ran on. `rft_rx`, `rft_arb` and `rft_recov` are
the same in both builds, so only `rft_book`, `rft_syst`, `rft_dec` and
`rft_csr` have rows of their own for the ratio build (`rft_csr` differs only
in the two constant fields of its build register). Every unit port has the budget of
`syn/rft.sdc`, which is half of the period less a 256 ps route and skew
reserve on each side. The boundary path is the worst path from an input port
or to an output port. Peak memory is the larger of the Yosys and OpenROAD
peaks, and the time covers both. Nets of high fan-out are left unbuffered
before placement, so these figures overstate the problem where such a net is
on the path.

| unit | build | commit | cells | worst slack (ps) | worst boundary path | boundary slack (ps) | peak memory (MB) | time (s) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rft_rx (lines A and B) | both | 8b7821c | 8,401 | -1,688.1 | `table_req[40]` to a flop | -947.5 | 233 | 36 |
| rft_rx (snapshot line) | both | 8b7821c | 8,352 | -1,733.3 | `table_req[40]` to a flop | -906.7 | 232 | 28 |
| rft_arb | both | 8b7821c | 30,597 | -1,082.1 | `a_end_valid` to a flop | -1,082.1 | 350 | 102 |
| rft_book | calendar | 8b7821c | 211,304 | -72,986.8 | `scan_instrument[3]` to a flop | -5,168.5 | 1,511 | 1,491 |
| rft_book | ratio | 8b7821c | 221,949 | -91,245.1 | `scan_instrument[4]` to a flop | -5,573.6 | 1,622 | 1,199 |
| rft_recov | both | 8b7821c | 92,815 | -4,950.1 | `pool_push_valid` to a flop | -4,950.1 | 700 | 1,101 |
| rft_syst | calendar | 8b7821c | 352,405 | -17,188.5 | `table_req[40]` to a flop | -1,718.9 | 1,793 | 995 |
| rft_syst | ratio | 8b7821c | 329,771 | -3,182.9 | `cls_valid` to a flop | -1,749.9 | 1,777 | 835 |
| rft_dec | calendar | 8b7821c | 98,225 | -58,950.6 | `tail[5683]` to a flop | -58,950.6 | 785 | 371 |
| rft_dec | ratio | 5d9169a | 99,616 | -30,359.7 | `tail[5683]` to a flop | -30,359.7 | 779 | 348 |
| rft_csr | calendar | 8b7821c | 10,084 | -1,042.8 | `s_axil_awaddr[15]` to a flop | +387.6 | 246 | 21 |
| rft_csr | ratio | 688f990 | 10,070 | -808.2 | `s_axil_awaddr[15]` to a flop | +383.8 | 246 | 17 |
| rft_top, whole block | calendar | 8b7821c | 820,882 | -72,986.8 | `ladder_rsp_ready` to a flop of `rft_dec` | -350.6 | 5,136 | 1,082 |
| rft_top, whole block | ratio | 4be8f3e | 784,039 | -61,667.4 | `ladder_rsp_ready` to a flop of `rft_dec` | -286.2 | 5,045 | 1,210 |

The rows of 8b7821c come from one `make synth` on that commit's RTL, run
beside layouts and tests. That run had not reached the ratio `rft_dec`,
`rft_csr` and whole block when the figures here were written, so their rows
are of older commits. `rft_dec` and `rft_csr` have not changed since, and
the ratio whole-block row predates the changes of `rft_arb`, `rft_book`,
`rft_recov` and `rft_syst`. In the calendar `rft_syst` the worst slack moved from -1,761.1 ps
(688f990) to -17,188.5 ps with the new input registers of the walks. The
path has not been read, and nets of high fan-out are unbuffered at this
point, so the figure may not survive placement.

The worst `rft_book` path is the write enable of the top-of-book RAM, where
a NOR2 on an unbuffered net takes 50.0 ns (read on aca9e20). The worst
calendar `rft_dec` path passes the bank write enable of the ladder result
RAM, an AND of `tail_valid` with 218 loads that takes 31.8 ns alone without
buffering. The worst `rft_csr` path starts at a flop whose output and first
inverter drive unbuffered fan-outs.

A path that crosses a unit with no flop has less than no time under the port
budget, because the external delays at its two ends add up to 2,816 ps, more
than the period. No unit has such a path any more. `rft_recov` answered
`stale` from `stale_req` and `drain_next` from `channel_state` in the same
cycle, and `rft_book` answered `replay_ready`, `snap_write_ready` and its
journal room from `cls_valid`. Each answer now comes from a flop, and the
receiving unit does the last select from its own registers, so every port
keeps its cycle (`doc/design.rst`, timing contract).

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
block.

A path crosses units when its start and end cells lie in different units.
A cell belongs to the unit instance that its flattened name begins with (for
example `u_book/_1234_`), the top's own cells count as one more unit, and
ports belong to none, so port paths are the boundary paths of the table. The
timing script runs one search per receiving unit, from the cells of every
other unit, and reports the worst of them in full.

| receiving unit | worst sending unit | worst slack (ps) |
| --- | --- | --- |
| `u_dec` | `u_syst` | -57,608.8 |
| `u_book` | `u_recov` | -4,225.7 |
| `u_recov` | `u_book` | -4,020.2 |
| `u_arb` | `u_book` | -3,793.8 |
| `u_syst` | `u_book` | -573.9 |
| `u_rx_a`, `u_rx_b` | `u_csr` | +292.6 |
| `u_rx_s` | `u_csr` | +332.9 |
| `u_csr` | `u_recov` | +648.6 |
| `rft_top` itself | `u_rx_a` | +1,774.1 |

The worst unit-crossing path starts at a flop of `rft_syst` and ends at a
flop of `rft_dec`. After an inverter in `rft_dec` it meets the AND of
`tail_valid` with 218 loads (31.8 ns) and then a NAND2 of 24.1 ns, the same
unbuffered nets as the worst `rft_dec` path in its own run, so it says more
about buffering before placement than about logic depth. The other crossing
paths have not been read cell by cell.

Layout, `make pnr` (OpenROAD-flow-scripts on ASAP7 through routing, 2.56 ns,
setup and hold at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) after
routing with extracted parasitics). The flow runs unit by unit, because the
block is far over 40,000 cells, and a unit past about 40,000 cells runs at a
reduced configuration in which only counts and depths shrink (`syn/config.mk`
gives each with its reason). `make pnr` calls `scripts/pnr.sh UNIT finish`
for the seven units of the calendar build and then, with `RFT_BUILD=ratio`,
for the ratio build's `rft_syst`, `rft_dec`, `rft_book` and `rft_csr`, and
fails if any of them fails. A unit fails when a step of the flow fails, when
it has more than 40,000 cells after synthesis, or when its summary shows a
negative or missing slack at either corner, a failing endpoint, an unrouted
net or a DRC violation left by the router. Every run starts from an empty
work folder.

`make pnr` does not pass. The table gives the last run of each unit, with
`NUM_CORES=4`, while up to ten layouts, `make synth` and test runs shared
the machine's eight cores and 24 GB. A detailed route took 5 GB (`rft_rx`)
to 12.7 GB (`rft_syst`), so only one large detailed route could run at a
time, and most runs were stopped at the start of detailed routing when the
time ran out. Figures before detailed routing are the flow's own repair
results after global routing, with estimated wires, and are not a verdict.
Cells are counted after routing without tap and filler cells, or after
synthesis where the run stopped earlier.

| unit | build | configuration | commit (flow and RTL as 8b7821c) | cells | macros | die (um) | outcome | setup / hold (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rft_rx | both | full size | 898996b | 13,546 | 0 | 63 | passed, 0 unrouted nets, 0 DRC, 103 min, 5.1 GB | WC +115.6 / +83.4, BC +696.0 / +15.8 |
| rft_csr | ratio | full size | 190acf2 | 19,755 | 0 | 70 | passed, 0 unrouted nets, 0 DRC, 155 min, 6.0 GB | WC +182.8 / +83.5, BC +666.2 / +17.8 |
| rft_csr | calendar | full size | 190acf2 | 11,944 after synthesis | 0 | 70 | stopped at the start of detailed routing; no hold violation after the repair of global routing; passed on 688f990 with the same RTL | |
| rft_book | calendar | 16 instruments, 2 levels, 32-entry journal, 3-bit tags | eb13d69 | 33,967 after synthesis | 44 | 189 | stopped at the start of detailed routing | +1.5 / +0.6 after the repair of global routing |
| rft_book | ratio | as calendar, three legs | eb13d69 | 35,844 after synthesis | 52 | 199 | stopped at the start of detailed routing | +0.3 / -10.2 after the repair of global routing |
| rft_recov | both | reduced build | 5a0fb5f | 34,124 after synthesis | 19 | 154 | stopped at the start of detailed routing | +0.4 / -79.6 after the repair of global routing |
| rft_syst | calendar | reduced build, 2 levels | 870c79b | 38,319 after global routing | 0 | 116 | stopped in detailed routing, 4,747 violations at 70 % of the second iteration, 12.7 GB | +0.2 / +1.3 after the repair of global routing |
| rft_syst | ratio | 8 instruments, 2 levels, 2 spreads, 2 channels, 32-entry journal | e4ea3f9 | 51,188 after global routing | 0 | 128 | stopped at the start of detailed routing | +0.5 / +3.0 after the repair of global routing |
| rft_arb | both | two channels | a3688d4 | 31,335 after synthesis | 12 | 137 | stopped at the start of detailed routing | -133.0 / -96.0 after the repair of global routing |
| rft_dec | calendar | reduced build, 4 spreads, 8-entry decision queue | f411323 | 23,941 after synthesis | 53 | 167 | stopped in detailed routing with 12,194 violations after the first iteration | +0.5 / -208.5 after the repair of global routing |
| rft_dec | ratio | as calendar, three legs | f411323 | 22,229 after synthesis | 29 | 147 | stopped at the start of detailed routing | +3.0 / -128.3 after the repair of global routing |

Each commit named holds the RTL and the flow settings of its unit that are
on 8b7821c. `rft_rx` has no setting that changed since 898996b. `rft_syst`'s
calendar run is of 870c79b, whose calendar inputs are those of e4ea3f9. The
slacks after global routing are the worst of the two corners.

Four flow changes got the units this far, each set per unit in
`syn/config.mk` and easing no check, constraint or margin:

- Hold repair may use the library's hold buffers (HB1xp67 to HB4xp67), which
  the platform keeps out of every step. Every input that goes straight to a
  flop or a macro pin needs 300 ps to 450 ps of hold delay, because the
  port's minimum delay is taken against an ideal clock while the flops see
  the clock tree, and with BUFx2 alone (about 15 ps a stage at BC) the repair
  ran out of its buffer allowance or of its passes. The cells are let in for
  the repair only, and units that register over a thousand input bits get an
  allowance of their own size.
- In `rft_arb` and `rft_recov` the register loads of an input that also
  starts a long setup path get a branch of their own with most of the hold
  delay as a chain of HB4xp67 (`syn/rft_hold_buffers.tcl`), because the
  repair takes a delay back where it would cost setup on the other branch.
- The queue, staging, window and pool macros of `rft_arb` and `rft_recov`
  are written in whole words with the write mask tied high
  (`syn/rft_ram_1r1w_macro.sv`), which those units never mask, so the write
  enable no longer reaches the mask pins.
- `rft_dec` and `rft_book` get larger dies (the macro ring given back, and
  25 % utilization for `rft_book`), because the macro placer found no place
  for their macros (MPL-0065, MPL-0040). `rft_recov`'s macros get a 4 um
  halo. `rft_arb`'s setup repair aims 30 ps above zero.

The detailed routes of `rft_syst` and `rft_dec` left thousands of
violations after their first iterations. In `rft_syst` global routing had no
overflow, and the violations (end-of-line keep-out, shorts and spacing on M2
and M3) sit along the pin edges, where 300 to 520 hold cells per 14.5 um bin
crowd the input flops at placement densities of 0.60 to 0.78. A lower
placement density and a padded detailed placement are the likely mend and
have not been tried.

### Reduced configurations

The layout's RAM wrapper (`syn/rft_ram_1r1w_macro.sv`) keeps an array of up
to 4,096 bits in flops and puts a larger one on register-file macros. At
reduced depths most RAMs fall under that limit, and the flow then builds
them from flops and read muxes at about five cells a bit. A reduced layout
therefore lowers the limit (`RFT_FLOP_BITS` in `syn/config.mk`, 512 bits, or
256 for `rft_book`), so that the same arrays are on macros as at full size.
The product RTL is not touched. The reduced build is `rtl/rft_reduced.f` (16
instruments, 4 levels, 8 spreads, a 64-entry journal, a 128-entry pool,
32-entry windows, 16 staging entries and 64-entry line queues), and every
other count is that of the shipped build. The cell counts below come from
the flow's synthesis step (the first step of `scripts/pnr.sh`).

| unit | build | configuration | flop limit (bits) | commit | cells | macros |
| --- | --- | --- | --- | --- | --- | --- |
| rft_recov | both | reduced build | 512 | 5a0fb5f | 34,124 | 19 |
| rft_book | calendar | 16 instruments, 2 levels, 32-entry journal, 3-bit tags | 256 | bbfa339 | 33,967 | 44 |
| rft_book | ratio | as calendar, three legs | 256 | bbfa339 | 35,844 | 52 |
| rft_book | calendar | 16 instruments, 2 levels, 64-entry journal, 4-bit tags | 512 | a5a9090 | 42,182 | |
| rft_book | calendar | reduced build | 512 | aca9e20 | 93,399 | 65 |
| rft_dec | calendar | reduced build, 4 spreads, 8-entry decision queue | 512 | f411323 | 23,941 | 53 |
| rft_dec | ratio | reduced build, 4 spreads, 8-entry decision queue | 512 | f411323 | 22,229 | 29 |
| rft_syst | calendar | reduced build, 2 levels | 4,096 | e6027cd | 28,443 | 0 |
| rft_syst | ratio | 8 instruments, 2 levels, 2 spreads, 2 channels, 32-entry journal | 4,096 | e4ea3f9 | 39,377 | 0 |
| rft_syst | ratio | as above, 64-entry journal | 4,096 | 898996b | 40,017 | 0 |

`rft_syst` has no RAM, and its ladder state, which each cell passes on to
the next, grows with the square of the levels, so only two levels bring it
near the aim. Two levels still keep the head cell, a cell behind it, the
merge and every walk. The ratio build's six normalisers, three-leg walks and
merges take about 34,000 cells at two levels whatever the other counts, so
its configuration fits only with nearly every other count at its minimum.
`rft_book` counts its journal entries per line and tag, so at 8-bit tags 512
counters alone take about 44,500 cells, and its layout configuration is the
only one in which the tag count shrinks. `syn/config.mk` lists the paths it
keeps. In `rft_dec` the decision queue, the threshold table and the row
state of each spread make up most of the cells once the ladder RAMs are on
macros.

The whole-block netlist, `make netlist`, is synthesized by the flow's own
synthesis step at 16 instruments, 4 levels, 8 spreads, a 64-entry journal, a
128-entry pool, a 32-entry window, 16 staging entries and 64-entry line
queues (channels, legs, book copies, the decision queue and every width at
full size). On commit aca9e20 it gives 455,015 cells with 76 register-file
macros in 24 minutes, with a peak of 1.9 GB (`dv/netlist/synth_top.sh`, on
a loaded machine). In Icarus, started from unknown values, 8 of its 12
control outputs are unknown before reset, and all 12 are known in each of
400 idle cycles after reset (`dv/netlist/run_top_x.sh`, 102 s and 4.8 GB to
compile, 168 s and 1.7 GB to run).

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
table (cb0a72f) holds this change.

## Known issues

Each line is a missing feature, a missed target or a known weakness, with its
reason. Release 1.0 is not made, because the list below still has missed
timing targets, units without a passing layout, a netlist test that has not
run its top-level test, and the decision mismatches of `staged_redo` and
`bad_both_long`. No item corrupts a book or loses a decision within the
specification's bounds, and none hangs the block.

- `make pnr` fails, and timing closure is not shown. Of the eleven layouts,
  `rft_rx` (both builds) and the ratio `rft_csr` pass on their current RTL
  and flow settings, and the calendar `rft_csr` passed on 688f990 with the
  same RTL but was not run to the end on the current flow files. The other
  eight were stopped at or in detailed routing for lack of time and memory
  (the layout table above gives where each stopped). After the repair of
  global routing `rft_book` (calendar), `rft_recov`, both `rft_syst` builds
  and both `rft_dec` builds meet setup, and `rft_book` (calendar) and both
  `rft_syst` builds meet hold. Hold is still short in `rft_recov` (-79.6
  ps), `rft_dec` (-208.5 ps, -128.3 ps ratio), the ratio `rft_book` (-10.2
  ps) and `rft_arb` (-96.0 ps), whose setup also misses by 133.0 ps. The
  first detailed-routing iterations of `rft_syst` and `rft_dec` left about
  4,700 and 12,200 violations, from hold cells crowding the input flops at
  the pin edges. `make synth` passes. Before placement every unit misses
  timing, on nets of high fan-out that are unbuffered at that point (the
  synthesis table). The whole block is synthesized at full size only by
  linking the separately synthesized unit netlists, so nothing is optimized
  across a unit boundary, and its worst unit-crossing path, from `rft_syst`
  into `rft_dec`, misses by 57.6 ns on the unbuffered `tail_valid` net.
- The layout summary counts a net as unrouted only when it has no wire at
  all. A partly routed net is not counted, because this OpenROAD build has
  no connectivity check, and the router's DRC report does not list opens.
  The DRC count is the router's, and the fill steps after it are not checked
  again.
- At `rft_book`'s layout configuration (3-bit tags, 32-entry journal) the
  top-level test `journal_full` fails in both builds, with the book state
  differing from the model after the kill. It passes at the shipped
  configuration and with a 64-entry journal at 3-bit tags. It has not been
  traced, so a fault of the block at small journal depths is not ruled out.
- `staged_redo` and `bad_both_long` fail their final decision match in both
  builds and are known failures (10 and 78 errors in the calendar build, 12
  and 76 in the ratio build, the same before and after the mend of the
  redone tags). Their sequences, books, staleness and counters agree with
  the model. Traced with waveforms, most of them come from staged entries
  that reach the classifier later than the model times them. In the
  calendar `staged_redo` round at E = 1151 line B's good frame ends at cycle
  7420 and the model sends its staged entries back from 7424, one every two
  cycles. The block classifies the first at 7428, so at line A's bad verdict
  (7442) its rollback redoes up to 1161, which ends an event, and the block
  makes 8 jobs where the model makes 5 (decision 416 has no model decision
  left to match). In the ratio `bad_both_long` near cycle 3,350 the block
  drains 1109 to 1120 one per cycle and holds line A's 1121 until 3376, where
  the model classifies 1121 as ahead between them, so the block applies it
  while its frame of tag 30 is open and decision 520 carries a tag that the
  model's job does not. The specification gives the window entry 4 cycles
  after the `tlast` beat and two cycles more for an entry that goes back to
  the classifier, but does not bound the wait before that classification
  plainly, so this is either a block fault or a freedom that the model does
  not take. Two tag errors in each build come from the line apply fault
  below. In two more of the ratio build the classifier wait lets line A's
  1873 and 1874 be applied before their frame's end takes effect, where the
  model classifies them as ahead on arrival, which the specification
  allows and the tag check does not accept. In the calendar
  `bad_both_long` the first error printed, a tag check of decision 520, is a
  knock-on of the match: right after the rollbacks of line A's frames 26 and
  28 the block sends five decisions for spread 0 buy (-6 for 12, cycles
  3,269 to 3,320) where the model makes none, so every later decision of that
  value pairs with a later model decision. Whether those are extra jobs of
  the block or jobs that the model leaves out has not been decided. The
  other tag errors of
  `bad_both_long` (59 in the calendar build and 55 in the ratio build) have
  not been traced one by one.
  Earlier, on the RTL before the classifier hold, a spread in `bad_both_long`
  got one job more at an event end of line B's frame near cycle 3,420, and
  the hold delays classification in a way that the model does not follow
  (below).
- A line apply of a message classified after its frame has ended good (one
  that waited in the line queue, for example during a rollback) still sets
  the line's speculative tag. The specification counts only messages
  classified before their frame ended, so a decision can name a good frame
  that the specification would leave at 0 (decisions 4133 and 4134 of the
  calendar `bad_both_long`). A retract never names such a frame, so no
  cancellation goes wrong.
- The testbench checks the tags of decisions only. The tags that
  notifications and ladder rows carry are not compared with the model, and
  an event whose instrument is buffered makes no decision. The end-of-test
  retract check looks only at decisions that carry the retracted tag, and
  the tag check skips frames that ended bad, so a decision that lacks a bad
  frame's tag is caught by the value match or by a test's own check (as in
  the `redo_open_tag` tests) and not by a general checker. The first section
  of the `rft_book` unit test `rollback` puts 18 entries into its 16-entry
  journal, so the testbench ends both frames itself and the copy takeover
  that the section describes is not reached.
- In `rft_recov_window` a redone entry whose frame ends bad after the
  forward walk has read it and that comes back as ahead goes into the window
  without a check of its verdict, where a line message is checked. This was
  found by reading the RTL and may let a bad frame's message be drained and
  applied a few cycles after its bad end. No test reaches it.
- `staged_lag_bad` fails its count of ahead messages in both builds: counter
  15 is 2,008 (2,010 ratio) where the specification's lower bound is 2,013
  (the model's 2,397 less the 384 that later bad ends take back). Its
  sequence checks pass. The model still drains a reorder window at once,
  where the block drains one message per cycle, so the model's count is
  higher than the specification's N. With the classifier hold a line message
  can also wait until a drain has closed its gap, so that it is applied and
  not counted as ahead (traced in one round of `staged_redo` with the
  model before its timed window entries). Neither is accounted for in
  the bound.
- The classifier hold works from answers that `rft_syst` registers, so a
  hold ends a cycle after the last job it waits for, and a line apply waits
  a cycle after each event end. Nothing is held in the cycle of a bad frame
  end, and jobs that a window drain, a redo, a stale change, a table write
  or the end of a rollback queues in the cycle in which a message goes on
  can still be coalesced, as the specification allows. A message held for
  several cycles before a bad verdict waits out the rollback, and the jobs
  that the rollback queues again read the books without it. The reference
  model classifies every message on arrival, so it makes no such decision.
  That a hold always ends (the assertion `hold_released`, 4 × spreads
  cycles) is checked in simulation only.
- In a run of rollbacks only the first bad end of each line keeps its tag,
  and the later ones are counted and rolled back without a walk. This rests
  on no message of a line's next frame being classified in the run's first
  cycle, which holds because a frame header alone takes six beats. The
  counts hold twice the journal depth plus 64 ends, from an estimate of the
  fastest rate of bad ends against three cycles per rollback without a
  walk, and no test drives both lines at that rate for long (the assertion
  `bad_end_kept` fails on a saturation). Counted ends of the two lines can
  start out of verdict order among themselves, which nothing at the ports
  shows.
- A staged message between C and E that goes back to the classifier holds
  no line, so a line copy of the same sequence can be classified first and
  is then the one that a rollback's forward walk applies, as the
  specification allows. No test isolates this order. Such messages still go
  back at one per two cycles.
- The reference model's gap timer follows only staged and windowed messages
  above E, so in the model an ahead message that the window drops for being
  128 or more past E, or whose frame ends bad, never starts it, and such a
  gap never expires. After a broken snapshot the model skips to the next
  header, where the block also ends a group at each end-of-event flag, so
  counter 30 can differ. The block follows the specification in both, and no
  test sends these cases.
- The `startup` test has not run against the whole-block netlist, so `make
  netlist` fails. Its synthesis and its reset check from unknown values pass.
  Verilator did not finish the flat netlist of 3bd5a79 (445,391 cells)
  with its cells as module instances (stopped in module inlining), and with
  the cells expanded
  into their functions it was stopped after 31 minutes (7.0 GB) in the
  ordering of its NBA region. Icarus 13 cannot compile the testbench, which
  uses unpacked structures and classes of the reference model besides the
  structure literals of `rft_pkg`.
- The gate-level test of `rft_rx` (`dv/netlist/run_rx.sh`) passes on the
  synthesis netlist of commit edb8308, and the top-level tests have not been
  run on a netlist of it. Its pass from X
  depends on how the netlist is built, because the input data register, the
  older beats and the UDP length are still not reset and a different
  synthesis could let their unknown values through in the same way.
- `.ci/run` misses the half-hour aim on eight cores. It took 30 minutes 36 s
  on commit 678f3fc, and 35 minutes 18 s on commit 23f1115. The miss was
  listed after the second attempt. The runs on 5d9169a (51 minutes 46 s),
  dd9ca02 (31 minutes 35 s with four jobs), 2007a0d (45 minutes 34 s
  with four jobs) and 06e1257 (49 minutes 26 s with six jobs) shared the
  machine with layouts or synthesis, so they do not measure the aim. On two
  cores it took 82.8 minutes on 65ae905, within its 100, and has not been
  measured on the current RTL, which needed 13,257 s of CPU in a shared run
  (about 110 minutes on two cores, close to CI's 120-minute limit) and whose
  `staged_redo` and `bad_both_long` take 290 s to 450 s each per build. The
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
  build only (`ecc_double` fails in the ratio build because its mirror cases
  assume the calendar build's job slots, while `tob_ecc` passes there when
  run by hand). `bad_copy_storm`, `fault_mix` and `queue_drop` run in the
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
  (30 cycles, 3-bit tags, frames at least 10 cycles apart), and so is its
  speculative tag check (21 cycles), the ratio-build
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
