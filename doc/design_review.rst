Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review worked further cases
through the plan as fixed. Every finding is below with its failing case, its
severity, the fix and the test or run that covers it. Test names are those of
the top-level testbench (``dv/tests/cases``), and Murphi runs are those of
``make model``, described in the protocol model document. Rows DR-17 to
DR-24 are failures that the models found on their own, with their shortest
cases in that document.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A bad frame's last event ends in its tlast beat. The message is
       classified after the verdict, so its jobs read rows that the undo has
       not restored yet and carry no tag. Jobs issued from the ready bitmap
       before the undo ends do the same.
     - critical
     - Each line has a speculative tag, held until the frame retires or its
       rollback ends. No job issues from the verdict to the end of the
       rollback, and decisions with the retracted tag are dropped.
     - ``bad_frame``, Murphi ``protocol_speculation`` and ``pipeline``
   * - DR-2
     - An integrity failure inside A's open frame raised F into the
       speculative range, and the frame then ended bad, so B's copies of the
       earlier sequences were lost. A snapshot accepted while the journal held
       applied entries of its instrument was overwritten by their undo.
     - critical
     - Separate floors F and R. A stale event raises F only to C - 1 and only
       expiry raises R. The undo of an integrity failure clears its stale
       mark. A snapshot is refused while the journal holds an applied entry of
       its instrument.
     - ``header_errors`` (bad ends carrying a wrong quantity), Murphi
       ``protocol_speculation`` and ``protocol_errors``
   * - DR-3
     - An instrument with a message in every frame never became valid, because
       validity waited for an empty pool list and no buffered entry in the
       journal at the same time.
     - critical
     - The replay goes on from the pool into the instrument's chain in the
       journal, converting entries in place, and the instrument becomes valid
       as it passes the newest one, with the flip bypassed to the book stage.
     - Murphi ``protocol_errors``, ``protocol_gaps`` and ``pipeline``,
       ``rft_book`` unit test ``journal_replay``, ``replay_into_journal``. The
       recovery at line rate is ``replay256``. The journal step follows a
       chain of the instrument's buffered entries.
   * - DR-4
     - Book reads were not ordered with writes in flight, so reads during
       drain, redo and replay bursts missed recent updates, and a late job
       could read a leg in the middle of a later event.
     - critical
     - Every master read takes the youngest write in flight. Jobs need no
       forwarding because the job read delay equals the write latency. A
       queued spread touched by a later message goes back to the event mask.
     - ``ladder_race``, ``ab_dup`` and Murphi ``pipeline``
   * - DR-5
     - An event whose last message was buffered or failed a check never ended,
       a spread with a stale leg kept an old valid ladder, and replayed
       end-of-event flags closed live events.
     - critical
     - Every apply-class message reports its channel and end of event. A stale
       change queues the spreads of the instrument, and the read port clears
       validity for stale legs. Replay and snapshot writes never touch the
       event masks.
     - ``stale_eoe``, ``gap_expiry``
   * - DR-6
     - A gap expiry left a running replay going, so an instrument that missed
       a message in the new gap became valid.
     - critical
     - Expiry abandons every replay on the channel.
     - Murphi ``protocol_gaps``, ``expiry_during_replay``
   * - DR-7
     - F stood still while E moved more than 2^31 past it, so serial
       comparisons flipped. Starting C and F at zero does the same for a first
       sequence of 2^31 or more.
     - critical
     - C and F start from the channel's first message, and F and R are dragged
       to at least C - 2^30.
     - Murphi invariant on every comparison (the model's runs are too short
       to need the drag), ``seq_wrap`` and ``first_seq_high``. The drag
       itself is not reached in simulation.
   * - DR-8
     - Multi-beat decision packets put later decisions of a two-sided event on
       three spreads past 20 cycles, and a retract could not pass a packet
       already on the wire.
     - critical
     - Every output packet is one beat, and the verdict is registered by the
       second cycle after tlast.
     - ``fanout3``, ``bad_frame``
   * - DR-9
     - The recovery budget missed the wait for the snapshot's frame to end,
       shadows took update slots, and a full pool discarding replayed entries
       abandoned the replay.
     - major
     - Journal-only classifications take no update slot, pool entries carry a
       consumed bit, and the budget is 532 of 600 cycles.
     - Murphi ``protocol_errors`` and ``protocol_gaps`` (consumed bits),
       ``replay256`` (recovery time measured) and ``pool_overflow``
   * - DR-10
     - The radix-4 division by 3 takes about 3.2 ns, more than a cycle.
     - minor
     - It is split across the two normalisation cycles.
     - ``make synth`` timing report of ``rft_syst`` (run; the unit does not
       meet 2.56 ns yet, a known issue)
   * - DR-11
     - X stale and C = 10. A's open frame buffers 10 to 12 (11 deletes X's
       best bid), B's copies are shadows, and E = 13. A snapshot with S = 12
       passes and X becomes valid. A's frame ends bad, E rewinds to 10, and
       B's shadows are redone as applies, so 11 deletes a second level.
     - critical
     - The specification keeps S per recovered instrument until C passes it
       and journals every message at or below S without changing the book.
       The model passes with this rule and finds a variant of the case
       without it.
     - Murphi ``protocol_speculation``, ``rft_book`` unit test ``held``,
       ``snapshot_kept_redo``, ``held_entry_replay``
   * - DR-12
     - Draining the reorder window moves a line's speculative tag back to an
       older frame.
     - minor
     - A drained message never changes the tag, as the specification states.
       With the rule switched off the message model finds no failing run,
       because a line delivers in order and the window only holds messages
       ahead of E.
     - Murphi ``protocol_speculation``
   * - DR-13
     - A classifier hold for queued spreads stops coalescing and loses input at
       larger fan-out.
     - major
     - The design has no hold. A queued spread touched by a later message goes
       back to the event mask and is counted as coalesced. The pipeline model
       confirms that no job then reads the middle of an event.
     - Murphi ``pipeline``, ``ladder_race`` and ``fanout16`` (16 spreads on
       one leg at line rate, no input lost, coalescing counted)
   * - DR-14
     - A corrupted sequence (bit 30) in the first frame starts the channel at
       the wrong value, and the rollback leaves C and F there, so the channel
       drops every message until reset.
     - critical
     - A channel starts, and an expiry chooses its new E, only from frames
       that ended good, and an open frame keeps its staged messages across an
       expiry. The model reproduces the case without the fix and passes with
       it.
     - Murphi ``protocol_speculation``, ``start_bad_first``
   * - DR-15
     - Frame tags are reused, so a retract cancels old decisions of good frames
       with the same tag.
     - major
     - The retract carries the decision number current when the frame took
       its tag, and order entry cancels only from that number. The model
       reproduces the case with the number left out and passes with it.
     - Murphi ``protocol_speculation``. The order-entry model of every
       top-level test cancels by tag and number, but no test yet reuses a tag
       while an older decision with it stands.
   * - DR-16
     - Spread P does not use the bad frame's rows but had a job carrying its
       tag. Its valid decision is cancelled and never issued again.
     - major
     - Each spread keeps the tags of its latest job, and after a rollback every
       spread whose latest job carried the retracted tag is queued again. The
       model reproduces the case without this rule and passes with it.
     - Murphi ``protocol_speculation``, ``retract_requeue``
   * - DR-17
     - A line reuses a tag while an older good entry with that tag waits in
       the journal behind the other line's open frame. The new frame with
       that tag ends bad, and its rollback discards the good entry.
     - critical
     - A line never takes a tag that the journal still holds. If it would,
       the frame that owns the journal's oldest entry is treated as bad, as
       for a full journal.
     - Murphi ``protocol_speculation``, ``tag_reuse``, ``journal_full``
   * - DR-18
     - A replay converts a buffered journal entry in place, and the entry
       retires while the replay still runs, so it goes to the pool and is
       applied a second time.
     - critical
     - A converted entry retires as final while its replay still runs
       unfailed, and never goes to the pool then (DR-30 covers an abandoned
       replay).
     - Murphi ``protocol_errors``, ``rft_book`` unit test ``journal_replay``
       (converted entries retire without a pool push), ``replay_into_journal``
   * - DR-19
     - A snapshot is accepted while the journal holds a failed (integrity)
       entry of its instrument, and that message is lost.
     - major
     - A snapshot is refused while the journal holds an applied, held or
       failed entry of the instrument.
     - Murphi ``protocol_errors`` (partly: the combined run does not finish
       in five minutes), ``snapshot_over_failed``
   * - DR-20
     - A held entry (at or below a kept S) of an instrument that went stale
       again retires and is discarded, so the next replay misses it.
     - major
     - Held entries count as applied for the snapshot refusal and go to the
       pool when their instrument is stale.
     - Murphi ``protocol_errors``, ``rft_book`` unit test ``held``,
       ``held_entry_replay``
   * - DR-21
     - A second snapshot during a running replay rewrites the book and its
       replay skips pool entries that the first replay already consumed.
     - major
     - Snapshots are decided without waiting for replays, replays are
       queued, and a snapshot for an instrument whose replay is queued or
       running is ignored and counted.
     - Murphi ``protocol_errors``, ``recovery_race``, ``snap64``
   * - DR-22
     - The instrument's valid flip is not bypassed to the book stage, so the
       next live message still sees it stale and is buffered after the replay
       has ended, and is never applied.
     - critical
     - The flip is bypassed to the book stage's stale-map read.
     - Murphi ``pipeline``, ``replay256``
   * - DR-23
     - A replay ends in the middle of an event and queues the spread at once,
       so its job reads the event half applied.
     - major
     - A stale-to-valid change leaves a spread that is marked in its
       channel's event mask there, to be queued at the event's end.
     - Murphi ``pipeline``, ``rft_syst`` unit test ``event_masks`` (a stale
       change inside an event), ``replay_mid_event``
   * - DR-24
     - A rollback ends with the channel inside an event, but a spread queued
       by the bad frame's event end stays queued, and its job reads the event
       half applied.
     - major
     - When a rollback ends inside an event, the channel's queued spreads go
       back to its event mask.
     - Murphi ``pipeline``, ``rft_syst`` unit test ``rollback_inside_event``,
       ``rollback_mid_event``
   * - DR-25
     - Order entry holds ``m_axis_dec_tready`` low for a long time while one
       line sends 33 frames that end bad. Each queued a retract, the queue of
       32 per line overflowed, and a decision from a bad frame stayed live.
     - critical
     - A retract is needed only for a frame whose tag is carried by a
       decision already presented on the port. Other retracts are left out
       while one of their line waits, so at most two per line wait, and an
       assertion checks the bound.
     - ``retract_stall`` (5,000 cycles of back-pressure), ``bad_frame`` and
       every test with bad frames (4-cycle bound with ``tready`` high)
   * - DR-26
     - A rollback sends a decision a second time without retracting the
       first. The top-level scoreboard matched any number of equal decisions
       against one decision of the model, so no test failed.
     - major
     - The scoreboard matches decisions one to one, in the model's order per
       spread and direction, and requires equal sets where nothing was
       coalesced or dropped.
     - A copy of the RTL whose ``rft_dec`` sends one decision twice fails
       ``startup``, ``book_ops``, ``random``, ``fanout3`` and ``stress``
   * - DR-27
     - A channel with 64 stale instruments gets 64 snapshots back to back.
       Snapshots were decided one at a time together with their replay, the
       buffer of 128 messages filled, and whole frames were dropped and
       counted as malformed.
     - major
     - Snapshots are decided without waiting for replays, the buffer holds
       256 messages, and a frame dropped for lack of room has its own
       counter.
     - ``snap64`` (no frame dropped; replays still run one at a time, a
       known issue)
   * - DR-28
     - A rollback undoes a channel back to the first message applied after
       a snapshot start. The scheduler read the channel as inside an event,
       so spreads queued again for the retracted tag waited for the next
       event end.
     - major
     - Each apply keeps the channel's event state from before it, and the
       undo restores it.
     - ``retract_stall``, ``rft_syst`` unit test ``rollback_first_event``
   * - DR-29
     - With narrow tags, a frame started during a rollback reused the bad
       frame's tag after the backward walk released it, and the forward walk
       then redid the bad frame's entry.
     - major (needs 255 frames in one rollback at the shipped tag width)
     - A tag stays counted until the forward walk has passed its entries.
       A bounded run at 2-bit tags still finds a variant at step 26 (a
       known issue). ``make formal`` runs the sequencing proof at 3-bit tags
       with frames at least 10 cycles apart, where it passes to depth 30.
     - Bounded proof at 2-bit tags (outside ``make formal``), ``make formal``
       ``arb_journal``
   * - DR-30
     - A replay converts entries of an instrument and is then abandoned by a
       bad end that undoes one of them. The good converted entries retired
       as final, so a later snapshot from before them replayed without them
       and the book missed their updates.
     - critical
     - A converted entry of an instrument that is stale when it retires goes
       to the replay pool, unless the replay that converted it still runs
       unfailed.
     - ``converted_retire`` (abandoned by an undo and by an integrity
       failure), ``rft_book`` unit test ``journal_replay``
   * - DR-31
     - Bad frames and good frames alternate closely on one line. The squash
       window dropped every decision of the line at or after its base tag,
       so the good frames' decisions were lost.
     - major
     - Each line keeps a bad flag per frame tag, set by the bad end and
       cleared when a new frame takes the tag, and only decisions whose tag
       is flagged are dropped.
     - ``squash_good``, ``bad_copy_storm``, ``squash_room``
   * - DR-32
     - A journal-full kill follows a rollback while a line sends copies of
       messages already final. The copies waited in the line queue through
       both walks, and 98 to 156 per line were lost to a full queue.
     - major
     - A line message below C of its channel is counted as a duplicate on
       arrival and takes no queue room.
     - ``rollback_chain_a``, ``rollback_chain_b`` (no message lost, every
       counter compared)
   * - DR-33
     - A snapshot is decided as a channel start in the cycle in which the
       channel's first good frame starts it. The start then landed on a
       started channel and moved C back.
     - major
     - The arbiter drops a snapshot start on a started channel, and
       ``rft_recov`` reads the same started bit and decides the snapshot
       again. A first good frame that ends in the cycle of a snapshot start
       leaves the channel to the snapshot. Assertions check one start per
       channel and that C never moves back.
     - ``start_race`` (19 offsets, both orders hit on both builds)
   * - DR-34
     - Two bits of a top-of-book word flip and ``TOB_PRICE`` is read. A wrong
       level comes back, counter 21 stays and the instrument stays valid. A
       single flip reads right but is neither counted nor rewritten, so a
       second flip in the word makes it uncorrectable.
     - major
     - The top-of-book copy reports its errors with the other copies. A
       corrected word is counted and written back, and an uncorrectable one
       is counted, reads as zero and makes the instrument stale. Row writes
       keep the copy's write port, and a write-back that finds the port taken
       becomes a scrub through the pipeline.
     - ``tob_ecc``, ``rft_book`` unit test ``tob_ecc`` (write-back against
       row writes of the same and of another instrument)
   * - DR-35
     - Line B's open frame staged 1004 to 1015 as ahead while E = 1001. Line
       A's copies of 1004 and 1005 were applied before B's frame ended good,
       so the window insert found E = 1006 and dropped B's 1004 and 1005. A's
       frame then ended bad and E went back to 1004, which no message
       delivered again. The gap expired and every instrument of the channel
       went stale.
     - critical
     - A staged line message, or one whose frame was open when it was
       classified, goes back to the classifier when E has reached it at the
       window insert, and becomes an apply, a shadow or a duplicate. Such
       entries wait out a rollback. Window slots keep lap bits, so an entry
       that E passes after its insert stays until E is rewound to it.
     - ``staged_redo`` (both builds)
   * - DR-36
     - At line rate on both lines, with every leg in up to three spreads, an
       event of k messages queues up to 3k spreads, which start one per cycle.
       A message four cycles later that touches a spread not yet started sends
       it back to the event mask, coalesced (19 of 1,052 jobs in
       ``line_rate_events``).
     - major
     - A line apply on an instrument of at most three enabled spreads waits
       at the classifier while one of them is queued and not started.
       ``rft_syst`` registers the answer for the line heads and ``rft_arb``
       holds the pick. An instrument of more spreads coalesces as before.
     - ``line_rate_events`` (both builds, 0 of 1,071 jobs coalesced),
       ``rft_syst`` unit test ``head_holds``
   * - DR-37
     - A line message of a frame that has already ended good is classified as
       ahead in the cycle in which the same line's next frame ends bad. The
       staging discard for that bad end blocks its push, the sequence is lost
       and the channel waits for its gap to expire.
     - major
     - The staging FIFO rewinds to its commit pointer first and then takes a
       push that commits at once, because the frame that ended bad has
       staged nothing yet.
     - ``staged_lag_bad`` (both builds; its sequence checks pass, and its
       ahead count is listed as a known failure)
   * - DR-38
     - A message that a rollback's forward walk or a window drain finds ahead
       is pushed into its line's staging FIFO and committed at once. The
       commit also releases entries of the line's open frame pushed before
       it, so they reach the window even if that frame then ends bad.
     - critical
     - Redone and drained entries of ended frames go to the window insert
       through a register of their own and never enter a staging FIFO.
     - ``staged_open_bad`` (both builds)
   * - DR-39
     - Another frame's bad end comes while a good frame's staged messages are
       still going back to the classifier. Its rollback redoes only those
       already classified, and the jobs it held run on books without the rest.
     - minor
     - None in the RTL. The specification gives the times at which staged
       messages enter the window and go back to the classifier, and rule 5
       of its rollback keeps every job out of a book in the middle of an
       event, so such decisions are allowed. The reference model times the
       entries the same way and keeps the decisions of every timing that the
       specification leaves free.
     - ``staged_redo_plain`` (both builds); ``staged_redo`` and
       ``bad_both_long`` still fail their decision match on other jobs
       (known failures)
   * - DR-40
     - Line B's good frame staged 42 messages that line A's copies had
       already applied and retired, so all of them were below C when B's
       frame ended. Each went back to the classifier through the window's
       one-entry register, one every two cycles, and held both line heads of
       every channel meanwhile. An event on another channel three cycles
       later made its first decision after 96 cycles.
     - major
     - A staged message below C is counted as a duplicate at the window
       insert and goes no further. One between C and E still goes back to
       the classifier but holds no line. Only one at E holds the lines on its
       way, because a line copy classified first would take its class.
     - ``staged_dup_latency`` (both builds)
   * - DR-41
     - Line A's 24-entry frame ends bad, and during its rollback line B ends
       three one-message frames bad 11 cycles apart. The bad-end FIFO of two
       per line is full at the third, which is lost: it is neither rolled
       back nor counted (counter 23 44 of 56 over 16 such rounds), and the
       assertion ``bad_end_kept`` fails.
     - major
     - Nothing is classified while a bad end waits, so in a run of rollbacks
       only the first bad end of each line can have journal entries. That end
       keeps a slot with its tag, and every later end of the line is counted
       and rolled back without a walk, in turn.
     - ``bad_end_burst`` (both builds), ``rft_book`` unit test ``bad_burst``
   * - DR-42
     - Line B's frame of 15 messages ends bad while line A's copy (tag 5)
       is still open, with 12 of A's copies in the journal as shadows. The
       rollback's forward walk applies them, but only a line apply set a
       line's speculative tag, so the six jobs that start after the rollback
       leave with tag 0 for line A. A's bad end 410 cycles later retracts
       tag 5 and cancels none of them, although they were computed from its
       messages.
     - critical
     - A redone apply or buffering of a frame that has not ended takes the
       line's tag as a line apply does. A redone entry of the tagged frame
       after its end only moves the tag's journal index. The assertion
       ``open_frame_tag`` checks outside rollbacks that a line with an
       apply-class entry of an open frame carries that frame's tag.
     - ``redo_open_tag``, ``redo_open_tag_stale``, ``redo_open_tag_good``
       (both builds), ``rft_book`` unit test ``redo_open_tag``

Review of the table move
------------------------

The register block once held every table in flops and drove all of them to
every unit. Moving the tables into the units that read them, and sizing rows,
ladders and tables from the configuration, changed the architecture, so the
amended plan had its own review by a reviewer who had no part in it. Its
findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CL-1
     - Spread 5 is redefined from legs 10 and 11 to legs 20 and 21 with no
       job queued. Leg 10 then takes a double-bit error, and spread 5 is not
       made ready because it no longer uses leg 10. A ladder read of spread 5
       checks legs 20 and 21 and returns as valid a ladder built on leg 10.
     - high
     - Each job carries the definition that it used to the result row, and
       the read port checks the stale map for the instruments of that
       definition. A write to a spread's definition makes the spread ready.
     - ``redefine_stale`` (both builds), ``rft_syst`` unit tests
       ``redefinition_readies`` and ``tail_definition``
   * - CL-2
     - Instrument 10 is disabled while valid. Its next incremental is
       discarded, and spread 5 keeps publishing valid ladders from its frozen
       book. Gap expiry only marks enabled instruments stale, so the book
       never heals. A channel move fails the same way.
     - high
     - A write that changes an instrument's enable or channel, in either
       direction, makes it stale, as an integrity failure does on the channel
       that it has after the write. The stale map's owner keeps its own copy
       of the instrument table.
     - ``inst_disable``, ``inst_reenable`` (both builds)
   * - CL-3
     - With every leg in six spreads at line rate, a job reads the threshold
       RAM every cycle, so a software read-back of a threshold waits as long
       as the traffic lasts, and a write that disables a side waits behind it.
     - medium
     - The thresholds stay in flops in ``rft_dec`` with a read select of
       their own, so a table read never shares a port with the jobs. Every
       table access is answered at most 9 cycles after its last handshake.
     - ``table_readback_load`` (9-cycle bound enforced on every access),
       the ``csr_axil`` proof of the bound
   * - CL-4
     - Timing crossing paths only at a reduced configuration passes paths
       that fail at full size, where an 8-bit id is compared with 256 slots
       and drives 256 loads.
     - medium
     - ``make synth`` times every unit at full size, against the same port
       budget as the layout, and then the whole block linked from the unit
       netlists, with the worst path between two units.
     - ``make synth`` per unit and for the whole block at full size (the
       crossing paths miss before placement, see known issues)
   * - CL-5
     - A port delay split that uses the whole period leaves nothing for the
       route between units and the skew between their clock trees, so two
       units that each meet zero slack fail when assembled.
     - medium
     - ``syn/rft.sdc`` gives each side of a unit-to-unit path half of the
       period less a 128 ps route reserve and a 128 ps skew reserve, and
       keeps half the skew reserve as minimum delay on each side.
     - ``syn/rft.sdc``; ``make pnr`` meets it in ``rft_rx`` and ``rft_csr``.
       After ``make synth`` an OpenSTA check finds no path from an input port
       to an output port in ``rft_arb``, ``rft_syst``, ``rft_dec`` and
       ``rft_csr``. ``rft_recov`` has one, and ``rft_book`` and ``rft_rx``
       were not checked (known issues)
