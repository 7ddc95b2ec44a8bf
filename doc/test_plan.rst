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
       credit flow and a transaction generator
   * - Channel
     - Symbol errors on the transmitter-to-retimer segment, on the monitor tap
       only, and on the retimer-to-receiver segment, so that the monitor's
       view and the far receiver's differ
   * - PCS drivers
     - Lane striping at x1, x2 and x4, lane reversal, the three rates as beat
       spacing, ordered sets, start-of-data markers and mode changes
   * - Reference model
     - Predicts each rebuilt stream, the gap markers, the statistics counters
       and the events from the specification's rules
   * - Scoreboard
     - Checks that each rebuilt stream equals, in order, what its transmitter
       sent and its receiver accepted, that every gap has a true reason, that
       no corrupted byte leaves the rebuilder, and that counters and events
       agree with what the channel did
   * - Reference code package
     - GF(2^8) arithmetic, FEC encoding and decoding, CRC-64, flit status and
       content signature, checked against reedsolo and galois on stored
       vectors (``dv/tests/cases/``)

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
   * - ``tb_smoke``
     - Clean traffic both ways, every counter and register read over APB,
       also from a random initial state
   * - ``tb_throughput``
     - The throughput target: 200,000 flits at x4 and 24 Gb/s in both
       directions with one flit in 1,000 in error, nothing lost or duplicated
   * - ``tb_correction``
     - The correction target through the whole path
   * - ``tb_latency``
     - The reporting target for link-level events, measured per event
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
       (``short_outage_acks``), no seed from an old replay
       (``realign_replay``), held flits at a realign gap (``realign_held``)
       and late copies of a gapped flit (``late_copies``)
   * - ``tb_model_*``
     - The protocol model's counterexamples for the units that exist: a replay
       that moves the tracker, the window during a release, two copies back to
       back, an acknowledgement while a replay is in the pipeline, a retrain,
       and the reverse direction unseen

Cover points
------------

Line and branch coverage will be measured with Verilator once every unit runs
at the top level, and the coverage target will check the cover points below.
Neither is measured yet, so no bin below is known to be reached.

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
   * - Held-flit reporting latency (design review R5)
     - A violation in held flit E+k for k from 1 to 32, released after the
       replay of E
     - Reported within 64 cycles for flits that are not held. The held figure
       is measured from the replay's last beat and printed
   * - Event flood (R6)
     - One flit with 59 reads that reuse tags, and an aging tick that times
       out many reads, in the same cycle as a flit-shown violation
     - Every occurrence counted, events coalesced, the flit-shown event ahead
       of the timeouts, and a lost event counted with its interrupt
   * - Replay bad at the monitor only (R8)
     - A selective replay corrupted on the monitor tap only
     - The NAK retires on the far end's ACK as answered but unseen, and no
       NAK-with-no-replay is reported
   * - Credit overdraft inside a hold (R11)
     - A posted write that overdraws its credits, held behind a missing flit
       while the other direction raises the limit
     - ``EV_CREDIT_OVERFLOW`` against the limit at the write's arrival time
   * - Trigger conditions (R13)
     - Two comparators ANDed, matching on two different transactions of one
       cycle, and several matches in one cycle
     - The condition is true in that cycle, and one occurrence is added
   * - Both directions holding (S3)
     - Both directions miss a flit, hold later flits, and get their replays
       with a posted write at the head of each queue
     - No deadlock. Checks that the known limits satisfy pass at once, and
       later headers are not blocked
   * - Go-back train pairing (S4)
     - A go-back NAK for S, and a train from S to S+50, with the far end's ACK
       passing S during the train
     - All 51 replays pair with the one go-back NAK, none with a timeout
   * - Dense transactions (S5)
     - Back-to-back flits of one-dword writes and one-dword reads at full rate
     - Every header checked, no overrun
   * - Completion length and timeout (S6)
     - A read of 16 dwords answered with 8, and a read never answered
     - ``EV_LENGTH_ERROR``, and ``EV_COMPLETION_TIMEOUT`` with the read's own
       flit sequence, one per read
   * - Protocol model counterexamples
     - The cases listed in the protocol model report that are not yet covered
       by a ``tb_review_*`` or ``tb_model_*`` test (second go-back before the
       first train, selective then go-back for one flit, checker pause during
       a full release)
     - As the report states
