Test plan
=========

The block is verified at the top level by a class-based testbench that runs in
the simulator, with two link partners, a channel between them and a
transaction-level reference model written from the specification. The shared
FEC and CRC engine is the one part with a testbench of its own, because its
error space is too large to reach through the link. The wrappers have small
tests of their own. Every test is self-checking, runs on a fixed seed with the
bound checkers compiled in, and has a line in ``dv/tests.list``. ``make test``
runs them all.

A test runs in the reduced build when its line lists ``rtl/blm_reduced.f``
ahead of the design's file lists. That list defines ``BLM_REDUCED``, so the
design, the testbench and its models all take the reduced sizes of
``blm_pkg``.

Each source of stimulus draws from a random generator of its own: the PCS
driver, channel and transaction generator of each direction, the
configuration and the test body. Every generator is seeded once from the
test's seed, and the scoreboards, models and monitors never draw from one,
so a legal change of the design's output timing leaves the traffic as it
was. A top-level test ends by printing a hash of the PCS inputs of every
cycle (``stimulus hash``). You can compare it between two runs to confirm
that they drove the same beats in the same cycles. The runner does not
check it.

The transaction model follows the protocol checker's rules as the
specification states them. While the checker was reworked to four headers a
cycle, the model's writer saw a few lines of the checker's bound assertions
and of its header queue. No expected value is taken from them.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - Link partners
     - A real transmitter and receiver per direction: 10-bit sequence
       numbers, a 256-flit replay buffer, cumulative acknowledgements,
       selective NAK with a 32-flit hold, fallback to go-back, a replay timer,
       credit flow and a transaction generator that can be told to break one
       rule: overdraw credits, reuse a tag, send an unexpected, short, long or
       misaddressed completion, never answer a read, or send a wrong
       ``start``. It can also place NOP dwords between transactions, set
       bits 27:16 of its credit updates and choose the requester bits that a
       misaddressed completion flips
   * - Channel
     - Symbol errors on the transmitter-to-retimer segment, on the monitor tap
       only, and on the retimer-to-receiver segment, so that the monitor's
       view and the far receiver's differ
   * - PCS drivers
     - Lane striping at x1, x2 and x4, lane reversal, the three rates as beat
       spacing or a beat in every cycle, ordered sets, start-of-data markers and mode changes, and on
       request random flags in cycles with valid low
   * - Reference model
     - Predicts each rebuilt stream, the gap markers, the statistics counters
       and the events from the specification's rules
   * - Scoreboard
     - Checks that each rebuilt stream equals, in order, what its transmitter
       sent and its receiver accepted, that every gap has a true reason, that
       no corrupted byte leaves the rebuilder, and that counters and events
       agree with what the channel did. Every replay record is compared field
       by field with the model, and its pairing with the NAKs really on the
       link: a selective NAK pairs with one copy at most, and a copy sent for
       a NAK that the monitor saw pairs with a timeout only when the far end
       filled the NAKed flit from another copy. A copy that a test changes
       at the tap is compared with what the monitor saw. Every gap event is
       matched exactly to one decision of the model, as "Gap event times"
       below describes
   * - Transaction model and scoreboard
     - Frames the rebuilt streams and checks their transactions from the
       specification's rules, and compares the framer's and checker's events
       and counters with the result. Checks follow the arrival order of both
       directions, and the model times every header from the cycle its beat
       is shown on the rebuilt stream. Where the specification allows a range
       (a timeout between three and four ticks, doubt that ends between seven
       and eight ticks, checks near an overrun, and a watermark that passes
       while the other direction drains a stored run) the range is checked,
       and every check that is not reported must be counted unverifiable. A tag check that
       certainly finds its table in doubt must not be reported. Every
       transaction test prints how many checks the model left open, and the
       tests on a clean link with no hold require none. The transaction tests
       always compare, and any other test does so with ``+check_txn``
   * - Reference code package
     - GF(2^8) arithmetic, FEC encoding and decoding, CRC-64, flit status and
       content signature, checked against reedsolo and galois on stored
       vectors (``dv/tests/cases/``)
   * - Trigger and capture models
     - The comparators and the sequencer, stepped on the events shown on
       ``lmon_host_event`` cycle by cycle, on the reference model's flit
       records in verdict order, or on the headers framed from the rebuilt
       streams one beat a cycle. The capture model applies the filter to the
       same flit records and predicts every record byte, the write position,
       the trigger row and the post-trigger length

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``ram_sp``, ``clock_gate``, ``sync``
     - The RAM wrapper against a model for every shape used, including a
       macro-tiled one, the clock gate, and the reset synchronizer's release
       and asynchronous assertion
   * - ``regs_evlog_ts``
     - The register file alone, with event timestamps above 2^32, which no
       simulation of the whole block reaches: both timestamp words of every
       event log entry. It then presents three events more than the log
       holds and reads the full log, EVENT_LOST and the interrupt
   * - ``regs_stat_width``
     - The register file alone, counting exact runs in 16-bit counters of
       one and eight a cycle and in 32-bit counters of one and 16 a cycle,
       then running the 16-bit counters 64 cycles past their range: they read
       all ones, stay there under further increments while the 32-bit
       counters go on counting, and a snapshot with clear reads them before
       the clear. The higher bits of the narrow counters read 0
   * - ``ref_code``
     - The reference code package against the stored reedsolo, galois and
       CRC vectors
   * - ``fec_single``
     - Every single-symbol error position and value of every interleave is
       corrected, in both directions
   * - ``fec_multi``, ``fec_vectors``
     - 100,000 flits with two or three errors in one interleave are never
       judged good, and stored vectors match the reference exactly
   * - ``fec_random``, ``fec_arbitration``
     - Random traffic beat by beat, round-robin arbitration with no bubble at
       full load and a bounded wait
   * - ``fec_reset``, ``fec_reset_ready``, ``fec_flush``, ``fec_init``
     - Reset and flush in mid-traffic, a flit offered in the first cycle after
       each, and runs from a random initial state
   * - ``check_tags_spans``
     - The outstanding-read table alone, with a second cause of doubt eight
       ticks after the first, in the tick where the first window ends, and a
       read due in every tick around the two windows. Exactly the 11 reads
       whose due time a cause before it covers must be counted as
       unverifiable, and the other 5, one of them due between the windows,
       must be reported
   * - ``txn_frame_*``
     - The framer alone against a framing model written from the
       specification, with random take from the checker and items driven
       without the ready. Each item must appear at the output in the cycle the
       specification gives and stay there until it leaves, the ready and
       every eviction must follow the rule of four places, and every header,
       framing error and count must match. ``backpressure`` takes the output
       in 30% of cycles and drives a quarter of the items without the ready
   * - ``tb_smoke``
     - Clean traffic both ways, every counter and register read over APB,
       also from a random initial state
   * - ``tb_throughput``
     - The throughput target: 200,000 flits at x4 and 24 Gb/s in both
       directions with one flit in 1,000 in error, nothing lost or duplicated
   * - ``tb_correction``
     - The correction target through the whole path
   * - ``tb_latency``
     - The reporting target for link-level events, gap events included,
       measured per event from its ``ts``
   * - ``tb_modes``
     - Every width, reversal and rate, and a downshift from x4 to x2 to x1
       under traffic
   * - ``tb_replay``
     - Sequence wrap inside a selective replay, a flit clean at the monitor
       but NAKed by the far end, a flit bad at the monitor only, and a
       go-back replay while a selective replay is held
   * - ``tb_reset``
     - Flush and reset in mid-traffic, and a long outage with its realign gap
   * - ``tb_regs_reset_values``
     - Every register's reset value and access type, and errors on unmapped
       addresses
   * - ``tb_regs_snapshot``, ``tb_regs_w1c_race``
     - Snapshot coherence under traffic, clearing, W1C against a new
       interrupt in the same cycle, the event log and lost events
   * - ``tb_reset_mid_traffic``, ``tb_flush_mid_traffic``
     - Each reset alone in mid-traffic with no new start-of-data marker, and
       an APB access in the first cycle after each ends
   * - ``tb_review_*``
     - The design review cases named in the design review table, and the
       rules that followed from them: acknowledgements after a short outage
       (``short_outage_acks``), placement from the far end's ACK when replays
       come first after a long outage (``realign_replay``), held flits at a
       realign gap (``realign_held``) and late copies of a gapped flit
       (``late_copies``). An outage in these tests is a run of flits that fail
       their CRC at the tap only, so the aligner stays confirmed
   * - ``tb_late_at_gap``
     - 27 trials that each lose flits A and A+8 at the tap only and send a
       timer replay of A after A's marker, stepped by one cycle a trial
       around the marker of A+8. Every copy is a late replay with its own
       ``EV_LATE_REPLAY``, and REBUILD_LATE_REPLAY and REBUILD_GAP read 27
       and 54. The test prints how close each late replay came to the second
       gap event
   * - ``tb_room_slow_acks``
     - Dir 0 at x4 with a beat every cycle (a flit every 8 cycles), 2% of
       its flits uncorrectable or miscorrected at the monitor only, and its
       ACKs carried by dir 1 at x1 or x2 after a far turnaround of 200 to
       400 cycles. Run with the bound checkers in the reduced build and at
       full size, so a beat 0 that finds no free hold slot fails the test.
       Every flit of dir 0 that the monitor saw good and the far end
       accepted must be delivered
   * - ``tb_room_both_lossy``
     - Both directions at x4 with a beat every cycle, 0.6% of flits lost on
       each channel segment, so that selective and go-back NAKs arise, and
       a NAK round trip of about 30 flit times. Run with the bound checkers
       in the reduced build and at full size
   * - ``tb_gap_event_time``
     - Both directions at x4 and 24 Gb/s with 3% of flits bad at the monitor
       only, and in dir 1 flits N and N+7 lost at the monitor only every 40
       flits, so that the far end's ACK declares N+7 while N+1 to N+6 still
       wait to be released. At least 40 gap events must be held to their
       declaration window
   * - ``tb_gap_time_drain``
     - Three trials in dir 0, each losing L before both ends and L+30 at the
       monitor alone, with the far end's NAK slow and its ACKs quick. The ACK
       of L+30 arrives while the monitor still drains L+1 to L+29. Its gap
       event must have count 1 and a ``ts`` 15 to 19 cycles after the ACK's
       arrival, and be presented within 64 cycles of that ``ts``. At least one
       marker of L+30 must be shown more than 64 cycles after its decision
   * - ``tb_gap_time_merge``
     - The same stimulus with L+34 to L+36 lost at the monitor alone. Each
       ACK that extends the owed run must give its own gap event, whose
       ``seq`` is the first position it declares, whose ``count`` is the
       number of run positions its ACK covers first and whose ``ts`` is 15 to
       19 cycles after that ACK's arrival. The events must cover the run
       exactly once, and at least one marker must show the positions of
       several events
   * - ``tb_goback_train_end``
     - Dir 0 at x4 with a beat every cycle and the far end's ACKs about 480
       cycles behind its flits. L and L+2 are lost before both ends, so the
       far receiver sends a selective NAK and then a go-back NAK for L, and
       every copy of the train is good. The first new flit after the train is
       bad at the monitor alone, and the far end accepts it and every later
       flit as first copies. L, L+2 and that flit must be the only gaps, all
       overflow, and every other flit the far end accepted delivered. With
       ``+train_bad`` the flit sent just after the far end's go-back NAK and
       every later copy in the train are bad at the monitor alone instead, so
       P stops inside the train, with the same outcome for that flit
   * - ``tb_room_owed_run``
     - Dir 0 at x4 with a beat every cycle and the far end's ACKs later than
       every round. Each round loses Q at the monitor alone, lets the window
       fill behind it, and then loses R more flits at the monitor alone (R up
       to the last position before the park queue). The first flit after the
       run declares Q and part of the run in one decision while the held
       flits drain and the release steps through the run. Run with the bound
       checkers at full size and in the reduced build, with every round an
       overflow gap of 1 + R positions and every other good flit delivered
   * - ``tb_room_owed_random``
     - Both directions at x4 with a beat every cycle, 0.8% of flits with two
       or three symbol errors before the monitor, so that both ends lose them,
       and a far turnaround of 100 to 220 cycles, in the reduced build with
       the bound checkers on several seeds
   * - ``tb_gap_declare_reach``
     - Dir 0 loses Q and the run from Q+37 to Q+80 at the monitor alone, with
       Q+1 to Q+36 held. Both directions pause until the far end has accepted
       Q+80, so one ACK of dir 1 declares Q and the whole run, which reaches
       29 positions beyond the reach of the tags. A timer replay of Q+80
       reaches its verdict before E passes Q+28, so P has not passed it. The
       decision must issue one ``EV_GAP_LOST`` with seq Q and count 45 and a
       ``ts`` within 19 cycles of the ACK's arrival, and the copy must be
       dropped with ``EV_LATE_REPLAY`` at its arrival time. No test shows a
       marker more than 2^15 cycles after its declaration, because the
       release shows it without the framer's ready as soon as arrivals make
       room, and with no arrivals the checker takes the framer's beat within
       the other direction's watermark lag
   * - ``tb_soak_owed_copy``
     - S and S+21 are lost at the tap alone while S+1 to S+30 are held, and
       one ACK of the far end covers the run. A timer replay of S+21 reaches
       its verdict while E is still releasing S+1 to S+20. The copy must be
       the one late replay, S+21 must not be delivered, and two positions
       must be declared lost
   * - ``tb_soak_goback_replay``
     - S and its selective replay are lost before both ends, the monitor alone
       misses the go-back copy of S, and the far ends are 450 cycles away.
       The go-back copies beyond S+36 arrive with the go-back NAK pending and
       must be stored, with S the one overflow position, no lost gap, and
       every other flit the far end accepted delivered
   * - ``tb_soak_overflow_turn``
     - L is lost at the tap alone while the far end's ACKs are held back, so
       flits beyond the window make it an overflow gap. L+1024 is then lost
       at the tap alone with the ACKs flowing. Its gap must be lost, with one
       overflow and one lost position in all. The far end's posted pool
       covers every flit up to L+40 without an update, because its credit
       updates are held back with the ACKs
   * - ``tb_realign_twice``
     - Two runs of 300 bad flits one good flit apart, each losing the
       sequence state and ending in its own realign gap
   * - ``tb_bad_burst``
     - A run of 600 flits bad at the tap while the far end accepts them. The
       run loses the direction's sequence state, the new flits after it are
       not classed as repeats, and the far end's ACK places the stream again
       behind one realign gap
   * - ``tb_model_*``
     - The protocol model's counterexamples for the units that exist: a replay
       that moves the tracker, the window during a release, two copies back to
       back, an acknowledgement while a replay is in the pipeline, a retrain,
       and the reverse direction unseen
   * - ``tb_match_goback_train``
     - Second review S4: a go-back train of 51 flits while the far end's ACK
       passes its start mid-train. Every copy pairs with the one go-back NAK
   * - ``tb_match_unseen_replay``
     - Design review R8: a selective replay bad at the tap only. The NAK is
       answered but unseen, and no ``EV_NAK_NO_REPLAY`` follows within twice
       ``NAK_TIMEOUT``
   * - ``tb_match_far_nak``, ``tb_match_content_differs``
     - A flit clean at the retimer but NAKed by the far end. Its selective
       replay matches and is dropped, or, with one payload byte changed and
       resealed at the tap, reports ``EV_REPLAY_MISMATCH``
   * - ``tb_match_unsent``
     - An idle flit turned at the tap into a replay three ahead of the last
       flit sent. ``EV_REPLAY_UNSENT`` and a timeout record
   * - ``tb_match_nak_unanswered``
     - A selective NAK whose resend the transmitter drops. ``EV_NAK_NO_REPLAY``
       at ``NAK_TIMEOUT``, and the timer replay still pairs with the NAK
   * - ``tb_match_timeout_trains``
     - Two timer trains with no NAK, the second with a copy bad at the tap.
       Each train is one timeout group
   * - ``tb_match_wrap``
     - Sequence wrap inside a selective hold of 32 flits and inside a go-back
       train
   * - ``tb_match_goback_while_held``
     - A go-back NAK while the far end holds flits behind a selective NAK
       whose replay has passed the monitor
   * - ``tb_match_selective_then_goback``, ``tb_match_selective_lost_then_goback``,
       ``tb_match_second_goback``
     - The protocol model's counterexamples: the go-back NAK ahead of the
       selective replay, the same with the selective replay lost before the
       retimer, and a second go-back NAK before the first train
   * - ``tb_mixed``
     - Constrained random on four fixed seeds: random widths, reversal and
       rates per direction, error rates per channel segment, retrains that
       may cut a flit, flushes, a ``CPL_TICK`` of 1,024, 2,048 or 4,096
       cycles, and transaction rule breaks by either partner, with every
       counter, the event log and the interrupts compared at each flush and
       at the end. The list runs it with ``+check_txn``. A checkpoint then
       applies the transaction model to the streams shown so far, up to the
       cycle of the snapshot, and compares the framer and checker counters
       with the result. Because a completion timeout found near a snapshot,
       clear or flush could be counted on either side of it, the test first
       waits until every timeout due within the next 3,000 cycles (100
       before a flush) has left. Every event of the framer and checker is
       matched at the end, and the test requires that the model left no
       check open. ``make soak`` runs the same test longer on more seeds
   * - ``tb_mixed_late_flush``
     - The mixed test on a clean x4 link with a ``CPL_TICK`` of 1,024
       cycles and no retrain, flushed at the start of ticks 30 and 130.
       Every completion, tag and timeout check in the doubt of each flush
       must be counted unverifiable and not reported
   * - ``tb_txn_traffic``
     - Legal traffic of every transaction type, with reads answered by the
       far side, credit updates and transactions spanning flits. No framer
       or checker event, and the framer and checker counters as predicted
   * - ``tb_txn_model_cases``
     - Cases worked by hand from the specification and fed straight to the
       transaction model, without the design: order times of held flits and
       markers, credit bases, ties between directions, the group order times
       of the example in "Applying the headers", a completion whose group
       comes ahead of a read at the same order time, due times and the end of
       doubt at exact group order times, twelve reads that time out at once
       and leave the timer port one a cycle, overruns cut on group
       boundaries, and the framer's ready
   * - ``tb_txn_link_errors``
     - Legal traffic over a link with symbol errors on every segment, so
       that replays, holds and gaps meet the framer and the checker. Checks
       after a gap may be counted unverifiable, never reported
   * - ``tb_txn_check_*``
     - The link tests ``smoke``, ``latency``, ``reset_mid_traffic``,
       ``flush_mid_traffic``, ``replay`` and ``reset`` again, with the framer
       and checker compared with the transaction model across flushes,
       resets, outages and replays
   * - ``tb_txn_flush_doubt``
     - Six flushes in mid-traffic with CPL_TICK at 256 cycles, at ticks 0x10
       to 0xD8 modulo 256 so that both halves of the tick range are hit, each
       with reads of both directions outstanding and credit checks off. The
       answers to the reads from before each flush leave within five ticks
       of it. They must be counted as unverifiable and never reported, and
       the UNVERIFIABLE and UNEXPECTED_COMPLETIONS counts after each flush
       must equal the transaction model's
   * - ``tb_flush_groups``
     - Both directions at x4 with a beat every cycle, 3% of flits with two or
       three symbol errors at the monitor alone, and 150 flushes 100 to 1,500
       cycles apart, in the reduced build with the bound checkers on several
       seeds. No header may appear on ``check_trig_txn`` from the second to
       the twelfth cycle after a flush, the checker's applied order times must
       never fall across a clear, and both directions must deliver again after
       every flush that is followed by 1,000 cycles or more
   * - ``tb_txn_credit_*``
     - Each partner overdraws the posted, non-posted or completion class
       while its credits are scarce. ``EV_CREDIT_OVERFLOW`` against the limit
       in force at each transaction's arrival. An overflow that must wait
       for the other direction may be counted unverifiable instead, but each
       direction must report at least one
   * - ``tb_txn_tag_reuse``, ``tb_txn_unexpected_completion``
     - Reads on a tag that is still outstanding, and completions that no read
       asked for, from both partners. ``tb_txn_tag_reuse`` then reuses a tag
       in a flit that dir 0 holds behind a lost flit, while dir 1 answers the
       older read at once, so the completion arrives after the reuse but
       reaches the checker first. The reuse must be reported once
   * - ``tb_txn_short_completion``, ``tb_txn_long_completion``,
       ``tb_txn_requester_mismatch``
     - Completions one dword longer, half as long, or with another requester
       ID than their read. ``EV_LENGTH_ERROR`` each time
   * - ``tb_txn_completion_timeout``
     - Reads that the far side never answers, with ``CPL_TICK`` at 2,000
       cycles. One ``EV_COMPLETION_TIMEOUT`` per read with its flit's sequence,
       between three and four ticks after the read
   * - ``tb_txn_framing_error``, ``tb_txn_gap_resync``
     - New flits whose ``start`` claims that the whole payload continues an
       earlier transaction, and flits lost at the monitor only. The framer
       reports each wrong ``start`` and takes the next flit's ``start`` after
       a mismatch or a gap without a framing error
   * - ``tb_txn_dense_reads``, ``tb_txn_dense_writes``
     - Second review S5: back-to-back flits of one-dword reads (59 headers a
       flit) or one-dword posted writes in both directions at x4 and 24 Gb/s,
       the reads in bursts of three flits. No header unchecked, no check
       unverifiable and no overrun, so every header is checked
   * - ``tb_txn_table_rate``
     - One-dword reads of dir 0 answered by one-dword completions of dir 1
       for 2,000 flits, which need 59 entries a flit time in table 0 against
       36. The test prints both rates. Every unchecked header is reported in an
       overrun event and counted, and the streams are complete and intact
   * - ``tb_txn_table_mix``
     - Reads and two-dword writes of dir 0 with the completions of dir 1,
       about 30 headers a flit time in dir 0 against 32 and 32 entries a flit
       time in table 0 against 36. No overrun and no open check
   * - ``tb_txn_hold_answers``
     - A full selective hold of 32 flits in dir 0 while dir 1 carries the
       completions of dir 0's reads. Dir 1 neither overruns nor counts a
       check unverifiable
   * - ``tb_txn_credit_wrap``
     - Posted credits granted 32,767 ahead, and runs of three flits of dir 0
       lost at the tap only, so the monitor holds dir 0 while the far side
       keeps granting, and the count of dir 0 falls short of the lost
       credits. Writes are then judged against limits more than 32,767
       credits above their count, and none may be reported as a credit
       overflow
   * - ``tb_txn_review_s3``
     - Second review S3: both directions hold flits behind a lost flit at the
       same time, with a tag reuse and a short completion in held flits of
       both. No deadlock, and every length error is reported. A reuse may
       pass, because the completion of the older read can be checked first
   * - ``tb_txn_review_s6``
     - Second review S6: a read of 16 dwords answered with 8, and a read
       never answered
   * - ``tb_txn_review_r11``
     - Design review R11: posted writes that overdraw their credits in flits
       held behind a lost flit, while the other direction raises the limit.
       A held flit is checked after the other direction's watermark has
       passed it, so its first overflow is reported at once. The others are
       reported or counted unverifiable, never passed
   * - ``tb_txn_review_r5``
     - Design review R5: a completion half the length of its read in every
       held flit E+1 to E+32. The test prints each reporting latency from the
       replay's last beat beside the specification's estimate of about
       37 + 4k cycles, and fails when a held flit reports nothing or reports
       later than the required 64 cycles. Eight flits sent after the hold
       carry the same violation, and their latency from their own arrival is
       printed and held to 64 cycles as well
   * - ``tb_txn_review_r6``
     - Design review R6: a flit of 59 tag reuses, each counted as a reuse or
       as unverifiable. Eight ticks later 236 reads time out at one tick
       while both partners overdraw their posted credits, so credit overflows
       of both directions meet the timeouts in the merger. Every timeout is
       reported and counted. Events may be lost in full merger queues, but
       EVENT_LOST must count them on top of the log's losses, and every
       counted violation that no presented event carries must fit in them
   * - ``tb_order_full_rate``
     - Both directions at x4 and 24 Gb/s with back-to-back flits for 20,000
       flits, carrying one-dword reads, their one-dword completions and
       writes of 1 to 15 dwords, about four headers a beat. One completion
       in each direction has a wrong requester every 1,000 flits. The test
       prints the longest pause between two beats of a flit on the rebuilt
       stream, which is where a beat that waits at the framer's output for
       the other direction shows, and fails above 8 cycles. The streams are
       intact, nothing overruns, no check is unverifiable and every
       violation is reported within 64 cycles. Like every ``tb_order`` test,
       it first writes CREDIT_POOL with the pools that the partners grant
   * - ``tb_order_both_hold``
     - Design review O1: both directions lose a flit before their far ends,
       both far receivers hold 32 flits behind a selective NAK, and the
       replays arrive 10 cycles apart, three times. The streams are intact,
       and the headers that the overrun events report unchecked add up to
       the UNCHECKED counter of each direction
   * - ``tb_order_overrun_rate``
     - Design review O1 at the required error rate: one flit in 1,000 lost
       before the far end in each direction, both at full rate with four
       headers a beat, for 20,000 flits. The test prints each direction's
       overrun events per 1,000 flits and its share of unchecked headers,
       and checks that the streams are intact and every unchecked header is
       reported once
   * - ``tb_order_latency_modes``
     - Design review O2: dir 0 at every width and rate in turn while dir 1
       runs at x1 and 8 Gb/s, and while dir 1 stops inside a flit for 1,200
       cycles. Dir 0 overdraws its posted credits every 150 cycles. The test
       prints the worst reporting latency per mode and fails above 64 cycles
   * - ``tb_order_idle``, ``tb_order_unaligned``
     - Design review O3: dir 1 sends idle flits, or is cut inside a flit and
       sends ordered sets only, for 70,000 cycles while dir 0 sends credit
       updates. Both directions then carry length errors, which must be
       reported within 64 cycles, and no flit of either direction may be
       shown more than 1,000 cycles after it arrived
   * - ``tb_order_monitor_loss``
     - Design review O4: six flits of dir 0 lost on the monitor tap only,
       each carrying a read and a posted credit update. The first flit of dir
       1 that acknowledges each one carries the read's completion and a
       write that needs the new credits. No unexpected completion or credit
       overflow is reported, and both checks of that flit are counted
       unverifiable
   * - ``tb_order_flush_edge``, ``tb_order_reset_edge``
     - Design review O5: long writes at full rate until both posted counts
       pass 40,000, then a flush, or a reset with CREDIT_POOL written again.
       No credit overflow is reported across the edge. Dir 0 then overdraws
       up to three pools of posted credits while its flits take 600 cycles
       longer to reach the far end, so no credit returns and the count passes
       the lower bound that the edge left, and the overflow must be reported
   * - ``tb_order_drain_latency``
     - A short completion in every held flit E+1 to E+32 of dir 0, in the
       eight flits of dir 0 after them, and in the flits of dir 1 that arrive
       while dir 0 drains. The test prints the reporting latency of each
       flit from its own last lane beat and fails above 64 cycles, which
       the specification expects for held flits
   * - ``tb_trigger_events``
     - Event comparators on code, direction, sequence and count. A three-state
       sequence across both directions with ANY, ALL and a count of 0, a state
       that restarts itself, DISARM, ARM with DISARM in one write, a second
       ARM, a count lowered while armed and a delay state. Every pulse of
       ``lmon_host_trigger`` is compared with the model to the cycle, with its
       ``EV_TRIGGER``, TRIG_STATUS and IRQ_STATUS bit 8
   * - ``tb_trigger_flit_fields``
     - Each flit record field as a comparator source, in one direction or
       either. The record before the capture's trigger record must be the one
       that completed the trigger. A value bit above the field's width is not
       kept, so that comparator matches on the field, and a field code
       outside the table never matches
   * - ``tb_trigger_txn``
     - Each transaction field, then design review R13: two ANDed comparators
       matching two different writes of one checker presentation fire, the
       same writes in separate flits do not. Five matching writes at the
       start of a flit, one more than a checker presentation holds, take two
       presentations and add two occurrences
   * - ``tb_capture_header``
     - Header-only records byte for byte in a wrapped ring. Post-trigger
       lengths of CAP_POST, of the rows that CAP_PRE leaves, and of none. The
       trigger row, CAP_STATUS, the window refused while armed, and IRQ_STATUS
       bit 9 within eight cycles of the end of recording
   * - ``tb_capture_full``
     - Full records of both directions at one beat a cycle, byte for byte in
       a wrapped ring, and a capture armed while flits pass the decoder, with
       its CAP_DROPPED count
   * - ``tb_capture_filter``
     - The filter by direction and class on a link with errors on every
       segment, so that new, duplicate, replay and bad records all occur.
       Captures ended by STOP, and by ARM with STOP in one write
   * - ``tb_capture_reset``
     - Flush and reset in mid-capture with the sequencer armed, an access in
       the first cycle after each, the fields each one keeps or clears, and a
       new capture after each

Gap event times
---------------

The reference model issues one gap event for every decision that declares
positions: an ``ack`` of the far end, a flit beyond the window and a realign.
Its ``seq`` is the first position the decision declares, its ``count`` the
number of positions declared without the held flits (saturating at 255), or 1
for a realign, and its ``ts`` the cycle of the decision. The scoreboard
matches every gap event to one expected event in code, direction, ``seq``,
``count`` and ``ts``, fails an event that matches none, and fails an expected
event that never comes. The event must be presented no earlier than four
cycles after its ``ts`` (issued two cycles after the decision and two cycles
through the merger) and within the reporting limit of 64 cycles.

The model takes the cycle of a decision from cycle D, in which the shared
decoder reads beat 0 of the deciding flit. The model's decoder chooses its
direction as "FEC" states, so D is exact.

.. list-table::
   :header-rows: 1

   * - Decision
     - ``ts``
   * - ``ack`` of the far end (``GAP_LOST``) and placing ``ack`` of a
       realign (``GAP_REALIGN``)
     - D + 12 of the flit that carries it
   * - ``ack`` that waits for copies of P still in the pipeline
     - D + 14 of the last such copy
   * - Flit beyond the window (``GAP_OVERFLOW``)
     - D + 14 of that flit

The copies of P that an ``ack`` waits for are those that "Stream rebuilding"
names. The model does not follow a parked flit, so it does not time an ``ack``
whose copy of P a parked flit passes.

At a flush the events issued before the flush cycle are still expected, and
the events of later issue cycles are void. A reset voids every event not yet
presented. The log of every top-level test counts the gap events it matched.

Registers, configuration and modes under traffic
------------------------------------------------

These tests take rules that software sees (configuration fields written under
traffic, action bits, the capture and trigger controls) and the aligner's and
tracker's limits at their boundaries. Each one checks its own figures over APB
or on the event port, and the reference model checks the rest as in every
other test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``tb_seq_en_off``
     - A replay whose content is changed at the tap, first with
       ``CHECK_CTRL.SEQ_EN`` clear and then set. MATCH_MISMATCH reads 1 and
       then 2, but only the second mismatch presents ``EV_REPLAY_MISMATCH``
       and sets IRQ_STATUS.SEQUENCE
   * - ``tb_check_en_off``
     - Tag reuses, unexpected and short completions and overdrawn posted
       credits in both directions with ``TAG_EN`` and ``CREDIT_EN`` clear.
       No event, no CHECK counter and no IRQ_STATUS.PROTOCOL. The link is
       paused and flushed, the bits are set, and the same violations are
       reported again. The flush is there because the transaction model
       holds one setting per epoch
   * - ``tb_reseed_cfg``
     - RESEED_CFG at 512 data beats and two outages of direction 0 with
       ``CTRL.ENABLE`` clear, of 240 and 800 data beats. Only the second one
       ends in a realign gap
   * - ``tb_uncorr_limit``
     - ALIGN_CFG.UNCORR_LIMIT at 3: a run of two uncorrectable flits keeps
       a confirmed alignment and a run of three loses it. At 0 a run of ten
       keeps it. ALIGN_LOST, STATUS and ``EV_ALIGN_LOST`` after each run
   * - ``tb_uncorr_run_break``
     - UNCORR_LIMIT at 3 and pairs of uncorrectable flits broken by a flit
       with a CRC error and by a miscorrected flit keep alignment, because
       only consecutive uncorrectable verdicts count. Three in a row then
       lose it
   * - ``tb_unconfirmed_loss``
     - A flit with a CRC error as the first flit of an acquisition, and a
       flit with three symbol errors in one interleave as the second. Each
       loses alignment before confirmation, and STATUS shows the
       confirmation after two good flits
   * - ``tb_mode_pins``
     - The rate pin alone and the reversal pin alone changed between flits,
       and the rate pin alone changed inside a flit. Each change loses
       alignment and is reported, and STATUS shows the new mode after the
       next marker
   * - ``tb_width_reserved``
     - Width code 3 on the pins. Neither ordered sets nor markers acquire,
       and the direction acquires again once the width is x4
   * - ``tb_long_outage``
     - ``CTRL.ENABLE`` clear while both directions send 800 flits, so that
       each far end's acknowledgement reads as behind the highest sequence.
       The long-outage rule places both streams behind one realign gap each,
       and both deliver again
   * - ``tb_nak_timeout_change``
     - NAK_TIMEOUT raised from 3,000 to 6,000 while the timer of an
       unanswered NAK runs, then a second unanswered NAK. Each
       ``EV_NAK_NO_REPLAY`` carries its NAK's arrival plus its own timeout
   * - ``tb_cpl_tick_round``, ``tb_cpl_tick_zero``
     - CPL_TICK of 300 ages in periods of 512, and every
       ``EV_COMPLETION_TIMEOUT`` is due on a multiple of 512. CPL_TICK of 0
       stops aging, and unanswered reads never time out within 40,000 cycles
   * - ``tb_late_window``
     - A copy of a flit declared a gap arrives alone when P lies 64
       positions beyond it, and in a second round 65. The first is a late
       replay with ``EV_LATE_REPLAY``, the second a duplicate
   * - ``tb_unsent_boundary``
     - After three flits bad at the tap, a timer replay three ahead of the
       highest sequence is legal, and a new flit given the replay flag at
       the tap four ahead is reported as ``EV_REPLAY_UNSENT``
   * - ``tb_idle_seq``
     - Idle flits whose seq field is changed at the tap to values near and
       far from the last flit sent. Nothing is reported, and the new flits
       that follow are all delivered
   * - ``tb_framing_skip``
     - A start field changed at the tap to another offset from 0 to 58 in
       three new flits of each direction. One ``EV_FRAMING_ERROR`` each,
       with the headers that the wrong start locates counted as unchecked
   * - ``tb_doubt_edge``
     - CPL_TICK of 256 and a flit of direction 0 lost at the tap only, then
       an unexpected completion of direction 1 every 100 cycles for 3,000
       cycles. Those inside the doubt after the gap are counted unverifiable
       and the later ones reported, each as the model places it
   * - ``tb_txn_fill``
     - NOP dwords ahead of 30% of the transactions and credit updates with
       bits 27:16 set. No check is unverifiable on the legal traffic, and
       overdrawn posted credits are reported in both directions
   * - ``tb_regs_actions``
     - ARM of TRIG_CTRL and CAP_CTRL, STOP, FLUSH and CLEAR_STATS with byte
       lane 0 off do nothing. STOP of an idle or stopped ring changes nothing
       and raises no interrupt. CLEAR_STATS leaves the shadows until the
       next snapshot, a flush makes a stopped ring idle with a window that
       reads 0 without an error, an emptied event log reads 0 in every word,
       and ``lmon_host_irq`` follows bits 8 and 9, rising two cycles after
       the trigger pulse
   * - ``tb_reset_access``
     - An APB read and a write whose setup phases start while ``rst_n`` is
       low complete at the fourth edge after it rises, the read with the
       reset value and the write with its effect. The shadows, SNAPSHOT_TIME
       and the event log read 0 after each reset, although a snapshot came
       just before it
   * - ``tb_flush_keeps``
     - A flush with the event log full keeps EVLOG_STATUS, the oldest entry,
       IRQ_STATUS, the shadows and SNAPSHOT_TIME, STATUS shows both
       directions unaligned, and a snapshot after it takes the running
       timestamp
   * - ``tb_invalid_flags``
     - Random ordered-set and start-of-data flags in every cycle with valid
       low, at x4 8 Gb/s and x2 reversed 16 Gb/s with symbol errors on every
       segment. The flags are ignored, each direction acquires once and
       never loses alignment, and everything else is as the model predicts
   * - ``tb_disable_status_mode``
     - With ``CTRL.ENABLE`` clear, STATUS shows both directions unaligned
       and keeps the mode of their last acquisition (x2 reversed at 16 Gb/s
       and x1 at 24 Gb/s)
   * - ``tb_flush_config``
     - Every configuration register written with the link paused, then a
       flush: all 45 read the same after it
   * - ``tb_flush_status_mode``
     - The same flush, where STATUS must keep the width, reversal and rate
       of each direction's last acquisition
   * - ``tb_capture_filter_change``
     - FILTER written during a header-only capture. The direction and class
       bits act from the next record, FULL only from the next ARM, which
       then records full records
   * - ``tb_trigger_never``
     - Comparators with DIR 3, SOURCE 3 and field codes outside the table,
       each with a mask of 0, never fire in 2,000 cycles of traffic with
       events, and a comparator on every flit record fires at once
   * - ``tb_flush_sod_beat``
     - Beat 0 of a flit with its start-of-data marker in the flush cycle.
       The beat is ignored, so direction 0 acquires only at its next ordered
       set
   * - ``tb_sod_aligned``
     - Start-of-data markers at flit boundaries while direction 0 is
       confirmed, two of them behind ordered sets. Alignment and confirmation
       are kept and no acquisition is counted
   * - ``tb_nak_retire``
     - Direction 1 stops after its selective NAK while direction 0 sends
       300 flits with its resend dropped. The verdict after the 256th
       retires the NAK as answered but unseen (MATCH_NAK_UNSEEN), and no
       ``EV_NAK_NO_REPLAY`` follows at NAK_TIMEOUT
   * - ``tb_flush_nak_timer``, ``tb_flush_read_timer``
     - A flush half way through the timer of an unanswered NAK, and a flush
       while unanswered reads wait in the tables before they are due.
       Neither the NAK nor the reads are ever reported
   * - ``tb_requester_fold``
     - Completions whose requester differs from the read's in bit 15 only,
       which the 12-bit fold tells apart, then in bits 12 and 0 together,
       which it cannot. One ``EV_LENGTH_ERROR`` for each of the first kind
       and none for the second
   * - ``tb_miscorrected_seq``
     - Two symbol errors in the payload of interleave 1 that the decoder
       takes for one error in flit byte 1, three times. The header arrives
       intact, but ``EV_FLIT_MISCORRECTED`` must name the sequence number
       after the wrong correction, and a header-only capture of the bad
       flits must hold the corrected header bytes
   * - ``tb_trigger_on_trigger``
     - The sequencer fires on one flit record and is armed again in the
       cycle of the pulse. The EV_TRIGGER of the first pulse then fires it
       again, two cycles after that event is presented
   * - ``tb_ack_unsent_seq_off``
     - Direction 1 acknowledges flits of direction 0 that were never sent,
       first with ``CHECK_CTRL.SEQ_EN`` clear and then set. TRACK_ACK_UNSENT
       of direction 1 counts both, only the second presents
       ``EV_ACK_UNSENT``, and only the second sets IRQ_STATUS.ACK_UNSENT,
       because a disabled group sets no interrupt bit. Neither sets SEQUENCE
   * - ``tb_nak_repeat``
     - A selective NAK given again at the tap 1,000 cycles after the first,
       while its resend is dropped. The second NAK replaces the first, so the
       one ``EV_NAK_NO_REPLAY`` comes NAK_TIMEOUT after it and the timer
       replay pairs with it
   * - ``tb_nak_timers_meet``, ``tb_nak_timers_meet_busy``
     - A selective and a go-back NAK of one flit, both unanswered, with
       NAK_TIMEOUT rewritten between them so that both timers run out in
       cycle R. With the merger idle, two ``EV_NAK_NO_REPLAY`` of count 1 and
       ts R are presented in R+2 and R+3. When a flit of the other direction
       with a CRC error has its event issued in R as well, that event is
       presented in R+2 and one ``EV_NAK_NO_REPLAY`` of count 2 and ts R
       follows in R+3
   * - ``tb_cpl_timeouts_apart``
     - Eight reads of one flit, on tags of two neighbouring sweep rows, are
       never answered and time out in one tick while no other event is
       raised. The timeouts leave back to back, and each is presented as an
       ``EV_COMPLETION_TIMEOUT`` of its own with a count of 1, because each
       entry is taken at the edge at which the next timeout arrives
   * - ``tb_nak_timers_cross``
     - Selective NAKs of a flit of each direction, both unanswered, with
       NAK_TIMEOUT rewritten between them so that both timers run out in
       cycle R. Each direction's timer queue presents one
       ``EV_NAK_NO_REPLAY`` of count 1 and ts R, one in R+2 and the other in
       R+3, in either order, and none is lost
   * - ``tb_tag_reuse_one_event``
     - Two neighbouring flits of six reads each on the same tags, neither
       answered. The checker reports the second flit's six tag reuses as one
       ``EV_TAG_REUSE`` with a count of 6
   * - ``tb_align_cut_events``
     - A start-of-data marker inside a flit of dir 0 while no other event is
       raised. ``EV_ALIGN_LOST`` and then ``EV_ALIGN_ACQUIRED`` are presented
       in consecutive cycles, both with the marker beat's cycle as ts, and
       the first acquisition of each direction after reset carries the cycle
       of its first data beat
   * - ``tb_event_lost_flit``
     - Both directions at one beat a cycle. Every idle flit is changed at the
       tap into a CRC error, an FEC error, a reserved flit or a replay with
       other content, the trigger fires once for every ARM written four cycles
       apart, and a new flit of each direction is lost every 600 cycles, so the
       flits held behind it drain back to back. Every new flit carries checker
       violations in the first half and every second one a broken start in the
       second half. For each code of the CRC checker, tracker, matchers,
       framers and trigger, its counter (the trigger's pulses for
       ``EV_TRIGGER``) minus its presented events gives its losses in the
       merger, and each presented event must have a count of 1. The checker's
       losses are the predicted events that never come, and the counts of its
       presented and lost events must add up to the CHECK counters. EVENT_LOST
       must read exactly the log's losses plus all of these, the checker
       queue of each direction must lose at least one event, and
       IRQ_STATUS.EVENT_LOST must be set. No aligner, rebuilder, timer or
       overrun event may arise. The queues of the CRC checker, tracker,
       matchers, framers and trigger lose no event in this flood, so their
       rows hold with nothing lost
   * - ``tb_event_lost_merge``
     - Both directions at x4 with a beat every cycle, and every flit with a
       credit overdraft, tag reuses, an unexpected completion and a long
       completion, so that the checkers keep the merger busy. Start-of-data
       markers cut flits, NAKs of flits lost at the far receivers run out a
       NAK_TIMEOUT of 48 cycles, reads are never answered, and at the end
       flits are lost at the monitor alone. Events are lost in the queues of
       the aligners, the NAK timers, the completion timer and the checkers
       of both directions. For a code whose events carry a count of 1, the
       events lost are its counter less the counts presented. For the
       checkers and the gap events they are the events that the models
       predict and that never came, and the counters less the counts
       presented must equal what those events carry. EVENT_LOST must equal
       all these losses plus the events that the full log refused,
       IRQ_STATUS.EVENT_LOST must be set, and the test fails when the queue
       of either aligner, either NAK timer, the completion timer or either
       checker loses no event, or when the trigger fires
   * - ``tb_event_lost_shared``
     - Both directions at one beat a cycle, every new flit with checker
       violations, and the trigger firing once for every ARM written four
       cycles apart. Every 600 cycles a new flit of each direction is lost
       before the monitor, and 300 cycles later flits N and N+2 of each
       direction are lost at the far receiver alone, which answers with a
       selective and then a go-back NAK. Every replayed copy of a flit that
       the monitor already has gets a CRC error at the tap, so the shared
       decoder sees a run of bad flits from both directions while the
       checkers keep the merger busy. In every fourth round, broken starts
       for 40 cycles add both framers. The losses of each code are found and
       held to the counters as in ``tb_event_lost_flit``, EVENT_LOST must
       read exactly the log's losses plus all of them, and
       IRQ_STATUS.EVENT_LOST must be set. The test fails when the queue of
       the CRC checker, the trigger or either checker loses no event
   * - ``tb_trigger_rearm_flood``
     - State 0 with ALL set, no comparator, NEXT 0, FIRE set and a count of
       0, at full size and reduced. After one start-of-data beat in each
       direction, both directions send a data beat with a start-of-data
       marker in every cycle, so each aligner loses and acquires alignment
       in every beat and keeps its queue full, while TRIG_CTRL.ARM is
       written on 220 back-to-back transfers. Each write must give one pulse
       of ``lmon_host_trigger`` two cycles after its access phase. The
       pulses are walked in order against the ``EV_TRIGGER`` shown. The
       ``EV_TRIGGER`` of a pulse in cycle p must be lost when the one kept
       before it was presented after cycle p+1, and must be shown otherwise,
       with direction 0, sequence 0, a count of 1 and p as ts. An aligner
       loses its ``ALIGN_LOST`` count less the counts of the
       ``EV_ALIGN_LOST`` shown, and the two acquisition events it issues
       (the first beat's and the one that waits behind the losses, which
       counts the flood's beats up to 255 and carries the last one's cycle)
       less those shown. EVENT_LOST must equal the log's losses plus these,
       and the test fails when no ``EV_TRIGGER`` is lost, when no two shown
       ``EV_TRIGGER`` are less than four cycles apart, or when an aligner
       shows no ``EV_ALIGN_LOST`` with a count above 1. Six short trials
       follow. Each one clears CTRL.ENABLE and sets it again so that both
       directions are unaligned, empties the log, clears IRQ_STATUS and the
       counters, and then writes ARM twice back to back while one
       start-of-data beat in each direction acquires alignment, at a
       different distance from the pulses in each trial. At most four
       events are presented, so the log refuses none and EVLOG_STATUS must
       hold them all. The trigger's losses follow the same rule, every
       aligner must count one acquisition and no loss, EVENT_LOST must equal
       the trigger's and the aligners' losses, and IRQ_STATUS.EVENT_LOST
       must be set exactly when that sum is above 0. The test fails when no
       trial loses an ``EV_TRIGGER`` with no other loss

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` builds
the testbench again in Verilator with line coverage and the bound checkers,
and runs the tests named in ``dv/coverage/tests.txt`` with their seeds and
plusargs from ``dv/tests.list``. The data of the tests that pass is merged
by source position over every instance of a module. A line is counted when a
statement on it runs, and a branch is one arm of an ``if``, a ``case`` or a
conditional operator, as Verilator instruments them. Only files under
``rtl/`` are counted, less the exclusions in ``dv/coverage/exclusions.txt``,
each of which gives its reason. The target prints the lines and branches of
every RTL module and their total, the hits of every cover point bin, and the
time it spent building and running. It leaves the merged data and the
annotated sources in ``$(BUILD_DIR)/coverage``.

The target fails when any of the following happens:

* A build fails, or a test that is not marked ``known`` fails.
* A test passes without writing coverage data, or no test writes any.
* No RTL line or branch is measured, or lines or branches fall below 90%.
* An exclusion matches no point, which means that it is out of date.
* A cover point reports no data, or one of its bins is never hit.

A known failure does not fail the target, but its data is not counted.

Note that Verilator simulates two states and draws its own random numbers.
A test with ``init=`` starts from zero rather than from a random state, a
value that the testbench leaves at X reads as 0, and a seed gives other
stimulus than it does in the simulator. A test can therefore fail in one
tool only, and such a failure must be traced like any other, because the
other tool's stimulus may simply never reach the case.

Three tests reach bins that no other test reaches. They run in ``make test``
as well.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Bins
   * - ``tb_align_loss``
     - Direction 0 cuts a flit short with the start-of-data marker of the
       next one, then sends eight flits that are uncorrectable at the tap
       (two equal errors in one interleave) and pauses until the last
       verdict. Then both directions pause, ``CTRL.ENABLE`` is cleared, each
       direction sends 20 flits, direction 1 sends ordered sets, and the bit
       is set again. Direction 0 resumes at a marker and direction 1 without
       one. Two ``EV_ALIGN_LOST`` must be reported, STATUS must show both
       directions unaligned while the bit is clear and aligned 100 cycles
       after they resume, and no flit or beat counter may move meanwhile
     - Alignment lost on a marker inside a flit, on a run of uncorrectable
       flits, and on ``CTRL.ENABLE`` cleared
   * - ``tb_reserved_flits``
     - Idle flits of a quiet link are given each reserved ``ftype`` or the
       reserved NAK kind at the tap, sealed so that they stay good. Each one
       must give one ``EV_FLIT_RESERVED`` and count in TRACK_RESERVED, and
       nothing else may change
     - Reserved tracker class
   * - ``tb_two_interleaves``
     - 24 flits per direction carry one symbol error in each of two
       interleaves, at the tap in direction 0 and before the retimer in
       direction 1. CRC_CORRECTED and CRC_SYMBOLS must count 24 flits and 48
       symbols, and every flit must be delivered
     - Two corrected symbols in one flit

The rebuilder's park queue is reached only when a flit arrives 88 or more
positions beyond E with no NAK pending, which takes an outage of the direction
and of its acknowledgements at once. The tests below make that case. The
carry into the upper half of the timestamp comes only after 2^32 cycles, so
the 8-bit counter of ``timestamp_s1`` is counted for it. Every memory of the
full-size design maps to macros, so ``ram_sp_s1`` is counted for the flop
arrays of the RAM wrapper. No top-level test lets a read find a timed-out
tag before the sweep does, carries a due tick across a wrap of 256 ticks at
the timer port, or opens a second window of doubt while the first waits to
retire, so ``check_tags_directed_s1`` and ``check_tags_spans_s1`` are counted
for the outstanding-read table and the unit that keeps the windows.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``tb_coverage_park``
     - Both directions at x4 and 8 Gb/s. Direction 0 is hidden at the tap for
       100 flits and direction 1 for 200 from the same cycle, so the first flit
       of direction 0 after its outage is parked. Every hidden position must
       be declared an overflow gap, with no lost or realign gap and no window
       drop, and every other flit must be delivered
   * - ``tb_coverage_park_copy``
     - The same, with the first flit after the outage sent twice back to
       back. Exactly one of the two copies must be counted as a duplicate
   * - ``tb_coverage_park_copy_fast``
     - The same at 16 Gb/s, where the copy also waits in the queue and finds
       its position held when it leaves. Exactly one copy must be counted as a
       duplicate
   * - ``tb_coverage_park_full``
     - The same as ``tb_coverage_park`` at 24 Gb/s, aimed at a third flit
       that finds the queue full, which must be dropped and later declared an
       overflow gap. E passes the owed positions toward the queue in steps of
       up to 50, so the first parked flit leaves the queue before a third
       flit arrives and none finds it full. The test is a known failure
       because it does not reach its case, and it is left out of the
       coverage list
   * - ``tb_coverage_seed_copy``
     - Both directions pause until the link is idle, the monitor is flushed,
       and direction 0 resumes behind ordered sets with a copy of its last
       flit. The copy must be dropped as a duplicate, and direction 0 must
       deliver every new flit from the next one on with no gap
   * - ``tb_coverage_flush_os``
     - The same with the first ordered set of each direction driven in the
       flush cycle. ALIGN_OS_BEAT must not count it

``make coverage JOBS=2`` gave the figures below, before and after the two
outstanding-read table tests were added to the list, and passed the target
both times. The throughput and correction tests are left to ``make test``,
because their 200,000 and 112,000 flits ran 16 minutes and over 30 minutes
in Verilator. Run times depend mostly on the load of the shared eight-core
machine, which stood at a load average of 20 to 40. The first run took
1,133 s, 589 s of it building. The second reused the other builds and took
2,102 s, of which the table's testbench took 1,560 s to build, so a run
from a clean build directory now takes about 45 minutes at that load.
Verilator inlines the testbench's per-cycle task at every call, which leaves
one C++ file of 19 MB for the compiler.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Tests passed and counted
     - 73 of 73
     - 75 of 75
   * - Lines
     - 3,540 of 3,569 (99.2%)
     - 3,548 of 3,569 (99.4%)
   * - Branches
     - 1,074 of 1,105 (97.2%)
     - 1,077 of 1,105 (97.5%)
   * - Cover point bins hit
     - 52 of 52
     - 52 of 52

The modules below 95% of their lines or branches in either run are as
follows.

.. list-table::
   :header-rows: 1

   * - Module
     - Lines before
     - Branches before
     - Lines after
     - Branches after
   * - ``blm_check_tags``
     - 126 of 132 (95.5%)
     - 23 of 26 (88.5%)
     - 132 of 132 (100%)
     - 26 of 26 (100%)
   * - ``blm_check_ticks``
     - 59 of 66 (89.4%)
     - 14 of 14 (100%)
     - 61 of 66 (92.4%)
     - 14 of 14 (100%)
   * - ``blm_check_report``
     - 71 of 73 (97.3%)
     - 17 of 18 (94.4%)
     - 71 of 73 (97.3%)
     - 17 of 18 (94.4%)
   * - ``blm_event_merge``
     - 79 of 79 (100%)
     - 36 of 38 (94.7%)
     - 79 of 79 (100%)
     - 36 of 38 (94.7%)
   * - ``blm_link_track``
     - 200 of 200 (100%)
     - 52 of 55 (94.5%)
     - 200 of 200 (100%)
     - 52 of 55 (94.5%)
   * - ``blm_trigger_match``
     - 61 of 61 (100%)
     - 29 of 31 (93.5%)
     - 61 of 61 (100%)
     - 29 of 31 (93.5%)
   * - ``blm_rebuild_scan``
     - 79 of 79 (100%)
     - 24 of 26 (92.3%)
     - 79 of 79 (100%)
     - 24 of 26 (92.3%)
   * - ``blm_lane_align``
     - 200 of 204 (98.0%)
     - 46 of 50 (92.0%)
     - 200 of 204 (98.0%)
     - 46 of 50 (92.0%)
   * - ``blm_rebuild_decide``
     - 76 of 80 (95.0%)
     - 29 of 32 (90.6%)
     - 76 of 80 (95.0%)
     - 29 of 32 (90.6%)

The five lines of ``blm_check_ticks`` that stay missed merge two spans of
doubt, which its bound assertion ``a_span_room`` holds is never needed. The
exclusions list gives the reason that no exclusion is made for them.
The three branches of ``blm_rebuild_decide`` that no test reaches take a
parked flit out of the queue after E has passed it, which needs the far
end's acknowledgement of that flit before it leaves the queue. No test makes
that case, and no exclusion is made for them.

Soak
----

``make soak`` runs ``tb_mixed`` on seeds 101 to 108 with 3,000,000 cycles
of new traffic each, two at a time, with a limit of 7,200 s per seed. It is
not part of CI. ``make soak JOBS=2`` failed on every seed. Each seed ran to
the end of its traffic, so the log gives its full report. The first
failures of each seed are listed below, and "model truth" marks a finding
where the reference model agrees with the design but not with the ground
truth of the link partners.

.. list-table::
   :header-rows: 1

   * - Seed
     - Run time
     - First failures in the log
   * - 101
     - 775 s
     - Model truth, dir 0 at cycle 1,282,097: lost gaps at 978 to 985,
       although every copy of these flits was good at the monitor
   * - 102
     - 573 s
     - Dir 1 window drops, duplicates and late replays add up to 388,
       expected 391. Model truth, dir 0: 22 copies sent for the go-back NAK
       for 185 at cycle 662,733, which the monitor saw, are paired with a
       timeout
   * - 103
     - 700 s
     - Dir 0 window drops, duplicates and late replays 4 below the model.
       ``EV_LATE_REPLAY`` of dir 1 (seq 977, cycle 1,186,263) not expected.
       From cycle 2,640,530, 16 flits of dir 0 are delivered from another
       copy than the model expects
   * - 104
     - 282 s
     - ``EV_LATE_REPLAY`` of dir 0 (seq 969, cycle 3,994) not expected. Model
       truth, dir 0 at cycle 2,004,721: lost gap at 960 with no bad copy
   * - 105
     - 767 s
     - Right after flush 14 (cycle 1,293,463), an ``EV_ALIGN_ACQUIRED`` of
       dir 1 that the model does not expect, then 39 flits of dir 1 from 254
       on the stream where the model expects nothing
   * - 106
     - 538 s
     - ``EV_LATE_REPLAY`` of dir 0 (seq 122, cycle 923,553) not expected
   * - 107
     - 523 s
     - Model truth, dir 0: 91 copies for the go-back NAK for 293 (cycle
       1,640,038) and 33 for the NAK for 267 (cycle 2,580,526) are paired
       with a timeout
   * - 108
     - 584 s
     - Dir 0 window drops, duplicates and late replays 5 below the model.
       From cycle 1,023,112, 13 flits of dir 0 are delivered from a replayed
       copy that arrived about 700 cycles after the copy the model expects

The soak list also gives ``+check_txn``. Every seed was run again with it
after the flush rule of "Gaps, overruns and doubt" and the judge of
releases without the framer's ready by every room condition were added to
the model (about 270 s each, two at a time). Seeds 103 to 107 pass.
Seeds 101, 102 and 108 each show a dir 1 lost gap whose order time comes
from a later acknowledgement than the one the model finds still ahead of
E, with order times that differ from the model on the flits behind it
(263, 37 and 145), and dir 1 credit overflows in the same epoch that the
model does not predict. Seed 102 also counts 9 more unverifiable checks in
dir 0 than the model at the checkpoint at cycle 1,192,107. Seeds 101 and
102 report unexpected completions up to 112 cycles after their flit with no
hold on the way. These runs were made before each source of stimulus had a
generator of its own, so every seed now carries other traffic than the
figures above describe.

Cover points
------------

The cover points are counted by monitors in ``dv/coverage/``, which are
bound into the aligners, the rebuilders and the top level of the coverage
build only. The hold depth at a release is the number of flits still held
behind the one released. A wrap inside a hold is the release of the last
sequence number while later flits are held, and a wrap inside a go-back
replay is a go-back record of the last sequence number followed by one of
sequence 0 in the same direction. A reset or flush during a hold finds flits
held beyond any release in progress.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - Mode at acquisition
     - Every width and reversal, every rate
   * - Flit status
     - Each of the five codes, in both directions
   * - Symbols corrected per flit
     - 0, 1, 2 and 3
   * - Tracker class
     - Bad, idle, new, repeat, reserved, seed
   * - NAK kind seen
     - None, selective, go-back
   * - Gap reason
     - Lost, overflow, realign
   * - Hold depth at release
     - 0, 1 to 31, 32, 33 to 36
   * - Sequence wrap
     - Inside a hold, inside a go-back replay
   * - Alignment loss cause
     - Ordered set inside a flit, marker inside a flit, mode change, run of
       uncorrectable flits, enable cleared
   * - Reset and flush
     - Each in mid-flit, during a hold, during release

Planned tests
-------------

These cases have their rule in the specification but no test yet, because the
unit that handles them is not built or the test is not written. Each one stays
in the known-issues list of the README until its test exists.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Protocol model counterexamples
     - The cases listed in the protocol model report that are not yet covered
       by a ``tb_review_*``, ``tb_model_*`` or ``tb_match_*`` test (checker
       pause during a full release)
     - As the report states
