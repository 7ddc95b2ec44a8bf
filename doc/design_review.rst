Design review
=============

The plan of the block was reviewed against its requirements before any RTL
was written, by working concrete cases through it: operations that meet on one
piece of state, full queues, and errors and resets in mid-operation. A second
reading of the plan added the cases S1 to S6, and the reviews of later
changes below added the cases H, O, N, G and K. Every case below failed under
the text it was worked against. The specification carries each fix.

The last column names the test, proof or run that covers the case. A case
whose test is not written yet says so, and stays open in the known-issues list
of the README until it has one.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Flit E is lost on the first segment and the receiver holds E+1 to
       E+32. A 32-position window drops E+32, which the transmitter never
       resends, so a flit seen clean becomes a gap.
     - high
     - The window covers 37 positions, E to E+36 (see S1).
     - ``tb_review_r1_hold32``
   * - R2
     - A flit written into slot ``seq mod 32`` before its verdict is
       overwritten by a replay or a bad flit whose header names the same slot,
       and the slot releases the wrong bytes.
     - high
     - 40 slots from a free list. A slot is bound only on a good verdict, and
       no write targets a pending, held or releasing slot.
     - ``tb_review_r2_alias``, and the slot ownership checks bound into the rebuilder
   * - R3
     - Flits dropped beyond the window while a NAK is pending are marked seen
       by the matcher, so the go-back copies are refused and lost.
     - high
     - The rebuilder decides storage from its own state. The matcher only
       classifies.
     - ``tb_review_r3_goback``
   * - R4
     - A 12 and 16-byte transaction mix at full rate needs 10 cycles per flit
       at two headers per cycle, against 9.06 cycles per flit arriving.
     - high
     - The framer finds every header of a beat each cycle, and the checker
       takes four headers per cycle per direction (see S5).
     - ``tb_txn_dense_reads``, ``tb_txn_dense_writes``, ``tb_txn_traffic``
   * - R5
     - Held flit E+k is checked 37 + 4k cycles after the replay, beyond 64
       cycles for k of 7 or more.
     - high
     - None within the area budget. The requirement stands, the held case is
       measured and listed as a known issue.
     - ``tb_txn_review_r5`` prints the figure for each held flit. ``tb_latency`` measures the link-level events, which are never held
   * - R6
     - One flit with 59 tag reuses, or one tick expiring 512 reads, floods a
       merger that takes one event per cycle.
     - high
     - Counters take increments directly. Sources coalesce repeats, flit
       events go ahead of timer events, and a lost event is counted and
       raises an interrupt.
     - ``tb_txn_review_r6``, and ``tb_regs_w1c_race``, which fills the event log and checks the lost count and its interrupt
   * - R7
     - Gearboxes without clock gating and an unshared CRC matrix use most of
       the area margin.
     - medium
     - Clock-gated gearbox rows and a shared CRC matrix, both synthesized
       first.
     - ``make synth``
   * - R8
     - A selective replay is bad at the monitor only. The NAK never retires,
       so a false NAK-with-no-replay is reported.
     - medium
     - The far end's ACK passing the NAKed sequence retires the NAK, counted
       as answered but unseen.
     - ``tb_match_unseen_replay``
   * - R9
     - After a long monitor-only outage, stale sequence state turns every
       ACK into an ACK of an unsent flit and fresh flits into mismatching
       replays.
     - high
     - An outage longer than ``RESEED_CFG.CYCLES`` makes the sequence state
       unknown, and the first good flit reseeds it behind one realign gap.
     - ``tb_review_r9_outage``, ``tb_review_realign_held``, ``tb_review_realign_replay``
   * - R10
     - After a flush or a loss of alignment the aligner waits for a
       start-of-data marker that a running link does not send again.
     - high
     - Alignment is also acquired at the first data beat after any ordered
       set, and confirmed by two good verdicts.
     - ``tb_reset_mid_traffic``, ``tb_flush_mid_traffic``, ``tb_reset``
   * - R11
     - A held write that overdrew its credits is checked after a later credit
       update and passes.
     - medium
     - Credit checks use the limit in force at the transaction's arrival
       time, from a short history.
     - ``tb_txn_review_r11``
   * - R12
     - An APB write just after reset is accepted while the register file is
       still held in reset.
     - low
     - ``pready`` stays low until the synchronized reset is released, and the
       specification states the first cycle of an access.
     - ``tb_reset_mid_traffic``, ``tb_flush_mid_traffic``
   * - R13
     - A trigger condition over two comparators fires on two different items
       of one cycle, and one cycle can add several occurrences.
     - low
     - The specification defines matching per cycle and one occurrence per
       cycle.
     - not built yet
   * - S1
     - A replay into a full hold advances E only after its release, so the
       first new flit after it falls outside E to E+32 and is lost. Two
       back-to-back copies of E both bind a slot.
     - high
     - Window E to E+36, and the window and duplicate tests are made at the
       verdict.
     - ``tb_review_s1_full_hold``
   * - S2
     - After a short loss of alignment the transmitter replays from its oldest
       unacknowledged flit, and reseeding there delivers flits twice.
     - high
     - Sequence state, held flits and the replay table survive a loss of
       alignment. Only a long outage reseeds.
     - ``tb_review_s2_short_outage``, ``tb_review_short_outage_acks``
   * - S3
     - Both directions hold flits for a replay, and each direction's checks
       wait for the other's watermark, so neither moves.
     - high
     - Checks that the known state satisfies pass at once, and only apparent
       failures wait, without blocking later headers.
     - ``tb_txn_review_s3``
   * - S4
     - A go-back NAK retired by its first replay, or by the far end's ACK,
       leaves the rest of the go-back replay classified as timeout replays.
     - high
     - A go-back NAK pairs with every replay in its range, up to the highest
       sequence sent when it arrived.
     - ``tb_match_goback_train``, ``tb_match_second_goback``
   * - S5
     - One-dword writes at full rate carry 29.5 headers per flit, so a checker
       taking two headers per cycle leaves 11 per flit unchecked.
     - high
     - The checker takes the next four headers of a beat per cycle and
       direction, which covers 29.5 headers per flit. Bursts of one-dword
       reads, at most 256 before their completions, are absorbed by pausing
       the rebuilder's release.
     - ``tb_txn_dense_reads``, ``tb_txn_dense_writes``
   * - S6
     - The outstanding-read table holds only state and age, so a completion
       of the wrong length is not found and a timeout has no sequence to
       report.
     - medium
     - The table keeps each read's length and flit sequence, and timeouts are
       reported one read at a time.
     - ``tb_txn_review_s6``, ``tb_txn_completion_timeout``

Review of the checker on the hold memory
----------------------------------------

The checker was moved onto the rebuilder's hold memory as its queue, with a
registered ready from the framer to the release, four headers taken per cycle
from the framer's held beat, eviction when the release must make room, and
records in the tables for failures that the lagging direction could explain.
The written design was reviewed again by working cases through "Stream
rebuilding", "Transaction framer", "Protocol checker" and the design notes,
cycle by cycle where timing decides the outcome. Every case below failed under
the text as first written for this change.

The fix column gives the fix proposed for each case. Whether a fix is in the
specification and the RTL is shown by its covering test. A finding whose test
is not written yet, or fails, stands in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A completion held in the other direction for longer than the timeout
       (a replay after a lost NAK, or ``CPL_TICK`` at 256 and a long hold)
       lets the sweep report a false completion timeout, and the completion
       is then reported as unexpected.
     - high
     - The sweep times a read out only when the other direction's watermark
       has passed the tick that made it due, and counts the check
       unverifiable when the tick count would wrap first.
     - ``tb_txn_timeout_lag`` (not written yet)
   * - H2
     - A second completion on an early entry, or a reuse with no place for
       its record, is counted unverifiable and leaves the table off the link.
       The read that follows is never answered and times out, because such a
       check is not a cause of doubt.
     - high
     - An unverifiable tag check puts its table in doubt, as the design note
       on doubt intends.
     - ``tb_txn_early_unverifiable`` (not written yet)
   * - H3
     - A credit record waits with the limit 0xFFF8 and an update of 0x0010
       that arrived before it is applied. Compared as numbers, 0x0010 is not
       higher, and a false credit overflow is reported.
     - medium
     - Limits are compared modulo 2^16 wherever the text says higher or
       lower, as for exceeds.
     - ``tb_txn_credit_late_wrap`` (not written yet)
   * - H4
     - A reuse found through an answered record keeps the completion's length
       comparison with the older read, and reports a false length error when
       the record is decided.
     - medium
     - The answered record keeps the completion's length and fold, the read
       that pairs with it is compared instead, and the record is dropped. A
       displaced record's pending result is reported or counted.
     - ``tb_txn_tag_reuse``
   * - H5
     - With a selective replay, one direction's stream order differs from
       arrival order. Two reads on one tag in the replayed flit E and in E+1
       are reported at E+1 by the checker and at E by the stated model.
     - medium
     - The model applies each direction in stream order and compares arrival
       times only across directions.
     - ``tb_txn_replay_order`` (not written yet)
   * - H6
     - The watermark is at least 53 cycles behind the present, so on a clean
       link every cross-direction failure needs a record. Three tag reuses in
       one flit give two events and one unverifiable check, and a credit
       overdraft over ten flits is reported once.
     - high
     - A beat is taken once the other direction's watermark has passed its
       arrival time or once ``RebuildMarkLag`` plus six cycles have passed
       since it, or each table keeps records for one flit of violations.
     - ``tb_txn_clean_multi`` (not written yet)
   * - H7
     - An early entry without a record pairs on coarse time with a read that
       arrived after the completion, hides an unexpected completion and
       reports the read's own completion instead.
     - medium
     - A read pairs with an early entry on the exact 12-bit time in the data
       bank. The coarse time serves only the sweep.
     - ``tb_txn_clean_multi`` (not written yet)
   * - H8
     - Record decisions come at least 54 cycles after arrival, and sweep
       decisions of early entries up to about 1,100 cycles, on a clean link.
       Neither is listed as a reporting-latency miss.
     - medium
     - The figures are stated in the reporting latency section and listed as
       known misses, or the fix of H6 states its own figure.
     - ``tb_txn_latency_clean`` (not written yet)
   * - H9
     - After a reset in mid-traffic the counts restart at zero against
       cumulative limits, and for about half the counter positions every
       posted write is reported as a credit overflow.
     - high
     - After reset a count is unknown and its checks unverifiable, unless
       software states that the link starts after the reset.
     - ``tb_txn_check_reset_mid``
   * - H10
     - With ``CPL_TICK`` at 0 no tick comes, so one gap or flush keeps both
       tables in doubt until reset.
     - medium
     - Doubt lasts 2,048 cycles when aging is stopped, and the tick phase
       after reset, flush and a write of ``CPL_TICK`` is stated.
     - ``tb_txn_doubt_no_aging`` (not written yet)
   * - H11
     - A credit update and a transaction of the other direction in one cycle
       are ordered one way by the stated model and the other by the credit
       rule. A read and a stray completion in one cycle pair or not depending
       on which direction is taken first.
     - medium
     - A transaction depends only on the other direction's transactions that
       arrived strictly earlier, in every check.
     - ``tb_txn_same_cycle`` (not written yet)
   * - H12
     - An evicted last beat while the report queue is full reports its
       flit's overrun and violations with the previous flit's sequence number.
     - low
     - A report entry kept for an evicted flit end, or the deviation stated.
     - ``tb_txn_overrun_queue_full`` (not written yet)
   * - H13
     - The bank priority turn, the report queue's occupancy and drain, the
       sweep's phase and its several finds in one cycle, the events that
       survive a flush, and the per-cycle cap on unverifiable counts are not
       stated, so take cycles and eviction counts cannot be predicted.
     - medium
     - Each is stated as a rule.
     - ``tb_txn_overrun_exact`` (not written yet), and the clean-link tests with no uncertain
       checks
   * - H14
     - The design notes still describe the pause, a sweep of eight tags and
       the old overrun case, and give no cells for records, kept limits,
       doubt windows, tick counts, the sweep or per-direction copies.
     - medium
     - The notes are rewritten for this design with a cell figure each.
     - ``make synth`` of the checker alone, per submodule
   * - H15
     - The framer's ready rule lets the release read three beats in every
       four cycles, not two in three. A flit whose beats carry 9, 9, 9 and 2
       headers takes 10 cycles although it has only 29.
     - low
     - The release rate and the header rate per beat are stated from the
       rule.
     - ``tb_txn_review_r5``
   * - H16
     - The watermark section relies on the mark passing a flit's time no
       earlier than four cycles before its beat 0 is shown, which leaves
       beats 1 to 3 unprotected.
     - low
     - The section cites the rebuilder's rule that the mark passes a flit
       only after its beat 3 is read.
     - A bound assertion that the watermark never passes an item in the
       framer
   * - H17
     - During a hold in one direction, the other direction's credit checks
       past the last applied limit are unverifiable, against the expectation
       of the hold test.
     - low
     - The credit section states it, and the test expects no unverifiable
       tag checks only.
     - ``tb_txn_hold_answers``
   * - H18
     - A gap clears the other table's records without deciding or counting
       them, so a pending tag reuse vanishes.
     - low
     - Every cleared record counts one unverifiable check.
     - ``tb_txn_review_s3``
   * - H19
     - The credit row for limits that arrived after the transaction does not
       say what one kept limit decides.
     - low
     - The row reads every kept limit, with at least one kept.
     - ``tb_txn_review_r11``
   * - H20
     - Pairings with early entries that have no record send their length
       errors and unexpected completions to the timer event port at up to
       four per direction per cycle, while the port carries one a cycle.
     - medium
     - A header whose outcome needs the timer port is served only while the
       port is free, and the resulting rate is stated.
     - ``tb_txn_drain_early_lengths`` (not written yet)

Review of the checker's common order
------------------------------------

The checker's deferred decisions (records in the tables, early queues, pending
credit records, recent limits and coarse times) were replaced by one order of
both directions by order time, in which a direction waits behind the other
direction's watermark. The changed plan was reviewed by working cases through
it. The fixes are in "Protocol checker" and "Link assumptions" of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Both directions lose a flit and hold 32 behind it, and their replays
       come 10 cycles apart. The first direction drains 33 flits for 132
       cycles at one order time while the second waits behind it with a
       nearly full window. After four new flits its release must go ahead
       without the ready, and about 11 flits of headers are unchecked on a
       legal link.
     - high
     - Accepted as a capacity limit, because a larger window does not fit
       the SRAM limit. Every unchecked header is counted and reported in one
       overrun event per flit. The drain runs at one beat a cycle with the
       metadata read overlapped.
     - ``tb_order_both_hold``, ``tb_order_overrun_rate``
   * - O2
     - With per-beat arrival times at x1 and 8 Gb/s, beat 0 of a flit waits
       about 80 cycles in the gearbox, and the other direction's flits wait
       behind that watermark and are reported about 118 cycles after their
       last beat on a link with no hold. A direction whose input stops inside
       a flit freezes the other.
     - high
     - Order times come from the cycle in which the flit's last input beat
       completed (beat k at c - 2(3 - k)), and a flit still being received
       bounds the watermark by the current cycle.
     - ``tb_order_latency_modes``, ``tb_order_full_rate``
   * - O3
     - A direction is idle or unaligned for 40,000 cycles. Its next beat's
       time, compared modulo 2^16 with the last order time, looks older and
       is raised to it, so the direction stalls for about 25,000 cycles and
       then forces every flit out unchecked.
     - high
     - Order times are formed on 32 bits in the rebuilder, and the last one
       follows ``now`` minus ``OrderLag`` while the rebuilder is idle and
       restarts from it at a flush, so no comparison of the raise spans
       2^31 cycles after any quiet period. The checker compares 16 bits
       only between values a few hundred cycles apart.
     - ``tb_order_idle``, ``tb_order_unaligned``
   * - O4
     - The monitor loses flit n, which the far end accepts. The far end
       acknowledges only every eighth flit and returns the completion of n's
       read in a flit that acknowledges n-2, so the completion is applied
       before any gap and reported as unexpected on a legal link.
     - high
     - Every flit's acknowledged sequence must be the sender's latest
       accepted sequence, the partners follow this rule, and the gap that a
       flit's acknowledgement declares is ordered before its transactions.
       The specification states what a link with lagging acknowledgements
       can show.
     - ``tb_order_monitor_loss``
   * - O5
     - Software flushes after 40,000 posted credits against a limit of
       40,064. The count restarts at 0, and the first limit after the flush
       (40,096) makes a legal 4-credit write read as over the limit modulo
       2^16, for about 7,000 credits.
     - medium
     - After a reset, flush, gap or overrun the consumed count is a lower
       bound seeded from the first limit minus the pool in CREDIT_POOL, and
       only a lower bound beyond the limit is an overflow.
     - ``tb_order_flush_edge``, ``tb_order_reset_edge``

Review of the written common order
----------------------------------

The specification's sections on order times, watermarks, credits, the
outstanding-read tables and doubt were then reviewed on their own text, with
cases worked cycle by cycle. The fix column says whether the fix is in the
specification and the RTL, or why there is none. A case without a fix stands
in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - One-dword writes in both directions at full rate give beats of seven
       or eight headers, two groups each. The second direction may only
       start in the cycle in which the first finishes its beat, so at some
       phases between the directions a flit costs 10 cycles against 9.06.
     - high
     - Every group of headers has an order time of its own, derived by the
       checker from the item's, so the groups of the two directions
       alternate. A header whose bank is taken waits without holding the
       rest of its group or the other direction.
     - ``tb_txn_dense_writes``, ``tb_order_full_rate``
   * - N2
     - With ``CREDIT_POOL`` at its first reset value of 0x7FFF, a lower count
       trails the true count by up to that pool, and with the far end's own
       pool the difference to the limit can pass 32,768 and read as an
       overflow.
     - high
     - The reset value is 0x4000, and the register text states that a pool
       must lie between the far end's pool and 32,768 minus it.
     - ``tb_txn_credit_wrap``
   * - N3
     - A replayed copy that the rebuilder waits for is delivered at its own
       order time, after the flit of the other direction whose ``ack`` passed
       it. That flit's completion and credit-using write come first and are
       reported as violations on a legal link.
     - high
     - None yet. The proposed fix makes the wait a cause at the ``ack`` flit's
       time. Listed as a known issue.
     - ``tb_review_n3_waited_copy``
   * - N4
     - After a long outage that loses a direction's state, the other
       direction keeps carrying completions of reads the monitor never saw,
       and only the realign gap, much later, puts the tables in doubt.
     - high
     - None yet. The proposed fix makes the loss of state a cause. Listed as
       a known issue.
     - ``tb_review_n4_outage_answers``
   * - N5
     - A far end that stalls with 64 reads outstanding times them out four
       a row, while the timer port takes one a cycle and each table queues
       four, so most timeouts are counted in ``EVENT_LOST`` and not reported.
     - high
     - The sweep waits for room in the timer queue, and a table takes no read
       or completion while a timeout is queued or on its way to the queue.
     - ``check_tags_directed_s1``, ``tb_txn_review_r6_s1``
   * - N6
     - A gap that waits for a replayed copy could let the bound follow the
       clock past the gap's order time.
     - medium
     - An ``ack`` that waits for a copy keeps the rebuilder busy from its
       arrival, so the bound holds.
     - the rebuilder's bound assertion in every top-level test
   * - N7
     - A read whose completion was lost in a flit between its due time and
       the gap's marker times out without doubt, because the doubt starts at
       the marker.
     - medium
     - None yet. Listed as a known issue.
     - ``tb_review_n7_lost_answer``
   * - N8
     - An eviction applied when it happens, rather than at the evicted beat's
       order time, changes the other direction's credit checks that come
       before it in the common order.
     - medium
     - The unchecked headers of an eviction are one cause at the beat's order
       time, applied as that direction's next item.
     - ``tb_order_both_hold``
   * - N9
     - An evicted gap marker, and a framing error, were no cause, so counts
       kept an exact base across lost transactions.
     - medium
     - Every beat with the framer's ``gap`` flag is a cause, also when it is
       evicted.
     - ``check_overrun_s1``, ``tb_txn_framing_error``
   * - N10
     - After a flush, a first update that equals the pool made the count
       exact at zero although credits consumed before the flush were still
       outstanding, so a real overflow passed.
     - medium
     - Only the first update of a class since reset can give an exact base.
     - ``check_credit_s1``, ``tb_txn_model_cases``
   * - N11
     - Reads with tags in steps of four all use one bank and are applied one
       a cycle, so a flit of 32 such reads is reported about 79 cycles after
       its last beat.
     - medium
     - None. A fold of the tag's 2-bit fields spreads tags in steps of four,
       but makes runs of consecutive tags collide, and the reporting
       requirement on a link without holds takes precedence. Listed as a
       known issue.
     - ``check_tags_directed_s1``, ``tb_review_n11_tag_steps`` (known, 82 to
       85 cycles)
   * - N12
     - A timeout's time is its due time, which the lower watermark passes
       only ``OrderLag`` cycles later, and the sweep adds up to 65 more.
     - medium
     - The specification states the timeout's latency, and the tests measure
       timeouts apart from the 64-cycle requirement on violations that a
       flit shows.
     - ``tb_txn_completion_timeout``
   * - N13
     - A flush after some of a flit's headers were applied left its events
       undefined.
     - medium
     - A flit's events are reported when its beat 3 left the framer before
       the flush and every header the checker took was applied. The events
       of other flits, and the queued timeouts, are discarded, and their
       violations stay counted.
     - ``tb_txn_check_flush_mid``, ``check_flush_close_s1``
   * - N14
     - A reset under a running link reports completions of reads sent before
       it as unexpected.
     - medium
     - None. The link is taken to start after the reset, and
       ``tb_txn_check_reset_mid`` requires those completions to be reported.
     - ``tb_txn_check_reset_mid``
   * - N15
     - A held write is checked against the limit in force when its replay
       frees it, which can be higher than the limit its transmitter saw, so
       an overdraft in a held flit can pass.
     - medium
     - None. It follows from checking every transaction in one order. Listed
       as a known issue.
     - ``tb_review_n15_held_limit``
   * - N16
     - A read that finds a timed-out read of its tag needs the old read's
       sequence and its own write in one bank.
     - low
     - Such a read reserves the bank for a second cycle, and when the sweep
       and an access find one read, the access reports it.
     - ``check_tags_directed_s1``
   * - N17
     - The lower watermark can jump by more than four ticks after two long
       drains, and a 3-bit tick count then misses a timeout.
     - low
     - None yet. The tables assert that items arrive less than 512 cycles
       above the lower watermark. Listed as a known issue.
     - Not built on a legal link. A jump of more than four ticks within the
       sweep's 65 cycles lies outside the exactness that the specification
       states. The lower watermark lags only by the drains of the hold
       memories, and a second drain that waits behind the first goes ahead
       without the ready, which puts the tables in doubt rather than missing
       a timeout.
   * - N18
     - Tick differences taken on bits 31:0 fail at their wrap.
     - low
     - Ticks are compared modulo 8.
     - ``check_tags_wrap_s3``
   * - N19
     - A configuration write reaches the checker at once, while the checker
       applies items tens to hundreds of cycles after their order time.
     - low
     - The specification asks that ``CPL_TICK``, ``CHECK_CTRL`` and
       ``CREDIT_POOL`` change only while the link is idle or before a flush.
     - not applicable
   * - N20
     - A flit that shows all five checker codes can fill the merger's queue
       of four for the checker.
     - low
     - None yet. Listed as a known issue.
     - ``tb_review_n20_five_codes``
   * - N21
     - A credit update of class 3 that is not a NOP had no defined outcome.
     - low
     - It changes no limit.
     - ``tb_review_n21_class3_update``
   * - N22
     - A flush comes while a flit's last group without headers, or its entry
       of unchecked headers, still waits in a group queue. The group is kept
       across the clear and applied after it, from a flit taken before the
       flush, and its order time falls behind a group of the other direction
       (``a_order_first``). Seen once in 150 random flushes of two-direction
       traffic in the reduced build.
     - medium
     - From the flush cycle on, each queue is worked off before the clear.
       A group already begun finishes its accesses, a group without headers
       and an entry of unchecked headers are applied in the order of the two
       queue fronts, and a group with headers never begun is dropped with the
       rest of its flit. The clear waits until both queues and the waiting
       entry are empty (``a_clear_empty``).
     - ``tb_flush_groups_reduced_s11``, ``check_flush_close_s1``

Review of the hold room and the gap time
----------------------------------------

Two rules of the stream rebuilder were changed later: the release that makes
room in the hold slots, with its bound on busy slots, and the time that a gap
event carries. The changed text of "Release and the framer's ready", "Stream
rebuilding", "Events", "Reporting latency", "Sizes" and the design notes was
reviewed on its own, with cases worked cycle by cycle at the fastest input
that the PCS can deliver as well as at 24 Gb/s. G1, G2, G5, G6 and G7 are mended.
A case without a fix stands in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - In the reduced build with 10 slots, a decision moves P a whole window
       past E. The drain that follows frees slots no faster than arrivals at
       x4 take them, so a beat 0 finds no free slot and a good flit is later
       declared lost.
     - high
     - Every drain reads the next flit's metadata ahead, the last-row write
       gives way to beat reads, the room test counts every busy slot, and the
       reduced build has 20 slots.
     - ``tb_room_slow_acks_reduced_s3``, ``tb_room_both_lossy_reduced_s12``,
       ``tb_hold_room_drain_reduced_s1`` and the bound checker's
       ``a_busy_bound``
   * - G2
     - A gap event carried the cycle in which its marker was shown, which
       follows the release and the framer's ready. Behind a drain it named a
       cycle up to about 100 cycles after the acknowledgement that declared
       the gap.
     - medium
     - Each decision that declares positions issues its own gap event two
       cycles after it, with the decision's cycle, its first declared
       position and the number of positions it declares. Markers raise no
       events.
     - ``tb_gap_time_drain_s1``, ``tb_gap_time_merge_s1``,
       ``tb_gap_event_time_s1`` and the bound checker's ``a_gap_event`` and
       ``a_realign_event``
   * - G3
     - The third fact of the W+2 bound takes flits 9.07 cycles apart, but at
       one beat a cycle on four lanes they come every 8 cycles. A released
       flit then finds exactly the four write-free cycles it needs, so after
       a replay frees 36 held flits at full size, 39 slots stay busy for the
       whole drain of about 300 cycles. Every four release cycles lost on the
       way (a metadata read that meets the beat read's banks starts the next
       flit a cycle late) add a busy slot, and after eight the next beat 0
       finds none.
     - medium
     - None yet. Listed as a known issue.
     - not written
   * - G4
     - The room conditions give their limits at full size only (E+34, three
       free slots, 51 and 88 positions), and "Sizes" gives none of them for
       the reduced build or the proofs. In the reduced build with the ready
       low, six flits E to E+5 held in order make the release go ahead and
       count their headers unchecked, because the logic uses W-3 positions,
       while the text's E+34 keeps them waiting. The design notes also give
       the reduced build 20 slots for a W+2 bound of 10, which 10 slots hold.
     - low
     - "Sizes" gives every distance as a formula of the window, slots and
       tags, with its value at each size, and the design note gives the
       reason for 20 reduced slots.
     - not applicable
   * - G5
     - A lost gap takes the cycle in which the rebuilder takes the ``ack``,
       which the text bounds at 19 cycles after the ``ack`` flit's arrival
       but does not fix. A parked flit beyond the window is said to be
       decided when it leaves the queue, after E comes within reach at the
       pace of the release, yet its positions are also given the cycle of
       its decision "also when it waits", so its overflow markers may carry
       the park cycle or a cycle set by the pace.
     - low
     - "Stream rebuilding" gives the decision cycle of an ``ack`` (12 cycles
       after the shared decoder reads beat 0 of its flit) and of a flit (14
       cycles after). A flit beyond the window declares its positions at its
       own decision, also when it then parks, and its event carries that
       cycle.
     - ``tb_gap_event_time_s1`` and the bound checker's ``a_gap_event``. The
       parked case is not written
   * - G7
     - The bound of W+2 busy slots left out the cycles in which E passes owed
       positions in front of held flits, one a cycle. In the reduced build at
       one beat a cycle, E stepped through the rest of an overflow run while
       a later decision had moved P past eight more held flits, and 11 slots
       were busy against the bound of 10.
     - high
     - E passes a whole owed run in one step of the scan, up to T-S-W-1
       positions (50 at full size), and the derivation in "Release and the
       framer's ready" counts the step, the marker and the start of the
       next flit.
     - ``tb_room_owed_run_reduced_s1``, ``tb_room_owed_random_reduced_s3``,
       ``tb_room_owed_run_s1`` and the bound checker's ``a_busy_bound``
   * - G6
     - An ``ack`` is taken in the cycle in which the marker of the position
       before its first position is shown. Its positions are neither
       declared after that marker nor declared while the marker is unshown,
       so whether they form a second event with a later ``ts`` is not
       stated, and "Concurrent requests" has no row for it.
     - low
     - Events follow decisions, not markers, so the way runs split into
       markers decides no event. "Concurrent requests" states that a
       rebuilder never issues two events in one cycle.
     - the bound checker's ``a_gap_event`` and ``a_event_alone``

Review of the NAK cover
-----------------------

The rule of "Stream rebuilding" that decides when a pending NAK covers P was
worked through with go-back trains at full size and in the reduced build,
flit by flit, with the link partners of "Link assumptions". K1 and K2 failed
under the rule as it stood, which ended a selective NAK's cover at any bad flit
and a go-back NAK's cover only at a good replay ahead of P. K3 failed under the
first form of the change. K4 and K5 are what the changed rule still decides
wrongly, and they stand in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Direction 0 at x4 with a far-end turnaround of about 420 cycles.
       Flits 1007 and 1008 are lost at both ends, and the go-back train
       1007 to 49 arrives good, so P moves to 50. Flit 50 is bad at the
       monitor alone, and the far end accepts it and every later first
       copy. The go-back NAK stays pending until the far end's ``ack``
       passes 44, and no replay ahead of P follows, so flits 87 to 104 are
       dropped as window drops and later declared lost with a good copy
       seen. The reduced build loses 12 flits the same way with a turnaround
       of about 140 cycles. A train whose copies beyond P are all bad at
       the monitor fails alike.
     - high
     - The cover ends at the first good first copy that shows bad flits
       since the highest sequence that were not new, from the tracker's
       missed count, and for a go-back NAK also at a good replay ahead of N.
     - ``tb_hold_room_both_reduced_s1``, ``tb_hold_room_both_reduced_s5``,
       the protocol model's ``link_cover`` and its rejected rule
       ``link_cover_until_ack``, and the bound checker's ``a_cover_end``.
       The full-size case is not written
   * - K2
     - A selective NAK for P is pending and the far receiver holds P+1 to
       P+32. A first copy bad at the monitor alone ends the cover, so P+37
       and later, which the far receiver drops when it falls back to
       go-back, are stored behind an overflow gap for P, and the go-back
       copy of P is a late replay.
     - medium
     - The same rule. A bad first copy followed by a good one adds as much
       to the missed count as it adds to the distance, so it no longer ends
       the cover.
     - not written
   * - K3
     - With a threshold of one bad flit that was not new for both kinds, a
       selective NAK for N is followed at once by a go-back NAK for N, and
       the selective replay of N, bad at the monitor and at the far end,
       passes just before the train. The next good first copy sent before the
       train ends the go-back cover, the first copies beyond the window are
       stored behind overflow gaps, and the train's copies of those
       positions are late replays.
     - high
     - A go-back NAK's cover ends only at a first copy that shows two such
       flits. The far receiver falls back to go-back only after a flit two
       or more positions beyond N, so a train bad at the monitor gives two.
     - ``tb_match_selective_lost_then_goback_s1``
   * - K4
     - A bad idle flit or the count that an outage adds ends a selective
       NAK's cover early, and two such flits (a bad selective replay of N and
       a bad idle flit) end a go-back NAK's cover before its train. A good
       copy ahead of N from an older train that arrives after a second
       go-back NAK does the same. First copies beyond the window that come
       before the train are then stored behind overflow gaps, and the
       train's copies of those positions are late replays.
     - low
     - None. A bad flit's header cannot be trusted, so no rule over the
       monitor's arrivals tells these flits apart from a replay or a train
       bad at the monitor. Listed as a known issue.
     - not written
   * - K5
     - A replay of N (a timer replay) passes the monitor bad before the far
       receiver's NAK for N, and reaches the far receiver good after it sent
       the NAK. The far receiver fills P and accepts the later first copies,
       while the cover lasts and drops those beyond the window, which are
       later declared lost.
     - low
     - None, for the same reason. Listed as a known issue.
     - the protocol model's ``link_cover_crossed``, which must fail
