Basinet-LMON specification
==========================

Basinet-LMON watches both directions of one four-lane flit-mode link from
inside a retimer. Each direction arrives from its PCS as lane words, is
unstriped and cut into 256-byte flits, and passes through one FEC decoder and
one CRC checker that both directions share. A link tracker, a replay matcher
and a stream rebuilder per direction then put every direction's flits back in
sequence order, a transaction framer and a protocol checker run on the rebuilt
streams, and a trigger sequencer decides what a 32 KiB capture ring keeps.
Software reaches everything through one APB4 register file. The block drives
nothing back into the link.

This document is the reference for everything seen at the block's ports and
registers. The testbench's reference model is written from it, and where the
RTL and this document disagree, this document decides which one is fixed.
Names of types and constants refer to the shared package ``blm_pkg``.

Ports
-----

All ports are synchronous to ``clk``. Per-direction ports are packed arrays
indexed by direction (0 or 1).

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The one clock, 425 MHz.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a
       two-stage synchronizer.
   * - ``pcs_lmon_valid[d]``
     - in
     - 1 per direction
     - A beat of direction d is present.
   * - ``pcs_lmon_os[d]``
     - in
     - 1 per direction
     - The beat is an ordered-set beat and carries no flit bytes.
   * - ``pcs_lmon_sod[d]``
     - in
     - 1 per direction
     - Start-of-data marker. The beat holds byte 0 of a flit.
   * - ``pcs_lmon_data[d]``
     - in
     - 256 per direction
     - Physical lane l occupies bits ``[64l +: 64]``. Byte j of a lane word
       is bits ``[8j +: 8]`` of it, byte 0 first in time.
   * - ``pcs_lmon_width[d]``
     - in
     - 2 per direction
     - ``width_e``: x1 (0), x2 (1), x4 (2). Code 3 is reserved and never
       acquires.
   * - ``pcs_lmon_reverse[d]``
     - in
     - 1 per direction
     - Lane reversal.
   * - ``pcs_lmon_rate[d]``
     - in
     - 2 per direction
     - ``rate_e``: 8 (0), 16 (1) or 24 Gb/s (2). Reported in status only.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 data.
   * - ``pstrb``
     - in
     - 4
     - Byte strobes, honored on writable fields.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response.
   * - ``lmon_host_irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.
   * - ``lmon_host_stream[d]``
     - out
     - ``stream_t`` per direction
     - The rebuilt stream of direction d.
   * - ``lmon_host_event``
     - out
     - ``event_t``
     - The merged event stream, at most one event per cycle.
   * - ``lmon_host_replay``
     - out
     - ``replay_t``
     - One record per replayed flit, with its classification and pairing.
   * - ``lmon_host_trigger``
     - out
     - 1
     - High for one cycle when the trigger sequencer fires.

Link assumptions
----------------

The monitor is correct for a link that behaves as follows. The testbench's
link partners are built to these rules.

* Every direction's transmitter numbers payload flits with a 10-bit sequence
  number that increases by one per new flit, and keeps at most 256 flits that
  its receiver has not acknowledged.
* A receiver accepts flits in order. When a flit is missing it sends one
  selective NAK for it and holds up to 32 later flits. When another flit is
  lost while it holds, or the hold would exceed 32 flits, it sends a go-back
  NAK for its oldest missing flit and discards what it holds.
* A transmitter resends the named flit on a selective NAK, and the named flit
  and every later flit it has sent on a go-back NAK, all with the replay flag
  set. Its replay timer resends from the oldest unacknowledged flit when the
  acknowledged sequence has not moved for the timer period.
* The acknowledgement of a flit, carried by the other direction, reaches the
  monitor's input at least 64 cycles after the last lane beat of that flit.
  The retimer's own latency and the far end's turnaround are both larger in
  practice, so the rebuilder never gaps the first transmission of a flit while
  it is still in its pipeline. A replayed copy that the shared decoder takes
  before the flit carrying the acknowledgement, or as the very next flit, is
  waited for, and the flit is delivered from that copy. A later copy is
  counted as a late replay of a lost flit.
* Ordered-set beats appear only between flits, and the PCS inserts at least one
  ordered-set beat every 1,024 flits, so the monitor can acquire alignment on
  a running link.

PCS input and lane unstriping
-----------------------------

At width N (1, 2 or 4 lanes) only physical lanes 0 to N-1 carry data. Logical
lane i is physical lane i, or physical lane N-1-i when ``pcs_lmon_reverse`` is
set. Flit bytes are striped across the logical lanes one byte at a time, so a
valid data beat carries 8N consecutive flit bytes, and byte k of the beat
(k from 0 to 8N-1) is byte ``k / N`` of logical lane ``k mod N``. A flit takes
32/N beats and always starts on a beat boundary. Inactive lanes are ignored.

``pcs_lmon_valid`` may be low in any cycle, which is how the slower rates
appear. The fastest input is one valid beat per cycle.

Alignment
---------

Each direction is unaligned after reset and after a flush. It acquires
alignment at a data beat (valid, ``os`` low) that has ``sod`` set, or at the
first data beat after any ordered-set beat. That beat holds byte 0 of a flit.
The width, reversal and rate inputs are sampled at acquisition and used until
alignment is lost.

Alignment is confirmed by two consecutive flits of the acquisition whose CRC
verdict is good (``FLIT_CLEAN`` or ``FLIT_CORRECTED``). Before confirmation,
one flit with any other verdict loses alignment.

Alignment is lost when:

* an ordered-set beat or a ``sod`` beat arrives inside a flit;
* any mode input differs from the sampled mode;
* the configured number of consecutive ``FLIT_UNCORRECTABLE`` verdicts is
  reached while confirmed (``ALIGN_CFG.UNCORR_LIMIT``, 0 disables the rule);
* ``CTRL.ENABLE`` is cleared. This loss is not reported as ``EV_ALIGN_LOST``
  and is not counted, and beats are dropped until the bit is set again.
  Ordered-set beats are still watched while the bit is clear, so after an
  ordered set the first data beat that arrives with the bit set acquires.

The partial flit is discarded. Whole flits already in the gearbox continue to
the decoder. A ``sod`` beat that causes the loss acquires again at once. An
ordered-set beat that causes it lets the next data beat acquire. A lane-width
downshift therefore appears as a loss at the mode change, ordered sets during
retraining, and acquisition at the first data beat in the new width.

A loss of alignment does not clear the direction's sequence state. Only an
outage longer than ``RESEED_CFG.CYCLES`` data beats (reset value 2,048, which
is 256 flits at x4) loses it, as described under "Sequence tracking".

Flit format
-----------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 5
     - Link header
   * - 6 to 241
     - Payload, 59 dwords
   * - 242 to 249
     - CRC-64, most significant byte first
   * - 250 to 255
     - FEC check symbols

The link header is a 48-bit value H whose most significant byte is flit byte 0.

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Encoding
   * - 47:45
     - ``ftype``
     - 0 idle, 1 payload, 2 to 7 reserved
   * - 44
     - ``replay``
     - Set on every retransmitted flit
   * - 43:42
     - ``nak``
     - 0 none, 1 selective, 2 go-back, 3 reserved
   * - 41:32
     - ``seq``
     - Sequence number of a payload flit
   * - 31:22
     - ``ack``
     - Cumulative acknowledgement of the opposite direction
   * - 21:16
     - ``start``
     - Dword offset (0 to 58) of the first dword in the payload that is not
       data of a transaction continued from an earlier flit, or 63 when the
       whole payload is such data
   * - 15:0
     - reserved
     - Sent as zero, ignored

``ack`` is the highest sequence number of the opposite direction that the
sender's receiver has accepted in order. A NAK always names ``ack + 1``
(modulo 1,024). Idle flits carry ``ack`` and ``nak`` but consume no sequence
number, are never replayed and are never delivered. Their ``seq`` field is
ignored, and their payload is all NOP dwords. A flit with a good CRC and a
reserved ``ftype`` or ``nak`` is reported as ``EV_FLIT_RESERVED`` and is
otherwise ignored.

FEC
---

Byte i of the flit belongs to interleave ``i mod 3``, so interleave 0 has 86
symbols and interleaves 1 and 2 have 85. Each interleave is a shortened
RS(255,253) codeword over GF(2^8) with primitive polynomial 0x11D, generator
alpha = 2 and first consecutive root 0, so the generator polynomial is
(x - 1)(x - alpha). The lowest byte index of an interleave is its highest
degree term and its two check symbols come last. Interleave 0's check symbols
are bytes 252 and 255, interleave 1's bytes 250 and 253, interleave 2's bytes
251 and 254. The check symbols cover bytes 0 to 249.

The decoder computes S0 = c(1) and S1 = c(alpha) per interleave. Both zero
means no error. Both nonzero means an error of value S0 at degree
j = log(S1) - log(S0) mod 255, which is corrected when j is below the
interleave's length and is uncorrectable otherwise. Exactly one nonzero
syndrome is uncorrectable. The flit's FEC result is clean when all six
syndromes are zero, uncorrectable when any interleave is uncorrectable (the
bytes then pass uncorrected), and corrected otherwise.

Both directions share one decoder. It takes a direction's flit only when all
four 64-byte beats of it are in that direction's gearbox and reads them on
four consecutive cycles. Arbitration is round robin per flit. The next
direction is chosen one cycle ahead from the ready flags, so a ready
direction waits at most five cycles: one flit of the other and the cycle of
the choice. At full load in both directions the flits alternate with no idle
cycle. After reset or a flush, direction 0 wins the first tie. The number of corrected symbols reported for
a flit counts the interleaves corrected, so it is 0 for an uncorrectable flit
and may be nonzero for a miscorrected one.

CRC, flit status and content signature
--------------------------------------

The CRC is CRC-64 with the ECMA-182 polynomial 0x42F0E1EBA9EA3693, initial
value 0, no reflection and no final XOR, over bytes 0 to 241 in order, most
significant bit of each byte first. It is checked after correction as a zero
residue over bytes 0 to 249.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Condition
   * - ``FLIT_CLEAN``
     - 0
     - FEC clean and CRC good
   * - ``FLIT_CORRECTED``
     - 1
     - FEC corrected and CRC good
   * - ``FLIT_UNCORRECTABLE``
     - 2
     - FEC uncorrectable, CRC not used
   * - ``FLIT_MISCORRECTED``
     - 3
     - FEC corrected and CRC bad
   * - ``FLIT_CRC_ERROR``
     - 4
     - FEC clean and CRC bad

A flit is good when its status is clean or corrected. Only good flits are
stored, delivered, tracked or matched.

The content signature of a flit is the upper 32 bits of the CRC-64 of the
flit with ``ack``, ``nak`` and ``replay`` forced to zero. Two transmissions of
one flit have equal signatures even though their acknowledgement fields
differ.

Sequence tracking
-----------------

The tracker keeps, per direction, the state of its sequence numbering
(unseeded, known or lost), the highest sequence number seen in a good payload
flit, and a missed count, the number of flits that may have passed the monitor
unseen since that flit. Sequence arithmetic is modulo 1,024. Sequence S is
ahead of R when ``(S - R) mod 1024`` is between 1 and 511, and behind R
when it is between 512 and 1023. S is not behind R when the difference is
below 512, which includes S equal to R.

The missed count goes up by one for every bad flit. While the direction is
unaligned it also goes up by one at the first data beat and at every eighth
data beat after that. A data beat is a cycle with ``pcs_lmon_valid`` high and
``pcs_lmon_os`` low, and it counts while the alignment status shows the
direction unaligned, which is two cycles behind the lane beats. Eight data
beats carry one flit at x4, so the count never falls below the number of flits
an outage can hide, and the ordered sets of a retrain add nothing. The count
saturates at 1,023.

.. list-table::
   :header-rows: 1

   * - Flit
     - Class
     - Action
   * - Bad verdict
     - bad
     - Missed count increments
   * - Good, reserved type or NAK kind
     - reserved
     - ``EV_FLIT_RESERVED``, fields ignored
   * - Good idle
     - idle
     - ``ack`` and ``nak`` routed to the opposite direction
   * - Good payload, state unseeded, ``replay`` clear
     - new, seed
     - Highest set, state known, ``ack`` routed
   * - Good payload, state unseeded, ``replay`` set
     - repeat
     - ``ack`` routed. An old copy never seeds the state, because the
       transmitter's replay timer may resend flits the rebuilder delivered
       long ago
   * - Good payload, state lost
     - new when ``replay`` is clear, else repeat
     - ``ack`` routed, nothing else changes
   * - Good payload, ``seq`` ahead of highest, ``replay`` clear
     - new
     - Highest set, missed count cleared, ``ack`` routed
   * - Good payload, ``seq`` ahead of highest by d, ``replay`` set
     - new
     - Highest set, missed count lowered by d (not below 0), ``ack`` routed.
       A replay of a flit that was bad at the monitor fills only the
       sequence numbers it passes
   * - Good payload, otherwise
     - repeat
     - ``ack`` routed

While the state is known, a good payload flit whose ``seq`` is ahead of the
highest by more than the missed count cannot have been sent yet. Its record
carries ``unsent`` set, whatever its class, and the replay matcher reports a
replay with that flag as a replay of a flit never sent.

The state is unseeded after reset and after a flush. A known state is lost
when either of the following happens:

* the direction stays unaligned for more than ``RESEED_CFG.CYCLES`` data
  beats in one outage (reset value 2,048, which is 256 flits at x4);
* more than 256 bad flits of the direction arrive with no good flit of the
  direction between them.

Either way more than 256 flits may have passed unseen. Together with the 256
flits that a transmitter may replay, that is half the sequence space, so a
later flit can no longer be placed by the ahead and behind rule. A shorter
outage or run keeps the state, so replays of flits delivered before it are
recognized as duplicates and dropped. An outage that reaches 4,096 data beats,
or a run that reaches 512 bad flits, is long.

A lost state is placed again from the far end's acknowledgement, never from a
flit, because the first flits after an outage are often replays of flits
delivered long before. The first good flit of the direction after the loss, of
any class, ends the outage or the run. The first good idle or payload flit of
the opposite direction whose verdict comes after that carries ``ack`` A and
places the direction:

* the highest sequence becomes A when A is ahead of it, and always when the
  outage or run was long, because a far end 768 or more flits ahead reads as
  behind;
* the missed count becomes 256, because the transmitter may have sent up to
  256 flits beyond A;
* the state is known, and the rebuilder places E from A as described under
  "Stream rebuilding".

An acknowledgement names the opposite direction's flits. When that direction's
state is known and ``ack`` is ahead of its highest sequence by more than its
missed count, the flit acknowledges a flit that was never sent. While
``CHECK_CTRL.SEQ_EN`` is set, ``EV_ACK_UNSENT`` is then reported with the
direction of the flit that carries the acknowledgement and the ``ack`` value
as its sequence. The acknowledgement, NAK and unsent-acknowledgement counters
count under the direction of the carrying flit, whatever ``SEQ_EN`` holds.

The missed count can miss the flit that a loss of alignment cuts short. From
the loss of alignment until the direction's next good payload flit whose last
lane beat came after the loss, acknowledgements of that direction's flits are
not checked for this rule, and no flit of the direction is flagged
``unsent``. A flit that was already whole in the gearbox at the loss does not
end the exemption.

Replay matching
---------------

Each direction has a 256-entry table indexed by sequence bits 7 to 0 that
holds the content signature and sequence bits 9 and 8 of the last good
payload flit with that index. A good payload flit is a replay when its
``replay`` flag is set, or when the tracker does not class it as new and its
sequence number is already recorded. A new flit whose three predecessors with
the same index were all bad can find an entry from 1,024 flits earlier, so the
tracker's class decides, and a flit the tracker classes as new is never looked
up. The original of a replay was seen good when its sequence is recorded. A
replay whose sequence is ahead of the highest sequence by more than the missed
count (the tracker's ``unsent`` flag) is a replay of a flit never sent
(``EV_REPLAY_UNSENT``). When the original was seen good, the replay's
signature must equal the stored one, or ``EV_REPLAY_MISMATCH`` is reported.

Every good payload flit, replay or not, writes its entry. The entries of a
direction clear at reset, at a flush and when the tracker loses the
direction's state, after a long outage of alignment or a long run of bad
flits. A full sequence space can pass unseen before the state is placed
again, and an entry kept from before the loss could then name a flit 1,024
sequence numbers older than a replay with the same index. The matcher
follows the state as the tracker reports it with each verdict (the state at
the flit's arrival), so the entries are cleared no later than the verdict of
the first flit that arrived after the loss, and that flit already finds the
table empty. Flits that reach their verdict while the state is lost write
their entries as usual, and these entries stay when the state is placed
again.

The far end's NAKs of a direction arrive in the opposite direction and are
matched as follows.

* A selective NAK for N is pending until its replay arrives, until the far
  end's ``ack`` is no longer behind N, or until a go-back NAK for another
  sequence supersedes it. The replay of N is classified selective and paired
  with it. At most one selective NAK is pending per direction, and a selective
  NAK that arrives while one is pending replaces it.
* A go-back NAK for N opens a record that pairs every replay at or after N
  with this NAK and classifies it go-back. The first such replay at or after
  the latest NAKed sequence, or an ``ack`` that is no longer behind it, marks
  the record answered and stops its no-replay timer, but the record stays
  open. The record also notes the end of the train, which is the sequence of
  the last good payload flit of the direction that was not a replay, or N
  when that flit is behind N. When no such flit has reached its verdict since
  reset or the last flush, the end of the train is unknown until the next
  good payload flit of the direction that is not a replay, whose sequence
  then becomes the end. The first good payload flit with the ``replay`` flag
  clear closes the record once either of the following has happened:

  * the record is answered and one of its own go-back replays of a
    sequence after the latest NAKed sequence has reached its verdict since
    the latest NAK;
  * the end of the train is known and the far end's ``ack`` is no longer
    behind it.

  After a flush the far end can take N from a copy that the monitor did not
  see while it was unaligned, so an ``ack`` of N arrives before the train, and
  N as the end would close the record at the next new flit and pair the whole
  train with a timeout. A replay that reaches its verdict before any other
  good payload flit of the direction since reset or the last flush has no
  flit just before it, so it does not show that a train has begun.

  A go-back replay is the record's own when a train has begun since the
  latest NAK, that is, when it or an earlier replay since that NAK is not
  ahead of the good payload flit of the direction just before it. A
  transmitter sends new flits only after its replay train, and the far end
  discards what follows N when it sends a go-back NAK, so either event shows
  that the train for the latest NAK has begun. An ``ack`` of N alone is not
  enough, because it can answer a selective copy of N that the transmitter
  sent before the go-back NAK reached it. For the same reason a copy of the
  latest NAKed sequence itself does not count toward the first condition:
  when the monitor missed the selective NAK, for example while the other
  direction was unaligned after a flush, that selective copy looks like the
  start of the train, and the new flits that follow it would close the
  record before the train arrives. The tail of an older train is not
  enough either, because it continues past the latest NAKed sequence before
  the transmitter goes back. A record closed by a new flit is not reopened by
  later replays.
* A second go-back NAK that arrives while a record is open keeps the older
  start and moves only the latest NAKed sequence. Replacing the start would
  lose the older train when the second NAK reaches the monitor before the
  transmitter has begun the first. Replays keep pairing with the NAK that
  opened the record. The second NAK clears the answered mark, forgets the
  replays seen so far, notes the end of the train again and restarts the
  timer for the latest NAKed sequence.
* A go-back NAK for N that arrives while a selective NAK for N is pending
  leaves the selective NAK pending, and the first copy of N pairs with it. The
  selective replay is usually still on its way, and superseding it would pair
  that copy with the wrong kind of NAK. A go-back NAK can never name a
  sequence before a pending selective NAK, because both name ``ack + 1`` and
  the ``ack`` never moves backwards.
* A replay that neither NAK covers is a timeout replay. A timeout replay whose
  sequence is ahead of the previous good payload flit's, when that flit was
  also a timeout replay, joins its group. All replays of a group pair with one
  timeout, identified by the sequence and arrival time of the first of them.
* When 256 flits of a direction (of any class) have reached their verdict
  since the last good flit of the other direction that was not reserved, the
  next one retires the pending NAKs of its own direction before it is
  classified. They count as answered but unseen, because their
  acknowledgements may have passed unseen.
* Every NAK starts a no-replay timer. The first replay paired with the NAK
  (at or after the latest NAKed sequence for a go-back record), or an ``ack``
  that is no longer behind N, stops it. A NAK retired by the ``ack`` or by the
  outage rule before its timer has run out is counted as answered but unseen,
  and not reported. This includes a go-back NAK whose record an ``ack`` marks
  answered before any of its replays, even when its train is seen later. It
  also includes a NAK whose ``ack`` arrives in the same flit as the next NAK
  of the same kind, because the ``ack`` is applied before the new NAK. A
  timer that runs out reports ``EV_NAK_NO_REPLAY``, and the NAK is not
  counted again when the ``ack`` later passes it. A NAK that a later NAK
  replaces or supersedes is neither counted nor reported.

The timer of a NAK carried by a flit with arrival time T runs out in the cycle
in which the timestamp reads T + ``NAK_TIMEOUT``. The NAK reaches the matcher
some cycles after T, and when ``NAK_TIMEOUT`` is shorter than that delay the
timer runs out three cycles after the NAK reaches the matcher instead. A
replay or acknowledgement stops the timer only if it reaches the matcher
before the cycle in which the timer runs out, so for a replay or
acknowledgement whose flit arrives within 24 cycles before that cycle the
outcome is free. When the selective and the go-back timers of one direction
run out in the same cycle, the go-back report follows one cycle later. A new
``NAK_TIMEOUT`` applies to the timers that start after the write, and running
timers keep their time.

The table is a single-port SRAM read at beat 0 and written at the decision.
When a read and a write-back fall in one cycle the read wins, the write waits
in a one-entry buffer, and the last write is forwarded to a younger flit whose
header has the same index, so two back-to-back copies of one flit are
classified as if the table were updated in arrival order.

Each replay produces one record on ``lmon_host_replay``. The matcher
classifies and pairs only. It never decides what the rebuilder stores.

.. list-table::
   :header-rows: 1

   * - ``replay_t`` field
     - Meaning
   * - ``dir``
     - Direction of the replayed flit
   * - ``seq``
     - Sequence of the replayed flit
   * - ``replay_class``
     - ``REPLAY_SELECTIVE``, ``REPLAY_GOBACK`` or ``REPLAY_TIMEOUT``
   * - ``content_ok``
     - Low only when the original was seen good and the signatures differ
   * - ``nak_seq``
     - N of the selective NAK, N of the go-back NAK that opened the record,
       or the sequence of the first replay of the timeout group
   * - ``pair_ts``
     - Arrival time of the flit that carried that NAK, or of the first replay
       of the timeout group

Every verdict of a direction also gives one flit record, in flit order, for
the trigger and the capture ring. Its class is one of the following, and its
replay class is ``REPLAY_NONE`` unless the flit is a replay.

.. list-table::
   :header-rows: 1

   * - Record class
     - Code
     - Flit
   * - ``REC_NEW``
     - 0
     - Good payload flit that is not a replay
   * - ``REC_DUPLICATE``
     - 1
     - Replay whose original was seen good
   * - ``REC_REPLAY``
     - 2
     - Replay whose original was not seen good at the monitor
   * - ``REC_BAD``
     - 3
     - Bad verdict
   * - ``REC_IDLE``
     - 4
     - Good idle flit
   * - ``REC_RESERVED``
     - 5
     - Good flit with a reserved type or NAK kind

``EV_REPLAY_MISMATCH`` and ``EV_REPLAY_UNSENT`` carry the direction,
sequence and arrival time of the replay. ``EV_NAK_NO_REPLAY`` carries the
direction whose flit was NAKed, N (the latest NAKed sequence of a go-back
record) and the cycle in which the timer ran out. The three events are
reported only while ``CHECK_CTRL.SEQ_EN`` is set. The matcher's counters
count under the direction whose flits are replayed or NAKed, whatever
``SEQ_EN`` holds: selective, go-back and timeout replays, content mismatches,
replays of unsent flits, NAKs with no replay and NAKs answered but unseen.

Stream rebuilding
-----------------

The rebuilder of a direction keeps a delivery pointer E, the next sequence
number to deliver, and accepts sequence numbers from E to E+36. That is 37
positions: 32 for the far receiver's hold, one for the flit it is missing, and
four that cover the release of a full hold while new flits keep arriving.
Flits are stored in 40 slots of 256 bytes. A flit is written into a free slot
as it arrives, and the slot is bound to its sequence number only when the
verdict is good and the window and duplicate tests pass at that moment, so two
back-to-back copies of one flit never both bind.

.. list-table::
   :header-rows: 1

   * - Situation
     - Action
   * - Good payload flit, ``seq`` from E to E+36, not held
     - Store
   * - Good payload flit, ``seq`` from E to E+36, already held
     - Drop, count duplicate
   * - Good payload flit, ``seq`` behind E
     - Drop. Report ``EV_LATE_REPLAY`` and count a late replay for the
       first copy of a sequence that was declared a gap within the last 64
       sequence numbers, else count duplicate
   * - Good payload flit beyond E+36, a NAK covering E pending
     - Drop, count window drop. The far receiver fell back to go-back and will
       resend it
   * - Good payload flit beyond E+36, no NAK covering E
     - Gap for every missing position until the flit fits (reason overflow),
       then store
   * - The far end's ``ack`` is not behind E
     - Release held flits and declare gaps (reason lost) up to ``ack``
   * - First good payload flit after reset or a flush
     - E set to its ``seq``, store, no gap
   * - Good payload flit whose verdict comes while the direction's state is
       lost
     - Drop, count duplicate
   * - The tracker places a lost direction from the far end's ``ack`` A
     - When the outage or run was long, or when A+1 is not within 256
       positions behind E (``(E - A - 1) mod 1024`` above 256): one realign
       gap at E, held and parked flits discarded, E set to A+1. Otherwise
       nothing changes

A gap that the far end's ``ack`` causes for E waits while a flit of the
direction whose header names E has left the CRC checker with its beat 0 but
has not reached its verdict, so a replayed copy already in the pipeline is
delivered. The shared decoder serves flits in turn, so a copy is waited for
when the decoder takes it before the flit that carries the acknowledgement or
as the very next flit after it. A copy that the decoder takes later is waited
for only if the gap has not been declared by then, so for such a copy either
outcome is allowed: the flit delivered from it, or a lost gap and a late
replay.

A gap counts as declared when its marker is shown on the stream. A copy of
the flit that reaches the rebuilder between the acknowledgement that causes
the gap and the marker may be counted either as a duplicate or as a late
replay, so the order of the two is free.

The rebuilder keeps the far end's latest ``ack`` only while it is not behind
E-1, and moves it with E. A stored ``ack`` that is not refreshed would
otherwise grow stale while the monitor keeps delivering, and after half the
sequence space it would read as ahead of E and declare false gaps.

A NAK covers E when it is a pending selective NAK for E, or a pending go-back
NAK for N with E not behind N. The rebuilder tracks the far end's last NAK
itself, from the routed acknowledgements. A selective NAK for N stays pending
until the far end's ``ack`` is no longer behind N. A go-back NAK stays pending
until the far end's ``ack`` is no longer behind H, the highest sequence seen in
the direction when the NAK arrived (or N, when H is behind N), because the transmitter resends the whole
range N to H and the far receiver discarded what it held beyond N. Retiring it
at N would turn the flits that were dropped beyond the window into overflow
gaps, although their go-back copies are still on the way.

While a direction's state is lost, the far end's acknowledgements of that
direction are ignored except the one that places it, so no lost gap is
declared for flits the monitor did not see during a long outage. An
acknowledgement whose flit arrived before the state was lost, or in the same
cycle as the flit that lost it, still counts, and
the lost gaps up to it are still declared after the loss. The realign
gap covers them instead. Because the placing ``ack`` can lag the far end, flits
beyond it that arrived while the state was lost are declared lost later.

A flit beyond the window with no NAK covering E is stored at once when it is
fewer than 64 positions ahead of E, and E advances until it fits. A flit 64 or
more positions ahead waits in a two-entry queue while E advances. A third such
flit is dropped and counted as a window drop, so that flit is later declared
lost. It takes a second fault to get there, because the window must be full
and the far end's acknowledgements unseen for 37 flits.

Release reads the slot bound to E, sends its four beats, frees the slot and
advances E. A gap is a single-cycle marker in the stream, in sequence order.
It names the first missing sequence and the length of a run of consecutive
missing sequence numbers. A realign gap has length 0, which means unknown.
Beats of one flit may be spaced by idle cycles while a hold bank is written or
while the framer is not ready. When a realign gap is declared while a flit is
being released, that flit is still delivered and the marker names the
position after it.

.. list-table::
   :header-rows: 1

   * - ``stream_t`` field
     - Meaning
   * - ``valid``
     - A beat or a marker
   * - ``kind``
     - ``STREAM_FLIT`` or ``STREAM_GAP``
   * - ``idx``
     - Beat 0 to 3 of the flit, in order on consecutive or spaced cycles
   * - ``seq``
     - Flit sequence, or first missing sequence
   * - ``count``
     - Gap length, 0 for unknown
   * - ``reason``
     - ``GAP_LOST`` (accepted by the far end, lost at the monitor),
       ``GAP_OVERFLOW`` (hold overflow), ``GAP_REALIGN`` (sequence state
       lost after a long outage or run of bad flits)
   * - ``status``
     - Flit status, clean or corrected, on every beat
   * - ``ts``
     - Arrival time of the flit (the cycle of its last lane beat) on every
       beat of the flit, or the time a gap marker is shown
   * - ``data``
     - Flit bytes, byte j of beat b at ``[8j +: 8]`` for flit byte 64b+j.
       Zero for a gap marker

In the rebuilt stream, bytes 242 to 249 carry the arrival time, most
significant byte first, byte 250 carries the status in bits 2:0, and bytes
251 to 255 are zero, in place of the CRC and FEC bytes. No other byte of a
delivered flit differs from what its transmitter sent.

The rebuilder publishes ``rebuild_check_mark``, a lower bound on the arrival
time of every flit it has not released. The stored flits are split into an
older and a newer epoch in arrival order, and each epoch is bounded by the
arrival time of its first flit. The mark follows ``now`` minus
``RebuildMarkLag`` (48 cycles) until it reaches the bound of the older epoch,
and stays there. The older epoch ends when none of its slots is bound, no flit
is parked and no release is in progress. The newer epoch then becomes the
older one, and the mark moves at once to its bound or to ``now`` minus the
lag, whichever is lower. A flit reaches its decision fewer than 48 cycles
after its arrival, so a flit still in the pipeline is never below the mark.
The mark is 0 until ``now`` has passed the lag. A flit's slot stays bound until
its beat 3 is read, so the mark passes a flit's arrival time at the earliest
two cycles after that read. The flit's beats can then still be inside the
framer, behind or at its output, and the framer's output always holds the
oldest of the items inside it.

The mark keeps bits 31:0 of the time, which are the bits the checker
compares. Bits 63:32 are taken from ``now``, so the full value is exact while
a hold lasts less than 2^31 cycles (about 5 s at 425 MHz).

Release and the framer's ready
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold memory is where a backlog of transactions waits for the checker. The
framer of the direction drives ``frame_rebuild_ready``, a registered ready, and
the release reads a beat from the hold memory, or shows a gap marker, only in
a cycle in which the ready is high. A beat read in cycle t is shown on the
stream in cycle t+1.

A release first reads the slot's metadata row, which holds the flit's arrival
time, and then beats 0 to 3, one beat in a cycle at most. The metadata read
needs no ready and shows nothing on the stream, so the arrival time is known
before beat 0 is shown and is carried on every beat of the flit. While the
flit's last row still waits in the bank's write buffer, the arrival time is
taken from there. A read that meets a bank write is retried in the next cycle
that allows it. In this way no header waits for a later beat of its own flit,
and the framer and the checker have the flit's arrival time with beat 0.

The release goes ahead without the ready, at one read per cycle, while the
rebuilder must make room for arriving flits:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - Three or fewer of the 40 hold slots are free
     - The next beat 0 must still find a free slot
   * - The highest sequence seen is E+34 or beyond (three or fewer window
       positions are left)
     - The next new flit must still fall inside the window
   * - A flit beyond the window waits (an overflow target or a parked flit)
     - E must advance to take it

Beats and markers released this way may find the framer full. The framer then
evicts its held output beat, and the checker counts the headers of that beat
that it has not taken as unchecked (see "Transaction framer" and "Gaps,
overruns and doubt"). Nothing is lost from the stream itself.

``lmon_host_stream`` is the stream between the rebuilder and the framer, so
you see the beats at the pace of the release. While the release waits for the
ready, ``valid`` is low, and the beats of one flit can be spaced by any number
of idle cycles. The beats, markers and their order are the same as without
the ready.

Transactions
------------

Transactions are dword aligned within the payload. Dword k of the payload is
flit bytes 6+4k to 9+4k, and its first byte is the most significant. A
transaction header is one dword.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:30
     - ``ttype``
     - 0 posted write, 1 read, 2 completion, 3 credit update or NOP
   * - 29:24
     - ``len_m1``
     - Length in dwords minus one (1 to 64 dwords)
   * - 23:16
     - ``tag``
     - Read tag, echoed by its completion
   * - 15:0
     - ``requester``
     - Requester ID, echoed by the completion

A posted write and a completion carry ``len_m1 + 1`` data dwords after the
header. A read carries none and asks for ``len_m1 + 1`` dwords. A credit
update has ``ttype`` 3, its credit class in bits 29:28, bits 27:16 zero and a
16-bit cumulative credit limit in bits 15:0. A dword of all ones (class 3) is a
NOP. Transmitters fill unused payload dwords with NOPs, and a NOP may appear
wherever a header may. Transactions span flits freely, and ``start`` in the
link header marks the first header dword of each flit.

.. list-table::
   :header-rows: 1

   * - Transaction
     - Credit class
     - Credits consumed
   * - Posted write
     - posted (0)
     - 1 + data dwords
   * - Read
     - non-posted (1)
     - 1
   * - Completion
     - completion (2)
     - 1 + data dwords
   * - Credit update, NOP
     - none
     - 0

Credits flow in the direction opposite to the transactions that consume them.
A credit update in direction d carries, per class, the cumulative number of
credits that direction 1-d may have consumed since the link started, modulo
2^16. A lost update never desynchronizes accounting because the next one
carries the whole total.

Transaction framer
~~~~~~~~~~~~~~~~~~

Each direction has a framer on its rebuilt stream. It carries its position in
the transaction stream from beat to beat and reports, for every beat, the
header dwords that end in that beat. The next header follows the data dwords
of the current one (``len_m1 + 1`` for a posted write or a completion, none
otherwise). A NOP takes a header position but is never reported. Every other
header is reported, and a dword with ``ttype`` 3 that is not all ones counts
as a credit update whatever its class. Bytes 242 to 255 of a delivered flit
are never read as payload.

The framer cuts every beat into 16 slots of 4 bytes. Slot i of beat b holds
payload dword 16b + i - 2, so slot 0 of beats 1 to 3 takes its first two bytes
from the end of the beat before. Payload dwords 14, 30 and 46 straddle two
beats and are reported with the later one, because their last two bytes only
arrive with it. Slots 0 and 1 of beat 0 and slots 13 to 15 of beat 3 hold no
payload and are never valid.

.. list-table::
   :header-rows: 1

   * - ``frame_beat_t`` field
     - Meaning
   * - ``valid``
     - A stream beat or a gap marker is reported
   * - ``flit_end``
     - The beat is beat 3 of its flit
   * - ``gap``
     - Headers may be missing between those reported before this cycle and
       those reported after it. Set for every gap marker and for beat 0 of a
       flit whose ``start`` does not match
   * - ``seq``
     - Sequence number of the flit, or the first missing sequence number of a
       gap marker
   * - ``ts``
     - Arrival time of the flit on every beat, or the ``ts`` of a gap marker
       as the stream showed it
   * - ``hdr_valid``
     - One bit per slot, set where a reported header ends in this beat
   * - ``hdr``
     - The dword of each slot, first byte most significant. Only slots with
       ``hdr_valid`` set carry a header

Slot order is stream order, so you read the headers of a beat from slot 0
upwards.

The framer holds its output until the checker takes it, and its pipeline
stalls behind a beat that is not taken. It passes the stall back to the
rebuilder's release through a registered ready.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``rebuild_frame_stream``
     - in
     - The rebuilt stream (``stream_t``), one beat or marker per cycle at most
   * - ``check_frame_take``
     - in
     - The checker takes the held beat or marker in this cycle
   * - ``frame_rebuild_ready``
     - out
     - The release may read a beat, or show a marker, in this cycle. Driven
       from a flop
   * - ``frame_check_beat``
     - out
     - The beat or marker held at the output (``frame_beat_t``)
   * - ``frame_check_evict``
     - out
     - The held beat leaves at the end of this cycle, taken or not. Driven
       from flops and ``rebuild_frame_stream.valid`` only
   * - ``frame_regs_stat``
     - out
     - Statistics increments
   * - ``frame_event``
     - out
     - ``EV_FRAMING_ERROR``

The framer holds at most four items (beats or markers): one in each of its
two stages and two in a skid queue. An item that reaches the framer in cycle
a is first shown at ``frame_check_beat`` in cycle max(a + 2, L + 1), where L
is the cycle in which the item before it left. The item is then shown
unchanged until it leaves. It leaves at the end of the first cycle in which
``check_frame_take`` or ``frame_check_evict`` is high. With the take high in
every cycle, every item is shown exactly two cycles after it reached the
framer, as a fixed pipeline would show it.

Let H(t) be the number of items held at the end of cycle t, after the items
that left and arrived in that cycle. ``frame_rebuild_ready`` is high in cycle
t+1 exactly when H(t) plus the ready of cycle t is at most three, and it is
high after reset and after a flush. The ready of cycle t stands for an item
that the release may have read in cycle t and that reaches the framer in cycle
t+1. With the take high in every cycle, the ready stays high, and the release
can read a beat in every cycle.

When an item reaches the framer while it holds four, ``frame_check_evict`` is
high in that cycle and the held output leaves. This can only happen when the
release went ahead without the ready in that cycle or the one before. The
checker takes what it can of an evicted beat and counts the rest as unchecked.

At beat 0 of every flit the framer compares its position with the flit's
``start``. The expected value is the number of data dwords still owed to a
transaction of earlier flits, or 63 when that number is 59 or more. The
framer is out of step after reset, after a flush and after every gap marker.

.. list-table::
   :header-rows: 1

   * - State at beat 0
     - ``start``
     - Outcome
   * - In step
     - Equal to the expected value
     - The flit's headers are reported and the framer stays in step
   * - In step
     - 0 to 58, not the expected value
     - ``EV_FRAMING_ERROR``. The headers that the flit's own ``start``
       locates are counted as skipped and not reported. The framer is out of
       step for the next flit
   * - In step
     - 59 to 63, not the expected value
     - ``EV_FRAMING_ERROR``. Nothing is reported or counted in the flit, and
       the framer is out of step for the next flit
   * - Out of step
     - 0 to 58
     - No comparison. The framer takes ``start`` as its position, reports the
       flit's headers and is in step again
   * - Out of step
     - 59 to 63
     - No comparison. Nothing is reported or counted in the flit, and the
       framer stays out of step

``EV_FRAMING_ERROR`` carries the flit's sequence number, its arrival time and
a count of 1. It leaves in the cycle in which beat 3 of the flit is first
shown, with ``flit_end``.

.. list-table::
   :header-rows: 1

   * - ``frame_stat_t`` field
     - Increment
   * - ``headers``
     - Headers reported (0 to 16), counted as transaction headers framed
   * - ``framing_error``
     - One per ``EV_FRAMING_ERROR``
   * - ``skipped``
     - Headers counted as skipped (0 to 16), counted as unchecked headers

Each increment comes one cycle after the beat it counts is first shown,
whether the beat is later taken or evicted. Only
headers that a flit's own ``start`` locates are counted as skipped, and NOPs
never are. Transactions in flits missing at a gap are not counted, and
neither are those of a flit with ``start`` 59 to 63 that the framer reports
nothing for.

A flush clears the framer's position and pipeline. Every item that the framer
holds, and one that reaches it in the flush cycle, is discarded. Nothing is
shown in the flush cycle, and an item first shown in the cycle before the
flush is still counted.

Protocol checker
----------------

One checker serves both directions. It takes the headers straight from the
beat that each framer holds at its output, so the rebuilder's hold memory is
the checker's queue. It keeps credit counts and an outstanding-read table per
direction, and reports what it finds on one event port per direction and one
timer event port.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``frame_check_beat[d]``
     - in
     - The beat or gap marker that the framer of direction d holds, with its
       headers
   * - ``frame_check_evict[d]``
     - in
     - The held beat leaves at the end of this cycle, taken or not
   * - ``check_frame_take[d]``
     - out
     - The checker takes the last headers of the held beat in this cycle, or
       takes a beat that has none
   * - ``rebuild_check_mark[d]``
     - in
     - A lower bound on the arrival time of every flit of direction d that the
       rebuilder has not released. It never decreases
   * - ``cfg_check``
     - in
     - ``CPL_TICK`` and ``CHECK_CTRL``
   * - ``check_trig_txn[d]``
     - out
     - The headers checked in this cycle (taken in the cycle before), for the
       trigger
   * - ``check_regs_stat[d]``
     - out
     - Statistics increments of direction d
   * - ``check_event[d]``
     - out
     - Events shown by transactions of direction d
   * - ``check_timer_event``
     - out
     - ``EV_COMPLETION_TIMEOUT`` of either direction, and the late decisions
       of the tables that the sweep and the early queues make

Taking headers
~~~~~~~~~~~~~~

The checker keeps one group of up to four headers per direction in registers
of its own. In the cycle in which its group is emptied, it takes the next
headers of the held beat in slot order that it has not taken yet, at most
four, as the new group. A group never holds headers of two beats.
``check_frame_take[d]`` is asserted in the cycle in which the last headers of
the held beat enter the group, and in the first such cycle for a beat or
marker without headers. The framer then shows its next beat in the following
cycle. A beat with n headers therefore takes max(1, ceil(n/4)) cycles when
nothing else holds it back.

In the cycle after a group is taken, its headers are served in slot order up
to the first header that needs a bank that is already used in that cycle (see
Outstanding-read tables). The headers after it stay in the group and are
served in a later cycle. A beat with ``flit_end`` is taken only while the
report queue of its direction, counting the flit ends still on their way to
it, holds fewer than two flits.

At full rate (one flit every 9.06 cycles) the checker keeps pace with flits
whose beats carry eight headers or fewer, which is 32 headers per flit time.
One-dword posted writes (29.5 headers per flit) are the densest traffic that
fits. Denser flits wait in the hold memory while the framer holds its beat,
and the rebuilder's release follows at the checker's pace.

When ``frame_check_evict[d]`` is high, the group is emptied at once: its
headers that are not served in that cycle are unchecked, and the evicted
beat's next four headers become the new group. The other headers of the
evicted beat are unchecked. The rebuilder releases without the ready only
when it must make room (see Stream rebuilding), and the framer evicts only
then. Unchecked headers are counted in the statistics and act as a gap after
the headers served in that cycle (see Gaps, overruns and doubt). The flit that
holds them reports one ``EV_CHECK_OVERRUN`` with the number of its unchecked
headers as the count, saturating at 255. A take and an eviction in one cycle
leave no header of the held beat unchecked.

A held beat with ``flit_end`` that is evicted while the report queue is full
still ends its flit. Its counts are then added to those of the flit queued
last, and that flit reports the sum with its own sequence number and arrival
time.

The headers of one direction are checked in the order of its stream. Every
beat carries the arrival time of its flit, so each header is checked with its
own arrival time and never waits for a later beat of its own flit.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - Event
   * - Credit overflow
     - The cumulative credits consumed in a class exceed the limit in force at
       the transaction's arrival time
     - ``EV_CREDIT_OVERFLOW``
   * - Tag reuse
     - A read uses a tag that has an outstanding read in its direction
     - ``EV_TAG_REUSE``
   * - Unexpected completion
     - A completion's tag has no outstanding read in the opposite direction
     - ``EV_UNEXPECTED_COMPLETION``
   * - Length error
     - A completion's ``len_m1`` differs from its read's, or the 12-bit fold
       ``requester[11:0] ^ requester[15:12]`` differs
     - ``EV_LENGTH_ERROR``
   * - Completion timeout
     - A read has no completion within three to four periods of ``CPL_TICK``
     - ``EV_COMPLETION_TIMEOUT``, one per read, with the read's flit sequence

The rules are those of a model that applies every transaction of both
directions in the order of arrival times, with the transactions of one
direction that arrived in the same cycle in stream order, and with a
transaction of direction 0 ahead of one of direction 1 that arrived in the
same cycle. The checker applies the transactions of each direction in stream
order as they are taken, and the two directions at their own pace. Where the
other direction may still bring a transaction that arrived earlier, it
decides as the following sections state.

Order between the directions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each direction d has a watermark W[d], a lower bound on the arrival time of
every header of d that the checker has not yet applied. W[d] in a cycle is the
lowest of:

* ``rebuild_check_mark[d]`` five cycles earlier;
* the arrival time of the beat held at ``frame_check_beat[d]`` in the cycle
  before, when it is valid;
* the arrival time of the headers of d in the group registers and in the
  check stage in the cycle before.

The rebuilder's mark passes a flit's arrival time no earlier than four cycles
before that flit's beat 0 is held at the framer's output. W[d] has passed a
time t when t is below W[d]. The checker keeps bits 15:0 of every time and
compares them in modular order, which is exact while the two times lie within
2^15 cycles (77 us at 425 MHz) of each other. A direction that lags the other
by more than that makes the outcome of the checks that wait for it free.

A check that the known state satisfies passes at once. An apparent failure is
decided at once when the other direction's watermark has passed the
transaction's arrival time. Otherwise it is recorded as the following two
sections state, and neither direction ever waits for the other.

Credits
~~~~~~~

The consumed count of a class is kept modulo 2^16 and exceeds a limit when
``(used - limit) mod 2^16`` lies between 1 and 32767. For each class and
direction the checker keeps the limits that the other direction's credit
updates carried: a base limit and the two newest recent limits, each recent
one with the arrival time of its flit. A recent limit joins the base once
W[d] has passed its arrival time, and the base keeps the higher of the two. A
third recent limit pushes the older one out. The base is in force for every
transaction, and a recent limit is in force at time t when its
arrival time is below t. The highest limit in force at t is the one that
applies, because a replayed update is delivered with its late arrival time
after newer and higher ones. A limit pushed out is lost, and from then until
a recent limit that arrived no earlier than the first one lost joins the base,
the base is only a lower bound for transactions that arrived after the first
limit lost. For them a count
within the base passes and a count beyond it is judged as if no limit were in
force. Credit updates of one cycle are kept before the
checks of the next cycle.

A transaction of direction d in class k that arrived at t adds its credits to
the count of d and k and is judged on the count after it, as follows.

.. list-table::
   :header-rows: 1

   * - Known state
     - Outcome
   * - A limit in force at t, count within it
     - Pass
   * - A limit in force at t, count beyond it, W[1-d] has passed t
     - Credit overflow
   * - Any other case, W[1-d] has passed t
     - Unverifiable
   * - Any other case, W[1-d] has not passed t
     - A pending record if d and k have none, otherwise unverifiable

A pending record keeps the count, t, the flit's sequence number and the best
limit in force at t found so far. The last credit update of class k from
direction 1-d in each cycle raises that limit when it arrived before t and is
higher. When W[1-d] passes t the record is
decided on that limit alone: beyond it is a credit overflow, within it
passes, and no limit found is unverifiable. A gap flag or unchecked headers
in direction 1-d while the record waits make it unverifiable. A limit that arrived after t never
decides a record, so a record decided late cannot read a count as beyond a
limit that has moved more than 2^15 past it.

While the counts of d are lower bounds (see Gaps, overruns and doubt), a count
beyond the limit in force is still judged as above, and a count within it is
unverifiable. After reset the counts are zero and no limit is kept, so a
check before the first credit update of its class is unverifiable. The
checker assumes that the link starts after the monitor's reset.

Outstanding-read tables
~~~~~~~~~~~~~~~~~~~~~~~

Table T holds the reads of direction T. Each of its 256 tags is free, holds an
outstanding read, or holds an early completion, which is a completion of
direction 1-T that found no read while W[T] had not passed its arrival time.
The entry of an outstanding read keeps its length, requester fold and flit
sequence, and the tick count at which it was taken. The entry of an early
completion keeps its length, flit sequence and bits 11:0 of its arrival time,
and the arrival time's bits 12:10 as its coarse time.

Each table also has two watch places. A watch record keeps a tag, an exact
arrival time, a flit sequence and, where a kind needs them, a length and a
requester fold. There are three kinds:

* early, for an early completion;
* answered, for a completion that found its read while W[T] had not passed
  the completion's arrival time;
* reuse, for a read that found its tag outstanding while W[1-T] had not
  passed the read's arrival time.

An early or reuse record takes a free place, or else the place of the older
answered record. An answered record takes a free place, or else the place of
the older answered record. A table keeps at most one new record per cycle: an
early or reuse record of its lowest bank that asks for one, or else an
answered record of its lowest bank that asks for one. Otherwise the record is
not kept, with the outcome that the tables below give.

A read R of direction T that arrived at t is judged as follows.

.. list-table::
   :header-rows: 1

   * - Entry and records
     - Outcome
   * - Free, and an answered record of the tag whose time is above t
     - Tag reuse. The recorded completion answered R, and the entry stays
       free
   * - Free otherwise
     - R is outstanding
   * - Outstanding, W[1-T] has passed t
     - Tag reuse, and R replaces the entry
   * - Outstanding, a reuse record kept for R
     - Decided when the record is (below)
   * - Outstanding, a reuse record of the tag already kept
     - Unverifiable, and R replaces the newer read of the record
   * - Outstanding, no place for a reuse record
     - Unverifiable, R replaces the entry, and table T is in doubt
   * - Early, with an early record whose time is above t
     - R pairs with the completion, the lengths are compared and the record
       becomes an answered record
   * - Early, with an early record whose time is t or below
     - The completion is unexpected (reported from the record) and R is
       outstanding
   * - Early, no early record, t below the completion's time
     - R pairs with the completion and the entry becomes free. Only the
       length is compared, and a length error is reported on
       ``check_timer_event``
   * - Early, no early record, t at or above the completion's time
     - The completion is unexpected, reported on ``check_timer_event``, and R
       is outstanding two cycles later. When the table's one deferred write is
       still busy, R is unverifiable, the entry becomes free and the table is
       in doubt

Without a record, the times are compared on bits 11:0 of both, which is exact
while they lie less than 2,048 cycles apart. A read that pairs with an early
completion never leaves its tag outstanding.

A completion C of direction 1-T that arrived at t is judged as follows.

.. list-table::
   :header-rows: 1

   * - Entry and records
     - Outcome
   * - Outstanding, a reuse record of the tag whose time is below t
     - The record is decided at once as a tag reuse. C answers the newer read
       and is compared with it. The entry becomes free
   * - Outstanding, a reuse record of the tag whose time is t or above
     - C answers the older read and is compared with it. The newer read
       becomes outstanding in its place and the record is dropped
   * - Outstanding otherwise
     - C answers the read and is compared with it. The entry becomes free,
       with an answered record when W[T] has not passed t
   * - Free or early, W[T] has passed t
     - Unexpected completion
   * - Free, W[T] has not passed t
     - The entry becomes early, with an early record when a place is kept
   * - Early, W[T] has not passed t
     - Unverifiable

A record is decided when the watermark it waits for passes its time: W[T] for
early and answered records, W[1-T] for reuse records. An early record whose
completion is still unpaired reports an unexpected completion and frees the
entry. An answered record is dropped, and reports the length error of the
pairing that made it, if any. A reuse record reports a tag reuse when the
entry still holds the older read, and its read then replaces the entry; when
a completion has freed the entry meanwhile, its read becomes outstanding with
no event. Events from records leave on the event port of the direction whose
transaction shows them, with that transaction's sequence number and arrival
time, ahead of that port's flit events.

The checker counts ticks every ``CPL_TICK`` cycles. ``CPL_TICK`` set to 0
stops aging, and a value from 1 to 255 ages as 256. Each table is swept one
row of four tags per cycle, one tag per bank, so a sweep of the table takes 64
cycles. The sweep acts on:

* an outstanding read taken four ticks ago (tick count difference modulo 8
  of 4 or more), which has timed out. It reports ``EV_COMPLETION_TIMEOUT``
  with the read's direction, its flit sequence, a count of 1 and the time of
  the last tick, and frees the entry;
* an early completion without a record whose coarse time W[T]'s coarse time
  is after, when the early queue (below) does not list it. It reports
  ``EV_UNEXPECTED_COMPLETION`` with the completion's direction and flit
  sequence and the arrival time rebuilt from bits 11:0, and frees the entry.

Each table also keeps an early queue of up to 16 early completions without a
record, with their tags, sequence numbers and arrival times, in the order in
which they became early. The oldest is decided in the cycle before W[T] passes
its arrival time, because the value that W[T] takes next already bounds every
read from the check stage on. It reports ``EV_UNEXPECTED_COMPLETION`` with the
completion's direction, flit sequence and arrival time, and frees the entry,
ahead of the sweep and behind the record decisions. Up to three completions
right behind it with the same sequence number and arrival time are decided
with it and reported in the same event, whose count is their number. Their
entries are then freed one per cycle. A read that pairs with a listed
completion removes it from the queue, and an early completion that finds the
queue full is left to the sweep. A burst of unexpected completions on a clean
link is therefore reported about as soon as W[T] allows, while the two watch
places hold only the first two of them.

The sweep and the early queue report on ``check_timer_event``, one event per
cycle. A completion that matches an outstanding read removes it, also when the
read has timed out and the sweep has not reached it yet. The arrival time
rebuilt from bits 11:0 is exact when the completion is decided less than 4,096
cycles after it arrived. The coarse time of W[T] is after the completion's
when the difference modulo 8 is 1 to 3. A coarse decision is exact while W[T]
stays less than 4,096 cycles behind the completion's arrival.

The tables are banked by tag bits 1:0. The per-tag data of a table sits in
four single-port SRAM banks of 64 x 28, and every bank serves one access per
cycle. In one cycle a bank of table T serves, in this order of priority:

#. the table's own service access, which the sweep or a record decision
   reserves one cycle ahead;
#. the first header of the direction with priority that uses it;
#. the first header of the other direction that uses it.

The reads of T and the completions of direction 1-T use table T, and the
directions take turns at priority, one cycle each. A table therefore serves
four accesses per cycle on distinct banks, 36 per flit time at full rate, and
one of them goes to the service in cycles where it has work. One-dword reads
with their one-dword completions need 59 per flit time in one table. Such
traffic waits in the hold memory while it lasts a few flits, and beyond that
its headers are evicted, counted as unchecked and reported as overruns.

Gaps, overruns and doubt
~~~~~~~~~~~~~~~~~~~~~~~~

A gap flag from the framer, an eviction with unchecked headers and a flush
change what the checker can know.

.. list-table::
   :header-rows: 1

   * - Cause
     - Effect
   * - Gap flag or unchecked headers in direction d
     - The consumed counts of d become lower bounds until the next reset. The
       limits carried by d are forgotten, so checks of the other direction
       are unverifiable until d's next credit update of their class. The table
       of the other direction's reads is cleared with its watch records and
       early queue, and both tables are in doubt
   * - Flush
     - Tables, watch records, early queues, pending records and the report
       queues are cleared, the limits are forgotten, every count becomes a
       lower bound, and both tables are in doubt. The checker clears its state
       in the cycle after the flush request and takes no headers and shows no
       events in that cycle

A table in doubt stays so for eight ticks of ``CPL_TICK`` after the last
cause. Meanwhile a tag reuse, unexpected completion, length error or timeout
found in it is counted as unverifiable and not reported. A read whose
completion was lost in a gap leaves the cleared table without a timeout.

Events and statistics
~~~~~~~~~~~~~~~~~~~~~

The violations of a flit that are decided when its headers are checked are
collected and reported after its last headers are checked, one event per code
with the number of violations as its count, in the order
``EV_CHECK_OVERRUN``, ``EV_CREDIT_OVERFLOW``, ``EV_TAG_REUSE``,
``EV_UNEXPECTED_COMPLETION`` and ``EV_LENGTH_ERROR``. Each direction keeps a
report queue of two flits. Every event carries the direction, sequence number
and arrival time of the flit that shows it. A decided record is reported on
its own with a count of 1.

``CHECK_CTRL.CREDIT_EN`` and ``CHECK_CTRL.TAG_EN`` enable the credit and the
tag checks. A disabled check reports and counts nothing, and the counts and
tables behind it are kept up to date. Overruns are always reported.

The statistics count every violation, every unchecked header and every
unverifiable check, one per check, even when events are coalesced. A cycle
adds at most 15 unverifiable checks per direction, and more in one cycle are
not counted.

A flit's events leave the checker about six cycles after its last headers are
taken. A record waits for the other direction's watermark, which stays
``RebuildMarkLag`` plus five cycles behind the present while nothing is held,
so its event leaves at least 54 cycles after the transaction's arrival. While
the other direction holds flits for a replay, the event waits for the hold to
drain.

The checker's sequence rules are those of the tracker and the matcher:
acknowledgement of an unsent flit, replay of a flit never sent, and NAK with no
replay.

Events
------

Every event is an ``event_t`` record.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - High for the one cycle the event is presented
   * - ``code``
     - ``event_code_e``
   * - ``dir``
     - Direction of the flit or transaction that shows it
   * - ``seq``
     - Sequence number of that flit (the received value for a bad flit), or
       of the NAK, acknowledgement or gap named
   * - ``count``
     - Number of coalesced repeats, 1 to 255. For a gap event, the number of
       missing sequence numbers (saturating at 255), and 1 for a realign gap
   * - ``ts``
     - Arrival time of the flit that shows it, or the cycle in which a timer
       expired or a gap was declared

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Source
   * - 0x01
     - ``EV_ALIGN_LOST``
     - aligner
   * - 0x02
     - ``EV_ALIGN_ACQUIRED``
     - aligner
   * - 0x03
     - ``EV_GEARBOX_OVERFLOW``
     - aligner
   * - 0x04
     - ``EV_FLIT_UNCORRECTABLE``
     - CRC checker
   * - 0x05
     - ``EV_FLIT_MISCORRECTED``
     - CRC checker
   * - 0x06
     - ``EV_FLIT_CRC_ERROR``
     - CRC checker
   * - 0x07
     - ``EV_FLIT_RESERVED``
     - tracker
   * - 0x08
     - ``EV_REPLAY_MISMATCH``
     - matcher
   * - 0x09
     - ``EV_REPLAY_UNSENT``
     - matcher
   * - 0x0A
     - ``EV_NAK_NO_REPLAY``
     - matcher
   * - 0x0B
     - ``EV_ACK_UNSENT``
     - tracker
   * - 0x10
     - ``EV_GAP_LOST``
     - rebuilder
   * - 0x11
     - ``EV_GAP_OVERFLOW``
     - rebuilder
   * - 0x12
     - ``EV_GAP_REALIGN``
     - rebuilder
   * - 0x13
     - ``EV_LATE_REPLAY``
     - rebuilder
   * - 0x18
     - ``EV_FRAMING_ERROR``
     - framer
   * - 0x19
     - ``EV_CHECK_OVERRUN``
     - checker
   * - 0x1A
     - ``EV_CREDIT_OVERFLOW``
     - checker
   * - 0x1B
     - ``EV_TAG_REUSE``
     - checker
   * - 0x1C
     - ``EV_UNEXPECTED_COMPLETION``
     - checker
   * - 0x1D
     - ``EV_COMPLETION_TIMEOUT``
     - checker
   * - 0x1E
     - ``EV_LENGTH_ERROR``
     - checker
   * - 0x20
     - ``EV_TRIGGER``
     - trigger

The timestamp is one free-running 64-bit counter. It reads 0 in the first
cycle in which the synchronized reset is released and increments by one every
cycle after that. A flush does not change it.

Statistics counters take their increments straight from the units, so every
occurrence is counted even when events are coalesced or lost. Events go
through one merger that presents at most one event per cycle on
``lmon_host_event``, to the event log and to the interrupt logic. Each source
has a queue whose depth follows the rate at which it can report, as the table
below gives. An event equal in code, direction and sequence to the newest
entry of its queue, arriving one to three cycles after the event that opened
that entry (within one flit time), adds its count to that entry (saturating
at 255) instead of taking a new one. The entry keeps the first event's
timestamp. An entry that has left the queue is never merged into. An event
reaches ``lmon_host_event`` two cycles after its unit issues it when every
queue is empty. The merger serves the queues round robin, with events shown by
flits ahead of timer events. An event that finds its queue full is counted in
``EVENT_LOST`` and raises the event-lost interrupt. No event is dropped
without being counted.

.. list-table:: Merger queues
   :header-rows: 1

   * - Source
     - Kind
     - Entries
   * - Aligner of each direction
     - flit-shown
     - 1
   * - CRC checker
     - flit-shown
     - 1
   * - Tracker
     - flit-shown
     - 2
   * - Rebuilder of each direction
     - flit-shown
     - 2
   * - Matcher of each direction
     - flit-shown
     - 2
   * - Framer of each direction
     - flit-shown
     - 1
   * - Checker of each direction
     - flit-shown
     - 4
   * - Trigger
     - flit-shown
     - 1
   * - NAK timers of each direction's matcher
     - timer
     - 1
   * - Completion timer of the checker
     - timer
     - 4

Only the queues of the aligners, rebuilders, checkers and timers merge
repeats. The CRC checker, the tracker, the matchers, the framers and the
trigger present at most one event per flit, so no repeat reaches their queues
within one flit time, and those queues have no merge logic.

A queue keeps bits 31:0 of an event's ``ts``, and the merger takes bits 63:32
from the current time as the event leaves, one less when bits 31:0 of the
current time are below the stored ones. The timestamp on ``lmon_host_event``
is therefore exact for an event that leaves less than 2^32 cycles (about 10 s)
after its ``ts``. Every unit must present an event less than 2^31 cycles
after its ``ts``, which leaves the other half of that range for the wait in
the merger.

Trigger and filter
------------------

The trigger compares what the monitor observes with eight comparators and
steps a four-state sequencer on their matches. In one cycle it sees at most
one flit record (from either direction's matcher), the transaction headers
that the protocol checker takes in that cycle (up to four per direction) and
the one event presented on ``lmon_host_event``. Every transaction header is
compared.

Comparators
~~~~~~~~~~~

Comparator k selects a source, a direction and a field in CMP_SEL_k and holds
a value and a mask in CMP_VALUE_k and CMP_MASK_k. It matches in a cycle when
at least one item of its source and direction in that cycle has
``(field & mask) == (value & mask)``. A comparator never matches when its
field code is not in the table below, or when its SOURCE or DIR is 3. The
direction of a flit record or an event is its ``dir``, and that of a
transaction is the direction of the stream that carried it.

A comparator keeps its setting only in the form that it compares with, because
a second copy as written would take 512 flops over the eight comparators. The
mask keeps the bits inside the field's width, and the value keeps the bits
that the mask selects. Every other bit of CMP_VALUE_k and CMP_MASK_k reads
back as 0 and takes no part in the compare, so bits written above the field's
width are ignored. A write to byte 0 of CMP_SEL_k sets the mask to ones across
the new field's width and the value to 0. You should therefore write CMP_SEL_k
first, then CMP_VALUE_k and CMP_MASK_k in either order. A mask bit that a
later write sets is compared with a value bit of 0 until CMP_VALUE_k is
written again. A field code outside the table has a width of 0, so its mask
reads back as 0.

.. list-table:: Comparator fields
   :header-rows: 1

   * - Source
     - FIELD
     - Field
     - Width
   * - Flit record (0)
     - 0
     - ``ftype``
     - 3
   * -
     - 1
     - ``seq`` of the link header
     - 10
   * -
     - 2
     - ``ack``
     - 10
   * -
     - 3
     - ``nak``
     - 2
   * -
     - 4
     - ``replay``
     - 1
   * -
     - 5
     - Flit status (``flit_status_e``)
     - 3
   * -
     - 6
     - Replay class (``replay_class_e``)
     - 2
   * -
     - 7
     - ``start``
     - 6
   * - Transaction (1)
     - 0
     - ``ttype``, header bits 31:30
     - 2
   * -
     - 1
     - ``len_m1``, header bits 29:24
     - 6
   * -
     - 2
     - ``tag``, header bits 23:16
     - 8
   * -
     - 3
     - ``requester``, header bits 15:0
     - 16
   * -
     - 4
     - The whole header dword
     - 32
   * - Event (2)
     - 0
     - ``code``
     - 6
   * -
     - 1
     - ``seq``
     - 10
   * -
     - 2
     - ``count``
     - 8

Sequencer
~~~~~~~~~

Writing 1 to TRIG_CTRL.ARM arms the sequencer in state 0 with a count of 0
and clears TRIG_STATUS.FIRED. While it is armed, the condition of the current
state s is evaluated once per cycle on the match bits of one cycle:

* With STATE_COND_s.ALL set, it holds when every comparator selected in
  COMPARATORS matched. An empty selection holds in every cycle, which makes
  the state a delay of STATE_COUNT_s cycles.
* With ALL clear, it holds when at least one selected comparator matched. An
  empty selection never holds.

Two comparators in one condition may therefore match on two different items
of the same cycle (design review R13), and a cycle adds one occurrence however
many items match. When the occurrences reach STATE_COUNT_s.COUNT (0 acts as
1), the sequencer enters state NEXT with a count of 0. NEXT may name the
current state, which restarts its count. A state with FIRE set fires the
trigger instead of moving on.

A transaction header is an item of the cycle in which the protocol checker
takes it, which need not be the cycle of its framer beat. The checker takes a
beat's headers in presentations of up to four, and a presentation whose
headers need a busy table port is taken over several cycles, as described
under "Taking headers". Several matching headers of one
beat therefore add one occurrence for every cycle in which at least one of
them is taken, which is between one and the number of matching headers. Two
headers of one beat satisfy an ALL condition together only when the checker
takes them in the same cycle.

When the trigger fires, ``lmon_host_trigger`` is high for one cycle and the
capture ring takes the pulse as its trigger. In the same cycle the trigger
presents ``EV_TRIGGER`` to the event merger, with direction 0, sequence 0, a
count of 1 and that cycle as its ``ts``, and IRQ_STATUS bit 8 is set as for
any unit pulse. The sequencer is then disarmed with FIRED set, STATE keeps
the state that fired and the count is 0. It stays idle until you arm it again.

The matches of the items of cycle t are evaluated in cycle t+1, and a trigger
that they complete is high in cycle t+2. So an event on ``lmon_host_event``
in cycle t that completes the last count raises ``lmon_host_trigger`` in
cycle t+2. The trigger's own ``EV_TRIGGER`` also appears on
``lmon_host_event`` and can match an event comparator after a later ARM.

.. list-table:: Trigger requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - ARM and DISARM in one write
     - DISARM wins and the sequencer is disarmed
   * - ARM while armed
     - The sequencer restarts in state 0
   * - The write that arms the sequencer and items of its access phase
     - Those items are the first that count
   * - A write to CMP_SEL_k, CMP_VALUE_k or CMP_MASK_k
     - Items presented after the write completes are compared with the new
       settings
   * - A write to STATE_COND_s or STATE_COUNT_s while armed
     - The condition is evaluated with the new settings from the cycle after
       the write completes. A count that already reaches a lowered COUNT
       completes the state at the next occurrence
   * - DISARM
     - STATE and COUNT keep their values for reading
   * - Flush
     - The sequencer is disarmed in state 0 with a count of 0, and FIRED keeps
       its value

Capture filter
~~~~~~~~~~~~~~

The FILTER register selects which flit records the capture ring keeps. A
record is selected when the bit of its direction (DIR0 or DIR1) is set and
the bit of its class is set: GOOD_NEW for ``REC_NEW``, DUPLICATE for
``REC_DUPLICATE``, REPLAY for ``REC_REPLAY`` and BAD for ``REC_BAD``. Idle and
reserved flits (``REC_IDLE``, ``REC_RESERVED``) are never recorded. FULL
chooses full records over header-only records and is taken when the capture
is armed. The other bits act on every record as it arrives.

Capture ring
------------

The capture ring records the flits that the filter selects, as the matchers
classify them, so it shows bad flits, duplicates and replays as well as new
flits. The ring holds 512 rows of 64 bytes (64 rows in the reduced build).
Each flit gives one record, either header-only or full, and records go around
the ring, so a new record overwrites the oldest one.

Records
~~~~~~~

A header-only record fills half a row. Counting the records of a capture from
0, record n is written to half-row h = n mod 1,024, which is row h/2 (rounded
down), in bytes 0 to 31 for even h and in bytes 32 to 63 for odd h.

A full record fills four rows. Record n is written to rows 4s to 4s+3 with
s = n mod 124. They hold flit bytes 0 to 255 as corrected by the FEC decoder,
except that bytes 242 to 255 (the CRC and FEC bytes) are replaced by the
record's metadata, so rows 0 to 495 hold full records. Rows 496 to 511
are working space, where flits are written while their class is still
unknown, and read undefined data during a full capture. The reduced build has
12 full records in rows 0 to 47.

Multi-byte metadata fields are stored least significant byte first. The
flags byte holds the flit status in
bits 2:0, the record class (``rec_class_e``) in bits 5:3, the direction in
bit 6 and 0 in bit 7. The replay byte holds the replay class
(``replay_class_e``) in bits 1:0 and 0 above.

.. list-table:: Header-only record
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 5
     - Link header bytes 0 to 5, as on the wire
   * - 6
     - Flags
   * - 7
     - Replay class
   * - 8 to 11
     - Content signature
   * - 12 to 15
     - 0
   * - 16 to 23
     - Arrival time (the record's ``ts``)
   * - 24 to 31
     - 0

.. list-table:: Full record metadata
   :header-rows: 1

   * - Flit bytes
     - Content
   * - 242 to 249
     - Arrival time (the record's ``ts``)
   * - 250 to 253
     - Content signature
   * - 254
     - Flags
   * - 255
     - Replay class

The content signature of a record is the one that the CRC checker derives for
every flit, from the upper 32 bits of the received CRC field (flit bytes 242
to 245 after correction) with the terms of ``ack``, ``nak`` and ``replay``
removed. It equals the flit's content signature when the CRC is good. For a
bad flit it is only what the received CRC field implies, and it can differ
from the signature of the received bytes as well as from that of the flit
that was sent.

Recording
~~~~~~~~~

Writing 1 to CAP_CTRL.ARM starts a capture. It sets CAP_STATUS.ARMED, takes
FILTER.FULL into CAP_STATUS.FULL, clears TRIGGERED, STOPPED, WRAPPED and
CAP_DROPPED, and returns the write position and CAP_TRIGGER_ROW to row 0,
lower half. Arming a ring that is already armed restarts it in the same way,
and the records written before no longer count. From the cycle after the
write, the ring records.

While the ring records, every flit record that the filter selects is written
at the write position, which then moves on by half a row or by four rows. A
header-only record is written in the cycle its flit record arrives. A full
record takes the flit's four beats as they leave the FEC decoder, so a flit
is recorded in full only when all four of its beats passed while the ring was
recording. A selected flit whose beats began before the capture was armed is
not recorded, and it is counted in CAP_DROPPED. The ring writes every record
the filter selects at full rate in both formats, so nothing is dropped for
lack of bandwidth. Flits pass the shared pipeline at least four cycles apart,
and the upper half of a full record's last row, which holds the metadata, is
written within four cycles of its flit record, in a cycle that no beat of a
later flit needs.

The first pulse of ``lmon_host_trigger`` while the ring records sets
CAP_STATUS.TRIGGERED and latches the write position in CAP_TRIGGER_ROW (ROW,
and HALF for a header-only record in the upper half). The record written
there is the trigger record, which is the first record to arrive in or after
the cycle of the pulse. Later pulses are ignored until the ring is armed
again. At the pulse the ring also fixes its post-trigger length

  P = min(CAP_POST, R - CAP_PRE) rows, or 0 when CAP_PRE is R or more,

where R is 512 rows for header-only records and 496 rows for full records
(64 and 48 in the reduced build). Recording ends with the record that brings
the rows written from the trigger record on to P or more. With P of 0 it ends
in the cycle of the pulse, and a record that arrives in that cycle is still
written. So when CAP_PRE is below R, the last CAP_PRE rows recorded before the
trigger stay in the ring (in full mode, CAP_PRE rounded down to whole
records).

Writing 1 to CAP_CTRL.STOP also ends recording. STOP has no effect on a ring
that is not armed.

When recording has ended and the last record is complete in the ring,
CAP_STATUS.ARMED clears, STOPPED sets and IRQ_STATUS bit 9 is set. This
happens at most eight cycles after recording ended, because the last row of a
full record is written once the flit record has arrived.

Reading the ring
~~~~~~~~~~~~~~~~

You read the ring once a capture has stopped (CAP_STATUS.STOPPED set): write
the row to CAP_WINDOW_ROW, then read CAP_WINDOW_0 to CAP_WINDOW_15, which
return bytes 4w to 4w+3 of that row with byte 4w in bits 7:0. A window read
while ARMED is set returns 0 with ``pslverr``. While neither ARMED nor
STOPPED is set (after reset and after a flush) a window read returns 0
without an error. The rows written by the last capture are the
rows before the write position (CAP_STATUS.WRITE_ROW and WRITE_HALF) when
WRAPPED is clear, and the whole ring, oldest record first at the write
position, when it is set. Other rows hold data of earlier captures.

.. list-table:: Capture requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - ARM and STOP in one write
     - STOP wins. An armed ring stops recording and an idle one stays idle
   * - A flit record and the trigger pulse in one cycle
     - The record is the trigger record
   * - A flit record in the cycle of the write that arms the ring
     - The record does not belong to the new capture
   * - Flush
     - Recording ends without the STOPPED pulse. ARMED, TRIGGERED, STOPPED and
       WRAPPED clear, the write position and CAP_TRIGGER_ROW return to row 0,
       and flits in flight are not recorded. FULL, CAP_DROPPED and the
       configuration keep their values

Registers
---------

The register file is an APB4 completer with 32-bit data and a 12-bit byte
address, so the map spans 4 KiB. Every register is one aligned 32-bit word.
Transfers complete with zero wait states: once the block is out of reset,
``pready`` is high in every access phase. The register file holds the link,
matcher and checker configuration, the alignment status, the interrupt
registers, a 4-entry log of merged events and the shadow copies of the
statistics counters. It passes transfers to the TRIGGER, CAPTURE and
CAPTURE_WINDOW blocks on to the trigger and the capture ring, which answer
them with the same timing and the same rules.

The C header ``sw/blm_lmon_regs.h`` gives every offset, field shift, field
mask and reset value below. It is generated from the tables of this section
by ``sw/gen_regs_header.py``, so you change the tables first and then
regenerate the header.

Accessing the registers
~~~~~~~~~~~~~~~~~~~~~~~

Address bits 1:0 are ignored, so a transfer always reaches the whole word.
``pprot`` is ignored.

* An access to an address outside the map completes with ``pslverr`` high. A
  read then returns 0 and a write changes nothing. The reserved ranges in the
  block table are outside the map, and so is every offset inside a block that
  no table below lists.
* A write to a read-only register or field is ignored and completes without
  an error.
* ``pstrb`` is honored on writable fields. A byte lane whose strobe is low
  keeps its old value, and a write-1 action bit only acts when its byte lane
  is written.
* A read returns the register as it was in the setup phase of the transfer.
  A write takes effect at the clock edge that completes its access phase, so
  the setup phase of the next transfer already sees it.

.. list-table:: Access types
   :header-rows: 1

   * - Access
     - Meaning
   * - RO
     - Read only
   * - RW
     - Read and write
   * - W1C
     - Reads the bit; writing 1 clears it, writing 0 has no effect
   * - W1P
     - Writing 1 starts the action for one cycle; reads as 0
   * - WO
     - Any write starts the action, whatever the data and strobes; reads as 0

Map overview
~~~~~~~~~~~~

.. list-table:: Register blocks
   :header-rows: 1

   * - Offset
     - Size
     - Block
     - Contents
   * - 0x000
     - 0x040
     - CONTROL
     - Identification, control, configuration, status, interrupts, event log
   * - 0x040
     - 0x0C0
     - CHECK
     - Matcher and checker configuration
   * - 0x100
     - 0x100
     - TRIGGER
     - Trigger comparators, sequencer states and capture filter
   * - 0x200
     - 0x100
     - CAPTURE
     - Capture control, configuration and status
   * - 0x300
     - 0x100
     - RSVD_SPARE
     - Reserved
   * - 0x400
     - 0x100
     - STATS_DIR0
     - Statistics shadows of direction 0
   * - 0x500
     - 0x100
     - STATS_DIR1
     - Statistics shadows of direction 1, in the same layout as direction 0
   * - 0x600
     - 0x100
     - STATS_GLOBAL
     - Snapshot time and event-lost count
   * - 0x700
     - 0x100
     - CAPTURE_WINDOW
     - Capture window
   * - 0x800
     - 0x800
     - RSVD_UPPER
     - Reserved

Inside STATS_DIR0 and STATS_DIR1, offsets from 0xC8 are reserved. Inside
STATS_GLOBAL, offsets from 0x0C are reserved.

Control and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ID
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - ID
     - 31:0
     - RO
     - 0x424C4D01
     - "BLM" in bits 31:8 and the register map version (1) in bits 7:0

.. list-table:: CTRL
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x004
     - CTRL
     - ENABLE
     - 0
     - RW
     - 1
     - Monitoring is enabled. Clearing it makes both directions lose
       alignment and keeps them unaligned.
   * -
     -
     - FLUSH
     - 1
     - W1P
     - 0
     - Flushes the datapath (see "Flush")
   * -
     -
     - SNAPSHOT
     - 2
     - W1P
     - 0
     - Copies every statistics counter and the timestamp into the shadows
   * -
     -
     - CLEAR_STATS
     - 3
     - W1P
     - 0
     - Clears every live statistics counter

.. list-table:: ALIGN_CFG
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x008
     - ALIGN_CFG
     - UNCORR_LIMIT
     - 7:0
     - RW
     - 8
     - Consecutive uncorrectable flits that lose a confirmed alignment, 0
       disables the rule

.. list-table:: RESEED_CFG
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00C
     - RESEED_CFG
     - CYCLES
     - 15:0
     - RW
     - 2048
     - Data beats a direction may receive while unaligned before its
       sequence state is lost. Values below 64 are not supported

The configuration fields reach the units in the cycle after the write
completes.

Matcher and checker configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: NAK_TIMEOUT
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x040
     - NAK_TIMEOUT
     - CYCLES
     - 23:0
     - RW
     - 0x004000
     - No-replay timer of a NAK, in cycles

.. list-table:: CPL_TICK
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x044
     - CPL_TICK
     - CYCLES
     - 23:0
     - RW
     - 0x001000
     - Aging tick of the outstanding-read tables, in cycles

.. list-table:: CHECK_CTRL
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x048
     - CHECK_CTRL
     - CREDIT_EN
     - 0
     - RW
     - 1
     - Enables the credit overflow checks
   * -
     -
     - TAG_EN
     - 1
     - RW
     - 1
     - Enables the tag reuse, unexpected completion, length error and
       completion timeout checks
   * -
     -
     - SEQ_EN
     - 2
     - RW
     - 1
     - Enables the replay mismatch, unsent replay and NAK-with-no-replay
       checks

These fields also reach the units in the cycle after the write completes.
While a group is disabled, its checks set no interrupt bit.

Status
~~~~~~

Each direction's alignment status occupies one byte. The mode fields hold the
width, reversal and rate sampled when the direction last acquired alignment.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x010
     - STATUS
     - ALIGNED0
     - 0
     - RO
     - 0
     - Direction 0 is aligned
   * -
     -
     - CONFIRMED0
     - 1
     - RO
     - 0
     - Direction 0 alignment is confirmed by two good flits
   * -
     -
     - WIDTH0
     - 3:2
     - RO
     - 0
     - Direction 0 width (``width_e``)
   * -
     -
     - REVERSE0
     - 4
     - RO
     - 0
     - Direction 0 lane reversal
   * -
     -
     - RATE0
     - 6:5
     - RO
     - 0
     - Direction 0 rate (``rate_e``)
   * -
     -
     - ALIGNED1
     - 8
     - RO
     - 0
     - Direction 1 is aligned
   * -
     -
     - CONFIRMED1
     - 9
     - RO
     - 0
     - Direction 1 alignment is confirmed by two good flits
   * -
     -
     - WIDTH1
     - 11:10
     - RO
     - 0
     - Direction 1 width (``width_e``)
   * -
     -
     - REVERSE1
     - 12
     - RO
     - 0
     - Direction 1 lane reversal
   * -
     -
     - RATE1
     - 14:13
     - RO
     - 0
     - Direction 1 rate (``rate_e``)

STATUS follows the aligners with one cycle of delay.

Interrupts
~~~~~~~~~~

A cause sets its bit in IRQ_STATUS, and the bit stays set until you write 1
to it. ``lmon_host_irq`` is the OR of the IRQ_STATUS bits whose IRQ_ENABLE bit
is set, with no further delay. A cause that comes from a unit's statistics
pulse, or from the trigger's or the capture ring's pulse, sets its bit at the
second clock edge after the pulse. The two event causes set their bits at the
clock edge at which the merged event is logged or found lost.

When a cause sets a bit at the same clock edge at which your write of 1
clears it, the bit stays set.

.. list-table:: IRQ_STATUS
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x014
     - IRQ_STATUS
     - EVENT_LOGGED
     - 0
     - W1C
     - 0
     - An event was written into the event log
   * -
     -
     - EVENT_LOST
     - 1
     - W1C
     - 0
     - An event was lost in the merger or at the full event log
   * -
     -
     - ALIGN_LOST0
     - 2
     - W1C
     - 0
     - Direction 0 lost alignment
   * -
     -
     - ALIGN_LOST1
     - 3
     - W1C
     - 0
     - Direction 1 lost alignment
   * -
     -
     - GAP0
     - 4
     - W1C
     - 0
     - Direction 0 declared a gap
   * -
     -
     - GAP1
     - 5
     - W1C
     - 0
     - Direction 1 declared a gap
   * -
     -
     - FLIT_ERROR
     - 6
     - W1C
     - 0
     - A flit of either direction was uncorrectable or miscorrected
   * -
     -
     - ACK_UNSENT
     - 7
     - W1C
     - 0
     - Either direction acknowledged a flit that was never sent
   * -
     -
     - TRIGGER_FIRED
     - 8
     - W1C
     - 0
     - The trigger sequencer fired
   * -
     -
     - CAPTURE_STOPPED
     - 9
     - W1C
     - 0
     - The capture ring stopped
   * -
     -
     - SEQUENCE
     - 10
     - W1C
     - 0
     - A pulse of MATCH_MISMATCH, MATCH_UNSENT or MATCH_NAK_NO_REPLAY of
       either direction while CHECK_CTRL.SEQ_EN is 1
   * -
     -
     - PROTOCOL
     - 11
     - W1C
     - 0
     - A pulse of FRAME_ERROR of either direction, of CHECK_CREDIT_OVERFLOW
       while CHECK_CTRL.CREDIT_EN is 1, or of CHECK_TAG_REUSE,
       CHECK_UNEXPECTED, CHECK_LENGTH_ERROR or CHECK_TIMEOUT while
       CHECK_CTRL.TAG_EN is 1

.. list-table:: IRQ_ENABLE
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x018
     - IRQ_ENABLE
     - ENABLE
     - 11:0
     - RW
     - 0
     - One enable per IRQ_STATUS bit, in the same positions

Bits 31:12 of both registers read as 0. The SEQUENCE and PROTOCOL bits follow
the statistics pulses rather than the events, so a coalesced or lost event
still sets its bit. ACK_UNSENT keeps its own bit and does not set SEQUENCE.

Event log
~~~~~~~~~

Every event that leaves the merger on ``lmon_host_event`` is also written into
the event log, a FIFO of 4 entries, at the end of the cycle in which it is
presented. You read the oldest entry through EVLOG_EVENT, EVLOG_TS_LO and
EVLOG_TS_HI in any order, because the entry does not change until you remove
it with a write to EVLOG_POP. Reading an empty log returns 0. A pop of an
empty log does nothing.

When the log holds 4 entries, a new event is counted in EVENT_LOST and sets
IRQ_STATUS.EVENT_LOST. A pop that completes at the same clock edge makes room
first, so that event is logged.

.. list-table:: EVLOG_STATUS
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x020
     - EVLOG_STATUS
     - COUNT
     - 2:0
     - RO
     - 0
     - Entries in the log, 0 to 4

.. list-table:: EVLOG_EVENT
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x024
     - EVLOG_EVENT
     - CODE
     - 5:0
     - RO
     - 0
     - ``event_code_e`` of the oldest entry
   * -
     -
     - DIR
     - 7
     - RO
     - 0
     - Direction
   * -
     -
     - SEQ
     - 17:8
     - RO
     - 0
     - Sequence number
   * -
     -
     - COUNT
     - 31:24
     - RO
     - 0
     - Number of coalesced repeats

.. list-table:: EVLOG_TS_LO
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x028
     - EVLOG_TS_LO
     - TS
     - 31:0
     - RO
     - 0
     - Timestamp bits 31:0 of the oldest entry

.. list-table:: EVLOG_TS_HI
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x02C
     - EVLOG_TS_HI
     - TS
     - 31:0
     - RO
     - 0
     - Timestamp bits 63:32 of the oldest entry

.. list-table:: EVLOG_POP
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x030
     - EVLOG_POP
     - POP
     - 31:0
     - WO
     - 0
     - Removes the oldest entry

Statistics
~~~~~~~~~~

Every field of the units' statistics outputs drives its own live counter. The
increments come straight from the units, several counters can move in one
cycle, and some add more than one at a time (the meaning column gives the
largest step). A unit's pulse is registered once on entry, so it reaches its
live counter at the second clock edge after the pulse. Every counter
saturates: a counter at all ones stays there. The bits of a register above
its counter's width read as 0.

The flit counters are 48 bits wide. Every other counter has the smallest
width that cannot saturate within half a second at the worst rate the counter
can see, so you never read a saturated value if you snapshot and clear the
counters at least twice a second. A direction completes at most one flit every
eight cycles, which is 53.1 million flits a second at 425 MHz, and no beat
carries more than 16 transaction headers.

.. list-table:: Counter widths
   :header-rows: 1

   * - Width
     - Counters
     - Worst rate
     - Time to saturate
   * - 48
     - ALIGN_FLIT, CRC_CLEAN, TRACK_NEW, TRACK_IDLE, REBUILD_DELIVERED
     - One a flit
     - 61 days
   * - 32
     - CRC_SYMBOLS, FRAME_HEADERS, CHECK_UNCHECKED, CHECK_CREDIT_OVERFLOW,
       CHECK_TAG_REUSE, CHECK_UNEXPECTED, CHECK_LENGTH_ERROR,
       CHECK_UNVERIFIABLE, EVENT_LOST
     - Up to 17 a cycle (EVENT_LOST). CHECK_UNCHECKED can add 62 in one
       cycle, but never counts more headers than are framed
     - 0.59 s
   * - 28
     - ALIGN_OS_BEAT, ALIGN_ACQUIRED, ALIGN_LOST, ALIGN_OVERFLOW,
       REBUILD_WINDOW_DROP, REBUILD_GAP, CHECK_TIMEOUT
     - One a cycle
     - 0.63 s
   * - 25
     - Every other counter, each of which counts at most one flit, NAK or
       replay of its direction or of the opposite one
     - One a flit
     - 0.63 s

You never read a live counter. Writing 1 to CTRL.SNAPSHOT copies every live
counter, and the timestamp of the snapshot cycle, into read-only shadows at
the clock edge that completes the write. The shadows then hold a coherent set
until the next snapshot, so you may read the LO and HI words of a 48-bit
counter in either order without tearing. Writing 1 to CTRL.CLEAR_STATS clears
every live counter at the clock edge that completes the write. The shadows
read 0 after reset until the first snapshot.

.. list-table:: Same-cycle rules
   :header-rows: 1

   * - Requests at one clock edge
     - Outcome
   * - Snapshot and an increment of a counter
     - The shadow takes the value before the increment, and the live counter
       keeps the increment
   * - Clear and an increment of a counter
     - The clear wins and that increment is lost
   * - Snapshot and clear in one write
     - The shadows take the values before the clear, so you read and clear
       the counters as one operation
   * - Increment of a counter at all ones
     - The counter stays at all ones

The tables below give the offsets of direction 0. The counters of direction 1
are at the same offsets plus 0x100.

.. list-table:: Aligner counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x400
     - ALIGN_FLIT_LO
     - COUNT
     - 31:0
     - RO
     - 0
     - Flits cut by the aligner, bits 31:0
   * - 0x404
     - ALIGN_FLIT_HI
     - COUNT
     - 15:0
     - RO
     - 0
     - Flits cut by the aligner, bits 47:32
   * - 0x408
     - ALIGN_OS_BEAT
     - COUNT
     - 27:0
     - RO
     - 0
     - Ordered-set beats
   * - 0x40C
     - ALIGN_ACQUIRED
     - COUNT
     - 27:0
     - RO
     - 0
     - Acquisitions of alignment
   * - 0x410
     - ALIGN_LOST
     - COUNT
     - 27:0
     - RO
     - 0
     - Losses of alignment
   * - 0x414
     - ALIGN_OVERFLOW
     - COUNT
     - 27:0
     - RO
     - 0
     - Gearbox overflows

.. list-table:: CRC checker counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x420
     - CRC_CLEAN_LO
     - COUNT
     - 31:0
     - RO
     - 0
     - Clean flits, bits 31:0
   * - 0x424
     - CRC_CLEAN_HI
     - COUNT
     - 15:0
     - RO
     - 0
     - Clean flits, bits 47:32
   * - 0x428
     - CRC_CORRECTED
     - COUNT
     - 24:0
     - RO
     - 0
     - Corrected flits
   * - 0x42C
     - CRC_UNCORRECTABLE
     - COUNT
     - 24:0
     - RO
     - 0
     - Uncorrectable flits
   * - 0x430
     - CRC_MISCORRECTED
     - COUNT
     - 24:0
     - RO
     - 0
     - Miscorrected flits
   * - 0x434
     - CRC_ERROR
     - COUNT
     - 24:0
     - RO
     - 0
     - Flits with a CRC error and no FEC error
   * - 0x438
     - CRC_SYMBOLS
     - COUNT
     - 31:0
     - RO
     - 0
     - Symbols corrected

.. list-table:: Tracker counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x440
     - TRACK_NEW_LO
     - COUNT
     - 31:0
     - RO
     - 0
     - New payload flits, bits 31:0
   * - 0x444
     - TRACK_NEW_HI
     - COUNT
     - 15:0
     - RO
     - 0
     - New payload flits, bits 47:32
   * - 0x448
     - TRACK_IDLE_LO
     - COUNT
     - 31:0
     - RO
     - 0
     - Idle flits, bits 31:0
   * - 0x44C
     - TRACK_IDLE_HI
     - COUNT
     - 15:0
     - RO
     - 0
     - Idle flits, bits 47:32
   * - 0x450
     - TRACK_REPEAT
     - COUNT
     - 24:0
     - RO
     - 0
     - Repeated payload flits
   * - 0x454
     - TRACK_RESERVED
     - COUNT
     - 24:0
     - RO
     - 0
     - Good flits with a reserved type or NAK kind
   * - 0x458
     - TRACK_ACK
     - COUNT
     - 24:0
     - RO
     - 0
     - Acknowledgements routed to the opposite direction
   * - 0x45C
     - TRACK_NAK_SELECTIVE
     - COUNT
     - 24:0
     - RO
     - 0
     - Selective NAKs
   * - 0x460
     - TRACK_NAK_GOBACK
     - COUNT
     - 24:0
     - RO
     - 0
     - Go-back NAKs
   * - 0x464
     - TRACK_ACK_UNSENT
     - COUNT
     - 24:0
     - RO
     - 0
     - Acknowledgements of a flit that was never sent

.. list-table:: Rebuilder counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x470
     - REBUILD_DELIVERED_LO
     - COUNT
     - 31:0
     - RO
     - 0
     - Flits delivered in the rebuilt stream, bits 31:0
   * - 0x474
     - REBUILD_DELIVERED_HI
     - COUNT
     - 15:0
     - RO
     - 0
     - Flits delivered in the rebuilt stream, bits 47:32
   * - 0x478
     - REBUILD_DUPLICATE
     - COUNT
     - 24:0
     - RO
     - 0
     - Duplicates dropped
   * - 0x47C
     - REBUILD_WINDOW_DROP
     - COUNT
     - 27:0
     - RO
     - 0
     - Flits dropped beyond the window while a NAK was pending, and held
       flits discarded at a realign gap
   * - 0x480
     - REBUILD_GAP
     - COUNT
     - 27:0
     - RO
     - 0
     - Gaps declared
   * - 0x484
     - REBUILD_LATE_REPLAY
     - COUNT
     - 24:0
     - RO
     - 0
     - Late replays

.. list-table:: Matcher counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x488
     - MATCH_SELECTIVE
     - COUNT
     - 24:0
     - RO
     - 0
     - Replays classified selective
   * - 0x48C
     - MATCH_GOBACK
     - COUNT
     - 24:0
     - RO
     - 0
     - Replays classified go-back
   * - 0x490
     - MATCH_TIMEOUT
     - COUNT
     - 24:0
     - RO
     - 0
     - Replays classified timeout
   * - 0x494
     - MATCH_MISMATCH
     - COUNT
     - 24:0
     - RO
     - 0
     - Replays whose content differs from the original
   * - 0x498
     - MATCH_UNSENT
     - COUNT
     - 24:0
     - RO
     - 0
     - Replays of a flit that was never sent
   * - 0x49C
     - MATCH_NAK_NO_REPLAY
     - COUNT
     - 24:0
     - RO
     - 0
     - NAKs whose no-replay timer expired
   * - 0x4A0
     - MATCH_NAK_UNSEEN
     - COUNT
     - 24:0
     - RO
     - 0
     - NAKs retired by the far end's acknowledgement with no replay seen good

.. list-table:: Framer counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x4A4
     - FRAME_HEADERS
     - COUNT
     - 31:0
     - RO
     - 0
     - Transaction headers framed, up to 16 a cycle
   * - 0x4A8
     - FRAME_ERROR
     - COUNT
     - 24:0
     - RO
     - 0
     - Framing errors

.. list-table:: Checker counters
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x4AC
     - CHECK_UNCHECKED
     - COUNT
     - 31:0
     - RO
     - 0
     - Headers left unchecked, counting those the framer skipped and those
       the checker could not queue, up to 62 a cycle
   * - 0x4B0
     - CHECK_CREDIT_OVERFLOW
     - COUNT
     - 31:0
     - RO
     - 0
     - Credit overflows, up to 8 a cycle
   * - 0x4B4
     - CHECK_TAG_REUSE
     - COUNT
     - 31:0
     - RO
     - 0
     - Tag reuses, up to 8 a cycle
   * - 0x4B8
     - CHECK_UNEXPECTED
     - COUNT
     - 31:0
     - RO
     - 0
     - Unexpected completions, up to 8 a cycle
   * - 0x4BC
     - CHECK_LENGTH_ERROR
     - COUNT
     - 31:0
     - RO
     - 0
     - Length errors, up to 8 a cycle
   * - 0x4C0
     - CHECK_TIMEOUT
     - COUNT
     - 27:0
     - RO
     - 0
     - Completion timeouts
   * - 0x4C4
     - CHECK_UNVERIFIABLE
     - COUNT
     - 31:0
     - RO
     - 0
     - Checks that could not be verified, up to 8 a cycle

.. list-table:: Global statistics
   :header-rows: 1
   :widths: 8 24 8 6 6 8 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x600
     - SNAPSHOT_TIME_LO
     - TS
     - 31:0
     - RO
     - 0
     - Timestamp of the last snapshot, bits 31:0
   * - 0x604
     - SNAPSHOT_TIME_HI
     - TS
     - 31:0
     - RO
     - 0
     - Timestamp of the last snapshot, bits 63:32
   * - 0x608
     - EVENT_LOST
     - COUNT
     - 31:0
     - RO
     - 0
     - Events lost in a full merger queue or at the full event log. It is a
       statistics counter, so a snapshot copies it and CTRL.CLEAR_STATS
       clears it.

Trigger registers
~~~~~~~~~~~~~~~~~

The trigger's registers take the TRIGGER block. "Trigger and filter" describes
what they do. Offsets 0x108, 0x10C, 0x11C + 16k and 0x1B4 to 0x1FC are not
listed and answer with ``pslverr``.

.. list-table:: Trigger control
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - TRIG_CTRL
     - ARM
     - 0
     - W1P
     - 0
     - Arms the sequencer in state 0 with a count of 0 and clears FIRED
   * -
     -
     - DISARM
     - 1
     - W1P
     - 0
     - Disarms the sequencer. DISARM wins over ARM in one write
   * - 0x104
     - TRIG_STATUS
     - STATE
     - 1:0
     - RO
     - 0
     - Current state, or the state that fired
   * -
     -
     - ARMED
     - 2
     - RO
     - 0
     - The sequencer is armed
   * -
     -
     - FIRED
     - 3
     - RO
     - 0
     - The trigger fired since the last ARM
   * -
     -
     - COUNT
     - 31:16
     - RO
     - 0
     - Occurrences counted in the current state

.. list-table:: Comparators
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x110
     - CMP_SEL_0
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x114
     - CMP_VALUE_0
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x118
     - CMP_MASK_0
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x120
     - CMP_SEL_1
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x124
     - CMP_VALUE_1
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x128
     - CMP_MASK_1
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x130
     - CMP_SEL_2
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x134
     - CMP_VALUE_2
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x138
     - CMP_MASK_2
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x140
     - CMP_SEL_3
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x144
     - CMP_VALUE_3
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x148
     - CMP_MASK_3
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x150
     - CMP_SEL_4
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x154
     - CMP_VALUE_4
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x158
     - CMP_MASK_4
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x160
     - CMP_SEL_5
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x164
     - CMP_VALUE_5
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x168
     - CMP_MASK_5
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x170
     - CMP_SEL_6
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x174
     - CMP_VALUE_6
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x178
     - CMP_MASK_6
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width
   * - 0x180
     - CMP_SEL_7
     - SOURCE
     - 1:0
     - RW
     - 0
     - 0 flit record, 1 transaction, 2 event, 3 never matches
   * -
     -
     - DIR
     - 3:2
     - RW
     - 0
     - 0 direction 0, 1 direction 1, 2 either, 3 never matches
   * -
     -
     - FIELD
     - 7:4
     - RW
     - 0
     - Field code from the comparator field table
   * - 0x184
     - CMP_VALUE_7
     - VALUE
     - 31:0
     - RW
     - 0
     - Value compared with the field, kept only under the mask
   * - 0x188
     - CMP_MASK_7
     - MASK
     - 31:0
     - RW
     - 0
     - Bits of the field that take part, kept only inside its width

.. list-table:: Sequencer states
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x190
     - STATE_COND_0
     - COMPARATORS
     - 7:0
     - RW
     - 0
     - Comparators of the condition, bit k for comparator k
   * -
     -
     - ALL
     - 8
     - RW
     - 0
     - 1: all selected comparators must match, 0: any of them
   * -
     -
     - NEXT
     - 11:10
     - RW
     - 0
     - State entered when the count is reached
   * -
     -
     - FIRE
     - 12
     - RW
     - 0
     - Reaching the count fires the trigger instead
   * - 0x194
     - STATE_COUNT_0
     - COUNT
     - 15:0
     - RW
     - 0
     - Occurrences that complete the state, where 0 acts as 1
   * - 0x198
     - STATE_COND_1
     - COMPARATORS
     - 7:0
     - RW
     - 0
     - Comparators of the condition, bit k for comparator k
   * -
     -
     - ALL
     - 8
     - RW
     - 0
     - 1: all selected comparators must match, 0: any of them
   * -
     -
     - NEXT
     - 11:10
     - RW
     - 0
     - State entered when the count is reached
   * -
     -
     - FIRE
     - 12
     - RW
     - 0
     - Reaching the count fires the trigger instead
   * - 0x19C
     - STATE_COUNT_1
     - COUNT
     - 15:0
     - RW
     - 0
     - Occurrences that complete the state, where 0 acts as 1
   * - 0x1A0
     - STATE_COND_2
     - COMPARATORS
     - 7:0
     - RW
     - 0
     - Comparators of the condition, bit k for comparator k
   * -
     -
     - ALL
     - 8
     - RW
     - 0
     - 1: all selected comparators must match, 0: any of them
   * -
     -
     - NEXT
     - 11:10
     - RW
     - 0
     - State entered when the count is reached
   * -
     -
     - FIRE
     - 12
     - RW
     - 0
     - Reaching the count fires the trigger instead
   * - 0x1A4
     - STATE_COUNT_2
     - COUNT
     - 15:0
     - RW
     - 0
     - Occurrences that complete the state, where 0 acts as 1
   * - 0x1A8
     - STATE_COND_3
     - COMPARATORS
     - 7:0
     - RW
     - 0
     - Comparators of the condition, bit k for comparator k
   * -
     -
     - ALL
     - 8
     - RW
     - 0
     - 1: all selected comparators must match, 0: any of them
   * -
     -
     - NEXT
     - 11:10
     - RW
     - 0
     - State entered when the count is reached
   * -
     -
     - FIRE
     - 12
     - RW
     - 0
     - Reaching the count fires the trigger instead
   * - 0x1AC
     - STATE_COUNT_3
     - COUNT
     - 15:0
     - RW
     - 0
     - Occurrences that complete the state, where 0 acts as 1

.. list-table:: FILTER
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x1B0
     - FILTER
     - DIR0
     - 0
     - RW
     - 1
     - Record flits of direction 0
   * -
     -
     - DIR1
     - 1
     - RW
     - 1
     - Record flits of direction 1
   * -
     -
     - GOOD_NEW
     - 2
     - RW
     - 1
     - Record ``REC_NEW`` flits
   * -
     -
     - DUPLICATE
     - 3
     - RW
     - 1
     - Record ``REC_DUPLICATE`` flits
   * -
     -
     - REPLAY
     - 4
     - RW
     - 1
     - Record ``REC_REPLAY`` flits
   * -
     -
     - BAD
     - 5
     - RW
     - 1
     - Record ``REC_BAD`` flits
   * -
     -
     - FULL
     - 8
     - RW
     - 0
     - Full records when set, header-only records when clear, taken at CAP_CTRL.ARM

Capture registers
~~~~~~~~~~~~~~~~~

The capture ring's registers take the CAPTURE and CAPTURE_WINDOW blocks.
"Capture ring" describes what they do. Offsets from 0x21C in CAPTURE and
from 0x740 in CAPTURE_WINDOW are not listed and answer with ``pslverr``.

.. list-table:: Capture control
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x200
     - CAP_CTRL
     - ARM
     - 0
     - W1P
     - 0
     - Starts a capture, also when one is running
   * -
     -
     - STOP
     - 1
     - W1P
     - 0
     - Ends recording. STOP wins over ARM in one write
   * - 0x204
     - CAP_STATUS
     - ARMED
     - 0
     - RO
     - 0
     - A capture is running and the window answers with an error
   * -
     -
     - TRIGGERED
     - 1
     - RO
     - 0
     - The trigger arrived during this capture
   * -
     -
     - STOPPED
     - 2
     - RO
     - 0
     - The capture has ended and the window can be read
   * -
     -
     - FULL
     - 3
     - RO
     - 0
     - The capture takes full records
   * -
     -
     - WRAPPED
     - 4
     - RO
     - 0
     - The write position has passed the end of the ring
   * -
     -
     - WRITE_ROW
     - 24:16
     - RO
     - 0
     - Row of the next record
   * -
     -
     - WRITE_HALF
     - 25
     - RO
     - 0
     - The next header-only record goes to the upper half of WRITE_ROW
   * - 0x208
     - CAP_PRE
     - ROWS
     - 9:0
     - RW
     - 0x100
     - Rows before the trigger that the post-trigger rows leave in place
   * - 0x20C
     - CAP_POST
     - ROWS
     - 9:0
     - RW
     - 0x0FF
     - Rows to record from the trigger record on
   * - 0x210
     - CAP_TRIGGER_ROW
     - ROW
     - 8:0
     - RO
     - 0
     - Row of the trigger record
   * -
     -
     - HALF
     - 9
     - RO
     - 0
     - The trigger record is in the upper half of ROW
   * - 0x214
     - CAP_WINDOW_ROW
     - ROW
     - 8:0
     - RW
     - 0
     - Ring row shown in the window
   * - 0x218
     - CAP_DROPPED
     - COUNT
     - 15:0
     - RO
     - 0
     - Flits selected since ARM but not recorded in full, saturating

.. list-table:: Capture window
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x700
     - CAP_WINDOW_0
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 0 to 3 of the window row, byte 0 in bits 7:0
   * - 0x704
     - CAP_WINDOW_1
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 4 to 7 of the window row, byte 4 in bits 7:0
   * - 0x708
     - CAP_WINDOW_2
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 8 to 11 of the window row, byte 8 in bits 7:0
   * - 0x70C
     - CAP_WINDOW_3
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 12 to 15 of the window row, byte 12 in bits 7:0
   * - 0x710
     - CAP_WINDOW_4
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 16 to 19 of the window row, byte 16 in bits 7:0
   * - 0x714
     - CAP_WINDOW_5
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 20 to 23 of the window row, byte 20 in bits 7:0
   * - 0x718
     - CAP_WINDOW_6
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 24 to 27 of the window row, byte 24 in bits 7:0
   * - 0x71C
     - CAP_WINDOW_7
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 28 to 31 of the window row, byte 28 in bits 7:0
   * - 0x720
     - CAP_WINDOW_8
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 32 to 35 of the window row, byte 32 in bits 7:0
   * - 0x724
     - CAP_WINDOW_9
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 36 to 39 of the window row, byte 36 in bits 7:0
   * - 0x728
     - CAP_WINDOW_10
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 40 to 43 of the window row, byte 40 in bits 7:0
   * - 0x72C
     - CAP_WINDOW_11
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 44 to 47 of the window row, byte 44 in bits 7:0
   * - 0x730
     - CAP_WINDOW_12
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 48 to 51 of the window row, byte 48 in bits 7:0
   * - 0x734
     - CAP_WINDOW_13
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 52 to 55 of the window row, byte 52 in bits 7:0
   * - 0x738
     - CAP_WINDOW_14
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 56 to 59 of the window row, byte 56 in bits 7:0
   * - 0x73C
     - CAP_WINDOW_15
     - DATA
     - 31:0
     - RO
     - 0
     - Bytes 60 to 63 of the window row, byte 60 in bits 7:0

Reset and first access
~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` clears every register, counter, shadow, the event log and the
timestamp, and returns the configuration to its reset values. ``pready`` is
low for as long as the synchronized reset is asserted. Counting the first
rising edge of ``clk`` after ``rst_n`` rises as edge 1, the synchronized reset
is released after edge 2, ``pready`` rises after edge 3, and edge 4 is the
first at which an access can complete. An access whose setup phase starts
earlier waits in its access phase until then and completes normally.

Flush
~~~~~

A write of 1 to CTRL.FLUSH completes like any other write. The flush is
issued to every datapath unit for one cycle, the cycle after the write
completes, and clears their pipelines, tables, hold buffers and pointers. It
never affects an APB transfer, so your next access can follow at once.

The flush keeps the register file as it is: configuration, status history,
IRQ_STATUS and IRQ_ENABLE, the event log, the live counters and their shadows
and the timestamp. Events that were already queued in the merger are still
presented and logged. An event that arrives after the flush is never
coalesced with one from before it.

Reset and flush
---------------

``rst_n`` resets the whole block, including configuration, statistics and the
timestamp. It is asserted asynchronously and released through a two-stage
synchronizer, and no port accepts a transfer while the logic behind it is in
reset. PCS beats are ignored and ``pready`` stays low until the synchronized
reset is released. The "Registers" section gives the first clock edge after
``rst_n`` rises at which an APB access can complete.

Flits that are inside the pipeline when a flush arrives are discarded, so the
statistics counters can end below the number of flits that reached the PCS
inputs by the flits that arrived in the last 64 cycles before the flush.

A flush is requested by writing 1 to ``CTRL.FLUSH``. It clears every
datapath unit, table, hold buffer and capture pointer in one cycle, and keeps
configuration, statistics, the event log and the timestamp. Every direction is
unaligned and its sequence state unknown afterwards. PCS beats in the flush
cycle are ignored. The APB write that requests the flush completes normally,
and the next access can follow at once. SRAM contents are never trusted after
either reset, so neither needs a memory sweep.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB write and hardware update of one register field
     - Stated per field in the "Registers" section
   * - W1C of an interrupt bit and a new interrupt of that bit in one cycle
     - The bit stays set
   * - Snapshot and a counter increment in one cycle
     - The snapshot takes the value before the increment, and the increment
       is kept
   * - Increment of a counter at its maximum
     - The counter stays at its maximum
   * - Capture window read while armed
     - Returns zero with ``pslverr``
   * - Two events of one source in one cycle
     - Both are queued in a fixed order, or coalesced by the rule above
   * - Events of several sources in one cycle
     - Queued per source; the order between sources is free
   * - A write to the hold buffer and a release read of one bank
     - The write wins and the release waits a cycle; the stream order is
       unchanged

Reporting latency
-----------------

Every violation is reported within 64 cycles of the last lane beat of the flit
that shows it, with its sequence number and timestamp. The tests measure it
per event as the cycle in which the event appears on ``lmon_host_event``
minus the event's ``ts``, and print the maximum.

A flit held behind a missing flit cannot be checked in order until the replay
arrives. A run of k held flits drains at five cycles per flit at best (a
metadata read and four beats), and slower while arriving flits take the hold
banks or the checker takes dense beats. A stream-level violation in held flit
k is therefore reported about 37 + 5k cycles or more after the replay's last
beat. No release rate within the area
budget meets 64 cycles for a full hold of 32 flits. This case is measured
separately from the replay's last beat, and stands in the known-issues list
with its figure.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Full size
     - Reduced layout build (``BLM_REDUCED``)
     - Proofs (``BLM_FORMAL``)
   * - Sequence number width
     - 10
     - 10
     - 6
   * - Hold window positions
     - 37
     - 8
     - 8
   * - Hold slots
     - 40
     - 10
     - 10
   * - Replay table entries
     - 256
     - 64
     - 8
   * - Capture rows of 64 bytes
     - 512
     - 64
     - 64
   * - Full records in the capture ring
     - 124
     - 12
     - 12

Design notes
------------

A few rules above differ from the first plan of the block. Each change was
made because a concrete case failed under the plan's rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - The hold window is E to E+36 with 40 slots, and the window and
       duplicate tests are made at the verdict
     - With E to E+32, a full hold released after its replay advances E only
       after the release ends, about 14 cycles after the replay's verdict. New
       flit E+33 arrives before that, falls outside the window and is lost,
       although the far end never resends it. Testing at arrival also lets two
       back-to-back copies of one flit both bind a slot.
   * - A loss of alignment keeps the sequence state, the held flits and the
       replay table, and only an outage longer than ``RESEED_CFG.CYCLES``
       data beats loses the state
     - After a short loss, the transmitter replays from its oldest
       unacknowledged flit. Reseeding at that flit would deliver the flits
       between it and E a second time, and the checker would see their
       transactions twice. Counting cycles rather than data beats made a long
       retrain that carries no flit look like a long outage and declared a
       realign gap for flits that were never missed.
   * - A lost state is placed from the far end's ``ack``, not from the first
       good flit
     - The first good flit after an outage is often a timer replay of a flit
       behind E, and seeding from a fresh flit instead gaps the replays between
       the far end's ``ack`` and that flit, although the monitor sees them.
   * - A run of more than 256 bad flits loses the state like a long outage
     - After 511 bad flits a new flit reads as behind the highest sequence,
       so the tracker classed new flits as repeats and the matcher would have
       reported them as false replays.
   * - A gap for E caused by the far end's ``ack`` waits for a copy of E that
       is between the CRC checker and its verdict
     - A timer replay of a flit that was bad at the tap alone often reaches the
       monitor just as the far end's ``ack`` of it. Without the wait the flit is
       declared lost and its good copy dropped as a late replay.
   * - The check mark keeps 32 bits of time, and each epoch counts down the
       cycles until the mark reaches its bound
     - With 64-bit times and both epochs compared with ``now`` minus the lag
       every cycle, the mark took about 1,100 of the rebuilder's 7,350 cells.
       The checker compares only bits 31:0. Because a flit is decided within
       the lag, a 6-bit count per epoch replaces the comparisons, and the
       mark then costs about 430 cells.
   * - A go-back NAK pairs with every replay in its range, up to the highest
       sequence sent when it arrived
     - Retiring it at the first replay, or at the far end's ACK, classifies the
       rest of the go-back replay as timeout replays paired with a timeout
       that never happened.
   * - A go-back record closes at a new flit only after one of its own
       replays, or after the far end's ``ack`` has passed the end of the train
     - The far end can NAK N selectively, fall back to go-back for N, discard
       its hold and then accept the selective copy of N. Its ``ack`` of N
       reaches the monitor before the go-back train, and closing the record
       at the next new flit classified the whole train as timeout replays.
       A second go-back NAK that arrives while an older train is passing
       failed the same way when the rest of that train marked the record
       answered.
   * - The replay table clears when the tracker loses the direction's state,
       from an outage of alignment as well as from a run of bad flits
     - After an outage of more than about 768 flits, a replay could meet the
       entry of a flit 1,024 sequence numbers older and be reported as a
       mismatch.
   * - A header dword that straddles two beats is reported with the later
       beat
     - Its last two bytes come with the next beat, which can arrive cycles
       later while a hold bank is written. Reporting it with the beat where it
       begins would need a variable delay.
   * - A flit whose ``start`` does not match reports no headers, and the framer
       takes the next flit's ``start``
     - Taking the flit's own ``start`` at once reports its data as headers when
       only the ``start`` is wrong. The next flit then shows a second framing
       error, and the checker reports violations of transactions that were
       never sent.
   * - The rebuilder's hold memory is the checker's queue, and the checker
       keeps one group of up to four headers per direction
     - The two queues of eight 64-byte beats took about 20,000 of the
       checker's 58,425 cells. The group registers, the selection of the
       next four headers of the held beat and the check-stage registers take
       about 2,100 cells per direction in synthesis of the checker alone, in
       which the whole checker takes 45,459 cells (``make synth
       SYNTH_TOP=blm_proto_check SYNTH_HIERARCHY=in_place``).
   * - A group holds headers of one beat only, taken at up to four a cycle
     - A beat with n headers takes max(1, ceil(n/4)) cycles, so the checker
       keeps pace with flits of up to eight headers a beat, 32 a flit time,
       which covers one-dword writes (29.5 a flit). Filling a group across
       beats would need up to three more header registers and a selection
       over seven places per direction, and denser runs wait in the hold
       memory instead.
   * - A group waits in its own registers until all its headers are served,
       and the banks are given out from those registers
     - With the banks given out straight from the held beat, the take path ran
       through the header selection and both directions' arbitration and
       missed 425 MHz by 451 ps in synthesis of the checker alone. The
       direction without priority stays off every bank that the other
       direction's group may use, so neither arbitration waits for the other.
   * - The rebuilder releases without the framer's ready when three or fewer
       hold slots or window positions are left, or while a flit beyond the
       window waits
     - A release that waited for the ready kept holding until new flits fell
       outside its window and were declared lost, although the link had
       delivered them.
   * - The release reads the slot's metadata row before beat 0
     - The checker must not wait for a later beat of a flit before it takes
       the flit's first headers, because a stalled framer holds that beat
       back and the release would wait on itself. Keeping the arrival time of
       40 slots in flops would take 2,560 flops. The extra read needs no ready
       and shows nothing on the stream, so it costs one bank read per flit and
       the 64-bit arrival time that the release keeps for the flit's beats.
       The flit's status is taken from the same row, so the slot table no
       longer keeps a status bit per slot. In synthesis of the rebuilder
       alone the two changes together moved it from 6,876 to 6,929 cells.
   * - The framer holds four items, in its two stages and a skid queue of two
       beats, behind a registered ready
     - The ready reaches the release one cycle after the framer decides it, and
       a beat read in that cycle reaches the framer one cycle later, so the
       framer must keep room for the beat on its way. With three places the
       release read at most three beats in every four cycles, and a held run
       of 32 flits drained at about 9 cycles a flit in the top-level test of
       held-flit latency, no faster than flits arrive at full rate. With four
       places the ready stays high while the checker takes every beat, and
       the same run drained at about 6.7 cycles a flit. In synthesis of the
       framer alone, the first skid entry, the arrival time carried on every
       beat and the ready raised the framer from 3,117 to 5,057 cells, and the
       second skid entry to 6,846.
   * - A credit limit applies only to transactions that arrived after its
       update, not to one of the same cycle
     - The flits of the two directions can arrive in the same cycle, and the
       rule did not say which one comes first. The transaction-level
       reference model makes the same choice.
   * - The outstanding-read table keeps each read's length and flit sequence
     - Every length code is legal, so a length error can only come from
       comparing a completion with its read, and each timeout must be reported
       with the sequence of the read's own flit.
   * - The per-tag data of the outstanding-read tables sits in eight
       64 x 28 SRAM macros, four per table by tag bits 1:0, and keeps a
       12-bit fold of the requester ID
     - Length (6 bits), flit sequence (10) and requester (16) of 512 reads
       take 16,384 bits, as flops or as SRAM. The block already holds
       54.125 KiB of SRAM and must stay under 56 KiB, which leaves 15,360
       bits. With the fold the tables take 14,336 bits, 55.875 KiB in all.
       The fold catches every requester that differs in one bit or only in
       bits 15:12, which the low 12 bits alone would miss.
   * - Apparent failures are kept in the table entry they concern or in
       one of two watch records per table, and neither direction waits for the
       other
     - Parking checks stopped a direction when its two places were full, and
       holding the other direction for up to 48 cycles let a replay in one
       direction stall the other. With a full hold in one direction while the
       other carries the completions of its reads, the completions filled
       both places and their direction overran. An early completion now
       marks its tag, and the read that comes later pairs with it. The tag
       state (two bits), its age, two watch records, the sweep and the
       service path take about 11,700 cells per table in synthesis of the
       checker alone.
   * - Each table queues 16 early completions without a record and decides
       them in order as the watermark passes them
     - Every unexpected completion on a clean link waits for the other
       direction's watermark, which lags the present by about 53 cycles. A
       burst after a reset filled both watch places, and the sweep's coarse
       time then reported the rest 100 to 900 cycles late. The queue reports
       them at the watermark, several of one flit in one event, with a worst
       latency of 64 cycles in the reset tests. Eight places were not enough
       for those bursts. The queue, its tag comparisons and a timer queue of
       four events take about 4,100 cells per table, 53,906 cells for the
       checker alone (``make synth SYNTH_TOP=blm_proto_check
       SYNTH_HIERARCHY=in_place``).
   * - Each tag keeps a 3-bit tick count, and the sweep reads one row of four
       tags a cycle
     - The sweep reaches every tag in 64 cycles, well within the four tick
       periods of at least 256 cycles each that the count leaves before it
       wraps. The third bit keeps the timeout at three to four periods, as
       before, for 256 flops per table.
   * - The checker keeps bits 15:0 of every time
     - Every credit and tag decision compares times. With 32-bit times the
       checker took 66,564 cells in its first synthesis, and the comparisons
       were about a tenth of the gates. Sixteen bits cover 77 us, far beyond
       the longest hold.
   * - Each direction keeps one pending credit record per class, decided only
       on limits that arrived before its transaction
     - A parked credit check decided late on the two newest limits, which had
       arrived after it and could lie more than 2^15 credits past its count,
       and the modular comparison then read a count within its limit as an
       overflow.
   * - The credit limits of a class are a base and two recent limits
     - With only the two newest limits, two updates that arrived after a
       transaction but were checked before it pushed out the limit in force
       and made the check unverifiable on a clean link. A recent limit joins
       the base when this direction's watermark passes it, which is exact.
       Credit accounting takes about 6,150 cells per direction, of which the
       order of the kept limits, worked out a cycle ahead to keep the check
       path short, is a few hundred.
   * - The per-direction parts are instances of one module in a generate
       loop
     - The intake, credit, table and report logic of the two directions were
       written out twice. One source per part keeps the two directions equal.
   * - The merger's queues hold one to four entries by source, and keep bits
       31:0 of the timestamp
     - Four entries of 89 bits for each of the 16 sources take about 5,700
       flops, more than the area line of the register file and events allows
       for the whole merger. Only the checkers present several events for one
       flit, so the other sources keep one or two entries.
   * - Merge logic sits only in the queues of sources that can repeat an
       event within one flit time
     - The merge logic of all 16 queues took about 1,300 of the merger's
       4,650 cells in synthesis of the merger alone. Leaving it out of the
       seven queues whose sources present at most one event per flit saved
       about 540 cells. The merger's bound checker asserts that no repeat
       ever reaches those queues.
   * - The event log holds 4 entries
     - Each entry keeps 89 bits in flops. Halving the log from 16 entries
       saved 1,028 cells, and halving it again from 8 saved 583, in synthesis
       of the register file alone. The log is a convenience for software.
       Every event also leaves on ``lmon_host_event``, the statistics counters
       count the causes of the events, and an event that finds the log full is
       counted in EVENT_LOST and sets IRQ_STATUS.EVENT_LOST, so nothing is
       dropped silently. Four entries keep the first events of a fault in
       order with their timestamps. A sustained burst overruns a log of any
       depth, because the merger can present an event every cycle and you need
       four transfers to read and pop one entry.
   * - Only the flit counters are 48 bits wide, and the others take the width
       of their worst rate
     - A counter bit costs about three cells: a live flop, a shadow flop and
       its share of the read multiplexer. A shadow that keeps only the change
       since the snapshot would need as many bits as a copy, because the
       shadows must hold for as long as you wait before the next snapshot, so
       the copy stays and the widths shrink instead. The live counters keep
       their high parts in one ring per width, which takes the carries of
       narrow local low parts one counter a cycle, and the snapshot copies the
       rings, the low parts and the pending carries. A carry that finds its
       high part at all ones stays pending, and that pair reads as a
       saturated counter, so no counter keeps a saturation flag. In synthesis
       of the register file alone, narrowing the 32-bit counters to 25 and 28
       bits saved 689 cells, one ring for the flit-rate counters of both
       directions instead of one per direction saved 157, and dropping the
       saturation flags saved 325.
   * - Full records are written into four spare slots of the capture ring and
       enter the ring through a slot map when their flit record keeps them, so
       the ring holds 124 full records instead of 128
     - A flit's class arrives seven cycles after its beat 0, when the next
       flit's beats are already passing. Writing every flit at the write
       position leaves a hole for each flit the filter rejects, and a stream of
       idle flits would then overwrite the whole pre-trigger history. Holding
       the beats until the class is known takes three beats of 512 bits in
       flops.

The area plan changes with the checker's width and table contents. The CRC
matrix shares its XOR terms and came in far below its line at the first
synthesis, which pays for the wider checker. The budget below replaces the
plan's. ``make synth`` reports the measured figure of every unit, and a unit
far over its line is redesigned rather than its line moved.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cell budget
   * - Lane aligners (2)
     - 18,000
   * - FEC decoder
     - 9,000
   * - CRC checker
     - 9,000
   * - Link tracker
     - 2,000
   * - Replay matchers (2)
     - 8,000
   * - Stream rebuilders (2)
     - 8,000
   * - Transaction framers (2)
     - 8,000
   * - Protocol checker
     - 24,000
   * - Trigger and filter
     - 5,000
   * - Capture
     - 5,000
   * - Register file and events
     - 12,000
   * - Top level
     - 2,000
   * - Total
     - 110,000 of 120,000
