Replay model
============

The replay matcher and the stream rebuilder follow rules that are easy to get
subtly wrong, so the rules were model-checked in Murphi before their RTL was
written. Two models are kept in ``dv/model``:

* ``link_replay.m``, the message model, has both link partners as real
  transmitter and receiver, a channel that can corrupt a flit on either segment
  or on the monitor tap alone, and the monitor's tracker, matcher and rebuilder
  for the direction under test. Any message that a state does not expect is an
  error.
* ``rebuild_pipe.m``, the pipeline model, follows the matcher's table
  read-modify-write and the rebuilder's slot allocation, commit and release cycle
  by cycle, with the stalls and bypasses that the design has.

Both run at the smallest sizes at which requests still collide. The rules that
were adopted are the defaults in each model. Every rule that was considered and
rejected is kept as a switch, and the Makefile runs it too and expects its
counterexample, so you can see that each check is able to fail.

Running the models
------------------

Run the models from the repository root:

.. code-block:: sh

   make -C dv/model

The Makefile installs the Debian package ``rumur`` with ``apt-get`` if it is
missing, writes each configured model to ``build/model/``, generates the checker
in C, compiles it with ``-O2 -mcx16`` and runs it. Each run is limited to 300
seconds, and a run that reaches the limit fails. A configuration of an adopted
rule passes only if the checker finds no error and every cover point is reached.
A rejected rule passes only if the checker fails with the message listed for it.
The log of each run is ``build/model/<name>.log``, and it holds the
counterexample trace where there is one. The targets ``pass`` and ``fail`` run
only the adopted or only the rejected rules.

The message model
-----------------

The message model follows one direction of payload flits from transmitter A to
receiver B. The reverse direction carries only the control fields (the
cumulative ACK and the NAK kind). The reverse direction's own payload and
replays change nothing that the forward direction's monitor sees, because every
reverse flit carries the latest ACK whatever its payload.

Flits are tapped at the retimer when they leave A (or B), and each direction has
a queue from the retimer to the far partner. Delay on the first segment is
therefore folded into delay on the second, which gives the monitor every order
of events that a real link can produce. A flit can be corrupted on the first
segment (bad at the monitor and at the receiver), on the tap alone, or on the
second segment (bad at the receiver only).

The far end repeats its ACK in an idle flit whenever A or the monitor has not
yet seen its latest value, which stands in for the idle flits that a real link
sends all the time. The monitor starts in step with the link.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Quantity
     - Design
     - Model
   * - Sequence number
     - 10 bits
     - 4 bits, starting at 14 so that every run wraps
   * - Ahead and behind split
     - 512
     - 8
   * - Transmitter window
     - 256
     - 3 or 4
   * - Receiver hold limit
     - 32
     - 1 or 2
   * - Rebuilder window
     - E to E+32
     - E to E+hold
   * - Matcher table
     - 256 entries
     - 4 entries, indexed by the low two sequence bits
   * - Payload flits in a run
     - unbounded
     - 5 or 6
   * - Short outage
     - 256 flits
     - half the sequence space less the transmitter window

The model runs at 4 bits rather than 3. At 3 bits a transmitter window that is
large enough to overflow the receiver's hold already reaches half the sequence
space, so a single missed ACK aliases. The first runs at 3 bits failed only in
this way (see the far-ACK rule below), and none of those failures exists at the
design's proportions.

The checks are listed below. A replay is "shadowed" when the far end filled the
hole from another copy, or when the monitor paired an earlier copy from another
cause with the NAK. In that case the monitor cannot know which copy answered the
NAK, so the pairing check does not apply to it.

.. list-table:: Message model checks
   :header-rows: 1

   * - Check
     - Meaning
   * - Delivery order
     - Every flit the rebuilder delivers is the next one in the far end's
       accepted stream. Nothing is delivered twice.
   * - Gap reason
     - A gap for "accepted by the far end" names a flit that the far end has
       accepted. A gap for "hold overflow" is caused by a flit that is really
       beyond the window.
   * - Stream complete
     - At the end of the run every flit has been delivered or declared as a gap,
       and the far end has accepted all of them.
   * - Window drops
     - No gap for "accepted by the far end" names a first copy that a NAK's
       cover dropped beyond the window and that the transmitter never sent
       again. Drops under a NAK that a copy of its flit crossed are left out
       (see "NAK cover" below).
   * - Pairing
     - A replay that answers a NAK the monitor saw, and is not shadowed, is
       classified as that kind of NAK and never as a timeout replay.
   * - NAK retired
     - At the end of the run no selective NAK is pending and every go-back NAK
       has been answered. The no-replay timer itself is not modeled.
   * - No false violation
     - No replay content mismatch, no ACK of an unsent flit, and no second
       selective NAK while one is pending.
   * - Decoding
     - Both partners place every flit and ACK correctly from the 4-bit sequence
       number alone.
   * - Deadlock
     - Every state has a successor until the run has finished.

Four configurations run by default. Two larger ones ran past five minutes, or
came too close to it on a loaded machine, and were cut. An outage is checked
with one channel error only, because two errors with an outage ran past five
minutes. The hold configuration allows one early timeout, because two took 222
s under load (two early timeouts are checked in ``link_errors``).

.. list-table:: Message model configurations
   :header-rows: 1

   * - Name
     - Window, hold, flits
     - Errors, early timeouts, outages
     - States
     - Time
   * - ``link_errors``
     - 3, 1, 5
     - 3, 2, 0
     - 8,376,093
     - 535 s
   * - ``link_hold``
     - 4, 2, 6
     - 3, 1, 0
     - 5,363,706
     - 380 s
   * - ``link_outage``
     - 4, 2, 6
     - 1, 1, 1
     - 14,308,656
     - 572 s
   * - ``link_cover``
     - 3, 1, 6
     - 2, 0, 0
     - 23,465
     - 1 s

The times are the checker's own, from one run of ``make -C dv/model`` with
two checker threads (``--threads 2`` added to ``RUMUR_FLAGS``) and the time
limit raised to 900 seconds (``TIME_LIMIT=900``), on an 8-core machine that
other jobs loaded to a load average of 44 to 67. The default run uses a thread
per core. Before the NAK cover was modeled, the same three configurations had
5,113,514, 3,492,777 and 11,433,164 states and took 20, 14 and 50 seconds on
eight threads at a load average of 6 to 19. ``link_cover`` sends six flits
with two errors and no early timeout, enough for a go-back train to pass before
a first copy that the monitor alone loses, and ``link_cover_until_ack`` fails
in it.

The message model leaves out the following.

* The reverse direction's payload, and a second monitor for it.
* The duration of the NAK-with-no-replay timer. The check is made once, at the
  end of each run.
* The late-replay report. A late replay is dropped like any duplicate, and the
  model checks the drop but not the report.
* Wrap ambiguity. No run sends as many flits as the sequence space holds, so
  the model cannot show what happens when more than half the space passes
  unseen. Those rules are argued in the rules section below.
* Acquisition from reset and alignment itself. An outage is modeled as the tap
  going blind and later coming back, with or without a retrain that loses
  every flit on the wire.
* Idle flits in the forward direction, so a bad idle flit never ends a cover.
  The cover is taken at E, which is P here because the model releases at
  once.
* Overflow gaps that a cover ending too early causes. The checks allow any
  overflow gap caused by a flit beyond the window, so only a cover that lasts
  too long can fail them.

The pipeline model
------------------

The pipeline model follows one direction. Flits arrive from the CRC checker with
their header in beat 0. The other direction and the shared engine are replaced
by the rate limits they impose on arrivals. The far end is abstract. It can
acknowledge any flit that has been sent, and a NAK names the oldest
unacknowledged flit.

.. list-table:: Pipeline timing in the model
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - Beat 0 arrives. The header check decides whether the flit is written,
       and a free slot is taken. Row 0 is written. The matcher table is read.
   * - t+1
     - Beat 1 is written.
   * - t+4
     - CRC verdict, matcher decision and table write. The rebuilder applies its
       rules against the current state and binds or frees the slot.
   * - from t+5
     - Release reads the slot at the release pointer one beat per cycle, then
       frees it and advances the pointer.

A flit's release pointer therefore moves past it 3.5 flit times after its beat
0 at the closest spacing, the same proportion as the design's 14 cycles.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Quantity
     - Design
     - Model
   * - Beats per flit
     - 4
     - 2
   * - Arrival spacing in one direction
     - 4 cycles, and 12 for any two
     - 2 cycles, and 6 for any two
   * - Hold window
     - 33 positions
     - 2 positions
   * - Physical slots
     - 40
     - 5
   * - Hold buffer banks
     - 5, eight rows per slot
     - 3, two rows per slot
   * - Matcher table
     - 256 entries, single port
     - 4 entries, single port
   * - Flits in a run
     - unbounded
     - 5

Each slot is checked against its owner. A write lands only in a pending slot
owned by the flit that writes it. A bound slot is in the map exactly once. A
released slot holds the content that was committed and belongs to the sequence
at the release pointer. The matcher's classification must match the one a table
updated in arrival order would give. A flit that the rules store at its verdict
must have been written at beat 0. A gap is never declared for a good flit that
is still in the pipeline. A state in which nothing can arrive or move but a flit
is still held is a deadlock.

Two configurations run by default. Four cycles of checker pause are needed to
show why the pause must yield, and with a NAK as well that run went past five
minutes on a loaded machine. The pause is therefore checked without a NAK.

.. list-table:: Pipeline model configurations
   :header-rows: 1

   * - Name
     - NAKs, pause cycles
     - States
     - Time
   * - ``pipe``
     - 1, 1
     - 1,258,395
     - 27 s
   * - ``pipe_pause``
     - 0, 4
     - 1,069,518
     - 21 s

The pipeline model leaves out the following.

* The matcher's NAK records. They are flops, updated once per flit in arrival
  order at the decision, so the pipeline cannot reorder them. The message
  model checks their rules.
* Loss of alignment and flush.
* The framer and checker. Their only effect here is the release pause.
* The exact bank map. Slot s row r lies in bank (2s + r) mod 3.

Rejected rules
--------------

Each rejected rule runs with the configuration named in the Makefile. It passes
only if the checker fails with the listed check. All fifteen did so in the run
reported above.

.. list-table::
   :header-rows: 1

   * - Name
     - Rule replayed
     - Check that fails
   * - ``link_goback_retired``
     - A go-back NAK is retired by its first replay or by the ACK passing it
     - replay answering a seen NAK was classified as a timeout replay
   * - ``link_goback_replaced``
     - A second go-back NAK replaces the open record
     - replay answering a seen NAK was classified as a timeout replay
   * - ``link_goback_supersedes``
     - A go-back NAK retires a pending selective NAK for the same flit
     - replay paired with the wrong kind of NAK
   * - ``link_cover_until_ack``
     - A selective NAK's cover ends at any bad flit, and a go-back NAK's cover
       only at a good replay ahead of E
     - lost gap for a first copy that a NAK dropped and that was never sent
       again
   * - ``link_cover_crossed``
     - The adopted cover, with the drops under a NAK that a copy of its flit
       crossed checked as well
     - lost gap for a first copy that a NAK dropped and that was never sent
       again
   * - ``link_reseed_long``
     - State is kept, but the first good flit after a long outage seeds E
     - monitor delivered a flit out of order or twice
   * - ``link_reseed_always``
     - Sequence state clears at every loss of alignment and the first good flit
       seeds E
     - monitor delivered a flit out of order or twice
   * - ``pipe_plan_window``
     - Beat 0 writes only E to E+hold
     - flit the rules store was never written (lost)
   * - ``pipe_window_plus_one``
     - Beat 0 writes E to E+hold+1
     - flit the rules store was never written (lost)
   * - ``pipe_no_window_retest``
     - The verdict binds what beat 0 wrote without the window test
     - held flits stay ahead of the release pointer
   * - ``pipe_no_duplicate_retest``
     - The verdict binds what beat 0 wrote without the duplicate test
     - second copy bound to a held sequence
   * - ``pipe_ack_no_wait``
     - An ACK-driven gap ignores flits in the pipeline
     - gap declared for a good flit still in the pipeline
   * - ``pipe_no_bypass``
     - The matcher does not forward its pending write
     - matcher read a stale table entry
   * - ``pipe_pause_no_reserve``
     - The checker's pause never yields
     - flit the rules store was never written (lost)
   * - ``pipe_three_slots``
     - Three physical slots
     - flit the rules store was never written (lost)

Rules decided
-------------

These are the rules the models settled. The specification should take them over.

Receiver
~~~~~~~~

The far end's receiver accepts flits in order and behaves exactly as follows.

#. A good flit one ahead of the expected flit, with nothing held, is held, and
   one selective NAK for the expected flit is queued.
#. While k flits are held, the next flit in order is held if k is below the
   hold limit.
#. A flit beyond the held run (another loss), or one beyond the hold limit,
   makes the receiver queue a go-back NAK for the expected flit and drop every
   flit it holds. It then takes only the expected flit.
#. A good flit two or more ahead, with nothing held, leads straight to rule 3.
#. When the expected flit arrives, it is accepted with the held run, and a NAK
   that is still queued is withdrawn. Without the withdrawal the NAK would name
   a flit that had not been sent, which the model found at once.
#. A NAK is sent once, in the next flit. A lost NAK is recovered by the
   transmitter's replay timer. Duplicates are dropped.

Transmitter
~~~~~~~~~~~

A selective resend goes out before anything else. A go-back NAK starts a replay
train at the named flit that runs to the highest flit sent, and it replaces a
train in progress. A selective resend that is already queued is still sent
first. The replay timer starts a train at the oldest unacknowledged flit in the
same way. Flits that have been acknowledged are skipped, and new flits wait
until no resend is pending.

Tracker
~~~~~~~

The tracker counts the flits it may have missed since its highest good flit.
That count covers bad flits and, after an outage, the most flits the outage can
hide. A new flit (replay flag clear) resets the count. A replay that moves the
highest sequence only lowers the count by the distance moved. When every good
flit reset the count, a replayed copy of a flit that had been bad at the tap hid
the flits sent after it, and the next ACK looked like an ACK of an unsent flit.

Far-end ACK in the rebuilder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rebuilder keeps the far end's ACK no older than E-1. When E moves past it,
the ACK moves with E, and an ACK that arrives behind E-1 is ignored. Without
this, a stored ACK that is not refreshed grows stale while the monitor keeps
delivering. Once it is more than half the sequence space behind, it reads as
ahead of E, and the rebuilder declares false "accepted" gaps. At full size this
needs the reverse direction to go unseen for about 512 flits while the forward
direction keeps running, for example a loss of alignment on the reverse
direction only. A pending NAK record has the same weakness, so the forward
direction's NAK records must be retired (as answered but not seen) once the
reverse direction has been unseen for more than 256 flits. The model showed this
only at 3 bits, so the NAK-record part is argued rather than checked.

An ACK-driven gap for E waits while any flit whose header names E is between
beat 0 and its verdict. Without the wait, a flit that was bad at the tap alone
is acknowledged by the far end while its good replay is in the pipeline, and
the rebuilder declares a gap for a flit it is about to commit.

Go-back pairing
~~~~~~~~~~~~~~~

A go-back NAK opens a record that pairs every replay at or after its start.
The first replay at or after the latest NAKed flit, or an ACK that passes that
flit, only marks the NAK answered, which stops its no-replay timer. The record
is closed by the first good new flit after it has been answered, because the
transmitter sends new flits only after its trains. This settles the second
review's third candidate. When the record closed at the first replay, or when
the ACK passed the NAKed flit, the rest of the train was classified as timeout
replays (``link_goback_retired``).

A second go-back NAK that arrives while the record is open keeps the older
start and moves only the latest NAKed flit. Replacing the start lost the older
train when the far end's second NAK reached the monitor before the transmitter
had begun the first train. In that case the far end had filled the first hole
from a timeout replay (``link_goback_replaced``).

NAK cover
~~~~~~~~~

A pending NAK for N covers E from the flit that carries it until a good first
copy shows bad flits since the highest sequence that were not new (one for a
selective NAK, two for a go-back NAK), or, for a go-back NAK, until a good
replay ahead of N. The NAK stays pending until the ACK is no longer behind N,
or behind the highest sequence seen when a go-back NAK arrived. With the
earlier rule, which ended a selective NAK's cover at any bad flit and a go-back
NAK's only at a good replay ahead of E, the model found the specification's
case at six flits: a go-back train that arrives good, a first copy after it
bad on the tap alone, and the later first copies dropped beyond the window
although the far end accepted them (``link_cover_until_ack``).

The adopted rule still fails when a copy of N passes the monitor before the
NAK but reaches the far end after the far end sent the NAK, for example an
early timeout replay. The far end then fills the hole from a copy that the
monitor saw bad, and the first copies that follow it are dropped under a
cover that no later flit ends (``link_cover_crossed``). The check leaves such
drops out in the adopted configurations. The specification lists the case.
The crossing copy is bad at the monitor, or P would have moved past N, and a
bad flit's header cannot be trusted, so nothing that the monitor sees tells it
apart from any other bad flit before the NAK.

Selective and go-back NAK for the same flit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a go-back NAK arrives while a selective NAK for the same flit is pending,
the selective NAK stays pending, and the first copy of that flit pairs with it.
This is exact whenever the selective replay reaches the monitor. If the
selective replay was lost on the first segment, the go-back train's copy pairs
with the selective NAK instead. The counts stay right, but that copy is
reported as selective. Letting the go-back NAK supersede the selective one is
wrong in the more common order, where the selective replay is still on its way
(``link_goback_supersedes``).

A go-back NAK can never name a flit before a pending selective NAK. Both name
ack+1, the ACK never moves backwards, and the ACK in the go-back flit retires
any selective NAK it passes before the new NAK is recorded. The model asserts
this and the assertion never fails.

Sequence wrap inside a selective replay needs no rule of its own. Every run
starts two flits before the wrap, the cover point for a selective NAK at
sequence 15 with sequence 0 held is reached, and all comparisons are modular.

Loss of alignment
~~~~~~~~~~~~~~~~~

Loss of alignment keeps E, the held flits, the matcher entries and the NAK
records. What happens next depends on how many flits could have passed while
the direction was unaligned. The outage is counted in flit times of data beats
only, so ordered-set beats during a retrain count as zero. Idle flits count,
because the monitor cannot tell them from payload while it is unaligned.

.. list-table:: Outage handling
   :header-rows: 1

   * - Flits that could have passed
     - Action
   * - up to 256
     - Nothing more. Flits are placed by the normal split (in the window, ahead
       below 512, behind otherwise), which is exact because 256 + 256 = 512.
   * - 257 to 511
     - Matcher entries clear. Forward flits are dropped until the first good
       far-end ACK. If ACK+1 is behind E by no more than the transmitter window,
       E stays. Otherwise one gap marker covers E to ACK, held flits inside that
       interval are dropped, and E becomes ACK+1.
   * - 512 or more
     - As above, but E always becomes ACK+1, because a far end ahead by 768 or
       more reads the same as one behind by 256 or less.

This settles the second review's second candidate. The plan's rule (sequence
state cleared at every loss of alignment, first good flit seeds E) delivers
flits twice when the first good flit is a timeout replay behind E
(``link_reseed_always``). Keeping the state but reseeding from the first good
flit after a long outage fails the same way after a long retrain
(``link_reseed_long``), which is why training time is not counted and why the
far end's ACK, not a flit, places E.

The model checks the first row and the placement logic of the second at small
distances. It cannot separate the 512 and 768 split points or show the third
row, because no run sends enough flits. In the third row, flits are delivered
twice if the far end is still behind the monitor after 512 flit times. That
needs the far end to make no progress for that long, and it is a known limit.

Pipeline
~~~~~~~~

At beat 0 a flit is written if it passed the FEC, its sequence lies within the
hold window plus a release allowance ahead of the release pointer, its map
entry is free and a slot is free. At the verdict the rebuilder repeats the
window, duplicate and NAK tests against the commit pointer, which is the first
position at or after the release pointer that is neither held nor gapped. It
binds the slot only if the rules store the flit, and otherwise frees it.

This settles the second review's first candidate. With the plan's window at
beat 0 (E to E+hold), the third of three flits sent back to back was never
written, because the release pointer was still on the first
(``pipe_plan_window``). At full size a lag of three or four flits matters only
when the hold is nearly full, which is the review's case. One extra position
was not enough either. A flit bad at the tap alone, acknowledged by the far end
while the next flit was held, left the release pointer behind a gap marker and
a releasing flit (``pipe_window_plus_one``). Two extra positions were enough in
every run. The model's release delay is the design's in flit times, so the
review's E to E+36 and a map of 37 entries should hold at full size. This
full-size figure is derived, not checked.

Both tests must be repeated at the verdict. Without the window test, the second
of two copies of one flit was written while the first was still in the
pipeline, and bound after the first copy's release had carried the release
pointer past it (``pipe_no_window_retest``). Without the duplicate test, two
copies of one flit three cycles apart were both written and both bound
(``pipe_no_duplicate_retest``).

The checker's release pause yields whenever no more slots are free than flits
can be between beat 0 and commit (two in the model, three at full size). With
no reserve the pause held the release pointer back far enough that a stored
flit fell outside the beat-0 window (``pipe_pause_no_reserve``). Bank conflicts
need no rule beyond "writes win", because no run lost a flit to them.

With three slots in the model a flit was lost, and four (the window plus the
two flits that can be in flight) were enough (``pipe_three_slots``). At full
size the same count is 33 positions, three flits in flight and the four
positions of release allowance, which is exactly the 40 slots of the plan. This
figure is also derived, not checked.

The matcher's table is single-port. A header read and a write-back can fall in
the same cycle. The read wins, and the write waits in a one-entry buffer. Reads
see the buffer, and the write is forwarded to younger flits whose header has
the same index. Without forwarding, the second of two back-to-back copies read
the entry before the first had written it (``pipe_no_bypass``). The one-entry
buffer never overflowed.

Counterexamples and directed tests
----------------------------------

Each counterexample becomes a directed top-level test. The cases are given at
full size. Sequence S is any sequence, and "bad at the tap" means corrupted on
the monitor tap only.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected outcome
   * - Go-back train pairing
     - S bad on the first segment. The far end holds S+1 to S+32, S+33 makes
       it fall back to go-back, and the transmitter replays S to S+33.
     - Every replay pairs with the one go-back NAK. No timeout replay and no
       NAK-with-no-replay are reported. The stream is complete.
   * - Second go-back before the first train
     - A go-back NAK for S, then a timeout replay that fills S at the far end
       and loses S+2, so that a second go-back NAK for S+2 reaches the monitor
       before the train for S starts.
     - The trains for S and for S+2 pair with go-back NAKs. No timeout replay
       is reported.
   * - Selective then go-back for one flit
     - S bad on the first segment, a selective NAK for S, and the far end falls
       back to go-back before the selective replay reaches the retimer.
     - The selective replay pairs with the selective NAK, and the train with the
       go-back NAK.
   * - Selective replay lost, then go-back
     - As above, but the selective replay is bad on the first segment.
     - The train's copy of S pairs with the selective NAK, and the rest of the
       train with the go-back NAK. Nothing is reported as a timeout replay.
   * - Short loss of alignment
     - E is 100 and the far end has acknowledged 95. The tap loses alignment
       for 1,000 cycles of data, and the transmitter replays from 96.
     - 96 to 99 are dropped as duplicates. Nothing is delivered twice, and no
       gap marker is emitted.
   * - Retrain
     - As above, but the link retrains for 5,000 cycles with no flits sent.
     - The same as the short case, because training time is not counted.
   * - Long idle outage with the far end behind
     - E is 100 with 96 to 99 NAKed by the far end. The tap is unaligned for 400
       flit times of idle flits, and the first good ACK is 95.
     - E stays 100, and the replays of 96 to 99 are dropped. Nothing is
       delivered twice.
   * - Long outage with traffic
     - The tap is unaligned for 800 flit times while payload flows.
     - One gap marker covers the unknown interval, and the stream resumes at the
       first good ACK+1. No ACK of an unsent flit is reported.
   * - Reverse direction unseen
     - The reverse direction is bad at the tap for 600 flits while the forward
       direction is clean.
     - No gap marker in the forward stream. Pending forward NAKs are retired as
       answered but not seen.
   * - Replay moves the tracker
     - S and S+1 bad at the tap, then a timeout replay of S arrives good, and
       then the ACK for S+1.
     - No ACK of an unsent flit is reported.
   * - Window during release
     - S bad at the tap only, with S+1 to S+32 held. The far end's ACK passes S,
       and new flits S+33 onwards arrive back to back while S+1 to S+32 release.
       Repeat with S bad on the first segment and its selective replay in place
       of the ACK.
     - Every new flit is stored and delivered. The only gap is S, and only in
       the first run.
   * - Two copies back to back
     - S and a replay of S, both good, four cycles apart.
     - S is delivered once. The matcher classifies the second copy as a replay
       with equal content. The free slot count returns to its old value.
   * - ACK while a replay is in the pipeline
     - S bad at the tap only, and a timeout replay of S in the pipeline when the
       far end's ACK for S arrives.
     - S is delivered from the replay, and no gap is declared.
   * - Checker pause during a full release
     - The checker's queue is held nearly full while S+1 to S+32 release and new
       flits arrive at the fastest rate.
     - No flit is lost. Release resumes when three slots remain free.
