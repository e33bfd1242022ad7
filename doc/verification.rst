Verification
============

The block is checked against one transaction-level reference model
(``dv/model``), written from the interface specification. It builds implied
ladders by enumerating every combination of leg levels, not by walking them.
``make test`` runs these suites, each printing one line per test and a final
count:

.. list-table:: Simulation suites
   :header-rows: 1

   * - suite
     - what it checks
   * - ``dv/model``
     - the model against hand-worked cases of the specification and against
       random traffic whose books are known by construction
   * - ``dv/unit/regs``
     - the C register header ``sw/rft_regs.h`` against the register map that
       ``rft_csr`` implements in both builds (see below)
   * - ``dv/unit/book``
     - the update pipeline, forwarding, SECDED, journal and rollback of
       ``rft_book`` against a behavioural book model in the testbench
   * - ``dv/unit/syst``
     - the scheduler and the array of ``rft_syst`` in both builds, with
       expected ladders by enumeration
   * - ``dv/tb`` (``dv/tests/cases/calendar.list``)
     - the calendar build end to end: MAC, snapshot and order-entry models,
       a ladder reader, register accesses, latency measured on every
       decision, and every ladder, book, stale bit, sequence register and
       timing-independent counter compared with the model at the end
   * - ``dv/tb_ratio`` (``dv/tests/cases/ratio.list``)
     - the same testbench on the ratio build, with crack and butterfly
       spreads. ``fanout3``, ``fanout16`` and ``replay256`` run there with
       signed ratios and third legs, so every acceptance figure is measured
       on both builds, and each figure line names its build.

Every run starts from random flop and RAM contents (Verilator
``--x-initial unique`` and ``+verilator+rand+reset+2``) with assertions on.
The suites run side by side. The top-level builds (calendar, ratio and
reduced) compile with half of ``JOBS`` each and the unit builds with a
quarter, and the top-level tests of every build then run as one queue of at
most ``JOBS`` tests at a time, longest first, each from its build's one
binary.

Register header check
---------------------

``sw/rft_regs.h`` is written by hand, so ``dv/unit/regs`` checks it against
the RTL both ways. A small C program (``header_map.c``) includes the header
and prints every macro and enumerator as ``NAME 0xVALUE`` lines, with one line
per instance of an indexed register (``RFT_SPREAD_CTRL(5) 0x000008a0``). The
testbench ``tb_regs.sv`` prints the same names from the RTL, built once per
build:

- the register addresses, strides, ID value, counter indices, beat types and
  directions of ``rft_pkg``, with the sizes from the build's configuration
- the map that ``rft_csr`` really decodes, found by probing it over
  AXI4-Lite. Every word of the 64 KiB space is written with ones and put back,
  and each configuration field that moves is then mapped with a walking one,
  which gives its register, shift and mask. The read side is found by full
  read scans while one status input at a time is driven, with values that
  appear nowhere else for the sequence view and stale map, and with counter
  ``k`` pulsed ``k + 1`` times so that its value names it.
- the reset values of the gap timeout and duration limit

``compare.sh`` then checks that the header program uses every macro and
enumerator of the header, that the testbench prints every ``RFT_REG_*``
address of the package, and that the two sorted maps are identical. The
probe also fails on a write that moves no known field and on a field whose
bits are out of order. Each of these one-sided changes was made on a copy and
failed the check, while the unchanged files pass:

.. list-table:: Changes that the register check catches
   :header-rows: 1

   * - change
     - failing check
   * - ``RFT_SPREAD_STRIDE`` 0x20 to 0x24 in the header
     - ``regs_map`` (380 lines differ)
   * - ``RFT_THRESHOLD_QUANTITY_MASK`` narrowed in the header
     - ``regs_map``
   * - two counter indices swapped in the header
     - ``regs_map``
   * - a new macro in the header only
     - ``regs_header_names``
   * - two counter indices swapped in ``rft_pkg``
     - ``regs_map``
   * - a new ``RFT_REG_*`` address in ``rft_pkg`` only
     - ``regs_package_names``
   * - the channel group register moved in ``rft_csr``
     - ``regs_map``
   * - the instrument enable bit moved in ``rft_csr``
     - ``regs_map``

Coverage
--------

``make test`` builds every suite with Verilator's ``--coverage-line`` and
``--coverage-user``, and ``make coverage`` reports on the data of the last
``make test``. Where that run is missing, failed, or was taken from other
sources (a digest of ``rtl/``, ``dv/`` and ``scripts/`` tells), ``make
coverage`` runs every suite first, with the same lists and checks. Each top-level run and
each unit testbench writes its own data file, and
``scripts/coverage_report.py`` merges them per build. The calendar build takes
``dv/tb``, the book testbench, the calendar array testbench and the calendar
register check, and the ratio build takes ``dv/tb_ratio``, the ratio array
testbench and the ratio register check. Instances of one module are merged,
so a point counts as hit when any instance hit it in any run.

Only files of the build's file list under ``rtl/`` are counted, because
``dv/coverage.vlt`` turns line counting off for ``dv/``. A line point is a
statement block, and a branch point is one arm of an ``if`` or ``case``. The
target is 90% of line points and 90% of branch points in each build, and the
report also gives the figures per unit (the folders of ``rtl/``) and writes
every point not hit to ``build/uncovered-<build>.txt``. A point can
be left out only by a line in ``dv/tests/cases/coverage_exclusions`` with its
reason, and a line there that matches nothing fails the report.

The cover points of the test plan are covergroups in
``dv/tb/rft_tb_cover.svh``, sampled at the ports and at the counter increments
that every unit sends to ``rft_csr``. The report reads their bins from the
data files, since ``get_coverage()`` returns 0 in Verilator, and prints each
bin not hit as a ``HOLE`` line. A hole does not fail ``make coverage``.

.. list-table:: Cover points
   :header-rows: 1

   * - covergroup
     - bins
   * - ``cover_frames``
     - a good frame, a bad frame, a header drop and a malformed frame on each
       of lines A, B and the snapshot line
   * - ``cover_events``
     - every counted event of the classifier, book, recovery, array and
       decision units: applied, shadow, duplicate, ahead, gap, expiry, queue
       overflow per line, ECC corrected and uncorrected, integrity failure,
       rollback, journal full, each snapshot outcome, snapshot with no room,
       pool discard, window drop, job, one and several jobs coalesced in a
       cycle, one and two decisions in a cycle, a dropped decision, retract
       and notification
   * - ``cover_output``
     - each beat type on ``m_axis_dec``, crossed with whether it waited with
       ``tready`` low
   * - ``cover_direction_group``
     - decisions to buy and to sell
   * - ``cover_ladder``
     - each of the eight ladder kinds read, crossed with the valid flag of the
       response
   * - ``cover_registers``
     - writes and reads in every register region (block, sequence view,
       counters, stale map, instruments, spreads, thresholds)

Decisions and retracts
----------------------

The top-level testbench plays order entry. It cancels a received decision
when a retract arrives with the decision's tag for that line and a first
number at or before the decision's number, and the model cancels its own
decisions with its own retracts.

The model takes line messages one at a time in the merge order of the
specification, and it finishes all the work that one classification causes
before it takes the next line message. When an apply leaves a channel's
reorder window holding E, that window drains before any other line message of
any channel is classified. A rollback's redo goes before the drain, and so
does the rollback itself when a line message meets a full journal, because
that message waits for the walk. Jobs run at once at the event end that
queues them. The model therefore passes through exactly the book states that
the specified order produces, one event at a time.

At the end of a test we match the live decisions one to one, in the model's
order for each spread and direction. Every block decision must consume the
next model decision of the same price and quantity, so a decision sent twice
without a retract finds nothing left to match, and so does a decision made
from books that the specified order never produces, unless the model makes
a decision of the same value later on. The block can make fewer decisions
than the model, because it coalesces jobs, drops decisions when its queue is
full and loses a job to an uncorrectable error. Model decisions can then be
skipped, and the check depends on the block's counters at the end. Where
the specification leaves the timing of a window entry free and the decisions
depend on it, the model keeps more than one list, as described under "Window
entries in the model".

.. list-table:: Decision check
   :header-rows: 1

   * - block counters at the end
     - check
   * - no coalesced job, no dropped decision, no uncorrectable ECC error
     - the block's list equals the model's
   * - coalesced jobs or uncorrectable errors, no dropped decision
     - every block decision matches in order, and the last one equals the
       model's last whenever the model's latest job made that decision
   * - dropped decisions
     - every block decision matches in order

The tags of every matched decision are checked against the model's record
of the job's event. For each line the model keeps the last frame from which a
message of that event was applied or buffered while the frame was open. A
job that a rollback holds back keeps the frames of the event that queued it,
including messages that the rollback's forward walk applied again, and a job
queued when a replay makes an instrument valid takes the open frames of the
entries that the replay converted. A
block decision taken from the port no later than two cycles after that
frame's ``tlast`` beat comes from a job that started before the frame's end
took effect, so it must carry that frame's tag for the line. Any other tag
must be zero or name a frame of its line that had a message applied or
buffered while it was open. Because tags are reused, the frame is the latest
one with that tag that started before the model made its decision, or one
that started after that and before the block's decision left.
Whether that frame still had entries in the journal when the job started is
not checked, because the start of a job cannot be seen at the ports. Where
jobs were coalesced, a block decision consumes the next model decision of
equal value whose tags it may carry. Each mismatch prints a ``TAGS`` line
with both decisions and fails the test.

With this check the whole ratio list (73 tests) passes on the current RTL
except ``rollback_overlap`` (see below). A first form of the check, which took
a reused tag to name the newest frame with that tag, failed ``tag_reuse`` in
both builds. There a tag-reuse kill rolls back line A's held frame, and the
decisions of the redone event carry line B's tag 1 of the older frame, which
the frame that is about to take tag 1 again does not own yet. With that form,
47 of the 73 calendar tests ran, and all of them passed except
``tag_reuse``. With the final form, all 73 calendar tests pass.

A bad frame without a retract beat is accepted only in the case that the
interface specification allows under "Retracts under back-pressure". No
decision carrying its tag may have been presented since its frame started,
and an older retract of the same line must have reached the port at or after
the bad end. The retract counter must equal the retract beats seen.

We checked the decision match on a copy of the RTL in which ``rft_dec`` sends
its first decision a second time with a new number. ``startup``,
``book_ops``, ``random 1``, ``fanout3`` and ``stress 1`` then fail with the
one-to-one match and pass with the earlier check by value.

The current RTL is itself a copy that breaks the drain order. After an apply
that closes a gap it classifies up to four waiting line heads of other
channels before the reorder window starts to drain, so a spread with legs on
two channels can be computed from books that the specified order never
holds together. We ran ``rollback_overlap`` on it with the check above in
both builds. The ratio build fails on block decision 588 (spread 7, buy,
price -9, quantity 13, taken at cycle 6910 with tags 0 and 13), for which no
model decision of that value is left, with 2 of the model's 45 decisions for
that spread and direction used. The
calendar build passes, so there the other order made no decision that the
model lacks. The test
stays in the ratio list and in the list of known failures until the RTL
drains first.

The last full run of ``make coverage`` (425 tests, with 72 calendar and 72
ratio top-level runs, all passing but the one known failure) gave these
figures. One line point of the book unit is not hit in either build, the
other line points of both builds are hit once the assertion blocks and the
constant functions of the SECDED code are excluded, and both builds meet the
branch target.

.. list-table:: Branch coverage per unit
   :header-rows: 1

   * - unit
     - calendar build
     - ratio build
   * - rx
     - 105/107 (98.1%)
     - 105/107 (98.1%)
   * - arb
     - 161/169 (95.3%)
     - 160/169 (94.7%)
   * - book
     - 299/310 (96.5%)
     - 292/310 (94.2%)
   * - recov
     - 252/262 (96.2%)
     - 252/262 (96.2%)
   * - syst
     - 96/97 (99.0%)
     - 121/123 (98.4%)
   * - dec
     - 132/134 (98.5%)
     - 133/134 (99.3%)
   * - csr
     - 149/175 (85.1%)
     - 149/175 (85.1%)
   * - common and top
     - 30/30 (100%)
     - 30/30 (100%)
   * - all
     - 1224/1284 (95.3%)
     - 1242/1310 (94.8%)

Ten arms in ``rft_csr`` can never be taken in either build, because they
guard an index past the build's number of channels, instruments or spreads
and the shipped builds have the full numbers. They are not excluded yet.

Three of the four bins that the earlier runs missed were given directed tests,
and two of them can no longer be reached (see below).
``window_drop`` fills the reorder windows of two channels with ahead
messages up to E + 135, so the eight past E + 127 are dropped on each.
``rollback_chain_a`` and ``rollback_chain_b`` stop the classifier for about
1,200 cycles. A frame that holds the second journal entry ends bad and its
rollback walks 251 entries. The held-back messages then refill the journal
behind an open frame on the other line, which is treated as bad when the
journal is full, and that rollback walks all 256 entries. Meanwhile the named
line sends copies of applied messages at line rate. They are below C, so each
is counted as a duplicate on arrival and takes no queue room, and no message
is lost. A line queue overflow now needs about 290 messages at or above C
waiting through two walks, which no test sends, so the two overflow bins are
holes again. Every test compares counters 18 and 19 exactly.

Counters 12 to 15 depend on rollback timing, and the interface specification
bounds them instead ("Counters", N - T to N). The model counts N as it
classifies, and it adds to T every classification of a frame that it kills
and every classification of another frame's entry that a rollback walks back
over. Every test checks counter 12 against that range, and every test except
``start_race`` also checks the sum of 13 and 14 and counter 15. The range is
a single value in a test without bad frames.

``start_race`` starts channel 0 after each reset with both a snapshot of
seven messages and a frame on line A, and it moves the snapshot's ``tlast``
from 12 cycles before the frame's ``tlast`` to 6 cycles after it. Line B
carries the frame again 8 cycles later. The snapshot has S = s - 1, where s
is the frame's lowest sequence, so either start gives the same books,
ladders and decisions, and these are compared with the model. The model
commits a snapshot at its ``tlast`` beat, whereas the block does so only
after checking it, so the frame's last messages are ahead in the block and
applied in the model. For that reason the test leaves counters 13 to 15
out. A probe of the block's start signals prints how often a snapshot start
met a channel that had already started and how often it met a first good
end in the same cycle. On both builds each case occurred once (at 9 and at
10 cycles before), and none of the other snapshot and line tests that were
run with it (``snapshot_cases``, ``snapshot_headers``, ``start_bad_first``,
``snap64``, ``replay256``, ``startup``, ``random_faults``, ``stress``,
``ab_dup``, ``gap_expiry``, ``window_drop``, ``line_rate``, ``fanout3``)
reached either case.

A snapshot frame dropped for lack of room (counter 39) has not been reached.
The same tests send snapshots throughout, and two accepted snapshots wait for
their book slot while windows drain (about 90 and 120 cycles), but the buffer
of 256 did not fill. One rollback stops the snapshot decisions for at most
about 520 cycles, in which the line delivers about 130 messages, and two
rollbacks in a row leave a gap of about 130 cycles in which the buffer
drains. Every test compares counters 29 and 39 exactly.

``squash_room`` fills the decision queue with decisions of a bad frame while
``m_axis_dec_tready`` is low, retracts them, and then sends live decisions,
none of which may be dropped. ``bad_copy_storm`` sends 220 bad frames back to
back on line A, each with a good copy on line B two beats later, and
checks counters 12 to 15 against their bound like every other test.
``queue_drop`` ends a
short frame on line B bad while line A's rollback runs, with B's copy on A
after the bad end, for twelve gaps across the rollback. The block drops some
of B's messages from the line queue and makes 133 applies against the
model's 144, of which 60 are taken back. ``fault_mix`` mixes
every fault type of the specification over 3,000 events under back-pressure
on both output ports. The scoreboard also checks the relations among
counters 33, 35, 36 and 38 and the decision port that hold whatever the
timing.

``rollback_order`` checks two bad ends that wait behind a running rollback.
A frame on line A is held open while ten good frames and then a held frame
on line B fill the journal behind it, about 70 entries. A's frame ends bad,
and while its rollback walks, B's held frame ends bad 30 cycles after A's
``tlast`` beat and A's next frame ends bad 4 cycles after that (12 cycles in
a second round). In the ratio build the first walk takes about 145 cycles,
and the two waiting rollbacks follow it within 7 cycles. Good copies of the three frames follow on the other lines.
The model rolls the frames back in the order in which their bad ends arrive,
and books, ladders, counters, retracts and decisions are compared with it.
Both builds pass on the current RTL, which takes line A's waiting rollback
first. The test cannot tell the two orders apart. A's next frame arrives
while the walk runs, so its messages are still in the line queue at its bad
end and its rollback has no journal entries to undo. No stimulus can give
both waiting frames journal entries. Both would have to be open with
classified messages when the running rollback started, and that rollback
belongs to a third frame, which held one of the two lines before that line's
waiting frame could start. What the test does check is a
bad end that lands in the backward walk, the forward walk that then discards
its entries, three rollbacks in a row, and the redo of B's good frames.

``converted_retire`` lets a replay convert journal entries of an instrument
and then abandons the replay twice, once by a bad end that undoes a
converted entry and once by an integrity failure. Each time a second
snapshot from before the converted entries must replay them, so the tops of
book and the ladders show whether they went to the replay pool.
``squash_good`` alternates bad frames of 6 beats and good frames of 10 beats
on line A, so that bad ends come 16 cycles apart, and the last pairs run with
``m_axis_dec_tready`` low. Every decision of the good frames must be sent.

After a journal-full kill the number of spread jobs depends on where the kill
lands in the line queues, and the model classifies each message on arrival,
so its kill can land elsewhere. In a test where counter 24 is nonzero the
decision check therefore accepts a block decision equal to the last one
matched for its spread and direction as a repeat, prints it as ``REPEAT`` and
counts it. In every other test a repeat fails.

.. list-table:: Cover point holes
   :header-rows: 1

   * - build
     - bins not hit
   * - calendar (92 of 95 hit)
     - queue overflow on lines A and B, and a snapshot frame with no room
   * - ratio (88 of 91 hit, 4 excluded)
     - the same three as the calendar build

Decision latency
----------------

The testbench keeps a record of every event, with its cycle 0 (the cycle in
which the beat carrying the last byte of its end-of-event message was
accepted), the spreads that its messages touched, whether the test had set
strict timing, and the first cycle from then on in which
``m_axis_dec_tready`` was low. Tests set strict timing around frames that
they space out, so that every frame finds the array idle. At the end of the
test, and at every reset, the events are matched with the decisions. A
model decision belongs
to the events of its spread that ended in the cycle in which the model made
it, and each block decision takes, in order, the oldest model decision of
its spread, direction and value that was made before it and is not taken
yet. Only the decisions of strict-timing events take part in this match,
so the decision of an earlier job cannot stand in for a late one.

Every strict-timing event that the model answers and for which
``m_axis_dec_tready`` stays high up to the bound must then have its first
decision beat within 20 cycles of cycle 0 (24 in the ratio build). An
event whose decision comes later, or never, fails the test, however long
the delay. The figure line gives the worst of these first decisions and
the number of events checked (``first_decision=14 (21 events)``). Another
match, over all events, gives the worst latency of every decision that came
within 100 cycles of its event, and that window limits only the figure.
``fanout3`` and ``ratio_latency`` also check each decision of their
events, and ``bad_end_offset`` checks the first decision of each offset
event with ``check_first_decision``.

Latency after a reset
---------------------

``reset_mid`` sends twelve events while ``m_axis_dec_tready`` and the ladder
response ready are low 60% of the time, resets the block 150 cycles later and
checks that every register and ladder is back at its reset value. It then
configures the block again and sends eight events 60 cycles apart. Its figure
line used to give 23 cycles (28 in the ratio build) for the worst first
decision, and that was taken to be a latency of the events after the reset.

We traced that figure with a copy of the testbench which records in every
cycle the scheduler's ready bitmap, the spread it issues and the cause that
queued it (event end, table write, stale change or requeue), the valid stages
of the job pipeline and of the array, the head and tail, and the output
handshake. The copy dumps this record for every first decision that comes
within two cycles of the bound or later, and it prints every issue with its
cause.

In the calendar build the 23 cycles belong to the second event of the test,
which is before the reset. Its last byte was accepted at cycle 1780, and
spread 3 was ready and issued at 1784. Its head reached ``rft_dec`` at 1791,
seven cycles after the issue as the array's depth gives. The decision then
waited in the decision queue while order entry held ``tready`` low, and it
left at 1803. When the last byte arrived, the array held only the jobs of
spreads 7, 0 and 2, issued at 1761 to 1763 for the event before. In the ratio
build the 28 cycles belong to the first event (last byte at 1757). Spread 7
issued at 1761 into an empty array, its decision reached the output register
at 1772, and ``tready`` held it there until 1785. The last republication
before that event had issued at 1536.

After the reset, the last republication (after a snapshot) issued at 4033 in
both builds, and the first measured event ended at 4229 (4230 in the ratio
build). Every first decision after the reset left 14 cycles after its last
byte (16 in the ratio build). So both figures came from back-pressure, which the bound excludes.
No republication was in the array, and there is no latency fault in the RTL.

The test now starts its figures again at the reset and enforces the decision
and ladder bounds on the eight events after it, as the other directed tests
do. These events follow ``start_books``, which returns only after 150 cycles
without a beat on the lines or on the output ports. That is well past the 48
cycles in which a recomputed ladder must be published, so the republications
that the table writes and snapshots queued have left the array. With this
change ``reset_mid 1`` passes on both builds (``make -C dv/tb run`` with
``rtl/rft_calendar.f`` and with ``rtl/rft_ratio.f``). Its figure line gives 14
cycles for the first decision and 35 for the ladder in the calendar build, and
16 and 36 in the ratio build.

Register tables
---------------

The instrument, spread and threshold tables are kept in the units that read
them, and rft_csr reaches them through one table access port. The
specification gives their rules: one table access at a time, a write answered
once the table holds it, a waiting write ahead of a waiting read, every table
access answered at most 9 cycles after its last handshake, and a job that
keeps the definition and thresholds in force when it started. A write to
``SPREAD[s]`` republishes an enabled spread, and the read port checks a row
against the instruments of the definition that its job used. A write that
changes the enable or the channel of an instrument, in either direction, makes
it stale.

The model applies a register write when the testbench sees its response. It
runs the republication of a spread at once unless the spread waits in an
event mask, and it keeps with every published row the legs, ratios and listed
spread that it was computed from. An instrument whose enable or channel a
write changes goes stale, and F of the channel that it has after the write
rises to C - 1 if that channel has started. This holds for an instrument that
is already stale or disabled too, because the specification makes no exception
for it (``table_order`` disables one such instrument on channel 3). So an
instrument enabled again, on its old channel or another, refuses every
snapshot older than the messages that it missed while disabled. A write that
leaves both fields as they were changes nothing. The model replays at once, so
it never has a replay to abandon.

A monitor in the testbench times every access to addresses 0x0400 to 0x1FFF
in the tests below, from the later of the address and data handshakes (the
address handshake of a read) to ``bvalid`` or ``rvalid``, fails any access
over 9 cycles and prints the worst on a ``LATENCY`` line.

.. list-table:: Register table tests
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``table_order``
     - a write and then a read of a table presented while ``rst_n`` rises,
       each accepted one cycle after the release. Then, with the block
       running, a read-back of every word of every table entry against the
       model, a buy limit of spread 5 written while jobs of channel 0 run and
       followed by events of spread 5, spread 6 redefined to legs 5 and 9
       with both sides disabled during traffic on channels 0 and 3,
       back-to-back writes to one entry with byte strobes and to the three
       tables, and a table write and read presented in the same cycle (the
       read must return the written value), both idle and under traffic
   * - ``redefine_stale``
     - spread 1 is disabled and moved from legs 1 and 3 to legs 5 and 7, and
       leg 3 then takes a double-bit error in its master row, found by its
       own update. Every kind of spread 1's row must keep its version and
       read invalid, as the model says, until the spread is enabled again,
       and the republished row must then match the model
   * - ``inst_disable``
     - instrument 5 (a leg of spreads 3, 6 and 7) is disabled during traffic
       on channels 0 and 2 and enabled again, and instrument 9 is moved from
       channel 2 to channel 3 during traffic on channels 0 and 1. Books,
       stale bits, sequence registers and ladders are compared with the
       model after each write, after events on the affected channels and
       after the snapshots that recover them
   * - ``inst_reenable``
     - instrument 5 is disabled on channel 1 and misses two messages there,
       which are malformed and end in a gap expiry. After channel 1 has moved
       on, it is enabled on channel 1 again. Instrument 9 first buffers
       messages on channel 2, moves to channel 3, is recovered there, is
       disabled and misses messages in the same way, and is then enabled on
       channel 2 after channel 2 has moved on. In both cases F must be C - 1
       after the enable, a snapshot at F - 1 must be refused and counted in
       counter 26, and a snapshot at F of the book at the enable must be
       accepted and replay the events buffered after it. Books, stale bits,
       sequence registers, ladders, counters and decisions are compared with
       the model after every step
   * - ``table_readback_load``
     - the ``fanout16`` spreads and back-to-back frames on both lines, in
       three rounds, with threshold, definition and instrument words read
       back against the model throughout and a buy side disabled in each
       round

A table write that meets a job of its own spread is left out on purpose,
because the specification leaves its order free. Instead the threshold and
definition writes under traffic are made while jobs of other spreads use the
table port, and the spread's own events follow the response. The same holds
for an instrument write. A job queued by an event that ended just before the
write can start after it and find the instrument stale, and the model, which
runs every job at its event's end, cannot tell. So the traffic in
``inst_disable`` around each write stays on instruments that share no spread
with the written one (1 to 3 on channel 0, 10 and 11 on channel 2, 6 and 7 on
channel 1). After the move, channel 2 carries no messages of instrument 9,
because they would be malformed there.

Earlier, ``threshold_regs`` passed with seed 1 on both builds and
``ratio_zero`` on the ratio build, and so did the whole calendar list (77 of
77) and the whole ratio list (77 of 77), so the known failures list is empty.
Those runs came before the instrument table copies moved into
``rft_inst_table``, before the rule below changed in the RTL and the model,
and before ``inst_reenable`` joined both lists. Neither they nor the full
lists have been run again on the current RTL.

``inst_reenable`` was written for the rule that any change of the enable or
the channel raises F. We first ran it with seed 1 on both builds of commit
626c1c4, which comes before that change and before the move to
``rft_inst_table``, and which raised F only when an enabled instrument was
disabled or moved. It fails there on both builds, first with F of channel 1
at 2016 where the model has 2025 right after instrument 5 is enabled again,
and then with the snapshot at F - 1 accepted instead of refused. The
testbench prints only the first 20 errors, so we ran the calendar build once
more on a copy with that limit raised. Instrument 9 then fails in the same
way on channel 2 (F at 2999, model 3021), so the second case catches the old
behaviour as well.

On the integrated RTL, with the changed model and the AXI4-Lite outputs of
``rft_csr`` registered, the five tests in the table above, ``threshold_regs``,
``startup``, ``first_cycle`` and ``reset_mid`` were run with seed 1 on both
builds, and all of them pass. Every table access was answered within 7
cycles in ``table_order`` (4,738 measured) and within 4 cycles in the other
four table tests. Before the outputs were registered the figures were 6 and
3 cycles.

The journal scan of a replay converts only the buffered entries that were
classified on the instrument's channel at the replay's start, like the pool
walk. The book unit test ``journal_replay_channel`` buffers six quantity
changes of instrument 3 in one open frame, two of them classified on channel
1 and four on channel 3, and replays on channel 3. The book must take exactly
the four channel 3 entries, in order, its rows must match the testbench's
model, and after a good end the two channel 1 entries and the entry at S must
go to the pool. On a copy of the RTL without the channel condition in the
scan, the new assertion in ``rft_book_journal_scan`` fails in this test, and
with that assertion also removed the test fails on its own check (6 entries
converted, 4 expected).

The reduced build (``rtl/rft_reduced.f``, with 16 instruments, 4 levels and 8
spreads) runs ``dv/tests/cases/reduced.list``, and all five tests pass. The
generator keeps its books within the configured levels, and ``book_ops``
takes its levels from the configuration, which gives exactly the old stimulus
on the shipped builds. The register table tests were not run on the reduced
build.

Rollback timing
---------------

The spread scheduler, the classifier and the book meet at a rollback. No job
may issue while a rollback runs, a job takes its tags and thresholds when it
issues, the journal must not take a new entry while the walk runs, and the
redo must start only once the walk back is done. These tests place bad ends at
chosen cycles against event ends, the other line's messages, table writes and
``m_axis_dec_tready``, and every expectation comes from the model through the
usual end-of-test checks. Each round also compares every ladder with the
model, and with ``tready`` held high each bad end must give its retract within
4 cycles of its ``tlast`` beat. Timed probe events after a quiet period
enforce the decision and ladder bounds with the array idle.

.. list-table:: Rollback timing tests
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``bad_end_offset``
     - a bad end on either line at E - 6 to E + 28, where E is an event end
       on the other line, with leg changes of a third channel every four
       cycles from E + 10. The bad frame either applies a spoiled change of
       its own channel four beats before its end or applies the event's first
       message at E - 12, so that the event is classified again in the redo
   * - ``bad_end_pair``
     - bad ends on both lines 0 to 10 cycles apart, either line first, each
       after a spoiled leg change that ends an event and queues jobs
   * - ``threshold_rollback``
     - a threshold or spread write whose response lands inside a rollback
       over 6 to 30 journal entries or just after it, then an event of that
       spread, and threshold writes while ``tready`` holds the decisions of an
       earlier job. The spread's last decision on each side must be the model's
   * - ``rollback_tready``
     - bad ends with spoiled event ends and redone copies, and in every third
       round a second bad end on the other line, while ``tready`` follows one
       of five patterns
   * - ``staged_redo``
     - line B's frame of three sequences ends bad and its next frame of 6 to
       16 follows back to back and ends good, while line A sends the good
       copy of the three 20 to 50 cycles behind and then a copy of the rest
       with other quantities that ends bad. E, C, the gap timer, the stale
       bits and the tops of book of the channel are checked after every round

A job that a rollback holds back is where the block and the model differ most
in timing. A job uses the thresholds and the definition in force when it
starts, but the model runs every job at the end of its event, and it runs the
jobs that a rollback holds back in the cycle of the bad end. So a write whose
response comes between an event end and the start of that event's job would
give the model the old value and the block the new one. ``threshold_rollback``
therefore writes only to a spread that has no job in flight and shares no
instrument with the bad frame, so that no rollback queues it again. What it
checks is the rule that the specification fixes, that every job of an event
that ends after the response uses the new value, also when that job has to
wait for the rollback. A status read after each write and at each event end
shows whether the rollback was still running.

Each test prints figure lines. ``TIMING`` gives the worst first decision of
the events checked against the bound and the worst retract. ``OFFSET`` gives,
for every offset of ``bad_end_offset``, the cycles from E to the first
decision and to the first status read that showed the rollback, and ``TABLE``
counts the writes answered and the events ended while ``STATUS`` showed a
rollback.

The first run of ``rollback_tready 1`` on the ratio build failed on a sell
decision of spread 5 (price -12, quantity 27) that the model never made. Line
B's frame of channel 3 had applied sequences 4075 and 4076 and ended bad in
the cycle in which line A's copy delivered 4077 and ended good. By the
specification 4077 is classified after the rollback, so the block redid 4075
and 4076, ran spread 5 on those books, and then applied 4077 and ran it again
(quantity 37). The testbench had handed line A's good end to the model first,
and the model classifies its pending messages at a good end, so it applied
4077 before the rollback. The testbench now hands the bad ends of lines A and
B to the model before the good ends of the same cycle.

With that order all four tests pass with seed 1 on both builds, and
``bad_end_pair`` and ``rollback_tready`` on the reduced build (``make -C
dv/tb run`` with each build's file list and a list of these tests, RTL of
3bd5a79). So do the whole calendar and ratio lists with the new order, 82
tests each. With ``tready`` high every bad end gave its retract within the
bound (320 bad ends in each build). The worst was 4 cycles in
``bad_end_pair``, once its rounds also ended both lines bad in the same cycle,
and 3 cycles before that and in the other tests. Every event checked against
the decision bound gave its first decision within 14 cycles (16 in the ratio
build). Seeds 2 and 3 of the four tests pass on both builds as well.

After the merge of 5817ff6, in which ``rft_syst`` picks the next spread
without the rollback state and registers its issue pulse to ``rft_dec``
(7617959), the four tests pass again with seed 1 on both builds, with the same
worst retract and first decision, and the two of the reduced list pass on the
reduced build. No change to the arbiter's signals to the
book had reached the integration branch by then.

The ``OFFSET`` lines show where the bad end starts to hold the event's jobs
back. In the plain form the first decision leaves after 14 cycles (16) once
the bad end comes at E + 5 or later, or at E + 4 when line B ends bad. At E +
4 the spoiled change and the event's last message complete in the same cycle,
and line A's goes first. For earlier bad ends the jobs wait for the rollback
or are squashed and made again, and the first decision leaves 25 to 35 cycles
after E. In the redo form the event's decisions carry the bad frame's tag. With
the bad end up to E + 11 (E + 13 in the ratio build) its verdict comes before
the first decision would reach the port, so they are squashed and the first
decision follows the rollback, 27 to 51 cycles after E. From E + 12 (E + 14)
the first decision leaves at 14 cycles (16) and is retracted.

Staged messages and events of several messages
-----------------------------------------------

Two cases were missed by the tests above, and these tests send them.

.. list-table:: Tests of staged messages and line-rate events
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``staged_redo``
     - see "Rollback timing". The first round is the plain case, E = C = 1001,
       ``DURATION_LIMIT`` 4000, ``GAP_TIMEOUT`` 100000, line A 38 cycles
       behind with 12 messages, then every offset from 20 to 50 with every
       count from 6 to 16
   * - ``staged_redo_plain``
     - the first round of ``staged_redo`` alone, followed by the usual
       end-of-test checks, so that its decision match sees that round and
       nothing else
   * - ``line_rate_events``
     - two channels of 12 instruments, spreads on legs (j, j + 1) and (j,
       j + 4) for every third j, thresholds enabled, and the same frames on
       both lines back to back for 5,000 cycles, each of 1 to 46 changes of
       levels below 10 on one channel, with the end-of-event flag on about one
       message in four and on every frame's last. Counters 18, 19 and 34 must
       stay 0, and the ``COALESCED`` line gives the jobs and the coalesced ones
   * - ``bad_both_long``
     - 2,000 frames of 1 to 16 messages on both lines, a quarter ending bad on
       line A and a quarter on line B with the other copy good, while line A's
       lag behind line B drifts between -60 and 60 cycles. The sequence
       registers are compared with the model every 100 frames
   * - ``staged_dup_latency``
     - line B's good frame on channel 0 carries E + 1 to E + n and holds its
       last beat back for 400 cycles, while line A's copy of E to E + n is
       applied and ends good long before, so that B's staged copies are below
       C when they come back. A one-message event of line A on channel 1 ends
       2 to 10 cycles after B's ``tlast`` beat with the array idle, and its
       first decision must come within 20 cycles (24). Rounds with n = 4, 20,
       31 and 42, and a shadow form in which A's frame ends good just after
       B's, each checking E, C, the books and staleness against the model
   * - ``bad_end_burst``
     - line A's frame of 24 messages ends bad, and during its rollback line B
       ends one to four one-message frames bad, 11 cycles apart. Sixteen
       rounds send 56 bad ends. Counter 23 must rise by the number of bad
       ends, every retract must leave within 4 cycles, and E, C and the books
       must equal the model's

In ``staged_redo`` line B's second frame is classified while the rollback of
its first frame has left E at that frame's first sequence, so its messages
are staged as ahead. When line A is close enough behind, A's copies of the
first sequences of that frame are applied before B's frame ends good, and E
has passed them when B's staged copies enter the window. The model then
classifies them again, as shadows, and A's bad end redoes them. Each round
checks the model against the generator's books and sequence before it checks
the block against the model, and the model's self-check has the same case
with four messages. None of the existing random tests ends frames
bad on both lines with this timing. ``fault_mix`` ends frames bad on either
line, but one at a time with the good copy on the other line, and
``random_faults``, ``random_long`` and ``stress_long`` end them bad on line A
only, which is why ``bad_both_long`` was added.

The three tests were first run on cb0a72f, the RTL before the mend, with seed
1 on both builds and the model that classifies staged messages again. All
three fail in both builds:

.. list-table:: Runs on cb0a72f
   :header-rows: 1

   * - test
     - first failure (both builds)
     - figures
   * - ``staged_redo``
     - ``offset 38, 12 messages, E 1001: SEQ_EXPECTED 1004, expected 1016``
     - in the plain case ``SEQ_COMMIT`` also stays at 1004, the gap timer
       runs and two tops of book differ. 214 of the 342 rounds fail in each
       build, from all eleven counts at offset 20 down to the three counts
       from 14 at offset 50. The model agrees with the generator in every
       round
   * - ``line_rate_events``
     - ``counter 34 is 19 at line rate``
     - 19 of 1,052 jobs coalesced in each build (48 frames, 1,203 messages).
       No message is lost, and ladders, books, sequences and the other
       counters match the model
   * - ``bad_both_long``
     - calendar: ``channel 1 sequence register 0 is 3155, model 3282``,
       first seen after frame 599. Ratio: ``channel 2 sequence register 0 is
       3421, model 3708``, after frame 299
     - 475 frames ended bad on line A and 513 on line B (calendar). E of the
       channel stops, and the gap expiries that follow raise F and R where
       the model has none

With the window insert that sends a staged entry that E has reached back to
the classifier (commit 5d9169a, seed 1), the sequence checks of both tests
pass in both builds. All 342 rounds of ``staged_redo`` end with the model's E,
C, gap timer, stale map and tops of book, and every check of
``bad_both_long`` finds the model's sequence registers. Both still fail the
final decision match:

.. list-table:: Runs on 5d9169a
   :header-rows: 1

   * - test
     - calendar build
     - ratio build
   * - ``staged_redo``
     - ``decision 254 tags: line A tag 18, while the open frame of tag 22
       that delivered its event had not ended`` (15 errors)
     - ``decision 538 tags: line A tag 0, while the open frame of tag 38
       that delivered its event had not ended`` (11 errors)
   * - ``bad_both_long``
     - ``decision 9651 tags: line A tag 0, while the open frame of tag 84
       that delivered its event had not ended`` (75 errors)
     - ``decision 7514 (spread 0 dir 0 price -26 qty 16) has no model
       decision left to match, 462 of 1274 used`` (40 errors)

In the ``staged_redo`` round at E = 1071 (offset 20, 11 messages) line B's
frame ends good at cycle 4856 with 1074 to 1084 staged, line A's copies have
taken E to 1080, and line A's frame ends bad at 4876. B's staged entries go
back to the classifier at about one every three cycles, so 1080 to 1084 are
still outside the journal when A's bad end comes. The rollback redoes the
part that is in, the jobs it held issue on those books (decisions 206 to
213, with spread 1 buy -22 x 10 and spread 2 sell -33 x 10, which the model
never makes), and the rest of B's frame then makes a second set of jobs
(214 to 221) equal to the model's one set. The model classifies a good
frame's staged messages all at once at its end.

Two trials for the remaining cases were made on branches and are not in the
RTL. A hold of each spread job while its channel still had staged messages
on their way back to the classifier brought ``staged_redo`` to 12 decision
errors (calendar) and 7 (ratio), because an entry already inside the drain
path could queue a spread again once the hold had dropped. A classifier hold
that keeps an apply on ``cls`` while a spread of its instrument is queued and
not started, for at most three spreads per instrument, brought
``line_rate_events`` to 0 of 1,071 jobs coalesced in both builds, but with
it ``bad_both_long`` failed its sequence check in the calendar build
(``channel 2 sequence register 0 is 4123, model 4233``) and stopped on the
assertion ``bad_end_kept`` in the ratio build. A probe of the calendar case
showed a line A message of a frame that had already ended good classified
as ahead in the cycle in which line A's next frame ended bad. The staging
FIFO's discard for that bad end blocked the push, so sequence 4123 was lost
and the channel waited there until its gap expired. Without the hold the
classifier never lags a whole frame behind, and no test reaches that cycle.

That staging fault (DR-37) and the lost third bad end (DR-41) are mended, and
the classifier hold is now in the RTL. The tests of the two other faults
were first run on 56c409c, seed 1:

.. list-table:: Runs on 56c409c and on 688f990
   :header-rows: 1

   * - test
     - 56c409c
     - 688f990
   * - ``staged_dup_latency``
     - fails in both builds. With 42 staged copies and the event 3 cycles
       after B's ``tlast`` beat the first decision leaves after 96 cycles
       (98 ratio), and the worst for n = 4, 20, 31 and 42 is 21, 53, 75 and
       97 cycles (23, 55, 77 and 99)
     - passes in both builds, first decision after 14 cycles (16) in every
       one of the 49 rounds
   * - ``bad_end_burst``
     - stops in both builds on the assertion ``bad_end_kept`` at the third
       bad end of line B in one burst (cycle 5004, 5010 ratio). With the
       assertions off, counter 23 counts 44 of 56 bad ends
     - passes in both builds, 56 of 56 bad ends counted and rolled back,
       retracts within 3 cycles
   * - ``rft_book`` unit test ``bad_burst``
     - fails on ``bad_end_kept`` in its second round, and 44 of 56 rollbacks
       start
     - passes, with every rollback started in order
   * - ``line_rate_events``
     - 19 of 1,052 jobs coalesced in both builds
     - 0 of 1,071 jobs coalesced in both builds, no message lost

Window entries in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model used to take a good frame's staged messages all at once at the
frame's end, so a bad end of the other line could never meet them on their
way back to the classifier. It now lets them enter the window one at a time,
at the times given under "Counters" in the interface specification. Model
time is the block's classifier cycle less 3, which is the time base of the
line messages, so an entry at model time d is classified together with the
line messages completed in cycle d, after them.

.. list-table:: Window entry in the model
   :header-rows: 1

   * - rule
     - model
   * - first possible cycle
     - 4 cycles after the frame's ``tlast`` beat, or 3 after the message's
       own classification if that is later
   * - spacing
     - one entry per cycle for both lines together, the lines taking turns,
       and two cycles after an entry that went back to the classifier
   * - back to the classifier
     - when E had reached the entry two cycles before. Otherwise the entry
       goes into the window, and a drain takes it at once if E has reached it
   * - below C
     - an entry that goes back with s < C is counted as a duplicate as it
       enters, takes no journal entry and no classifier turn, so the next
       entry can follow in the next cycle
   * - shadow (C <= s < E)
     - classified at entry, and in a second world after the line messages
       of the following cycles (see below)
   * - bad end
     - entries that have not entered wait out the rollback and enter right
       after it, before the waiting line messages
   * - gap expiry
     - the channel's waiting entries are discarded with its staged messages
   * - first good frame of a channel
     - starts the channel and is taken at once, as before

We read the spacing of entries that go back to the classifier as exactly
two cycles, because the specification allows at most one per two cycles
and says that each entry waiting ahead adds one or two cycles. Three things
are left free. An entry sees the classifications of two or more cycles
before it, so for a change of E in the last two cycles the entry may go back
or go into the window. Both give the same class, and the model takes the
window, which lets a frame whose entries E keeps pace with drain at one per
cycle. Without this, ``bad_both_long`` staged line A's next frame where the
block applied it, and every decision of that frame failed its tag check.

The second is an entry classified in the cycle of a bad verdict, which may go
before or after the rollback, as a line message completed in the cycle
before a bad ``tlast`` beat may. The two orders can give different
decisions, because the jobs held by the rollback run on the books with or
without that entry, so the model follows both. It takes the entry before the
rollback and keeps a copy of itself without it. If a bad end then rolls
back, the copy becomes a world that takes every later input. Once the
world's books, stale map, sequences, event state, journal, window and
published tags equal the model's, its decisions since the fork become an
option of a choice and the world is dropped. Retracts up to the merge are
applied in the world, and a later retract cancels an option's decision whose
tag names the retracted frame.

The third is the place of a shadow entry among the line messages. A shadow
holds no line back, so line messages of later cycles may be classified
ahead of it, and a line copy of the same sequence then comes first in the
journal and is the one that a rollback's forward walk applies. The model
classifies the shadow at once. When the entry comes in the last cycle that
the model has been told about and no choice is open, it also forks a world
that holds the shadow back until the first cycle without a line message,
or until the next entry or bad end if that comes first. The world is
merged like the others and its decisions become an option. Places in
between, behind some of those line messages but not all, are not followed,
and neither is a shadow entry that comes while a choice is open. Such a
case can fail the decision check where the block is right, but it cannot
make a wrong decision pass.

The decision check takes, one choice after the other, the option (the
model's own included) that leaves the fewest errors, and then matches as
before and reports that match. Because the error count stops at the first
unmatched decision of each spread and direction, a tie goes to the option
under which more block decisions match before any error. The block's decisions must therefore be those
of one allowed timing at every choice. A decision that no allowed timing
makes still fails, and so does a decision sent twice: with
``+DOUBLE_DECISION=n`` the testbench hands decision n to the check twice, as
a faulty ``rft_dec`` would send it, and ``startup``, ``book_ops``,
``random``, ``fanout3``, ``stress`` and ``staged_redo_plain`` then fail
their decision match (calendar build, seed 1). A second tie that comes while
a choice is open is followed on the model's own timing only, and a world
that has not merged after 20,000 cycles is merged anyway. The ``CHOICES``
line of a test gives the number of choices, how many took another option
and how many were merged by time.

``staged_redo_plain`` passes with seed 1 on both builds of the current RTL.
On cb0a72f, with this testbench and model copied into a detached worktree, it
fails on both builds with ``SEQ_EXPECTED 1004, expected 1016`` (23 errors in
the calendar build and 37 in the ratio build), followed by ``SEQ_COMMIT``,
the gap timer, two tops of book and the ladders.

The staged-message tests were run with seed 1 on the RTL of the integration
branch (window mend, waiting bad ends and the staged duplicate change
merged). ``staged_redo_plain``, ``staged_open_bad``, ``staged_lag_bad``,
``staged_dup_latency``, ``bad_end_burst``, ``ab_dup``, ``startup`` and
``random`` pass on both builds. Two tests still fail:

.. list-table:: Failing staged-message tests, seed 1
   :header-rows: 1

   * - test
     - calendar build
     - ratio build
   * - ``staged_redo``
     - 13 errors, 105 choices, 2 taken from another option. First by
       number: ``decision 420 (spread 2 dir 0 price -25 qty 4) has no model
       decision left to match``
     - 10 errors, 105 choices, 3 taken from another option. First by
       number: ``decision 217 (spread 2 dir 1 price -30 qty 5) has no model
       decision left to match``
   * - ``bad_both_long``
     - 66 errors, 18 choices, none taken. First by number: ``decision 513
       tags: line B tag 30, while the open frame of tag 33 that delivered
       its event had not ended``
     - 73 errors, 26 choices, none taken. First by number: the same
       decision 513 as in the calendar build, then 613 and 2898

With the previous model the calendar build gave the same 13 and 66 errors
on this RTL. Without the tie rule of the decision check the ratio build gave
10 and 73 as well. The held shadows change no decision of either test, and
the tie rule moves the spread 7 errors of ``staged_redo`` from the rounds at
E = 1071 and 1085 to later ones. Both tests run about four
times longer than before (about 300 s each) because of the extra worlds.

In the round at E = 1071 the block now makes spreads 7, 1, 2, 7 and 0 after
A's rollback (decisions 214 to 223), and we take this as allowed. B's
entries of 1083 (instrument 0) and 1084 (instrument 2) enter after the
rollback, and a held job of a spread that uses one of them may start before
they are classified, in which case the spread gets a second job at 1084's
event end. The option
that takes 1083 after the rollback has two jobs of spreads 0, 2 and 7, and
no error is left in that round once the check may skip the model's second
jobs of 0 and 2 as coalesced.

In the round at E = 1151 (B's good end at 7429, A's bad end at 7449) the
block runs spread 2 twice on the same books after the rollback (decisions
412 and 420, buy -25 x 4 and sell -38 x 5), and the model once. Spread 2
uses instruments 0 and 3, which no entry touches before 1165, and its
job on the books after 1165 to 1168 is a separate one (decision 426). We
find no allowed timing with a second job of spread 2 before 1165, since the
retracted tag's requeue and the spreads marked by the undo are coalesced
while the rollback runs. The later errors of the test were not examined one
by one.

In the ratio build the first error is in the round at E = 1071 (B's good
end at 4892, A's bad end at 4912). After the rollback the block runs spread
2 (sell -30 x 5) and spread 1 (sell -20 x 13) on books without B's 1084,
and then 2, 7, 0 and 1 on the final books (decisions 216 to 227). The model
runs 0, 1, 2 and 7 once, on the books after 1084, in both timings of 1083.
B's entries of 1074 to 1082 must enter at two cycles each from 4893, so
they are in before A's verdict, and the rollback ends inside the event
that 1082 and 1083 (no end-of-event flag) leave open. Every held spread
then goes back to the event mask and waits for 1084. Jobs before 1084 need
1082 to enter after the rollback, which is slower than the specification
allows, or a held job to start while the channel is inside an event.

In ``bad_both_long`` the block runs spreads 7 and 2 once more than the model
between 3425 and 3457 (decisions 490 to 513, tags 32/30), with the same
values, and the tag failure at decision 513 and the missing match at 613
follow from it. The model queues spreads 0 and 1 at the end of line B's
event of 1121 and 1122 (instruments 2 and 1), while the block also runs 7
and 2 at that point. Neither spread uses those instruments, and we have
not found the source of the extra jobs.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof below at the small size (3 levels,
4 instruments, 2 spreads and one or two channels), then the unit testbenches
of rft_book and rft_syst and nine top-level tests with the same properties
bound in as concurrent SVA. The runs go in parallel, longest first, as many
at a time as ``JOBS`` (``FORMAL_JOBS`` overrides it). An smtbmc proof counts as two
cores because it runs its base case and its induction side by side, and so does
a Verilator build. Every proof has a time limit in its ``.sby`` file, and a
proof that reaches it fails, as does one that ends undecided. The script prints
one ``PASS`` or ``FAIL`` line per run with the engine, the depth and the time,
then a final count with the wall time, and it fails if any run fails. Each
proof lives in its own folder under ``formal/`` with a harness, a checker and a
``.sby`` file, and its output goes to ``build/formal/``.

Yosys reads only single-expression assertions, so every property is written
once in a checker module, as an immediate assertion under ``FORMAL`` and as a
concurrent assertion with ``|->`` for Verilator. The checkers sit outside the
RTL and are attached with ``bind`` (``formal/bind/``) for simulation. The
ladder order rules live in one package, ``formal/common/rft_order_check_pkg.sv``,
which both ladder checkers import.

.. list-table:: Proofs
   :header-rows: 1

   * - proof
     - what it covers
     - engine and depth
     - what it leaves out
   * - book_ops
     - rft_book_ops on a 3-level bid or ask side, with all 32-bit prices and
       quantities free. For every well-formed row and every add, change and
       delete, the integrity check passes exactly when the book operations
       table allows the operation. A passing operation gives the row that the
       table describes, and that row is ordered with positive quantities
       above its empty levels. Undoing it with the saved word restores the
       row exactly.
     - smtbmc yices, combinational, so k-induction at depth 1 is complete
     - Rows that are not well formed, the pipeline and forwarding in rft_book,
       and the journal walk that chooses which word to undo.
   * - secded
     - rft_secded_enc and rft_secded_dec with free data. A clean word decodes
       unchanged with no flag, every single flipped bit of the 72 is corrected
       and flagged as corrected, and every pair of distinct flipped bits is
       flagged uncorrectable.
     - smtbmc bitwuzla, combinational, k-induction at depth 1
     - Three or more flipped bits, which the code cannot detect reliably.
   * - syst_walk (four tasks)
     - rft_syst_walk feeding rft_syst_merge at 3 levels, the calendar form
       (two legs, 32-bit prices, leg 1 negated) and the ratio form (three legs,
       any set of active legs), bid and ask. Whenever every input ladder has
       been ordered on one side with positive quantities above its empty
       levels for a whole window of ten cycles, the implied ladder and the
       consolidated ladder are strictly ordered on that side with positive
       quantities above their empty levels. The pipeline starts from any
       state after reset, and every other input is free.
     - smtbmc bitwuzla, k-induction at depth 4 with helper assertions
     - Ladder contents (quantities and prices against the enumeration rule),
       the normalisation in the ratio build, and the job scheduling around
       the array. The ratio tasks take 16-bit leg prices instead of 36.
   * - syst_stale (calendar and ratio)
     - The whole of rft_syst with every input free and reset at any time. A
       ladder that leaves the tail marked valid uses no instrument that was
       stale in the cycle before its job issued or in the cycle its rows
       reached the first cell. The instruments are the used legs (ratio not 0
       in the ratio build), with the listed spread for a consolidated ladder,
       and the listed spread and the other leg for an implied-out ladder. A
       spread without a used leg has no valid ladder, the ratio build marks no
       implied-out ladder valid, and every issued job leaves the tail exactly
       once at its fixed latency, with the definition that was in force when
       it issued.
     - smtbmc yices, k-induction at depth 20
     - The other validity rules (listed enable, kill on an uncorrectable row),
       that a ladder is valid whenever it may be, and the stale check of the
       ladder read port.
   * - rx_ports
     - rft_rx as a market-data and as a snapshot receiver, every input free
       and reset at any time. ``s_axis_tready`` is low in reset and high from
       the first clock edge after it.
     - abc pdr, unbounded
     - Everything behind the input register.
   * - csr_axil
     - rft_csr's AXI4-Lite port with every input free and reset asserted at
       any time. No ready or response valid is high in reset, a write or read
       response is held with a stable payload until it is taken, and no
       response is given without an accepted request.
     - abc pdr, unbounded
     - Register contents and side effects, and the top-of-book path beyond its
       handshake.
   * - arb_order
     - rft_arb with one channel, 4-bit sequences and every input free apart
       from its channel, so sequences wrap many times within the proof. Every
       applied message that leaves on cls has the sequence after the previous
       applied one of its channel. The chain restarts at reset, a rewind, a
       snapshot start or an expiry, and in the cycle after one, because a
       message classified in that cycle saw the old E.
     - abc pdr, unbounded
     - More than one channel, the classes other than apply, and the value of E
       after a rewind or expiry (arb_journal checks the rewind).
   * - arb_journal (order and reach)
     - rft_arb with the undo journal of rft_book and both frame kills, one
       channel, 4-bit sequences, 3-bit tags and a journal of 4 entries. Lines
       A and B open, fill and end frames with free contents and verdicts, so
       A/B duplicates, shadows, journal-full and tag-reuse kills and
       rollbacks with redo all occur. The applies taken by the book, less the
       ones that rollbacks rewind, form one unbroken run of sequences, so
       every sequence is applied exactly once and in order, and every rewind
       takes back the newest apply of the run. The run restarts at an expiry
       and at a rewind that E may not follow below R + 1. The reach task
       shows an apply taken again after a rollback within the depth.
     - abc bmc3, bounded to depth 30, and smtbmc yices for the cover
     - Anything after cycle 30. Snapshots, drains from the reorder window and
       floor raises (their inputs are held idle). The book pipeline is a
       three-cycle delay that picks the journal kind of each apply freely.
       Frames start at least ten cycles apart, as on a real line.
   * - arb_journal tags
     - The same harness, where a snapshot may also start the channel while it
       has not started, so that the first frames apply at once. The checker
       follows each line's open frame from the frame starts and ends and
       counts that frame's apply-class entries in the journal, whatever kind
       the book gives them: one for every allocation of an apply of the frame
       from its line or from a redo, less
       one for every apply of the frame that a rollback's forward walk hands
       back on redo. While the count is not zero, the line's speculative tag
       must equal the open frame's tag, because that frame holds the line's
       youngest apply from a frame that had not ended when it was classified.
     - abc bmc3, bounded to depth 21
     - Anything after cycle 21. The tag of a line whose open frame has no apply
       in the journal (0 or the tag of an ended frame), the cycle in which a
       tag clears, and the tags that the decisions carry.
   * - dec_ports
     - rft_dec's decision stream and ladder read port with every input free
       and reset at any time. m_axis_tvalid and the ladder response valid are
       low in reset and held with a stable payload until taken, the request
       ready is low in reset, and no ladder response comes without an
       accepted request.
     - abc pdr, unbounded
     - Decision contents, retract timing and the squash rule.

The syst_walk harness adds helper assertions that only the proof uses. For
every walk cell after the first, the fronts of a job that is still emitting
are ordered, the level the cell emits lies behind the level of the cell
before, and the levels emitted so far are ordered. For every merge step, the
valid queue entries come first and are ordered and ahead of the walk's next
level, the rest of the listed ladder is ordered, and the levels merged so far
are ordered and ahead of both fronts. With them each induction step only
looks two cycles back. At 36 bits the solver still needs minutes per cell for
the sum of three legs, so the ratio tasks use 16-bit leg prices. The order
rules never look at the width, and the in-range rule on the inputs keeps
every sum from wrapping at any width. A ratio run at 24 bits passed once in
267 s on a loaded machine, and at 36 bits it did not finish in 10 minutes.

The arb_journal proof is bounded because abc pdr did not decide it within 5
minutes. With frames closer than ten cycles and 2-bit tags, the bounded run
finds a line that starts a frame with the tag of a bad frame between the back
and forward walks of its rollback. The back walk has already released the
tag, so the new frame's good verdict replaces the bad one and the forward
walk applies the bad frame's entries again. At the full tag width of 8 bits a
line would need 255 frames within one rollback, which the line rate rules
out, but smaller tag widths are exposed.

The tags task checks only the speculative tag property, and the order and
reach tasks leave it out. The shortest trace in which a rollback's forward
walk applies a shadow of the other line's open frame reaches the check at
step 20, the last step of the run. Depth 22 took 311 s on one core of a
loaded machine, so the task stops at depth 21 to stay within 5 minutes.

The simulation runs bind the checkers as follows. ``sva_book`` runs the unit
testbench of rft_book with the book_ops, secded and speculative tag checkers.
That testbench gives no frame starts, so the tag checker opens a line's next
frame at the end of the one before. ``sva_syst_calendar`` and
``sva_syst_ratio`` run the unit testbench of rft_syst
with the walk, merge and stale checkers. ``sva_top_*`` runs the top-level tests
first_cycle, reset_mid, backpressure, random, ab_dup, bad_frame, seq_wrap,
journal_full and tag_reuse with the ready, AXI4-Lite, stream, request and
response, order and exactly-once checkers. A run fails only when a bound
checker fires or the testbench stops early. The verdict of the test itself is
reported by ``make test`` and is only shown here. The order checkers are
vacuous in a cycle whose inputs were not ordered for the whole window, which
the unit testbenches do not measure.

The table gives the wall-clock seconds of each run in the clean-clone run of
``.ci/run`` of commit 2007a0d, with ``JOBS=4`` while a synthesis run
shared the machine. All 27 runs passed in
521 s, and the journal order proof sets that time.

.. list-table:: Last formal run
   :header-rows: 1

   * - run
     - result
     - time (s)
   * - syst_walk ratio_bid, ratio_ask
     - pass, pass
     - 35, 35
   * - syst_walk calendar_bid, calendar_ask
     - pass, pass
     - 14, 16
   * - syst_stale calendar, ratio
     - pass, pass
     - 2, 3
   * - secded
     - pass
     - 86
   * - book_ops
     - pass
     - 3
   * - rx_ports
     - pass
     - 1
   * - csr_axil
     - pass
     - 25
   * - arb_order
     - pass
     - 4
   * - arb_journal order, tags, reach
     - pass, pass, pass (cover reached)
     - 357, 118, 100
   * - dec_ports
     - pass
     - 22
   * - sva_book
     - pass (20 tests)
     - 109
   * - sva_syst_calendar, sva_syst_ratio
     - pass (26 and 27 tests)
     - 80, 79
   * - sva_top, nine tests
     - pass
     - 220 for all nine, with the build

Mutation testing
----------------

We check that the tests notice real faults by planting 30 one-line faults in
copies of the RTL and running each against the test that should catch it.
These are deliberate test bugs. They are applied only to copies under
``build/mutants/`` and are never present in the product. The faults and their
outcome are kept in one table, ``dv/tests/cases/mutants.tsv``, with one row per
fault: the unit, whether the line is control logic or datapath, the file and
line, the operator, the old and new text of the line, the test that should
catch it and a waiver column.

``scripts/mutants_draw.py`` drew the lines once. It lists the candidate lines
of every unit under ``rtl/`` (packages, ``rtl/common``, comments, declarations,
loop headers, reset conditions and the assertion blocks are left out), splits
them into control lines (conditions, state updates and handshakes) and datapath
lines, and shuffles the whole list with ``shuf``, using the committed random
source ``dv/tests/cases/mutants.random``. It then reads the shuffled list until
each unit has its share, which follows its line count, and the 30 rows hold 15
control and 15 datapath faults. Each line gets one fault from a fixed list of
operators: ``==`` and ``!=`` swapped, ``<`` and ``<=`` or ``>`` and ``>=``
swapped, ``&&`` and ``||`` swapped, ``+ 1`` and ``- 1`` swapped, a constant
bit or fill flipped, an ``if`` condition inverted, an index off by one, ``&``
and ``|`` swapped, and ``+`` made ``-``. The script refuses to run once the
table exists. The test of each row was then chosen by reading the line. A row
leaves the table only if its fault does not build or its line is gone, and a
later draw only adds rows.

Rows are added with ``scripts/mutants_draw.py --append N --seed S``, which
leaves every row of the table as it is. It lists the candidates of the current
RTL the same way, drops the lines that the table already holds and shuffles
the rest with ``shuf``, reading a byte stream made from the seed. Units below
their share of a class are served first, the classes are kept at 15 and 15,
and the new rows continue the numbering. The draw refuses to run while
``rtl/`` has changes that are not committed, and it writes a comment line into
the table with its commit and seed. The runner follows those rows from that
commit.

``make mutants`` runs ``scripts/mutants_run.sh``. It copies ``rtl/`` and ``dv/``
once, builds the unchanged copy and runs every test that the table names, and
for each row copies that snapshot to ``build/mutants/<id>/``, finds the line,
replaces it, builds only the suite of the row's test and runs that test.
Top-level tests run the testbench binary with ``+TEST`` and ``+SEED``. The
unit suites run every test in one simulation, so the row's test is read from
the log, and an assertion that stops the simulation before that test reports
also counts against it. Rows and the unchanged builds share one slot per
job of ``JOBS``, each building with one job, but no more slots than one per 4 GB of
memory, because a top-level build holds about 2 GB of Verilator while its C++
compiles at up to 1.5 GB more (``MUTANT_JOBS`` overrides the count). A build
that fails prints its exit status and the end of its log.

The line numbers are those of the commit named in the table for the row. Lines
are compared without the spacing inside them, which the formatter may
realign. The script follows every line through a diff against that commit,
and where the diff loses it, takes the nearest copy of the old text within 200
lines. The old line number is not trusted just because it still holds the old
text, because another copy of the same text can move onto it. After the
instrument table left ``rft_rx``, line 257 held the tag update's ``if
(header_pass) begin``, while the line of m03 had moved to 284. A row whose
old text is gone is reported as ``line gone``, and one with two copies equally
near as ``line ambiguous``. The row's printed line then gives both line
numbers.

A fault is killed when its test fails, which includes an assertion and the
testbench's cycle watchdog. A build error, a line that has gone, a wall-clock
time-out or a crash with neither a failing check nor an assertion is never a
kill, and a row whose test fails on the unchanged copy is not judged. The
script prints one line per row and a final ``N killed, N survived`` line, and
it fails if a survivor is not waived or a row could not be judged. A survivor
gets a new test or an equivalence proof (eqy or mcy). At most two may be
waived, each with its reason in the table.

The last clean-clone run of ``.ci/run`` on eight cores (``make mutants``
with six slots, 894 s, commit 23f1115) judged all 30 rows:
28 faults were killed, 11 of them through an assertion and 1 through the
cycle watchdog, and m06 and m37 survived as waived. The table below gives
that run, with the line numbers of the current RTL, which the runner found
by following each row's old text from the commit named in the table. No
row's line was rewritten by the table move. Row m09 left the table when
``rft_book`` was split, because its line is gone, and rows m08, m10 and m11
now name ``rft_book_update.sv``, where their lines went. Row m37 was drawn
in its place with seed 2. The waiver of m37 was read again after the scan
gained its channel condition, which does not touch ``scan_ahead``.

The instrument table copies of ``rft_rx``, ``rft_book_kept``, ``rft_syst`` and
``rft_recov`` then moved into ``rft_inst_table``, and the threshold table of
``rft_dec`` into ``rft_dec_thresholds``. The seven rows in those files (m01,
m02, m03, m14, m19, m25 and m36) were run again with
``scripts/mutants_run.sh`` on one slot (694 s), and all seven were killed in
the same way as before. Every line was found with its old text, so no row
left the table and none was drawn. ``rft_book_kept`` holds no row, and the
two new modules hold none either, since ``rtl/common`` is never drawn from
and ``rft_dec_thresholds`` did not exist at any draw. The table gives the
line numbers and outcomes of that run for these seven rows, and the
clean-clone run for the others.

Most of that time went into building the copies, each in full. An
unchanged top-level copy took 295 s of CPU to build with one job (100 s in
Verilator and 195 s of C++ at -O0, from Verilator's own report). The copies
now compile through ccache and name their sources relative to the copy, so
the generated C++ differs only where the fault is. Built at -O0 in this way,
the unchanged copy took 325 s, and the copy of m02 took 124 s, of which 9 s
were C++ (one of its 75 objects was compiled and the rest came from the
cache). The copy of m14 gained no time (296 s), because its fault keeps one
more signal as a member of the flattened testbench class, whose header every
object includes. Its test then ran for about 360 s of CPU at -O0 before the
cycle watchdog stopped it at cycle 400,001. The top-level copies therefore
build with the testbench's own options (the design at -O1, the test
coroutines unoptimised), and the ``rft_book`` copies at -O0.

.. list-table:: Mutant results
   :header-rows: 1

   * - id
     - unit
     - line
     - fault
     - test
     - outcome
   * - m01
     - rx
     - ``rft_rx.sv:174``
     - eq to ne
     - tb header_errors 1
     - killed (check failed)
   * - m02
     - rx
     - ``rft_rx.sv:249``
     - fill flip
     - tb startup 1
     - killed (check failed)
   * - m03
     - rx
     - ``rft_rx.sv:284``
     - invert condition
     - tb startup 1
     - killed (assertion)
   * - m04
     - arb
     - ``rft_arb_channels.sv:382``
     - plus to minus
     - tb snapshot_cases 1
     - killed (assertion)
   * - m06
     - arb
     - ``rft_arb_channels.sv:420``
     - and to or
     - tb bad_frame 1
     - survived, waived
   * - m08
     - book
     - ``rft_book_update.sv:210``
     - invert condition
     - unit/book ecc
     - killed (check failed)
   * - m10
     - book
     - ``rft_book_update.sv:471``
     - bit flip
     - unit/book ecc
     - killed (check failed)
   * - m11
     - book
     - ``rft_book_update.sv:497``
     - bit flip
     - unit/book scrub_double
     - killed (check failed)
   * - m12
     - book
     - ``rft_book_errors.sv:109``
     - bit flip
     - unit/book ecc
     - killed (check failed)
   * - m13
     - book
     - ``rft_book_journal.sv:290``
     - bit flip
     - unit/book journal
     - killed (assertion)
   * - m14
     - recov
     - ``rft_recov.sv:278``
     - and to or
     - tb snapshot_cases 1
     - killed (cycle watchdog)
   * - m15
     - recov
     - ``rft_recov_pool.sv:212``
     - index off by one
     - tb replay256 1
     - killed (assertion)
   * - m16
     - recov
     - ``rft_recov_snap.sv:83``
     - bit flip
     - tb snapshot_cases 1
     - killed (check failed)
   * - m17
     - recov
     - ``rft_recov_snap.sv:164``
     - and to or
     - tb snapshot_headers 1
     - killed (assertion)
   * - m18
     - recov
     - ``rft_recov_window.sv:245``
     - bit flip
     - tb ab_dup 1
     - killed (check failed)
   * - m19
     - syst
     - ``rft_syst.sv:578``
     - fill flip
     - unit/syst ratio_empty_full_one_level_sides
     - killed (check failed)
   * - m20
     - syst
     - ``rft_syst_merge.sv:99``
     - invert condition
     - unit/syst merge_equal_prices
     - killed (assertion)
   * - m21
     - syst
     - ``rft_syst_norm.sv:125``
     - index off by one
     - unit/syst ratio_random_books_1
     - killed (check failed)
   * - m23
     - syst
     - ``rft_syst_walk.sv:62``
     - bit flip
     - unit/syst spec_example
     - killed (check failed)
   * - m24
     - syst
     - ``rft_syst_walk.sv:100``
     - index off by one
     - unit/syst ratio_random_books_1
     - killed (assertion)
   * - m25
     - dec
     - ``rft_dec.sv:277``
     - and to or
     - tb bad_frame 1
     - killed (assertion)
   * - m27
     - dec
     - ``rft_dec_result.sv:193``
     - fill flip
     - tb first_cycle 1
     - killed (check failed)
   * - m31
     - book
     - ``rft_book_errors.sv:130``
     - ne to eq
     - unit/book ecc
     - killed (check failed)
   * - m32
     - book
     - ``rft_book_journal.sv:272``
     - and to or
     - unit/book journal
     - killed (assertion)
   * - m33
     - csr
     - ``rft_csr.sv:338``
     - fill flip
     - tb startup 1
     - killed (check failed)
   * - m34
     - recov
     - ``rft_recov_window.sv:263``
     - index off by one
     - tb ab_dup 1
     - killed (check failed)
   * - m35
     - dec
     - ``rft_dec_queue.sv:102``
     - fill flip
     - tb startup 1
     - killed (check failed)
   * - m36
     - syst
     - ``rft_syst.sv:478``
     - index off by one
     - unit/syst ratio_random_books_1
     - killed (assertion)
   * - m37
     - book
     - ``rft_book_journal_scan.sv:230``
     - fill flip
     - unit/book journal_replay
     - survived, waived
   * - m38
     - dec
     - ``rft_dec.sv:365``
     - bit flip
     - tb stress_long 12
     - killed (assertion)

The waiver of m06 holds because the drag of F and R behind C acts only when
they trail C by more than 2^30 sequences, which no simulation can reach. The
waiver of m37 rests on reading the scan unit: ``scan_ahead`` is read only
while ``scan_running`` is set, and the scan start that sets ``scan_running``
writes ``scan_ahead`` to zero in the same cycle, so its reset value is never
seen. No eqy or mcy proof of this equivalence has been run.

The RTL changes that followed rewrote four of the drawn lines, so rows m05
(``rft_arb_channels.sv:303``), m07 (``rft_book.sv:137``), m26
(``rft_dec_queue.sv:65``) and m28 (``rft_dec_result.sv:201``) have left the
table. So have m22 (``rft_syst_sched.sv:246``), because the scheduler now
keeps each channel's event state from before every apply instead of the end
flags, and m29 (``rft_csr.sv:242``), because the register read path is now
split into banks. Rows m31 to m36 were then drawn with seed 1 at commit
0571a8d, and m37 with seed 2 at commit 25ba41e, which brings the table back
to 30 rows. m36 first named the calendar array test, which it survived, and
its test is now the ratio array test, which kills it.

Row m30 (``rft_csr.sv:593``) has left the table as well. Its line tested
``s_axil_arvalid && s_axil_arready`` beside the equal signal ``ar_fire``,
and now uses ``ar_fire`` like the rest of the read path, so the runner
reports it as ``line gone``. Row m38 was drawn in its place with seed 3 at
commit e3f102e. Four units were below their share of control lines
(``rft_arb``, ``rft_book``, ``rft_csr`` and ``rft_dec``), and the shuffle
reached a line of ``rft_dec`` first, which counts the decisions admitted to
the queue in a cycle. With the fault, the second decision of a cycle is admitted
when only one slot is left. m38 first named ``backpressure``, which it
survived. ``stress_long`` with seed 12 kills it through the assertion
``decisions_bounded`` of ``rft_dec``. m30, m33 (the other row in
``rft_csr``) and m38 with ``backpressure`` were run with
``scripts/mutants_run.sh`` on two slots in 790 s, and m33 was killed as
before. m38 with ``stress_long`` then ran alone on one slot in 985 s.

The tests added for the survivors all pass on the unchanged design.

.. list-table:: Tests added for the survivors
   :header-rows: 1

   * - test
     - fault
     - stimulus and check
   * - unit/book scrub_double
     - m11
     - a single-bit error in a mirror row and a double-bit error in the master
       row of the same side, then a mirror read. The scrub must count one
       uncorrectable error and raise ``stale_req`` with cause ECC.
   * - tb snapshot_headers 1
     - m17
     - snapshots for a stale instrument whose header fails only the count
       check (12 or 11 bid levels, 13 ask levels) or only the end-of-event
       check (counts 0/0 without the flag). Each must be refused as malformed,
       and books and counters are compared with the model.
   * - unit/syst rollback_first_event
     - m22 (row since left the table)
     - an event's only apply is undone by a rollback while a stale change
       queues another spread of the same channel. The channel is then between
       events, so that spread must issue at once, and the undone spread must
       wait for the next event end.
   * - tb stale_ladder_read 1
     - m28
     - 600 back-to-back ladder reads of spread 0 while an integrity failure
       makes its leg 1 stale. At least one read must return the old version
       marked invalid, and no read after it may be valid.
   * - tb threshold_regs 1
     - m29
     - distinct values in the threshold registers of neighbouring spreads, read
       back against the model after configuration, after the writes and after
       reset.

Planted faults for the tag and stale checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two faults outside the drawn table were planted by hand, each in a copy of
``rtl/`` kept outside the repository, and run against the check that was
written for it.

In the first copy ``rft_dec`` puts line A's tag plus one into
``m_axis_dec_tuser`` (bits 47:40) of every decision beat. Only the output
register is changed, so the squash and retract logic still work with the true
tag. We ran ``startup``, ``event_span``, ``tag_reuse`` and ``bad_frame`` (seed
1) of the calendar list on it, and all four failed. In ``startup`` and
``event_span`` the decision match reported a ``TAGS`` mismatch on decision 0,
which carried tag 1 on line A where the model's job had 0, while no frame of
line A with tag 1 had a message applied or buffered while it was open. In
``tag_reuse`` and ``bad_frame`` the first error was a decision that carried
the retracted tag 1 of line A.

In the second copy ``rft_syst`` keeps a second spread table that takes a
spread's old definition whenever a write to that spread lands, and the job
pipeline copies its definition from that table. A job therefore uses the
definition in force before the latest ``SPREAD`` write, while the scheduler
still works from the current one. We ran ``syst_stale`` on the copy with the
same ``sby`` call that ``scripts/formal.sh`` makes for it. At the earlier
depth of 16, the calendar task failed in the base case, where
``definition_at_issue`` fails at step 15. The ratio task ended UNKNOWN, which
``scripts/formal.sh`` counts as a failure, but only because the induction
step failed. Its base case passed, so the run gave no trace that starts from
reset. The base case of 16 steps ends before a job issued after a table write
reaches the tail, which takes until step 17 in the ratio build. So in the
ratio build a real fault showed only as an induction failure, which a weak
induction gives as well, and the depth is now 20 for both tasks.
At depth 20 both tasks fail in the base case on the copy, on
``definition_at_issue`` at step 15 (calendar) and step 17 (ratio), and both
pass on the unchanged RTL, each in about 5 s on its own.

Test plan
---------

Each line names a test or a check of the top-level testbench and what it
must show.

.. list-table::
   :header-rows: 1

   * - test or check
     - what it checks
   * - first-decision bound, every test
     - every strict-timing event that the model answers, with
       ``m_axis_dec_tready`` high up to the bound, has its first decision
       beat within 20 cycles of cycle 0 (24 in the ratio build), and an event
       without any decision fails as well (see "Decision latency")
   * - ``tob_ecc``
     - bit flips in the top-of-book copy, read through ``TOB_PRICE`` and
       ``TOB_QUANTITY``. A single error reads right, counts once in counter
       20 and is rewritten, so a second flip at another bit of the word is
       corrected again. A double error counts in counter 21, makes the
       instrument stale with F at C - 1 and its spreads invalid, is not
       counted again while the instrument is stale, and a snapshot recovers it
   * - ``redo_open_tag``
     - one channel, four instruments, three spreads with both thresholds.
       One line's frame of 10 to 16 messages ends bad while the other line's
       copy, 4 to 40 cycles behind, is held open for another 150 to 420
       cycles, so the forward walk applies the copy's shadows. Every decision
       from the first retract to two cycles after the copy's ``tlast`` beat
       must carry the copy's tag for its line, and when the copy ends bad its
       retract must cancel each of them. The model's decisions of that span
       must agree. Fourteen rounds, both line orders, the first two with the
       15 messages, 10-cycle lag and 410-cycle hold of the failing case
   * - ``redo_open_tag_stale``
     - the same arrangement with 12 messages, where the walk buffers the
       copy's messages because their instrument is stale, and a snapshot
       replays them while the copy is open. Rounds with the copy 10 or 12
       cycles behind (at 12 one copy completes in the cycle of the bad
       ``tlast`` beat), with the copy delivering the first two messages of an
       event before it falls behind, and with two bad frames of the first
       line while the copy stays open, each with both line orders. The copy
       ends bad, and its retract must cancel every decision made while it
       was open
   * - ``redo_open_tag_good``
     - the rounds of ``redo_open_tag_stale`` and the failing case, with the
       copy ending good. The decisions made while it was open carry its tag
       and are never cancelled, and the books end equal to the model's

Run records
-----------

``tob_ecc 1`` was run on the calendar build with the RTL of cb0a72f, before
any change to the top-of-book copy (``make -C dv/tb build run`` with a
one-line list). It fails with 257 errors, the first being ``single flip at
bit 18 of instrument 7 side 1: counter 20 is 0, model 1``. Counter 20 never
moves, the word is not rewritten, so the second flip at bit 7 of the same
word reads 1031 x 262284 where the model has 1031 x 12 and is not counted
either. The testbench prints only the first 20 errors, and all of them come
from the rounds of single flips.

The first-decision bound of "Decision latency" was run at commit 70c22c2
with seed 1 on both builds (``make -C dv/tb build run`` with each build's
file list), on every test of the calendar and ratio lists that sets strict
timing and on ``tag_reuse``, ``ladder_race`` and ``first_seq_high``. All of
them pass. The table gives the worst first decision of the enforced events
and, in parentheses, their number. ``tag_reuse``, ``ladder_race`` and
``first_seq_high`` set no strict timing, so no event of theirs is enforced.

.. list-table:: Enforced first decision, cycles after cycle 0 (events)
   :header-rows: 1

   * - test
     - calendar build
     - ratio build
   * - ``startup``
     - 14 (21)
     - 16 (21)
   * - ``book_ops``
     - 14 (78)
     - 16 (78)
   * - ``ab_dup 1``
     - 15 (14)
     - 17 (14)
   * - ``ab_dup 2``
     - 14 (16)
     - 16 (14)
   * - ``event_span``
     - 14 (16)
     - 16 (16)
   * - ``reset_mid``
     - 14 (7)
     - 16 (7)
   * - ``stale_eoe``
     - 14 (3)
     - 16 (3)
   * - ``fanout3``
     - 14 (6)
     - 16 (6)
   * - ``seq_wrap``
     - 15 (30)
     - 17 (30)
   * - ``ratio_crack``
     - not listed
     - 16 (65)
   * - ``ratio_zero``
     - not listed
     - 16 (38)
   * - ``ratio_latency``
     - not listed
     - 16 (48)
   * - ``bad_end_offset``
     - 14 (9)
     - 16 (10)
   * - ``bad_end_pair``
     - 14 (9)
     - 16 (7)
   * - ``threshold_rollback``
     - 14 (7)
     - 16 (7)
   * - ``rollback_tready``
     - 14 (6)
     - 16 (6)
   * - ``tag_reuse``, ``ladder_race``, ``first_seq_high``
     - none
     - none

To show that the bound catches a late block, we applied a deliberate test
bug to a copy of commit 70c22c2, never to the product. In that copy
``rft_dec`` sends every decision through its decision queue and lets it
leave only after 120 cycles at the queue's head. ``startup 1`` on the
calendar build of the copy fails with 21 errors, the first being ``first
decision of the event ending at cycle 3794 (spreads 0000000000000007) after
135 cycles``. The same command at 70c22c2 itself passes (``PASS startup
seed=1``, first decision 14 cycles over 21 events). The same bug on a copy
of cb0a72f, whose testbench had the window, fails ``startup 1`` with one
error only (``first decision of an event (spread 1) after 58 cycles``),
because a late decision was measured against a later event of its spread.

The three ``redo_open_tag`` tests were first run with seed 1 on both builds
at 5215940, the RTL in which only a line apply set a line's speculative tag
(``make -C dv/tb build run`` with a one-line list, ``redo_open_tag`` with the
model of that commit and the other two with the model that keeps the sources
of held-back jobs). All three fail in both builds, and the model agrees with
the test's own expectations in every round:

.. list-table:: Runs on 5215940
   :header-rows: 1

   * - test
     - calendar build
     - ratio build
   * - ``redo_open_tag``
     - 14 of 14 rounds fail (140 errors). In round 0 decisions 38 to 43
       leave 79 to 84 cycles after line B's ``tlast`` beat with tags 0/0 and
       survive the retract of the copy's tag 1. Decision 42 buys spread 0 at
       -8 for 35, where the good frames give -8 for 23
     - 14 of 14 rounds fail (147 errors), first decision 40 with tags 0/0
       while the copy of tag 1 is open
   * - ``redo_open_tag_stale``
     - the two rounds in which a snapshot replays the buffered copies fail
       (22 errors). Decisions 126 to 129 carry tag 0 for line A, whose open
       copy has tag 22, and survive its retract
     - the same two rounds fail (20 errors), first decision 126
   * - ``redo_open_tag_good``
     - 24 errors, first ``decision 52 at 2087 (spread 2 dir 0) has line A
       tag 0, the open copy's is 2``. 12 of the 74 decisions made while a
       copy was open carry the wrong tag
     - 20 errors, first decision 46, and 10 of 68 decisions wrong

Before the model kept the sources of held-back jobs, the end-of-test tag
check accepted tag 0 on those decisions, and only the tests' own checks and
the value match of a bad copy's surviving decisions failed. With the old
model ``redo_open_tag_good`` reports no tag mismatch at the end, and with
the current one it reports 12, while ``staged_redo`` and ``bad_both_long``
give the same errors with either model.

With the mend (commit aca9e20), all three pass in both builds, and the
``rft_book`` unit test ``redo_open_tag``, which failed at 5215940 with
``spec_tags 0 0, expected 5 0``, passes with the other 19 unit tests. The
assertion ``open_frame_tag`` fails in that unit test on the old tag rule and
holds in the whole unit suite and in the rollback tests of both lists.

A sweep of ``random``, ``stress``, ``random_faults``, ``bad_copy_storm``,
``rollback_overlap``, ``bad_end_pair`` and ``bad_end_burst`` with seeds 101
to 110 on the calendar build and 101 to 105 on the ratio build (105 runs,
none of them in the lists) passed every run both at 5215940 and with the
mend, with the same output. A counter added for the sweep to a copy of the
model showed that none of these runs makes a decision whose open frame had
its shadows redone, so the sweep shows only that the mend changes nothing
there. ``bad_both_long`` reaches that case 48 times with seed 1 and gives
the same errors before and after the mend with seeds 1 and 101 to 103 (78,
73, 82 and 91 errors).
