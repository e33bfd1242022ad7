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
   s_axil ──► rft_csr ──► regs to every unit, counters and status back

.. list-table:: Units
   :header-rows: 1

   * - unit
     - what it owns
   * - ``rft_rx`` (three)
     - Ethernet, IPv4 and UDP checks, message realignment across beats,
       malformed-message checks, frame tags, UDP checksum, length and
       duration limits, frame start and end events
   * - ``rft_arb``
     - line queues, the merge of A and B, the drain and redo inputs, the
       classifier, E, C, F and R per channel, gap timers and expiry
   * - ``rft_book``
     - the master and mirror book RAMs with SECDED, the read-modify-write
       pipeline, integrity checks, forwarding, the undo journal with
       retirement, rollback and redo, speculative tags, scrub, top of book,
       the kill of the oldest frame when the journal is full or a line
       takes a tag again that the journal still holds
   * - ``rft_frame_kill`` (two)
     - the merge of a killed frame into its line's end events, and the
       filtering of that frame's later messages and real end
   * - ``rft_recov``
     - staging and reorder windows, snapshot ingest and acceptance, the stale
       map, the replay pool and per-instrument replay
   * - ``rft_syst``
     - event masks, ready bitmap, scheduler and coalescing, mirror reads, the
       ten two-stage cells, the merge and the implied-out walks
   * - ``rft_dec``
     - thresholds, decisions, retracts and squash, the result RAM and the
       ladder read port, notifications, the output arbiter
   * - ``rft_csr``
     - AXI4-Lite register file, ``regs``, counters and status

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
   * - ``rft_book`` writes every copy of the row; a read issued in the next
     cycle sees it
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

Jobs start again in the cycle after ``rollback_active`` falls. A job takes
the validity of its instruments from the stale map as it stood at the start
of its issue cycle and again when its mirror rows arrive, so a stale mark set
by the event's own message makes its ladders invalid.

A bad frame's verdict is on ``end_valid`` no later than cycle 2 after its
``tlast`` beat, and ``rft_dec`` has the retract beat on ``m_axis_dec`` by
cycle 4.

Every unit takes the line A and B end events from ``rft_frame_kill`` rather
than from ``rft_rx``, and so does ``rft_arb`` for the messages, with no added
cycle. A kill from ``rft_book`` comes out as a bad end of the line's open
frame (cause ``RFT_END_KILLED``) in the cycle it arrives, so the rollback, the
retract, the squash, the requeue and the drops of staged and queued messages
are those of a real bad end. The frame's later messages and its real end are
then dropped. When the kill and the real end meet in one cycle, only the bad
end goes out. The kill's rollback walks the whole journal, which takes about
twice ``journal_depth`` cycles while the lines queue up.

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

Inside ``rft_book`` the read-modify-write pipeline does need forwarding,
because an operation reads the master three cycles before the previous
operations on the same row have written it. Every read is compared with every
write still in flight and the youngest match wins.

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
     - a message from a reorder window, in order
   * - ``redo_valid``, ``redo_ready``, ``redo``
     - entries resubmitted by the forward walk of a rollback; highest priority
   * - ``journal_room``, ``journal_wait``
     - ``journal_room`` is low when the journal has no entry left behind the
       one on ``cls``. An apply or shadow from a line or a window then stays
       in place and ``journal_wait`` is raised, and it is classified again
       after the rollback that the book starts
   * - ``line_hold``
     - from ``rft_book``, one bit per line: the line's head is not taken
   * - ``retire_valid``, ``retire``
     - an applied or buffered entry retired: C of ``retire.channel`` becomes
       ``retire.seq`` + 1
   * - ``rewind_valid``, ``rewind``
     - a rollback undid ``rewind.seq``: E becomes it, but not below R + 1
   * - ``start_valid``, ``start``
     - a snapshot started a channel: C = E = seq + 1, F = R = seq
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
       stale
   * - ``journal_applied``
     - bit i is set while the journal holds an applied entry of instrument i
   * - ``snap_write_valid``, ``snap_write_ready``, ``snap_write``
     - both rows of an accepted snapshot, written to every copy in one slot
   * - ``replay_valid``, ``replay_ready``, ``replay``
     - a buffered message replayed as final; takes slots that live applies
       leave
   * - ``pool_push_valid``, ``pool_push``
     - a retired buffered entry for the replay pool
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
   * - ``kill_valid``, ``kill_line``, ``kill_tag``
     - the frame that owns the oldest journal entry is treated as bad,
       because ``journal_wait`` found the journal full or a held tag is
       waiting. The pulse comes only while that frame is open and no
       rollback is pending
   * - ``a_start_*``, ``b_start_*``, ``line_hold``
     - a frame start whose tag still has entries in the journal raises
       ``line_hold`` for its line. ``rft_arb`` then takes nothing from that
       line until the old entries have left, and the tag's old verdict is
       kept until then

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
   * - ``head_valid``, ``head``
     - level 0 of the implied-in bid and ask of one job, with the job's tags
       and validity
   * - ``tail_valid``, ``tail``
     - every ladder of one job, written to the result RAM in one cycle
   * - ``kill``
     - the job met an uncorrectable error; no decision, no write

Book memories
-------------

Each book copy is two RAMs, one per side, of 256 rows of ten 72-bit level
words. The master serves the update pipeline and mirror k serves job slot k.
Slots are the legs in order and then the listed spread, so the calendar build
has four copies and the ratio build five. Every write goes to every copy in
the same cycle.

Error injection
---------------

The testbenches flip bits in the book RAMs through the ``flip(addr, bit)``
function of ``rft_ram_1r1w``, which exists only in simulation. Copy k of the
books is ``u_book.g_copy[k].u_copy`` (k = 0 is the master, k = 1 to
``CFG.legs + 1`` the mirrors of job slots 0 upwards), and each copy has the
RAMs ``u_bid`` and ``u_ask``. The address is the instrument, and level i of
the row occupies bits 72i to 72i + 71: data in bits 63:0 (price in 63:32,
quantity in 31:0), check bits in 70:64 and the overall parity in bit 71.

Physical design
---------------

The layout runs unit by unit, because the whole block is several times
larger than the flow can place and route in an hour. Each unit is the
top of its own OpenROAD-flow-scripts run on ASAP7 (``syn/config.mk``) with
one clock of 2560 ps and the constraints of ``syn/rft.sdc``. A quarter of the
period is assumed outside every unit port, as maximum input and output
delay, and the minimum delays are zero. Setup is checked at the slow corner
(WC) and hold at both corners.

``scripts/pnr.sh UNIT place`` stops after global placement, fanout repair
(``repair_design``), detailed placement and ``repair_timing``, which is the
point where the unit timing is judged (``make pnr-place`` runs every unit).
``scripts/pnr.sh UNIT finish`` continues through clock tree synthesis and
routing (``make pnr``). Both write a summary with the worst slack, the start
and end of the worst path and its logic depth, and fail when a report or a
figure is missing.

Every unit has the whole register block on its ports, which is more than
13,000 pins. The die is therefore sized for its pins as well as its cells,
with the pins one track apart on M4 and M6 (left and right) and M5 and M7
(top and bottom). Global placement runs without its timing-driven and
routability-driven passes, because with these pin counts those passes alone
took longer than the run budget. The fanout and timing repair after
placement are the stock steps.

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
mask is tied high. The simulation models of the three macros are in
``syn/macros``. Like the behavioural wrapper they hold the read data while
the read enable is low and return the old word when a read meets a write to
the same address. ``dv/netlist/ram_check.sh`` compares the tiled wrapper
with the behavioural one in Icarus on eight shapes.

Reduced configurations
~~~~~~~~~~~~~~~~~~~~~~

``rft_syst`` is placed with four levels instead of ten (``RFT_CFG_rft_syst``
in ``syn/config.mk``). The cells, the merge and the walks keep their
per-level logic, so only their number and the ladder width shrink. Every
other unit is run at the full size of the calendar build.
