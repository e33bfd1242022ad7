rft design
==========

This document describes how the block is built: the units, the signals
between them and the pipeline timing that they rely on. What is seen at the
ports is specified in the interface specification. Types are those of
``rft_pkg`` and port names are those of the instances in ``rft_top``.

::

   s_axis_a ──► rft_rx(A) ──┐                        ┌──► rft_syst ──► rft_dec ──► m_axis_dec
   s_axis_b ──► rft_rx(B) ──┼──► rft_arb ──► rft_book ┘       ▲            │      ◄── ladder read
                            │      ▲  │        │  ▲         mirror         │
   s_axis_snap ► rft_rx(S) ─┼──────┼──┼──► rft_recov ◄┘       reads        │
                            │      └──┴── (ahead, drain, redo)             │
                            └── frame start and end events ────────────────┘
   s_axil ──► rft_csr ──► unit control and the table port, counters and status back

.. list-table:: Units
   :header-rows: 1

   * - unit
     - what it owns
   * - ``rft_rx`` (three)
     - Ethernet, IPv4 and UDP checks, message realignment across beats,
       malformed-message checks against its own copy of the instrument table,
       frame tags, UDP checksum, length and duration limits, frame start and
       end events
   * - ``rft_arb``
     - line queues, the merge of A and B, the drain and redo inputs, the
       classifier, E, C, F and R per channel, gap timers and expiry, the
       kill of the oldest journal frame when the journal is full or a line
       takes a tag again that the journal still holds
   * - ``rft_book``
     - the master and mirror book RAMs with SECDED, the read-modify-write
       pipeline, integrity checks, forwarding, the undo journal with
       retirement, rollback and redo, speculative tags, scrub, top of book
   * - ``rft_frame_kill`` (two)
     - the merge of a killed frame into its line's end events, and the
       filtering of that frame's later messages and real end
   * - ``rft_recov``
     - staging and reorder windows, snapshot ingest and acceptance, the stale
       map, the instrument table, the replay pool and per-instrument replay
   * - ``rft_syst``
     - the spread table, event masks, ready bitmap, scheduler and coalescing,
       mirror reads, one two-stage cell per level, the merge and the
       implied-out walks
   * - ``rft_dec``
     - the threshold table, decisions, retracts and squash, the result RAM
       and the ladder read port, notifications, the output arbiter
   * - ``rft_csr``
     - AXI4-Lite register file, the control registers, counters and status,
       the master side of the table access port

Common pieces are ``rft_ram_1r1w`` (every RAM, with a registered read port
and old data on a read that meets a write to the same address),
``rft_fifo``, ``rft_secded_enc`` and ``rft_secded_dec``, and the serial
comparison functions in ``rft_pkg``.

Timing contract
---------------

Cycle 0 is the cycle in which the input beat carrying the last byte of a
message is accepted. The units keep to these figures, so that the latency
targets hold end to end.

.. list-table::
   :header-rows: 1

   * - step
     - cycle
   * - ``rft_rx`` presents the message on ``msg``
     - 2 (``RFT_RX_LAT``)
   * - ``rft_arb`` presents it on ``cls`` when no older message competes
     - 4 (``RFT_ARB_LAT``)
   * - ``rft_book`` writes every copy of the row, and a read issued in the
       next cycle sees it
     - 7 (``cls`` cycle + ``RFT_BOOK_WRITE_LAT``)
   * - ``rft_syst`` sets the ready bit and issues the job
     - 5
   * - ``rft_syst`` reads the mirrors
     - 8 (issue + ``RFT_JOB_READ_DELAY``)
   * - ``rft_book`` returns the corrected mirror rows
     - 10 (read + ``RFT_MIRROR_LAT``)
   * - head cell result on ``head``
     - 12
   * - first decision beat on ``m_axis_dec``
     - 14
   * - ``tail`` and result RAM write
     - 31 (issue + 26)

In the ratio build the quantity normalisation adds two cycles between the
operand arrival and the first cell, so ``head`` comes at issue + 9 (cycle 14),
the first decision beat at cycle 16 and ``tail`` at issue + 28.

``rft_arb`` reaches cycle 4 because a line head is compared with its channel
while it is loaded, not when it is picked. In the cycle in which a message
enters its line's head register (cycle 2 when the line is empty), its
sequence is compared with E, E + 1 and C of its channel and with the sequence
being retired in that cycle, and the flags are registered with the head. In
cycle 3 the classifier picks among flags only. An apply on the channel in
cycle 2 moves E to E + 1, and a retirement moves C, so the flags for both
cases are already there. Any other change of the channel in cycle 2 (the
first good frame, a snapshot start, a rewind or an expiry) holds both lines
for one cycle while the flags are taken again, so the older head still goes
first. Redo entries are compared in the cycle in which they are picked.
Window entries first enter a two-entry buffer in ``rft_arb`` and are compared
when they are picked from its first register, at the earliest in the cycle
after their transfer. ``drain_ready`` is the buffer's registered not-full
flag, so no path runs from ``drain_valid`` or ``drain`` to ``drain_ready``.
The order of the two heads is also decided a cycle early, for
whichever pair of heads comes next.

No path in ``rft_arb`` runs from an input port to an output port without a
flop, because the port budget leaves such a path no time at all. Two signals
that would need one are formed elsewhere. The redo stream has no ready
signal. Redo has the highest priority, so ``rft_arb`` takes a redo entry in
every cycle in which its ``cls`` register is free, and ``rft_book`` forms the
transfer itself from ``redo_valid``, its own ``cls_ready`` and the registered
``cls_valid``. The frame kill is decided and registered in ``rft_arb``,
because whether a message waits for room depends on the verdicts, line holds
and drain state of the same cycle. ``rft_book`` sends only state for it: the
oldest entry's line and tag, whether that frame is still open outside a
rollback (``oldest_open``), and whether a new frame waits for a tag that the
journal still holds (``reuse_held``). ``rft_arb`` compares the line end
events of the cycle with the oldest tag itself, and ``kill_valid`` rises in
the cycle after the wait.

A line message is written to its queue RAM at the write pointer whenever the
queue is not full, and only a push moves the pointer. The RAM write enable
therefore depends on ``msg_valid`` and the queue state alone, and ``cls_ready``,
which decides through the head register whether the message is pushed or
goes straight to the head, reaches only the pointer flops.

A window entry reaches the drain buffer four cycles after the apply that
made its channel's window hold E, and line heads must not be classified in
between. ``rft_recov`` therefore registers per channel whether the window
holds E + 1 (``drain_next``, a flag select by E + 1 in the slot flags, never
a RAM read), and ``rft_arb`` registers the channel of every apply that it
takes. In the cycle after an apply of E on such a channel the two flops meet
and hold both lines. From the cycle after that, ``drain_pending`` holds them. It
is the OR of flops in ``rft_recov_window``: a channel's window held its E in
the cycle before, the drain engine is active, a read is in flight, or the
drain FIFO or the reclassify register below holds an entry that must go
ahead of the lines. The buffer in ``rft_arb`` then takes over until its
last entry is classified. Lines wait only while some window holds its
channel's E and in the cycle after an apply that closes a gap, so traffic
without gaps runs as before. The assertions
``drain_after_close`` and ``drain_before_lines`` in ``rft_arb`` check that no
line head is taken in those cycles. A drain that a start or an expiry
triggers holds the lines in the same way, as the reference model drains every
window at once whatever moved E.

Staged messages reach the window insert from two staging FIFOs, one per line,
at one entry per cycle with the lines taken in turn. An entry carries a
recheck bit, set for a line message and for any entry whose frame was still
open when it was classified. An entry with the bit waits while
``rollback_active`` is high or an earlier one is still on its way to
``rft_arb``, and at the insert it is compared with its channel's E. When E has
reached it (s <= E), the copy that moved E may still be undone, so the entry
is not written to the window. It goes to a one-entry register instead and from
there into the drain FIFO, in a cycle in which no window read is in flight.
The drain engine issues no read while the register is full. ``rft_arb`` then
classifies the entry like any window entry, so in the case of the interface
specification line B's 1004 and 1005 become shadows and the rollback of line
A's frame applies them. An entry below C is final, so it is counted as a
duplicate at the insert and dropped without a classifier slot. The C compare
feeds only the register's valid flop and the counter flop, which keeps it off
the window write path. Only an entry at E holds the lines through
``drain_pending``, because a line copy of E or E + 1 classified before it
would take another class. An entry below E keeps its class whatever the lines
do, so it carries a flag in the drain FIFO that leaves it out of
``drain_pending``, and line heads are taken in the cycles between such
entries. Entries enter at one per cycle from the second cycle after their
frame's good end, and at most one per two cycles while they go to the
register. When another frame's bad end comes before the last of them, the
rest enter after the rollback, so they are applied after it instead of being
redone by it.

Entries without the bit were found ahead by a forward walk or a drain after
their frame had ended good. They are written to their slot even when E has
passed them in the few cycles since, and such a slot stays behind E until a
rollback rewinds E to it or another entry takes it. Each slot keeps two lap
bits of its sequence beside its full flag, and a channel drains only when the
slot of E holds the lap of E, so a slot left behind is not taken for E a lap
later. E - C never exceeds the journal depth, so a slot that holds another
sequence when it is read holds an entry below C. Only such an entry is
dropped, which the assertion ``stale_read_final`` checks. ``drain_next``
leaves the lap bits out to keep its path from ``channel_state`` short, so a
slot left behind at E + 1 can hold the lines for one cycle after an apply.

The C compare made for a line message as it arrives also decides whether a
message that has to wait is a copy of a final message. Such a copy is still
written to the line queue, but the write pointer stays where it is, so the
compare reaches the pointer's next value and never the RAM write enable. The
duplicate count of that cycle is summed a cycle later with the classifier's
drop.

No output of ``rft_recov`` depends on one of its inputs in the same cycle
either, and every input passes through little logic before its first flop.
``rft_book`` sends a stale request straight from its pending bits, and
``rft_recov`` registers it as it arrives. The registered request marks
``stale`` at once, a cycle ahead of the stale map, so that the book, the jobs
and the register file all see it in the same cycle. A floor raise takes C - 1
from the cycle of its cause. ``rft_recov`` registers C of every channel
together with the causes (a stale request, a move or a pool discard) and
merges them in the next cycle straight into the ``floor_raise`` register, so
the raise leaves two cycles after its cause and the merge compares see only
flops.

No output of ``rft_syst`` depends on one of its inputs in the same cycle,
because the port budget of ``syn/rft.sdc`` leaves no time for a path that
crosses a unit without a flop. The scheduler picks the next spread from its
own flops (the ready bits, the last issued spread, the open events and the
requeue set), and ``rollback_active`` only stops the job from starting and
the ready bits and tags from taking the issue. The round-robin pick takes
most of a cycle, so the issue leaves the unit registered, one cycle after the
issue cycle, as ``issue_spread_q`` and ``issue_valid_q``. ``issue_spread_q``
is loaded with every pick, so after a rollback cycle it can name a spread
that did not issue. ``rft_dec`` takes it into its threshold fetch and its
tail row select, which are read only by the head and the tail of a real job,
so a pick without a job goes unused. Both delay lines, and the histories of
the assertion ``threshold_aligned``, are one stage shorter than the distance
from the issue, which keeps the head and tail cycles of the table above. The
shortest is the spread line of the threshold fetch, with
``rft_issue_to_head(CFG) - 3`` stages (four in the calendar and reduced
builds, six in the ratio build). An initial assertion in
``rft_dec_thresholds`` fails the simulation of a configuration in which it
would be empty. The threshold write delay still counts from the issue cycle
itself.

The distances from a job's issue to its head and to its tail are the
``rft_pkg`` functions ``rft_issue_to_head`` and ``rft_issue_to_tail`` of the
configuration (7 and 26 cycles in the calendar build, 9 and 28 in the ratio
build). ``rft_syst`` builds its head and tail delays from them, and
``rft_dec``, ``rft_dec_thresholds`` and ``rft_dec_result`` size their
delay lines with them, so the units cannot disagree.

Jobs start again in the cycle after ``rollback_active`` falls. A job takes
the validity of its instruments from the stale map as it stood at the start
of its issue cycle and again when its mirror rows arrive, so a stale mark set
by the event's own message makes its ladders invalid.

When a rollback ends, the spreads queued again for the retracted tag are
merged into the ready bitmap, so a spread that the redo has already made
ready gets one job for both. We issue none of them in that cycle, because the
issue would clear the ready bit while the requeue sets it again. A spread
whose channel is still inside an event goes back to that channel's mask
instead. Every event end that is classified after the rollback queues its
spreads again as usual, so a message that the full journal held in the line
queue can add a job that the redo would have covered. The assertions
``one_job_per_cause_a`` and ``requeue_not_issued_a`` in ``rft_syst_sched``
check that every job of a spread follows a cause that came after its
previous job.

A bad frame's verdict is on ``end_valid`` no later than cycle 2 after its
``tlast`` beat, and ``rft_dec`` has the retract beat on ``m_axis_dec`` by
cycle 4.

Every unit takes the line A and B end events from ``rft_frame_kill`` rather
than from ``rft_rx``, and so does ``rft_arb`` for the messages, with no added
cycle. A kill from ``rft_arb`` comes out as a bad end of the line's open
frame (cause ``RFT_END_KILLED``) in the cycle it arrives, so the rollback, the
retract, the squash, the requeue and the drops of staged and queued messages
are those of a real bad end. The frame's later messages and its real end are
then dropped. When the kill and the real end meet in one cycle, only the bad
end goes out. The kill's rollback walks the whole journal, which takes about
twice ``journal_depth`` cycles while the lines queue up.

Bad ends wait in ``rft_book_journal_bad`` and are rolled back one at a time
in the order of arrival, line A's first when both lines end bad in the same
cycle. There is no fixed limit on their number, because a walk can take about
520 cycles while a line ends a frame bad every 6 cycles. Since ``rft_arb``
classifies nothing new while ``rollback_active`` is high, only the first bad
end of each line in a run of rollbacks (from a bad end until
``rollback_active`` falls) can still have journal entries. That
end is kept in a one-entry slot with its tag and the number of ends ahead of
it. Every later end is only counted per line and reaches the walk with tag 0,
which has no first entry, so its rollback drains and finishes without a walk.
It still pulses ``rollback_start`` and is counted in counter 23. For example,
when line A's frame of 24 entries ends bad and line B's frames end bad at
cycles 0, 11 and 22, line A's end and line B's first are kept, the other two
are counted, and the four rollbacks start in that order. Counted ends of the
two lines can be taken in either order, which cannot be seen at the ports.
The counts hold twice ``journal_depth`` plus 64, well above the ends that
can arrive during the two walks of a run. ``bad_end_kept`` checks that no end
is lost, ``oldest_end_first`` checks the kept ends against the order of
arrival, and ``counted_end_not_walked`` in ``rft_book_journal_walk`` checks
that a counted end's line has no first entry when its rollback starts.
The forward walk drops the entries of every frame that has ended bad by the
time the prefetch reads them, so a bad end that arrives during a rollback
also loses its entries inside the running walk. Its own rollback then walks
from its oldest entry if that lies before the first walk, and otherwise has
nothing left to walk. We keep it that way because redoing those entries
first costs a second walk over them (in ``rollback_overlap`` the two
rollbacks took 775 cycles instead of 525 and both line queues overflowed).
The classifier counts of such a pair depend on when the second bad end
arrived.

Register access
---------------

``rft_csr`` holds the control registers, the counters and the status views,
and sends the control fields to the units as three structs: ``rx_ctrl`` (the
channel registers and ``DURATION_LIMIT``) to the receivers, ``arb_ctrl``
(``GAP_TIMEOUT``) to ``rft_arb`` and ``dec_ctrl`` (``CONTROL``) to
``rft_dec``. The instrument, spread and threshold tables are not kept here.
Each lives in the unit that reads it, and ``rft_csr`` reaches it through the
table access port described below.

Every AXI4-Lite output comes from a flop. A control register write goes
ahead in the cycle in which its address and data have both arrived, taken
straight from the channel, and ``bvalid`` rises in the next cycle. In that
cycle the address, data and strobes wait in a stage register, and the
addressed register takes the strobed bytes at the end of the cycle. A read
issued after the write response therefore always returns the new value.

``bvalid`` is driven from a count of owed write responses, which goes up when
a write goes ahead or a table write is answered and down when a response is
taken. Up to two can be owed, so one write is taken while the previous
response waits, and with ``bready`` high a write can go ahead every cycle.
Because ``awready`` and ``wready`` are flops, they are computed a cycle ahead
from the count that the cycle leaves. A part of a write that arrives alone is
held and closes its own channel until the other part arrives. No write is
taken while a table write is in progress, as explained below.

A read is answered three cycles after its address handshake. The general
block (0x0000 to 0x00FF), the sequence, counter and stale blocks each form a
bank with its own copy of the read address, loaded only when the read falls
in it. In the first cycle after the handshake each bank picks the addressed
word, in the second the word of the addressed bank is chosen, and in the
third ``rvalid`` is high. Counters and status are sampled in the first of
these cycles. ``STALE`` words cover 256 instruments, and bits past
``CFG.instruments`` read zero. A read of ``TOB_PRICE`` or ``TOB_QUANTITY``
asks ``rft_book`` for level 0 instead and is answered when the level returns.

Table access port
~~~~~~~~~~~~~~~~~

An access to ``INSTRUMENT``, ``SPREAD`` words 0 to 2 or ``THRESHOLD`` words 0
to 4 of an entry below the configured count becomes a table access. Every
other address in those blocks reads zero and ignores writes, with the timing
of a control register. ``rft_csr`` sends the access as a one-cycle
``table_req_valid`` pulse with ``table_req``, broadcast to the three
receivers, ``rft_book``, ``rft_recov``, ``rft_syst`` and ``rft_dec``.

.. list-table:: ``table_req``
   :header-rows: 1

   * - field
     - meaning
   * - ``write``
     - write (1) or read (0)
   * - ``target``
     - ``RFT_TABLE_INSTRUMENT``, ``RFT_TABLE_SPREAD`` or ``RFT_TABLE_THRESHOLD``
   * - ``index``
     - the instrument, the spread, or ``{spread, direction}`` for a threshold
   * - ``word``
     - the register's byte offset in its entry divided by four
   * - ``data``, ``strobe``
     - the write data and byte strobes, zero for a read

Every copy and the owner apply a write at the clock edge that ends the
request cycle, through the word functions of ``rft_pkg``
(``rft_inst_write``, ``rft_spread_write``, ``rft_threshold_write``), so the
register format is written down once. The owner of the addressed table
(``rft_recov`` for instruments, ``rft_syst`` for spreads, ``rft_dec`` for
thresholds) answers with a one-cycle pulse on its bit of ``table_rsp_valid``
one to three cycles after the request, with the read data or zero for a
write.

One access is outstanding at a time. The request of the next access is
registered in the cycle of the answer, and a waiting write goes before a
waiting read. A write or read is taken onto the port in its last handshake
cycle, straight from the AXI4-Lite channel, so that its request goes out in
the next cycle. The owner's answer goes only into flops (the next request,
the write response count, ``rvalid`` and the read data), so ``bvalid``
or ``rvalid`` rises in the cycle after the answer and no path runs from an
input of ``rft_csr`` to an AXI4-Lite output. The worst case is a write and a
read whose last handshakes fall in the same cycle 0. The write's request
goes out in cycle 1 and is answered by cycle 4, the read's request goes out
in cycle 5 and is answered by cycle 8, and ``rvalid`` rises in cycle 9,
which is the bound of the interface specification.

Only one table write is in flight at a time. From the cycle after a table
write is taken onto the port until the cycle of its answer, ``awready`` and
``wready`` are low, because a second table write queued ahead of a waiting
read would push that read past its bound. A write response that waits behind
one the master has not taken is raised in the cycle after that one is taken,
once its own table write has been answered.

Types built in ``rft_top``
--------------------------

``rft_top`` builds the row, ladder and table types from ``CFG`` and passes
them to the units by name as type parameters, so a reduced configuration
shrinks every row, ladder and per-instrument vector in every unit. Each unit
declares the types that it uses with the same definition as its default, so
a unit synthesized or proved alone shrinks with its own ``CFG`` too.

.. list-table::
   :header-rows: 1

   * - type
     - definition
     - used by
   * - ``row_t``
     - ``rft_level_t [CFG.levels-1:0]``
     - ``rft_book``, ``rft_recov``, ``rft_syst``
   * - ``code_row_t``
     - ``rft_code_t [CFG.levels-1:0]``
     - ``rft_book``
   * - ``ladder_t``
     - ``rft_ladder_level_t [CFG.levels-1:0]``
     - ``rft_syst``, ``rft_dec``
   * - ``snap_write_t``
     - instrument, sequence, and the ``row_t`` bid and ask of a snapshot
     - ``rft_book``, ``rft_recov``
   * - ``mirror_rsp_t``
     - the ``row_t`` bid and ask of a mirror read and the uncorrectable flag
     - ``rft_book``, ``rft_syst``
   * - ``tail_t``
     - ``rft_tail_t`` with ``ladder_t`` ladders
     - ``rft_syst``, ``rft_dec``
   * - ``table_req_t``, ``table_rsp_t``
     - ``rft_table_req_t``, ``rft_table_rsp_t``
     - ``rft_csr`` and every unit on the table port

The ladder read port keeps its package types (``ladder_req_t`` and
``ladder_rsp_t``, with ten levels). Per-instrument vectors such as ``stale``
and ``journal_applied`` are ``[CFG.instruments-1:0]``. The file list
``rtl/rft_reduced.f`` builds the whole block at ``RFT_CFG_REDUCED`` (16
instruments, 4 levels, 8 spreads).

Why jobs need no forwarding
---------------------------

Every write to the books, whatever its source (update, undo, replay,
snapshot, scrub), enters the ``rft_book`` pipeline and lands exactly
``RFT_BOOK_WRITE_LAT`` cycles after it entered. A job issued in cycle j reads
the mirrors in cycle j + ``RFT_JOB_READ_DELAY``, which equals that latency.
So the job sees every write that entered before cycle j and none that entered
in cycle j or later, because a read that meets a write returns the old word.
Every message classified before the job was issued is visible to it, and
nothing later is. ``rft_syst`` returns a queued spread to the event mask when
a message touches one of its instruments before the job has started, which is
what keeps a job from reading the middle of a later event. The classifier
never holds a message for a queued spread.

Spread table
------------

``rft_syst`` keeps the spread table in flops, one ``rft_spread_def_t`` per
spread, and answers every ``SPREAD`` access on the table access port in the
cycle after the request, read or write. A write lands at the end of its
request cycle. The scheduler compares every reported instrument with every
entry in one cycle, so the table cannot sit in a RAM. The unit also keeps its
own copy of the instrument channels, taken from ``INSTRUMENT`` writes, for
the sweep that tells the rollback which spreads use the instruments of each
channel. The sweep refreshes one spread per cycle, so a channel change
reaches it within ``CFG.spreads`` cycles.

A job copies its definition in its issue cycle, after ``rft_spread_in_force``
(the calendar build replaces the ratios with +1 and -1), and carries it to
the tail as ``tail.definition``. A write in the issue cycle itself therefore
lands after the job has taken the old definition. ``rft_dec`` keeps that
definition with the result row, so a row computed before a redefinition is
still checked against the instruments that it was built from.

A write to a definition word (control, legs or ratios) of an enabled spread
queues the spread a cycle after the write, as a stale change of one of its
instruments does, and like a stale change it waits for the end of an open
event that has marked the spread. For example, a new listed spread on
spread 6 with no traffic gives one job, issued two cycles after the write
request. A spread that is disabled after the write is
not queued. An instrument id of a definition at or beyond
``CFG.instruments`` has no book, so the job treats it as stale.

The table takes 43 flops per spread and the channel copy two per
instrument, and the definition adds 43 flops to every stage of the tail
pipeline. The rows and ladders inside ``rft_syst`` were already sized by
``CFG.levels``, so the configuration-sized port types save no flops here.
A Yosys synthesis of the unit alone (``synth -flatten -noabc``, no cell
mapping) at 4 levels gives 33,658 flops with 64 spreads and 30,216 with 16,
against 29,971 and 28,641 for the unit before the spread table moved in.

Inside ``rft_book`` the read-modify-write pipeline does need forwarding,
because an operation reads the master three cycles before the previous
operations on the same row have written it. Every read is compared with every
write still in flight and the youngest match wins.

We split the forwarding over two stages so that the loop from one operation
to the next on the same row fits in a cycle. In stage 1 the read is compared
with the two older writes (the one in stage 3 and the one written in the
cycle before), and the winner is registered in place of the master row.
Stage 2 then forwards only from the operation one step ahead of it. That
operation's write enable comes late, so the operation and its integrity check
run on both rows at once and the enable picks the outcome. The row passed to
stage 3 always carries the operation's result on its side, and the write
enables alone decide whether it lands in the copies or is forwarded.

Unit signals
------------

Every event signal below is a one-cycle pulse with its payload, and a
``valid``/``ready`` pair is a handshake in which the transfer happens when
both are high.

.. list-table:: ``rft_rx``
   :header-rows: 1

   * - signal
     - meaning
   * - ``msg_valid``, ``msg``
     - a well-formed message with the frame's channel and tag, at most one
       every four cycles
   * - ``start_valid``, ``start``
     - a frame passed its header checks and took ``start.tag``
   * - ``end_valid``, ``frame_end``
     - the verdict of a tagged frame, after its last message
   * - ``counts``
     - one-cycle increments for the counters

.. list-table:: ``rft_arb``
   :header-rows: 1

   * - signal
     - meaning
   * - ``cls_valid``, ``cls_ready``, ``cls``
     - the classified stream to ``rft_book`` (apply and shadow). ``rft_syst``
       sees each accepted transfer too. ``cls_ready`` is low while a rollback
       freezes the classifier.
   * - ``ahead_valid``, ``ahead``
     - a message with s > E, to staging in ``rft_recov``
   * - ``drain_valid``, ``drain_ready``, ``drain``
     - a message from a reorder window, in order, or a staged message that E
       had reached when it came to the window insert
   * - ``drain_next``
     - from ``rft_recov``, one bit per channel: the channel's window held
       E + 1 in the cycle before, so an apply of E in that cycle closed a gap
   * - ``drain_pending``
     - from ``rft_recov``: a window drain is due, running, or has entries on
       their way to ``rft_arb``. Both line heads wait while it is high
   * - ``redo_valid``, ``redo``
     - entries resubmitted by the forward walk of a rollback, with the
       highest priority. An entry is taken in every cycle in which ``cls`` is
       free (not ``cls_valid`` or ``cls_ready``).
   * - ``journal_free``, ``journal_spare``
     - from ``rft_book``: at least one and at least two journal entries are
       free. ``rft_arb`` takes ``journal_spare`` while ``cls`` holds an entry
       and ``journal_free`` otherwise, as the room for a message behind the
       one on ``cls``. Without room, an apply or shadow from a line or a
       window stays in place and kills the oldest journal frame, and it is
       classified again after the rollback that the kill starts
   * - ``kill_valid``, ``kill_full``, ``kill_line``, ``kill_tag``
     - the frame that owns the oldest journal entry is treated as bad,
       because a message found no room (``kill_full``) or a held tag is
       waiting. The pulse comes only while that frame is open,
       no rollback is pending and its own end does not arrive in the same
       cycle
   * - ``line_hold``
     - from ``rft_book``, one bit per line: the line's head is not taken
   * - ``head_instrument``, ``queue_instrument``
     - to ``rft_syst``, per line: the instruments in the head register and
       in the queue's read register
   * - ``head_*``, ``queue_*``, ``line_*`` (``few_spreads``,
       ``spread_queued``)
     - from ``rft_syst``, per line and registered: the instrument of the head,
       the queue output or the line message (taken from ``rft_rx``) is in at
       most three enabled spreads, and one of them is queued. A line apply
       whose answer has both waits. One with few spreads also waits while
       ``cls`` holds an event-end apply. Nothing waits in a cycle in which a
       frame ends bad
   * - ``retire_valid``, ``retire``
     - an applied or buffered entry retired: C of ``retire.channel`` becomes
       ``retire.seq`` + 1
   * - ``rewind_valid``, ``rewind``
     - a rollback undid ``rewind.seq``: E becomes it, but not below R + 1
   * - ``start_valid``, ``start``
     - a snapshot starts a channel: C = E = seq + 1, F = R = seq. It is
       dropped when the channel has already started.
   * - ``floor_raise_valid``, ``floor_raise_channel``, ``floor_raise_seq``
     - F rises to the smaller of ``floor_raise_seq`` and C - 1: C - 1 when an
       instrument of the channel went stale, the sequence of an unconsumed
       entry that the full replay pool discarded
   * - ``expiry_valid``, ``expiry_channel``
     - the channel's gap timer expired
   * - ``channel_state``
     - E, C, F, R and flags of every channel

.. list-table:: ``rft_book``
   :header-rows: 1

   * - signal
     - meaning
   * - ``spec_tags``
     - each line's speculative frame tag, updated in the cycle after a
       ``cls`` transfer
   * - ``stale``
     - from ``rft_recov``, read at the book stage; an apply for a stale
       instrument is buffered
   * - ``stale_req_valid``, ``stale_req``
     - an uncorrectable error or an integrity failure made the instrument
       stale. ``rft_recov`` registers the request and marks ``stale`` in the
       next cycle
   * - ``journal_applied``
     - bit i is set while the journal holds an applied entry of instrument i
   * - ``snap_write_valid``, ``snap_write_ready``, ``snap_write``
     - both rows and S of an accepted snapshot, written to every copy in one
       slot that a live apply leaves
   * - ``replay_valid``, ``replay_ready``, ``replay``
     - a buffered message replayed as final; takes slots that live applies
       and snapshot writes leave
   * - ``pool_push_valid``, ``pool_push``
     - a retired buffered entry for the replay pool
   * - ``pool_closing``
     - from ``rft_recov``: the pool walk of ``scan_instrument`` ends in this
       cycle unless a push of that instrument arrives, so the journal retires
       no entry of it
   * - ``scan_valid``, ``scan_instrument``, ``scan_channel``, ``scan_seq``,
       ``scan_done``
     - the journal step of a replay, and its end once the instrument's last
       buffered entry is converted. Only entries classified on
       ``scan_channel`` are converted.
   * - ``unfail_valid``, ``unfail_instrument``
     - the back walk undid an entry that failed the integrity check
   * - ``touch_valid``, ``touch``
     - a row undone by a rollback, so that its spreads are recomputed
   * - ``mirror_read``, ``mirror_instrument``, ``mirror_rsp``
     - slot k reads both sides of an instrument from mirror k; the corrected
       rows are on ``mirror_rsp[k]`` ``RFT_MIRROR_LAT`` cycles later, with
       ``uncorrectable`` set on a double-bit error
   * - ``tob_req_*``, ``tob_rsp_*``
     - level 0 of one side for the register file
   * - ``rollback_active``
     - from a bad frame end until the forward walk has finished
   * - ``oldest_open``, ``oldest_line``, ``oldest_tag``, ``reuse_held``
     - the state that the kill in ``rft_arb`` needs: the line and tag of the
       oldest journal entry, whether that frame is still open while no
       rollback is pending, and whether a held tag is waiting
   * - ``a_start_*``, ``b_start_*``, ``line_hold``
     - a frame start whose tag still has entries in the journal raises
       ``line_hold`` for its line. ``rft_arb`` then takes nothing from that
       line until the old entries have left, and the tag's old verdict is
       kept until then. During a rollback an entry counts until the forward
       walk has passed it, and a redone entry counts throughout

.. list-table:: ``rft_recov``
   :header-rows: 1

   * - signal
     - meaning
   * - ``snap_msg_valid``, ``snap_msg``, ``snap_end_*``
     - the snapshot line
   * - ``stale_event_valid``, ``stale_event``
     - an instrument changed between stale and valid, one per cycle
   * - ``stale``
     - the stale map, one bit per instrument

.. list-table:: ``rft_syst`` and ``rft_dec``
   :header-rows: 1

   * - signal
     - meaning
   * - ``issue_spread_q``
     - the spread picked in the cycle before, meaningful only when a job
       issued in that cycle
   * - ``issue_valid_q``
     - a job issued in the cycle before (for assertions only)
   * - ``head_valid``, ``head``
     - level 0 of the implied-in bid and ask of one job, with the job's tags
       and validity
   * - ``tail_valid``, ``tail``
     - every ladder of one job with the definition that the job used,
       written to the result RAM in one cycle
   * - ``kill``
     - the job met an uncorrectable error; no decision, no write

Decision unit
-------------

``rft_dec`` compares the head of every job with the spread's buy and sell
thresholds in the cycle the head arrives (cycle 12) and registers the
candidates, unless ``ctrl.decisions_enable`` is low. The thresholds are
already in a register by then. ``rft_syst`` hands the issued spread
(``issue_spread_q``, a cycle after the issue) to ``rft_dec``, which delays it
to two cycles before the head, decodes it to a one-hot select and loads both
thresholds of that spread in the cycle before the head. We do this because a
64-way select indexed by ``head.spread`` in front of the compares was the
slowest path of the unit. The assertion ``threshold_aligned`` checks that the
head comes exactly ``rft_issue_to_head(CFG)`` cycles after its issue. In the
next cycle the candidates are numbered, buy first, and checked against the
bad tags. When the decision queue is empty
and nothing of higher priority waits, the first live candidate goes straight
into the output register, so the beat is on ``m_axis_dec`` in cycle 14. Every
other live candidate goes into the 16-entry decision queue. Admission counts
the live decisions in the queue and one waiting in the output register, and
drops what does not fit.

The transfer on ``m_axis_dec`` and the admission both depend on
``m_axis_tready``, so ``rft_dec`` registers its ``counts`` to keep the input
out of a path to an output. The decisions made are registered with the
others, so every counter of the unit moves one cycle after its event and the
made and dropped decisions of one candidate stage are counted in the same
cycle.

Threshold table
~~~~~~~~~~~~~~~

The threshold table lives in ``rft_dec``. It holds ``CFG.spreads`` x 2 entries
of ``rft_threshold_t`` in flops, reset to zero, and the index on the table
access port is {spread, direction}. We keep it in flops rather than a RAM
because the fetch for the jobs and a table read can both come in every cycle,
and with a one-read RAM one of them would have to wait. At full size the table
is 9,600 bits, as much as the copy that the register block used to hold.

A table write does not go into the flops at once. It runs down a delay line
of ``WRITE_DELAY`` stages, the distance from a job's issue to its threshold
fetch (six cycles in the calendar build, eight in the ratio build), and is
applied at the end of the last stage. A job therefore compares with exactly
the writes requested before its issue cycle, which is the rule for the
thresholds in force. A table read merges the writes still in the delay line
into the word it reads, oldest first and byte by byte, so software always
reads back what it wrote. Every request addressed to the threshold table,
read or write, is answered two cycles later, whatever the jobs do, because
the read has its own select and never shares the fetch path.

.. list-table:: Threshold table access
   :header-rows: 1

   * - cycle
     - step
   * - t
     - ``table_req_valid`` with target THRESHOLD, a write enters the delay
       line
   * - t + 1
     - the entry is selected by a one-hot of its spread, the word is read
       with ``rft_threshold_read`` and the delayed writes to the same entry
       and word are merged
   * - t + 2
     - ``table_rsp_valid``, with zero data for a write
   * - t + ``WRITE_DELAY``
     - the write is applied to the table at the end of this cycle

For example, software writes the buy limit of spread 3 in cycle t. A job of
spread 3 issued in cycle t still uses the old limit and one issued in cycle
t + 1 uses the new one, although both fetch their thresholds after the write
was requested. A read of the limit requested in cycle t + 3 returns the new
value from the delay line. An index at or beyond ``2 * CFG.spreads`` is
ignored by a write and reads zero. The assertions ``table_answered`` and
``table_answer_asked`` check the two-cycle answer.

Each line keeps one bad flag per frame tag (255 flags, tag 0 has none). A bad
end on the line sets the flag of its tag, and the next frame start that takes
the tag again clears it. A decision belongs to the latest frame of the line
that took its tag before the decision was numbered, which is also how order
entry matches a retract by tag and number. So a decision is squashed exactly
when its frame has ended bad by the time it would enter the output register,
and good frames that follow a bad one keep their decisions, however close
their ends are.

The head's two tags are looked up in the flags in the cycle the head arrives
(cycle 12), and a bad end of the same cycle is compared with them directly.
The result is registered, so the candidate stage only reads one flop and the
squash adds nothing to the admission path. A candidate is therefore squashed
by every bad end up to the cycle before it is numbered. No decision can enter
the output register in the bad-end cycle itself, because the retract has
priority there, and a candidate of that cycle that goes into the queue is
killed one cycle later.

Queued decisions are not looked up in the flags. The registered bad end
(``squash_valid``, ``squash_tag``) is compared with every slot's tag in the
cycle after the end, and a matching slot no longer counts for admission in
that cycle and gives up its slot at the next clock edge, wherever it sits in
the queue. A slot that is still waiting when a frame start takes its tag again
holds a decision of the older frame, so it is marked and never squashed by
that tag. The flags themselves are not bypassed for a start. A flag that a
start clears belongs to the previous frame with that tag, which ended bad with
254 other frames of the line after it (8-bit tags). Its jobs in flight reached
the head long before, and the rollback removed its entries from the journal,
so no job carries the tag again until the new frame has been classified. The
assertion ``cleared_tag_idle`` checks this. With narrower tags the gap can be
only a few frames, and the assertion then has to show that it is enough.

For example, line A's frame 7 ends bad while a job carrying tag 7 is three
cycles from the head, and frame 8 follows with a short frame that ends good.
The job of tag 7 is squashed in the candidate stage. Once the rollback is done,
jobs carrying tag 8 make decisions as usual, even if frame 9 ends bad a few
cycles later, and only the decisions carrying tag 9 are squashed.

The decision queue has no pointers. In every cycle with live candidates
they are loaded into the two lowest free slots, buy first, and admission only
decides which of the two slots become valid. A bypassed buy leaves its slot
unused. We do this because the admission result depends on
``m_axis_dec_tready`` and the live count and comes late, so it should drive
only the 16 valid flags and the age matrix, not the write enables of the
payload. An age matrix records for every pair of slots which one was pushed
first, so a squash can free any slot without moving the others. The head is
the slot in use with no older slot in use, and its data and tags are picked
with that one-hot select. Every slot is compared with the squash tags in
parallel. A head killed in the current cycle is reported dead and dropped,
and the oldest remaining slot becomes the head in the next cycle.

For example, take a stall with a live decision in the output register, two
live ones in the queue and twelve of a bad frame behind them. The squash
starts in the cycle after the bad end. From that cycle the twelve no longer
count, so the next thirteen live decisions are admitted, and the good
decisions still leave in the order in which they were made.

Retracts
~~~~~~~~

Each line has a retract queue of two entries that is bypassed when it is
empty. With ``m_axis_dec_tready`` high, line A's retract enters the output
register in the cycle of the bad end and line B's in the same cycle or the
next, so the beat is on the port by cycle 4 after the ``tlast`` beat.

Under back-pressure we only keep the retracts that order entry needs. For
each line the unit holds the tag of the open frame, taken from the frame start,
and a flag that is set when a decision carrying that tag enters the output
register. At the bad end the flag tells whether a decision of the frame has
been presented. Anything of the frame still in the decision queue or the
candidate stage is squashed, so a frame without the flag needs no retract.

.. list-table:: Retract at a bad end
   :header-rows: 1

   * - line's retract queue
     - decision presented
     - retract
   * - empty, output register free
     - either
     - enters the output register at once
   * - empty, output register held or taken by line A
     - either
     - waits in the queue
   * - not empty
     - yes
     - waits in the queue
   * - not empty
     - no
     - left out

A decision enters the output register only when both retract queues are
empty, and a line never has two tagged frames without a verdict, so at most
one waiting retract of a line has a presented decision. With the one that may
have found the queue empty, two entries are enough for any ``tready`` pattern.
The derivation is in the interface specification under "Retracts under
back-pressure". The assertion ``retract_bound`` checks that every push finds a
free entry and that a retract without a presented decision only enters an
empty queue, and ``end_of_open_frame`` checks that every bad end belongs to the
frame whose tag the unit holds.

Result rows and ladder reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ladder of a job is written to the result RAMs at the tail, and the row's
version, ladder validity, tags, written flag and the spread definition that
the job used (``tail.definition``) are flops beside the RAMs. A ladder RAM
entry is ``CFG.levels`` levels wide, and the levels from ``CFG.levels`` up
read as zero in the ten-level ladder of the response. The row enables come
from a one-hot select that is decoded a cycle before the tail from the issued
spread, which ``rft_dec`` carries along for the fixed issue-to-tail delay, so
they do not wait for ``tail.spread``. The assertion ``tail_select_matches``
checks the select against every tail.

A read request waits in a two-entry buffer whose head is always the same
register, and the request carries a one-hot select of its spread that is
decoded when it is accepted. The RAM address and the row-state select
therefore come straight from flops and no net drives all 64 rows.

.. list-table:: Ladder read pipeline
   :header-rows: 1

   * - cycle
     - step
   * - r
     - the head request reads the RAMs and its row state and stored
       definition are registered
   * - r + 1
     - the stale map is read for the legs and listed spread of that
       definition, and the response register is loaded
   * - r + 2
     - the response is on ``ladder_rsp``

The stale check uses the definition stored with the row, not the spread
table, so a row is checked against the instruments it was built from. If
spread 5 is redefined from legs 10 and 11 to legs 20 and 21 while leg 10 is
stale, its old row still reads back invalid until a job with the new legs
rewrites it. An instrument at or beyond ``CFG.instruments`` has no book and
counts as stale.

The stale map is sampled when the response register is loaded rather than
when the RAM is read, which moves the definition and stale-map lookups into
different cycles. Both lie between the request and the response, which is
what "at the time of the read" in the interface specification allows. The
pending notification is held the same way, as an index and a one-hot select
that picks its version, validity and tags.

Book memories
-------------

Each book copy is two RAMs, one per side, with a row per instrument of
``CFG.levels`` 72-bit level words (256 rows of ten at full size). The row
types come from ``rft_top`` as type parameters (``row_t``, ``code_row_t``,
``snap_write_t``, ``mirror_rsp_t``), so a reduced configuration such as 16
instruments and 4 levels shrinks the RAMs, the pipeline registers and the
mirror responses together. The master serves the update pipeline and
mirror k serves job slot k. Slots are the legs in order and then the listed
spread, so the calendar build has four copies and the ratio build five. Every
write goes to every copy in the same cycle.

A further copy, ``rft_book_tob``, holds only level 0, one 72-bit word per
instrument and side, and serves ``TOB_PRICE`` and ``TOB_QUANTITY``. It is
written with every row write, so it always holds the master's level 0 code
word. A read is decoded like a mirror read, and its errors go to
``rft_book_errors`` with those of the other copies. So a corrected word is
counted in counter 20, and an uncorrectable one is counted in counter 21,
makes the instrument stale through ``stale_req`` and returns zero. Errors of
a stale instrument are ignored.

A corrected word is written back from the response register two cycles after
the read, which is before ``rft_csr`` answers. We do not leave this to a
scrub through the pipeline, because that takes about eight cycles from the
read, and a master that reads ``TOB_PRICE`` and then ``TOB_QUANTITY`` at full
speed reads the word again after six and would count the same error twice.
Row writes keep priority on the copy's write port, because they carry the
newest word and the pipeline cannot wait. The write-back is dropped when a
row write reached the same word in the read cycle or later, since that word
is newer and has a fresh code. When a row write of another instrument holds
the port in the write-back cycle, the write-back turns into a scrub request,
and the pipeline rewrites both rows of the instrument in every copy from the
master, in order with the other row writes.

Snapshots and replay
--------------------

Snapshot messages are held in a frame FIFO in ``rft_recov_snap`` until their
frame ends good, and the checker then walks them at one message per cycle.
Each well-formed snapshot is decided in ``rft_recov`` as soon as the checker
presents it. We only stop deciding while a rollback runs (E is being rewound)
and while an accepted snapshot waits for its write slot in the book. The FIFO
depth, ``2 ** $clog2(journal_depth / 2 + 32)``, covers the longest rollback at
the line's highest message rate, with room left for frame-end markers.

An accepted snapshot is written to every book copy at once, and the job
(instrument and S) goes into a replay queue as deep as the instrument count.
A snapshot for an instrument whose replay is queued or running is ignored,
so the queue can never fill. Replays run one at a time from the queue head.
Each walks the instrument's pool list and then follows the instrument's
chain in the journal, as described below. In the book a snapshot write takes a free slot ahead of a
replay, so that a long replay never holds decisions back.

``snap_write_ready`` and ``replay_ready`` come from flops in ``rft_book``,
because a path from ``cls`` to them would cross the unit without a flop. The
book takes a snapshot write whenever no rollback runs, no other snapshot
write is on its way and its holding register is free, and a replay whenever
no rollback runs and its own holding register is free. A transfer that meets
a live apply in its cycle (or, for a replay, a snapshot write) waits in the
register and enters the pipeline in the next slot that is left, ahead of
anything newer from the same port. The order in which the pipeline sees
applies, snapshot writes and replays is therefore the same as if the ready
had waited for the slot, and only ``rft_recov`` sees the handshake earlier.

A snapshot that finds its channel not started is a start, and we only ask
for it. ``rft_recov`` decides from the registered started bit, so the
channel's first good frame can start it in ``rft_arb_channels`` in the very
cycle of the decision. The start goes out on ``start_valid`` a cycle later,
and in that cycle both units look at the same started bit. When it is set,
the arbiter drops the start, ``rft_recov`` goes back to idle without writing
and decides the snapshot again as on a started channel. When it is clear,
the start lands, and a first good frame that ends in that cycle leaves the
channel alone. A start therefore reaches the book a cycle later than an
ordinary accept.

A gap expiry on the channel, a stale request for the instrument or its move
cancels a replay. The running one is abandoned at once. A queued one is marked and
dropped when it reaches the head, and until then a new snapshot for that
instrument waits, so that the queue never holds two jobs for it. The journal
sees the cancel one cycle later, because ``scan_valid`` comes straight from
the replay state register. A ``scan_done`` in that cycle finds the replay
gone and is ignored, so the instrument stays stale.

``rft_recov`` keeps the instrument table, ``CFG.instruments`` entries of enable
and channel in flops, and answers every INSTRUMENT access of the table port
in the next cycle. The expiry, the floor raise of a stale request and the
snapshot checks read the channel from it. A write that clears the enable of
an enabled instrument or gives it another channel is registered as a move.
In the next cycle the move acts like a stale request on the channel that the
instrument has after the write: the mark shows on ``stale`` at once, F of
that channel rises to C - 1 and a queued or running replay is cancelled. The
mark is sticky like that of an expiry, so an undone integrity failure of an
older entry cannot clear it.

Entries of a moved instrument that were classified on its old channel keep
that channel. They still retire into the pool, and the pool walk compares
every entry's channel with the instrument's channel at the walk's start and
skips the others. The tail probe only drops a whole list when the newest
entry is of the instrument's channel, because a foreign newest entry says
nothing about the older ones. A checked snapshot whose frame came on a
channel other than the instrument's, or for a disabled instrument, is
ignored. The journal scan follows the same rule. ``rft_recov`` registers the
instrument's channel from its own table when it pops the replay, in the same
cycle as the walk takes it, and holds it on ``scan_channel`` for the whole
replay. The scan passes over a buffered entry of another channel like one at
or below S, so it stays buffered and later retires into the pool, where the
walk of the next replay skips it again.

The pool also sweeps its ring at one slot per cycle, reading a second copy
of the owner RAM. An entry that has fallen more than 2^30 behind its
channel's C is marked dragged and counted as a pool discard. It stays in its
list and in the ring, and a walk skips it like an entry at or below S. Every
discard of a full pool is counted too, consumed entries included, except a
slot that the sweep has already counted.

For example, with four instruments that each have 256 buffered messages in the
pool and whose snapshots arrive back to back, the first is valid about 290
cycles after its snapshot. Each of the others waits for the replays ahead of
it, so the fourth takes more than three times as long.

Kept snapshot sequences
-----------------------

The book keeps the S of the last snapshot written for each instrument in a
RAM of one entry per instrument, with a kept flag per instrument. The RAM is
read with the master for every apply, and an apply of a valid instrument with a sequence at
or below its kept S is journaled as held (``RFT_JOURNAL_HELD``) and leaves the
book alone. Held entries are rewound by a rollback like applied ones, count as
applied for the snapshot refusal and go to the replay pool when they retire
while their instrument is stale. In the cycles without an apply a sweep reads
the next instrument and drops its kept flag once C of its channel has passed
the kept S, so no comparison spans more than 2^31. Note that every apply has a
sequence at or above C, so keeping S a little longer than needed changes
nothing.

The sweep finds the channel in the book's own copy of the channel field of
the instrument table, held in flops in ``rft_book_kept``. The copy resets to
channel 0 and takes every INSTRUMENT write of the table access port at the
edge that ends the request, through ``rft_inst_write``, and ignores an index
at or beyond ``CFG.instruments``. It never answers, because ``rft_recov``
owns the table. A move to another channel only changes which C the sweep
compares with from the next pass on.

Replay into the journal
-----------------------

When the pool walk of a replay has finished, ``rft_recov`` asks the book to
scan the journal (``scan_valid`` with the instrument, its channel and S).
Every buffered entry is linked into a chain of its instrument as it is
written. The chain has a head, a tail and a valid flag per instrument, and
every journal index keeps the index of the next entry in flops and that of
the previous one in a small RAM. The scan follows the instrument's chain from
its head at one entry per cycle, so it reads only the instrument's own
buffered entries, oldest first. It shares the entry RAM's read port with the
retirement prefetch and takes it first. Each buffered entry above S that was
classified on ``scan_channel`` is held and enters the update pipeline as a
replay in a free slot. Its outcome comes back from stage 3. An
entry that applied is marked converted, and the word that it overwrote goes
into a RAM of its own, so that an undo can restore it. An entry that failed
the integrity check is marked failed. The marks are flops per journal index
and are cleared when the slot is written again. A converted entry reads as
applied for the undo, the snapshot refusal and retirement.

A converted entry retires as final while its instrument is valid, and also
while the replay that converted it is still running with no conversion
failed or undone. That replay either turns the instrument valid or is
abandoned with F raised past every entry retired so far. In every other case
(the replay has failed or was cancelled, or the instrument went stale again)
a converted entry of a stale instrument goes to the pool like an applied one,
because a later snapshot can have its S below the entry. The journal notes a
failed conversion or an undone converted entry of ``scan_instrument`` in the
cycle it happens, ahead of the stale request, so that no entry retires as
final in the cycles before F is raised.

Entries leave a chain only at its two ends, so a chain always runs in
journal order. Retirement takes the instrument's oldest entry off the head,
and the back walk of a rollback takes the newest off the tail and makes the
stored previous entry the tail again. A converted entry stays in its chain
until it retires, and a later scan passes over it.

Three orderings need care.

* The pool walk ends one cycle after it first finds the instrument's list
  empty. In that cycle ``rft_recov`` raises ``pool_closing`` and the journal
  retires no entry of the instrument, while an entry that retired into the
  pool in the cycle before arrives as a push and keeps the walk going. From
  the first scan cycle on, the head never retires an entry of the chain that
  the scan has not finished with or whose conversion is still in the
  pipeline. Retirement only waits while the scan waits for a book slot.
* The scan finishes once it has passed the tail of the chain, with no
  conversion in flight and no apply of the instrument on its way to the
  journal. In that cycle and the next the book already treats the
  instrument as valid at its entry stage, so that a live apply entering then
  is applied and not buffered behind the replay. ``rft_recov`` clears the
  stale bit on ``scan_done``.
* The first conversion that fails stops the scan, and a conversion right
  behind it in the pipeline leaves its entry buffered and the book alone. The
  stale request of the failure then cancels the replay.

The scan pauses while a rollback runs. If every entry that the scan has
finished with lies before the walk's first entry, the scan goes on behind
the last of them once the forward walk has linked the redone entries again.
Otherwise it starts over from the chain head and passes over the entries
that it converted before. Undoing a converted entry raises a stale request
with the integrity cause, which cancels the replay (or makes the instrument
stale again if the replay has ended) and raises F to C - 1.

For example, with X stale and its entries 10 to 12 buffered in an open frame,
a snapshot with S = 10 replays nothing from the pool. The scan then converts
11 and 12 in place, and X turns valid once the conversion of 12 has landed.
If the frame later ends bad, the back walk undoes 12 and 11 with their saved
words and X goes stale again. If instead the conversion of 12 fails, X stays
stale and 11 is still converted when its frame ends good, so 11 goes to the
pool, where a later snapshot with S = 10 finds it.

An integrity failure also marks its instrument stale, and the back walk
reports every failed entry that it undoes (``unfail_valid``). ``rft_recov``
then clears the mark, unless a gap expiry or a double-bit error has marked the
instrument since. Those two causes set a sticky bit per instrument, which is
cleared when the instrument turns valid.

Error injection
---------------

The testbenches flip bits in the book RAMs through the ``flip(addr, bit)``
function of ``rft_ram_1r1w``, which exists only in simulation. Copy k of the
books is ``u_book.g_copy[k].u_copy`` (k = 0 is the master, k = 1 to
``CFG.legs + 1`` the mirrors of job slots 0 upwards), and each copy has the
RAMs ``u_bid`` and ``u_ask``. The address is the instrument, and level i of
the row occupies bits 72i to 72i + 71: data in bits 63:0 (price in 63:32,
quantity in 31:0), check bits in 70:64 and the overall parity in bit 71. The
top-of-book copy is ``u_book.u_tob`` with the same two RAMs, whose words are
level 0 alone.

Physical design
---------------

The layout runs unit by unit, because the whole block is several times
larger than the flow can place and route on one machine. Each unit is the
top of its own OpenROAD-flow-scripts run on ASAP7 (``syn/config.mk``) with
one clock of 2560 ps and the constraints of ``syn/rft.sdc``. A quarter of the
period is assumed outside every unit port, as maximum input and output
delay, and the minimum delays are zero. After placement setup is judged at the
slow corner (WC, SS at 0.63 V and 100 C). After routing setup and hold are both
checked at WC and at the fast corner (BC, FF at 0.77 V and 25 C), and hold is
repaired by the flow after clock tree synthesis.

``scripts/pnr.sh UNIT place`` stops after global placement, fanout repair
(``repair_design``), detailed placement and ``repair_timing``
(``make pnr-place`` runs every unit of ``PNR_UNITS``).
``scripts/pnr.sh UNIT finish`` continues through clock tree synthesis,
global and detailed routing and the final reports, and ``make pnr`` runs it
for every unit of ``PNR_ROUTE_UNITS`` in the Makefile. Both write a summary
with the cell and macro counts, the worst setup and hold slack per corner,
the start and end of each worst path and its logic depth. A routed run also
counts the nets without wires and the violations in the router's DRC report.
The script fails on a missing report or figure, on any negative slack, and
after routing on any unrouted net or DRC violation.

Every unit has the whole register block on its ports, which is more than
13,000 pins. The die is therefore sized for its pins as well as its cells,
with the pins one track apart on M4 and M6 (left and right) and M5 and M7
(top and bottom). Global placement runs without its timing-driven and
routability-driven passes, because with these pin counts those passes alone
took longer than the run budget. The fanout and timing repair after
placement are the stock steps.

``rft_book`` is the exception in die size. Its RAMs have 16 rows in the
layout configuration but sit on register-file macros of 32, so its 44 macros
(52 in the ratio build) and their halos did not fit beside the cells inside
the macro ring of a die sized for 40 % (MPL-0040), and its die is sized for
25 %. It also registers about 1,300 input bits straight into flops, each of
which needs about 450 ps of hold delay behind the clock tree of that die, so
its hold repair uses the library's hold cells as ``rft_dec`` does.

RAMs
~~~~

In layout the RAM wrapper is replaced by ``syn/rft_ram_1r1w_macro.sv``. An
array of up to 4,096 bits stays in flops. A larger one is tiled onto the
ASAP7 register-file macros, which are one-read one-write with a registered
read port:

.. list-table:: Macro choice
   :header-rows: 1

   * - RAM depth
     - macro
   * - 65 and more
     - ``fakeregfile_128x64``
   * - 33 to 64
     - ``fakeregfile_64x64``
   * - up to 32
     - ``fakeregfile_32x46``

Banks are selected by the high address bits and the bank of a read is kept
for the cycle after, and columns are padded to the macro width. The write
mask follows the bank write enable. A mask tied high would cost one tie cell
per mask pin (64 per macro) after the flow's tie fanout repair. In ``rft_dec``
64 of the 66 cells that detailed placement could not legalize (DPL-0036) were
the mask tie cells of one ladder macro, left on the macro's pin edge next to
the top of the core. The simulation models of the three macros are in
``syn/macros``. Like the behavioural wrapper they hold the read data while
the read enable is low and return the old word when a read meets a write to
the same address. ``dv/netlist/ram_check.sh`` compares the tiled wrapper
with the behavioural one in Icarus on eight shapes.

Reduced configurations
~~~~~~~~~~~~~~~~~~~~~~

A unit that would pass about 40,000 cells is laid out at a smaller
configuration, given as ``RFT_CFG_<unit>`` in ``syn/config.mk`` with its
reason beside it. Only counts and depths shrink. Prices, quantities and
sequences keep their widths, so every kind of path of the full size is still
in the unit. The frame tag is the one width that shrinks, and only in
``rft_book``. Its journal keeps an entry count and a verdict per line and tag
value, 512 counters at 8-bit tags, so the layout takes 3-bit tags (seven per
line, wrapping from 7 to 1). The counters, verdicts and reuse checks are the
same logic at any width, and every unit takes the width from ``CFG``, so the
whole block can be simulated at that configuration. The tests that pass and
fail there are listed beside it in ``syn/config.mk``.

We size a configuration with the flow's synthesis step
alone. Placement then adds one tie cell per reset flop (for the unused set
pin), a buffer on every used port and the repair buffers, so the full-size
``rft_csr`` of the time it held the tables grew from 97,714 cells after
synthesis to 128,135 after placement.

.. list-table:: Layout configuration per unit (cells after the flow's synthesis)
   :header-rows: 1

   * - unit
     - configuration
     - cells
     - run by
   * - ``rft_rx``
     - full size
     - 6,243
     - ``make pnr``
   * - ``rft_arb``
     - 2 channels
     - 32,595
     - ``make pnr``
   * - ``rft_csr``
     - 16 instruments, 4 spreads
     - 29,336 with the tables (9,975 at full size without them, by ``make synth``)
     - ``make pnr-place``
   * - ``rft_dec``
     - full size
     - 122,757 (64,145 with 4 levels and 16 spreads)
     - ``make pnr-place``
   * - ``rft_syst``
     - 4 levels
     - 86,302 (measured with 16 spreads)
     - ``make pnr-place``
   * - ``rft_book``
     - 16 instruments, 2 levels, a 32-entry journal, 3-bit tags
     - 33,967 (42,182 with a 64-entry journal and 4-bit tags)
     - ``make pnr``
   * - ``rft_recov``
     - full size
     - 69,615 with 64 instruments, 4 levels, journal 64, pool 256, window 64 and staging 32
     - ``make pnr-place``

The counts of ``rft_arb`` and ``rft_dec`` were taken on the RTL after the
tables moved into the units, and the others before. ``rft_dec``, ``rft_syst``
and ``rft_recov`` have no configuration under the limit. Their rows and ladders are typed with
``RFT_LEVELS_MAX`` levels whatever ``CFG.levels`` is, so fewer levels or
spreads leave most of the flops in place. A smaller depth can even add cells,
because a RAM of 4,096 bits or less moves from the macros into flops. For
example ``rft_dec`` with 16 spreads keeps its leg prices (16 entries of 192
bits) in 3,072 flops. These units are run by ``make pnr-place`` only, and of
them only ``rft_dec`` has been placed so far.

``rft_csr`` used to hold the tables and drive all of them, more than 13,000
output bits, to every unit, which is why it was given a reduced layout
configuration. Now that the tables live in the units that read them,
``make synth`` gives 10,046 cells at full size, against 86,969 for the
version with the tables. Its worst path before placement (-825.5 ps) starts
at a flop with about 410 unbuffered loads at that stage. Every AXI4-Lite
output comes from a flop and no path runs from an input to an output. The
worst path from an input (358.2 ps of slack) runs from ``s_axil_awaddr``
through the table decode to the write response flops, and the worst path to
an output has 936.3 ps. The new RTL has not been placed yet.

Gate-level test
~~~~~~~~~~~~~~~

The whole block is tested as a netlist at a reduced configuration, because
at full size it has 797,590 cells in ``make synth``,
which is too large to simulate on our machines. ``dv/netlist/synth_top.sh`` runs the flow's own synthesis step on
``rft_top`` with ``syn/config.mk`` and the RAMs on the register-file macros,
and passes the configuration of ``dv/netlist/top_cfg.txt`` as ``CFG``:

.. list-table:: Netlist configuration
   :header-rows: 1

   * - field
     - full size
     - netlist
   * - instruments
     - 256
     - 16
   * - levels
     - 10
     - 4
   * - spreads
     - 64
     - 8
   * - journal, pool, window, staging
     - 256, 1024, 128, 64
     - 64, 128, 32, 16
   * - line queue
     - 256
     - 64

Channels, legs, book copies, the decision queue and the tag and sequence
widths stay at their full size. The testbench uses 16 instruments and 8
spreads, so every instrument and spread it configures is still there. At
this configuration the netlist has about 455,000 cells, 76 of them
register-file macros, and its synthesis takes about half an hour.

``make netlist`` synthesizes the netlist and runs two checks on it:

.. list-table:: Netlist checks
   :header-rows: 1

   * - script
     - simulator
     - what must hold
   * - ``dv/netlist/run_top.sh``
     - Verilator
     - ``startup`` of the top-level testbench passes against the reference
       model built for the same configuration
   * - ``dv/netlist/run_top_x.sh``
     - Icarus
     - starting with every register unknown, at least one control output is
       unknown in the first four clocks without reset, and after reset each
       of the 12 control outputs is 0 or 1 in each of 400 idle cycles

Both checks use the register-file models of ``syn/macros``. The Icarus check
simulates the platform's ASAP7 cell models. Verilator cannot take a flat
netlist of this size as it is, because its module inlining grows faster than
linearly with the number of instances in one module. ``run_top.sh`` therefore
hands Verilator a copy in which every cell instance is replaced by the
function of its cell, written by ``dv/netlist/cell_models.py`` from the ASAP7
Liberty files. A gate becomes an assignment, for example
``assign n = (a & b) | (c);`` for an ``AO21x1``, and a flop becomes an always
block on its clock and its asynchronous set and reset. Before the build, an
Icarus testbench from the same script drives each cell type of the netlist
and its function alike and compares them: every input combination for a
gate, and 4,000 random steps for a flop, with data and clock never changing
together. The Verilator build of the expanded netlist has not finished yet
(README, Known issues). The testbench takes the netlist
through two defines. ``RFT_TB_CFG`` sets its configuration, and
``RFT_TB_NETLIST`` instantiates ``rft_top`` without a parameter and leaves out
the cover points and the book bit flips, which reach into the RTL hierarchy.
A test that flips book bits fails in the netlist build. The stimulus
generator keeps its books within the configured number of levels, which
changes nothing at ten levels.

``book_ops`` does not fit the netlist configuration, because it writes all
ten levels of a book. The unit test of ``rft_rx`` is kept as well.
``dv/netlist/run_rx.sh`` takes the synthesized ``rft_rx`` netlist of a
layout run and simulates it in Icarus with the ASAP7 cell models, starting
with every register unknown. After reset every control output must be known,
and twelve frames from ``dv/netlist/rx_frames.py`` must come out as the 34
messages that the script wrote, in order, with a good frame end for each
frame.

The netlist of the IPv4 header sum in ``rft_rx_header`` merges the clear at
the type beat and the selection of the summed fields into XOR and majority
cells, and these pass an unknown input on even where the RTL selects zero. An
unknown sum, or an unknown previous beat while the first beat after reset is
parsed, therefore makes the header verdict unknown, and the frame tags stay
unknown from then on. We reset both registers for this reason. The input data
register, the older beats of the history and the UDP length are loaded before
they are read and are not reset.
