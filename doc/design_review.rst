Design review
=============

The plan of the block was reviewed against its requirements before any RTL
was written, by working concrete cases through it: operations that meet on one
piece of state, full queues, and errors and resets in mid-operation. A second
reading of the plan added the cases S1 to S6. Every case below failed under
the plan as first written. The specification carries each fix.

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
