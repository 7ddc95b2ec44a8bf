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
  before the flit carrying the acknowledgement, or as the very next flit,
  read no more than 6 cycles after that flit's beat 0, is waited for, and the
  flit is delivered from that copy. A later copy is counted as a late replay
  of a lost flit.
* Every flit's acknowledged sequence is the sender's latest accepted
  sequence at the time the flit is formed, so an acknowledgement never lags
  the flits that the far end has accepted. The checker's common order relies
  on this rule (see "Order times").
* A transmitter consumes no credit of a class before it has received the
  first credit update of that class, and the first update of each class
  after the link starts grants exactly the receiver's pool.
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
appear. The fastest input is one valid beat per cycle. Full rate is four lanes
at 24 Gb/s, 375 million beats a second, which the PCS delivers as 15 valid
beats in every 17 cycles.

Alignment
---------

Each direction is unaligned after reset and after a flush. An unaligned
direction acquires alignment at a data beat (valid, ``os`` low) that has
``sod`` set, or at the first data beat after any ordered-set beat. That beat
holds byte 0 of a flit. An ordered-set or ``sod`` beat between flits of an
aligned direction changes nothing.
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

``EV_ALIGN_ACQUIRED`` carries the cycle of the beat that acquires as ``ts``. A
``sod`` beat inside a flit loses and acquires alignment in the same cycle, and
both of its events carry that beat's cycle. The aligner issues the
acquisition one cycle after the loss, so that both fit its one-entry queue,
and with the merger idle they are presented in consecutive cycles, loss
first. When the beat right after such a ``sod`` beat loses alignment again,
the acquisition waits behind that loss as well. An acquisition that waits
behind a loss is issued in the first cycle without one, counts every
acquisition made until then (saturating at 255), and carries the ``ts`` of the
loss issued in the cycle before it.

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
four 64-byte beats of it are in that direction's gearbox, which is three
cycles after the flit's arrival time, and reads them on four consecutive
cycles. Arbitration is round robin per flit. The next direction is chosen one
cycle ahead from the ready flags: in every cycle in which the decoder reads no
beat or reads beat 3, it chooses the ready direction when exactly one is
ready, and otherwise the direction other than the one it read last. It reads
beat 0 of a flit in a cycle in which it reads no other beat and the chosen
direction is ready. An idle decoder therefore reads a flit of the direction
that it did not read last in the cycle the flit becomes ready, and a flit of
the direction that it read last one cycle later, and a ready direction waits
at most five cycles: one flit of the other and the cycle of the choice. At
full load in both directions the flits alternate with no idle cycle. After
reset or a flush, direction 0 wins the first tie. The number of corrected symbols reported for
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
as its sequence, and IRQ_STATUS.ACK_UNSENT is set. The acknowledgement, NAK
and unsent-acknowledgement counters count under the direction of the carrying
flit, whatever ``SEQ_EN`` holds.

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
  then becomes the end, even when it is behind N. The first good payload flit with the ``replay`` flag
  clear closes the record once either of the following has happened:

  * the record is answered and one of its own go-back replays of a
    sequence after the latest NAKed sequence has reached its verdict since
    the latest NAK;
  * an ``ack`` of the far end that arrives while the end of the train is
    known is no longer behind it.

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
  record before the train arrives. Such a copy still shows that a train has
  begun. The tail of an older train is not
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
outcome is free. A timer's report is issued to the event merger in the cycle
in which the timer runs out. When the selective and the go-back timers of one
direction run out in the same cycle, the go-back report is issued one cycle
later and carries the same ``ts``. Both reports name N, so the go-back report
is added to the selective one while that one still waits in its queue, and
otherwise takes an entry of its own (see "Events"). With the merger idle the
two are presented in consecutive cycles.
A new ``NAK_TIMEOUT`` applies to the timers that start after the write, and
running timers keep their time.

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

The rebuilder of a direction keeps two pointers. The delivery pointer E is
the next sequence number to show on the stream, and it moves as the release
reads flits and shows gap markers, at the pace of the framer's ready. The
decision pointer P is the first position at or after E that is neither held
nor owed a gap. A position is owed a gap from the decision that passes it (an
``ack`` of the far end or a flit beyond the window, below) until its marker is
shown, and an owed gap counts as declared. P therefore moves only with
arrivals, verdicts and acknowledgements, never with the release, and every test
of an arriving flit is made against P.

The rebuilder accepts sequence numbers from P to P+36. That is 37 positions:
32 for the far receiver's hold, one for the flit it is missing, and four
spare, which keep a flit that the far receiver still took from becoming an
overflow gap when its NAK was missed. Flits are stored in 40 slots of 256
bytes. A flit is written into a free slot as it arrives, and the slot is bound
to its sequence number only when the verdict is good and the window and
duplicate tests pass at that moment, so two back-to-back copies of one flit
never both bind.

.. list-table::
   :header-rows: 1

   * - Situation
     - Action
   * - Good payload flit, ``seq`` from P to P+36, not held
     - Store
   * - Good payload flit, ``seq`` from P to P+36, already held
     - Drop, count duplicate
   * - Good payload flit, ``seq`` behind P, or owed a gap
     - Drop. Report ``EV_LATE_REPLAY`` and count a late replay for the
       first copy of a sequence that is owed a gap or was declared a gap
       within the 64 positions before P, else count duplicate
   * - Good payload flit beyond P+36 with ``replay`` clear while a NAK covers
       P
     - Drop, count window drop. The far receiver drops it too, and the go-back
       train will bring it again
   * - Good payload flit beyond P+36 while no NAK covers P, or with ``replay``
       set
     - Gap for every missing position until the flit fits (reason overflow),
       then store
   * - The far end's ``ack`` is not behind P
     - Declare gaps (reason lost) for the missing positions up to ``ack``,
       and release the held flits among them
   * - First good payload flit after reset or a flush
     - E and P set to its ``seq``, store, no gap
   * - Good payload flit whose verdict comes while the direction's state is
       lost
     - Drop, count duplicate
   * - The tracker places a lost direction from the far end's ``ack`` A
     - When the outage or run was long, or when A+1 is not within 256
       positions behind E (``(E - A - 1) mod 1024`` above 256): one realign
       gap at E, held and parked flits discarded, E and P set to A+1.
       Otherwise nothing changes

A flit is held from its decision until its release, so a flit behind P is a
duplicate both while it waits for the release and after it was delivered.

A missing position keeps the reason of the decision that passed it: overflow
when a flit beyond the window passed it before the far end's ``ack`` covered
it, and lost otherwise.

The gaps that the far end's ``ack`` causes wait while a flit of the direction
whose header names P has left the CRC checker with its beat 0 but has not
reached its verdict, so a replayed copy already in the pipeline is delivered.
The shared decoder serves flits in turn, so a copy is delivered when the
decoder takes it before the flit that carries the acknowledgement, or as the
very next flit after it no more than 6 cycles later (the decision cycles
below give the exact rule). A later copy finds its position owed and is a late
replay.

A decision declares the missing positions from the first position that no
earlier decision declared and P has not passed, up to its end: the ``ack`` for
the far end's acknowledgement, or the position W positions before the flit
(F-37 at full size) for a flit F beyond the window. Held flits in that stretch
are not declared. A flit counts as held when it was bound to its slot by the
end of the decision cycle, so the copy that an ``ack`` waited for is not
declared. A flit in the park queue is not held, and a decision can declare its
position. A position is declared in the cycle of the decision, and is owed
from then on. Let D be the cycle in which the shared decoder reads beat 0 of a
flit (its arrival time plus 3 when it does not wait for the decoder). The
decision cycle is:

* for an ``ack``, the cycle in which the rebuilder takes it, D+12 of the flit
  that carries it;
* for an ``ack`` that waits for a copy of P, the cycle in which the last such
  copy is decided, or, when P passes the copy's position first because a flit
  beyond the window declared it or a parked flit was bound there, the second
  cycle after that decision (one cycle later when a flit is decided in the
  cycle after that). A flit is between beat 0 and its decision from D+7 to
  D+14. The ``ack`` waits in every cycle t from the cycle after it is taken
  in which a flit of the direction whose header names P has its D from t-14
  to t-7, so a copy that the decoder reads at most 6 cycles after the
  carrier's beat 0 is waited for, and a later copy only when it comes while
  the ``ack`` already waits;
* for a flit beyond the window, the cycle in which the rebuilder decides it,
  D+14 of that flit, also when it then waits in the park queue;
* for a realign, the cycle in which the rebuilder takes the placing ``ack``.

Flits of both directions reach the rebuilders at least four cycles apart, so
the rebuilder never takes an ``ack`` and decides a flit in one cycle, and no
flit is decided in the cycle after a decision. A parked flit does not leave
its queue in the cycle after a decision whose end lies beyond the first
position that no earlier decision declared. A parked flit that leaves the
queue in the cycle in which an ``ack`` is taken is decided first.

The positions up to an ``ack`` count as declared when it is taken, also those
that P passes later because they lie beyond the reach of the tags. A good
payload flit at an owed position that P has not yet passed is dropped as a
late replay, like one behind P, whatever the window, NAK and park rules would
do with it, and so is a parked flit at such a position when it leaves the
queue. The rebuilder records a late copy only once P has passed its position,
so every copy that arrives before then reports a late replay, and after it
only the first copy does.

Each decision that declares at least one position issues one gap event two
cycles after the decision (see "Events"). Its code follows the decision's
reason, its ``seq`` is the first position it declares, its ``count`` the
number of positions it declares, and its ``ts`` the cycle of the decision. A
decision whose stretch holds only held flits issues no event. A realign
issues one ``EV_GAP_REALIGN`` event two cycles after it is taken, with the
position that its marker names as ``seq``, a ``count`` of 1 and the cycle of
the realign as ``ts``. A late replay is issued in the cycle after the decision
of its flit. The rebuilder therefore issues at most one event per cycle, and
none in a flush cycle. Gap events do not wait for their markers, and the
markers do not carry them.

A run is the stretch of consecutive missing positions of one reason that a
marker names. A run starts after a held flit, where the reason changes, and
at a position declared after the marker of the position before it was shown.
A position declared while the position before it is owed with the same
reason and its marker is not yet shown joins that run, so one run can take
the positions of several decisions. A run stays open while the scan waits for
a parked flit or for a copy of E. A run of 512 positions (32 at the proof
size) is shown as one marker and continues in the next.

The slot table finds a held flit by a tag, its sequence number modulo 128, so
the held positions must never lie 128 positions apart. P stays within 91
positions of E for this reason: an owed gap more than 51 positions beyond E
(128 minus the 40 slots and the 37 window positions) is passed by P only as E
comes within 51 positions of it, and at most 40 held positions lie between.
A flit beyond the window with no NAK covering P is stored at once when it is
fewer than 88 positions ahead of E, and P advances until it fits. A flit 88 or
more positions ahead waits in a two-entry queue until E comes within reach,
and is then decided against P. While P is held back or a flit waits in the
queue, the release goes without the framer's ready, as "Release and the
framer's ready" states. E passes the owed positions toward the queue in steps
of up to 50 positions, one step a cycle between decisions, and a third flit
that arrives beyond the reach before the first leaves the queue is dropped and
counted as a window drop, so that flit is later declared lost. An ``ack`` that
waits for a copy of P while P is held back stops waiting when P passes the
copy's position. Only in these cases does a decision depend on the pace of the
rebuilder. They take an outage of 88 or more flits of the direction, or a run
of more than 51 missing positions passed while flits are still held.

The rebuilder keeps the far end's latest ``ack`` only while it is not behind
E-1, and moves it with E. A stored ``ack`` that is not refreshed would
otherwise grow stale while the monitor keeps delivering, and after half the
sequence space it would read as ahead of E and declare false gaps.

A NAK for N covers P while the far receiver may still drop the first copies
that reach it beyond the window. A pending selective NAK covers P when P is N,
and a pending go-back NAK covers P when P is not behind N. The cover starts
when the rebuilder takes the NAK. It ends at the first flit of the direction,
in verdict order after the flit that carried the NAK, that is one of the
following:

* a good payload flit with ``replay`` clear whose ``seq`` is ahead of the
  highest sequence by d, while the direction's state is known and the missed
  count is at least d for a selective NAK, or at least d+1 for a go-back NAK
  (both as they stood before this flit, see "Sequence tracking");
* after a go-back NAK, a good payload flit with ``replay`` set whose ``seq`` is
  ahead of N.

The flit that ends the cover is itself decided without it. A new first copy
normally lies one position beyond the bad flits since the highest sequence.
When it lies no further than their count, at least one of them was not a new
flit, and when it lies closer, at least two. After a selective NAK one such
flit is most likely the replay of P, which the far receiver may have taken
although the monitor saw it bad. After a go-back NAK it takes two. The far
receiver falls back to go-back only after a flit at least two positions beyond
N, so a train always holds two or more copies ahead of N, and a train that the
monitor saw bad throughout gives two such flits. A good replay ahead of N shows
that the train has begun. The transmitter sends the whole train before any
later first copy, so the far receiver accepts every first copy that follows
the train and never resends it, and such a flit beyond the window is stored
behind an overflow gap. The first copies that the transmitter sent after the
NAK passed the monitor and before it reached the transmitter come before the
train. The far receiver drops them and the train brings them again, so while
the cover lasts they are dropped as window drops.

The rule can end a cover too early or too late. After a selective NAK a bad
idle flit, or the count that an outage adds, ends the cover like a bad replay
of P, and a bad replay of P ends it also when the far receiver lost that
replay too. After a go-back NAK it takes two such bad flits, such as a bad
selective replay of N and a bad idle flit, between the highest good flit and a
good first copy sent before the train. So does a good copy ahead of N from an
older train that arrives after a second go-back NAK. First copies beyond the
window that come before the train are then stored behind overflow gaps, and the
train's copies of those positions are late replays. The other way, a replay of
N that passes the monitor before the NAK and reaches the far receiver after the
far receiver sent the NAK, such as a timer replay, can fill P at the far end
while the monitor saw it bad. The cover then lasts, and the first copies that
the far receiver accepts beyond the window are dropped and later declared lost.

The rebuilder tracks the far end's last NAK itself, from the routed
acknowledgements, and a new NAK replaces the one before it and starts its own
cover. A selective NAK for N stays pending until the far end's ``ack`` is no
longer behind N. A go-back NAK stays pending until the far end's ``ack`` is no
longer behind H, the highest sequence seen in the direction when the NAK
arrived (or N, when H is behind N), because the transmitter resends the whole
range N to H and the far receiver discarded what it held beyond N. Retiring it
at N would turn the flits that were dropped beyond the window into overflow
gaps, although their go-back copies are still on the way. A NAK drops only
first copies beyond the window. A replayed copy is the resend itself, and the
transmitter sends it no more.

While a direction's state is lost, the far end's acknowledgements of that
direction are ignored except the one that places it, so no lost gap is
declared for flits the monitor did not see during a long outage. An
acknowledgement whose flit arrived before the state was lost, or in the same
cycle as the flit that lost it, still counts, and
the lost gaps up to it are still declared after the loss. The realign
gap covers them instead. Because the placing ``ack`` can lag the far end, flits
beyond it that arrived while the state was lost are declared lost later.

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
   * - ``ot``
     - Order time of the beat or marker (see "Order times") in bits 31:0.
       Bits 63:32 are 0
   * - ``data``
     - Flit bytes, byte j of beat b at ``[8j +: 8]`` for flit byte 64b+j.
       Zero for a gap marker

In the rebuilt stream, bytes 242 to 249 carry the arrival time, most
significant byte first, byte 250 carries the status in bits 2:0, and bytes
251 to 255 are zero, in place of the CRC and FEC bytes. No other byte of a
delivered flit differs from what its transmitter sent.

The rebuilder gives every item of the stream an order time and publishes a
lower bound on the order times it can still show, as "Order times" and
"Watermarks" under "Protocol checker" state. It drives the framer of its
direction through these ports:

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rebuild_host_stream``
     - out
     - ``stream_t``
     - The rebuilt stream, also ``lmon_host_stream[d]`` and the framer's
       ``rebuild_frame_stream``. Driven from flops
   * - ``rebuild_frame_bound``
     - out
     - ``ts_t``
     - Lower bound on ``ot`` of every item shown in this cycle or later, in
       bits 31:0 and compared in the modular order of "Order times". Bits
       63:32 are 0. Driven from a flop, 0 after reset and after a flush
   * - ``frame_rebuild_ready``
     - in
     - 1
     - The release may read a beat, or show a marker, in this cycle

Release and the framer's ready
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold memory is where a backlog of transactions waits for the checker. The
framer of the direction drives ``frame_rebuild_ready``, a registered ready, and
the release reads a beat from the hold memory, or shows a gap marker, only in
a cycle in which the ready is high. A beat read in cycle t is shown on the
stream in cycle t+1.

A release reads the slot's metadata row, which holds the flit's arrival time
and status, before beat 0, and then beats 0 to 3, one beat in a cycle at most.
The metadata read needs no ready and shows nothing on the stream, so the
arrival time is known before beat 0 is shown and is carried on every beat of
the flit. In this way no header waits for a later beat of its own flit, and
the framer and the checker have the flit's arrival time and order time with
beat 0.

The metadata row is read on a port of its own, beside the beat read. While a
flit's beats go out and the slot of E+1 is held, the release reads the
metadata of E+1, and beat 0 of E+1 can then be read in the cycle after beat 3
of E. A run of held flits therefore drains at one beat per cycle, four cycles
a flit, while the framer's ready stays high. A flit whose metadata was not
read in time (the bank was written or read by the beat, or the slot of E+1
was not yet known) starts with its own metadata read after beat 3 of the flit
before it, one cycle later. While the flit's last row still waits in the
bank's write buffer, the arrival time is taken from there. A beat or metadata
read that meets the write of an arriving beat waits for the next cycle that
allows it, and a metadata read that meets the beat read's banks waits as
well. The last row of a flit is written some cycles after its beat 3, once
the flit's arrival time is known. That write gives way to a beat read of its
bank, and is made at the next flit's beat 3 at the latest.

The release goes ahead without the ready, at one read per cycle, while the
rebuilder must make room for arriving flits:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - Three or fewer hold slots are free at the start of the cycle
     - The next beat 0 must still find a free slot
   * - The highest sequence seen is E+W-3 or beyond (E+34 at full size)
     - A held run must drain before a second hold can need its slots
   * - A flit beyond the window waits (an overflow target or a parked flit)
     - E must advance, so that P can pass the gaps in front of it
   * - A gap owed to the far end's ``ack`` lies more than 51 positions beyond
       E
     - P passes it only as E comes within the reach of the tags

Beats and markers released this way may find the framer full. The framer then
evicts its held output beat, and the checker counts the headers of that beat
that it has not taken as unchecked (see "Transaction framer" and "Gaps,
overruns and doubt"). Nothing is lost from the stream itself.

The owed positions in front of a held flit are passed by the scan, which
steps E over a whole run of them at once. A step passes every owed position
up to the next bound or claimed position, P, the end of the run's reason or
the run's length limit, and at most 50 positions (35 in the reduced build, 13
at the proof sizes). It never steps in a cycle in which a flit record arrives
or a decision holds the release's slot lookup. The marker can be shown in the
cycle after the run's last step, and the release starts the held flit after
the run in the cycle after the marker.

A slot is busy from the beat 0 that takes it until the flit's decision frees
it or the release has read its beat 3. Busy slots are therefore the held
flits, the flits between beat 0 and their decision (two at most), and the
flit being released. The number of busy slots never exceeds the window
positions plus two (39 of 40 at full size, 10 of 20 in the reduced build), so
every beat 0 finds a free slot. The bound follows from four facts:

* Held flits beyond P occupy at most W-1 positions (W is the number of window
  positions), because P itself is never held. With nothing to release, at most
  W+1 slots are busy.
* An arriving flit writes the banks on four consecutive cycles, and the
  release reads a beat in every other cycle, because the last-row write gives
  way to it and the next flit's metadata is read beside the beats of the flit
  before. A released flit therefore needs four free cycles. At the fastest
  input, one valid beat per cycle, a direction's flits come 8 cycles apart,
  which leaves four free cycles a flit, so a drain keeps pace with the
  arrivals. At full rate they come 9.07 cycles apart on average, and a drain
  gains on them.
* A run that the scan passes in one step costs the release three cycles that
  read no beat: the step, the marker, and the start of the next flit with its
  metadata read. A drain that keeps pace reads the last beat of the flit
  before the run in the last free cycle before the next arriving flit's four
  write cycles. The decision of the flit that arrived last takes the first of
  them, so the three cycles fall in the other three and the drain keeps its
  pace. The positions that arrived while E waited at a missing flit with
  nothing to release lie beyond the window of that wait and in front of a
  flit fewer than T-S positions ahead (T tags, S slots), which is at most
  T-S-W-1 positions and one step. Every other missing position came in a
  flit time in which the release had flits to release and no flit took a
  place in the window, which left it four free cycles.
* A decision that moves P a whole window past E leaves at most W flits to
  release. The release shows the marker of the missing position in front of
  them, reads the first flit's metadata and its four beats before the next two
  flits of the direction have both taken a slot, so at most W+2 slots are
  busy. Every further owed position in front of the first flit takes the place
  of a held flit in the window.

A release without the ready runs at four cycles a flit when no beat is
written, as a release with the ready does.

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
   * - ``ot``
     - Bits 31:0 of the order time of the beat or marker
   * - ``hdr_valid``
     - One bit per slot, set where a reported header ends in this beat
   * - ``hdr``
     - The dword of each slot, first byte most significant. Only slots with
       ``hdr_valid`` set carry a header

Slot order is stream order, so you read the headers of a beat from slot 0
upwards.

The framer frames every item in the cycle in which it arrives and keeps it in
one of three places until the checker takes it. The place at the head is
shown at the output, and the other two hold the items behind it. The framer
passes a stall back to the rebuilder's release through a registered ready.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``rebuild_frame_stream``
     - in
     - The rebuilt stream (``stream_t``), one beat or marker per cycle at most
   * - ``rebuild_frame_bound``
     - in
     - Lower bound on the order time of every item the rebuilder shows in
       this cycle or later (see "Watermarks"). Bits 31:0 are used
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
   * - ``frame_check_bound``
     - out
     - Bits 31:0 of a lower bound on the order time of every item behind the
       one at the output (see "Watermarks"). Driven from flops and
       ``rebuild_frame_bound`` only
   * - ``frame_regs_stat``
     - out
     - Statistics increments
   * - ``frame_event``
     - out
     - ``EV_FRAMING_ERROR``

The framer holds at most three items (beats or markers). An item that
reaches the framer in cycle a is first shown at ``frame_check_beat`` in cycle
max(a + 1, L + 1), where L is the cycle in which the item before it left. The
item is then shown unchanged until it leaves. It leaves at the end of the
first cycle in which ``check_frame_take`` or ``frame_check_evict`` is high.
With the take high in every cycle, every item is shown exactly one cycle
after it reached the framer.

``frame_check_bound`` is the order time of the oldest item behind the one at
the output, which is the second oldest item held, because order times never
decrease within a direction. When the framer holds one item or none, it is
``rebuild_frame_bound``, which also bounds an item that reaches the framer in
the same cycle.

Let H(t) be the number of items held at the end of cycle t, after the items
that left and arrived in that cycle. ``frame_rebuild_ready`` is high in cycle
t+1 exactly when H(t) plus the ready of cycle t is at most two, and it is
high after a flush. The ready of cycle t stands for an item that the release
may have read in cycle t and that reaches the framer in cycle t+1. With the
take high in every cycle, the framer holds one item at the end of every
cycle, the ready stays high, and the release can read a beat in every cycle.

When an item reaches the framer while it holds three, ``frame_check_evict`` is
high in that cycle and the held output leaves. This can only happen when the
release went ahead without the ready in that cycle or the one before. The
checker takes what it can of an evicted beat and counts the rest as unchecked.

The framer releases its reset through a two-stage synchronizer of its own, so
it leaves reset two cycles after its ``rst_n``. Counting the first rising
edge of ``clk`` after the framer's ``rst_n`` rises as edge 1, the framer
ignores the stream and shows nothing up to edge 2, and an item on the stream
in the cycle after edge 2 is framed as usual. ``frame_rebuild_ready`` is low
until edge 3 and can first be high in the cycle after it. In the block the
framer's ``rst_n`` is the synchronized reset, so the framer leaves reset two
cycles after the other units, in a time in which the rebuilder has nothing to
release.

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

A flush clears the framer's position and places. Every item that the framer
holds, and one that reaches it in the flush cycle, is discarded. Nothing is
shown in the flush cycle, and an item first shown in the cycle before the
flush is still counted.

Protocol checker
----------------

One checker serves both directions. It takes the headers straight from the
beat that each framer holds at its output, so the rebuilder's hold memory is
the checker's queue. It applies the transactions of both directions in one
common order of order times, decides every check at once against exact
state, keeps credit counts and an outstanding-read table per direction, and
reports what it finds on one event port per direction and one timer event
port.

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
     - The checker takes the last headers of the held beat into its group
       queue in this cycle, or takes a beat that has none
   * - ``frame_check_bound[d]``
     - in
     - A lower bound on the order time of every item of direction d behind the
       one at the framer's output
   * - ``cfg_check``
     - in
     - ``CPL_TICK``, ``CHECK_CTRL`` and ``CREDIT_POOL``
   * - ``check_trig_txn[d]``
     - out
     - The headers of each group in the cycle after the group is first
       applied, for the trigger
   * - ``check_regs_stat[d]``
     - out
     - Statistics increments of direction d
   * - ``check_event[d]``
     - out
     - Events shown by transactions of direction d
   * - ``check_timer_event``
     - out
     - ``EV_COMPLETION_TIMEOUT`` of either direction

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - Event
   * - Credit overflow
     - The credits consumed in a class exceed the limit in force at the
       transaction's place in the common order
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
     - A read has no completion within three to four tick periods of order
       time
     - ``EV_COMPLETION_TIMEOUT``, one per read, with the read's flit sequence

Every check is decided against the state that the items before it in the
common order left, as the following sections state. The reference model
applies the same order.

Order times
~~~~~~~~~~~

Every item of the rebuilt stream carries an order time (``ot``), and the
checker applies the transactions of both directions in the order of these
times. The order time is formed by the rebuilder of the direction as a
32-bit value: the order time that stands for time t is t modulo 2^32, and
every base time below is taken modulo 2^32. Of two order times a and b, a
is above b when (a - b) modulo 2^32 lies from 1 to 2^31 - 1, and the
rebuilder makes every comparison of order times in this modular order. The
rules below ("Raising on 32 bits") keep the two times of each comparison
less than 2^31 cycles apart, so every order time is the low 32 bits of the
one a comparison of whole times would give.

.. list-table::
   :header-rows: 1

   * - Item
     - Base time
   * - Beat k of a flit
     - The flit's arrival time ``ts`` minus 2(3 - k), so beat 0 takes
       ``ts`` - 6 and beat 3 takes ``ts``
   * - Gap marker, reason ``GAP_LOST`` or ``GAP_REALIGN``
     - The arrival time of the flit of the other direction whose ``ack``
       decided the gap, minus 7
   * - Gap marker, reason ``GAP_OVERFLOW``
     - The arrival time of the new flit beyond the window that decided the
       gap, minus 7

An item's order time is the higher of its base time and the order time of
the item before it in the stream of its direction, so order times never
decrease within a direction. The item before the first one after reset or a
flush counts as order time 0. A flit held behind a missing one therefore
takes the order time of the replay or the gap marker that frees it, and a
gap marker lies one cycle before beat 0 of the flit that decided it, unless
its own stream is already later. Several gap markers that one ``ack`` decides
share its base time, and a marker of a run takes the base time of the run's
first position.

An ``ack`` that arrives while an earlier one is not yet behind E (its
sequence is E or later, so it still has gaps or releases to cause) adds the
gaps up to its own sequence, and those gaps take the base time of the earlier
``ack``. In the same way, the gaps of a flit beyond the window that arrives
while an earlier one still waits for E to advance take the earlier flit's base
time, and a second placement while a realign marker waits changes neither the
marker nor its base time. An earlier base time can only move a gap ahead of
the transactions of a flit that acknowledges it. A base time below 0, which
only the first cycles after reset can give, counts as 0.

Raising on 32 bits. While the rebuilder is idle (see "Watermarks"), every
item it can still show has a base time no lower than ``now`` minus
``OrderLag``, so the rebuilder replaces the order time of the last item
shown by ``now`` minus ``OrderLag`` in every idle cycle in which that is
higher, and after a flush it starts from ``now`` minus ``OrderLag`` (0 in
the first 28 cycles after reset) in place of 0. Neither changes any order
time, and the next item of a direction that was idle or unaligned for any
length of time is compared with a time at most ``OrderLag`` cycles old. A
beat of a flit that arrived long before its release takes the order time of
the item before it without a comparison: exactly when bits 63:30 of
``now`` in the cycle after the flit's metadata row is read exceed bits
63:30 of the flit's arrival time by 2 or more, which takes more than 2^30
cycles (about 2.5 s) in the hold behind a missing flit. Every other beat's
arrival time is then less than 2^31 cycles before ``now``. A rebuilder that
is not idle shows its items as the framer's ready allows, and the framer's
ready never waits longer than the other direction's watermark, which follows
the clock, so the order time of the last item shown, and the base time of
every marker, lie far less than 2^31 cycles behind ``now`` whenever they are
compared.

The common order of the two directions sorts the checker's groups of
headers by their group order times, which the checker derives from these
order times as "Applying the headers" states. Items of one direction keep
their stream order, and of two groups of different directions with equal
group order times, the group of direction 0 comes first. The headers of one
beat come in slot order.

The order is causal for a link that keeps the rule on acknowledgements in
"Link assumptions". The far end accepts a flit no earlier than the monitor can
deliver it, unless it accepted a copy that the monitor lost. Then the far
end's next flit acknowledges the lost flit, and the gap that this
acknowledgement declares comes before that flit's transactions in the common
order. A completion therefore never comes before the read it answers, and a
credit update never comes after a transaction that it allowed. On a link
whose acknowledgements lag the flits they cover, a completion or a
credit-using transaction can come before the gap of a flit that the monitor
lost, and the checker then reports what the common order gives (for example
an unexpected completion). The reference model reproduces those outcomes
exactly.

Watermarks
~~~~~~~~~~

Each direction publishes a lower bound on the order time of every item that
has not yet reached the checker.

The rebuilder drives ``rebuild_frame_bound``, a registered lower bound on the
order time of every item that it shows on the stream in the same cycle or
later. It never decreases in the modular order of "Order times", except that
reset and a flush set it to 0, and from the cycle after an item is shown it
is at least that item's order time.

The rebuilder is idle when no flit at E is held or being released and nothing
waits to be shown: no ``ack`` ahead of E, no flit beyond the window, no parked
flit and no realign marker. Every item that it can still show is then decided
later, by a flit that is still in the pipeline, and has a base time no lower
than ``now`` minus ``OrderLag`` (28 cycles). A flit is decided at most 21
cycles after its arrival (17, and up to 4 more while the shared decoder serves
the other direction), an ``ack`` reaches the rebuilder of the other direction
at most 19 cycles after the arrival of its flit, and the base time of a marker
is the arrival time of the flit that decided it minus 7. While the rebuilder
is idle, the bound follows ``now`` minus ``OrderLag``. Otherwise it keeps its
value, or takes the order time of the last item shown when that is higher. An
``ack`` that waits for a replayed copy in the pipeline keeps the rebuilder
busy from its arrival, so the wait does not add to ``OrderLag``. While a
direction is unaligned, held behind a missing flit or idle, its bound
therefore follows the clock, and a hold in one direction does not stop the
other.

The framer drives ``frame_check_bound``, the lowest order time of its items
behind the one at its output, or ``rebuild_frame_bound`` when it holds none
behind the output. The watermark of direction d is the group order time (see
"Applying the headers") of the first group in the checker's group queue of d
when it holds one, else that of the next group of the beat at the framer's
output when one is shown. Otherwise it is ``frame_check_bound[d]`` minus 3,
or the group order time of the last group of d when that is higher, so a
watermark never falls between two flushes. The sweep of the
outstanding-read tables takes the lower of the two watermarks, and no more
than the group order time of a group whose headers wait for a bank (see
"Applying the headers").

A flush restarts both watermarks, because the rebuilders' bounds restart at 0
with it. From the flush cycle until the second cycle after the clear cycle
(see "Applying the headers"), the sweep keeps the bound that it had before the
flush, and it then takes the restarted watermarks. That bound lies below the
order time of every item that arrives after the flush and within a few
hundred cycles of the flush cycle f, so the doubt of a flush lasts to the end
of tick ``floor(f / P) + 7`` (see "Gaps, overruns and doubt") whatever the
value of f.

Applying the headers
~~~~~~~~~~~~~~~~~~~~

The checker takes the headers of the beat at a framer's output in groups of at
most four in slot order, and a group of headers never spans two beats. A gap
marker or a beat without headers is one group without headers. A beat whose
``gap`` is set is taken as a group without headers ahead of its own header
groups, and is a cause as a gap marker is.

Every group has an order time of its own, the group order time, so that the
groups of two directions interleave whenever their beats do. Group j of an
item (j counts from 0 in the order in which the checker takes the item's
groups, the ``gap`` group included, and counts as 3 when it is higher) has
the base ``ot - 3 + j``, where ``ot`` is the item's order time. Its group
order time is the higher of that base and the group order time of the group
before it in its direction, so group order times never decrease within a
direction. The group before the first one after reset or a flush counts as
0. The unchecked headers of an evicted beat (see "Overruns") take the group
order time that the beat's next group would have had, and count as that group
for the group order times of the groups behind them.

For example, a beat at order time 100 with seven headers is taken as two
groups at 97 and 98, and the beat at 102 behind it as groups at 99 and 100.
The beats of the other direction at 101 and 103, with eight headers each,
give groups at 98, 99, 100 and 101, so the common order alternates between
the directions group by group. Beat 3 of a flit, with four groups, gives
groups at ``ts - 3`` to ``ts``, so the last group of a flit never lies above
its arrival time and the causal argument of "Order times" holds for groups
as it does for items. A gap marker at ``ts - 7`` gives its group at
``ts - 10``, below the first group of the flit that decided it
(``ts - 9`` at the lowest).

Wherever the checker's sections speak of an item's or a check's order time,
it is the group order time of its group: the common order sorts groups by
group order time, items of one direction keep their stream order, and of two
groups of different directions with equal group order times the group of
direction 0 comes first. Read ticks, due times, causes of doubt and the
sweep's comparisons all use group order times.

Each direction has a group queue of two groups, and a group is taken while the
queue holds at most one, whatever the order allows, so the take never waits on
the order or the banks. The checker applies the first group of each queue. A
group of direction 0 is applied when its group order time is not above the
watermark of direction 1, and a group of direction 1 when its group order
time is below the watermark of direction 0. When both queues hold groups, the
earlier one in the common order is applied first, and the other one follows
in the same cycle when neither group has a cause and the other group is below
(or, for direction 0, not above) the group order time of the first
direction's next group (or its lower bound, when that group is not yet
known). A group without headers is applied in the same way and takes a cycle
of its direction.

The checker compares bits 15:0 of the order times in modular order. The two
times that it compares always lie within a few hundred cycles of each other,
because both watermarks follow the clock while their direction is idle or
held, and a beat waits at the framer's output only behind older beats of the
other direction.

Because every check is decided at once against the state left by the items
before it in the common order, the outcome of every check depends only on the
order times and the contents of the two streams, never on the cycle in which
the checker applies a header. The exceptions are overruns, which depend on
when the rebuilder must release without the ready.

A table serves one access per bank and cycle (see Outstanding-read tables).
Every credit effect of a group, and the trigger's view of its headers, come
in the first cycle in which the group is applied. Its reads and completions
reach their tables in that cycle too, except a header whose bank is taken. A
bank is taken when the table's own service reserves it, when its table is
full (see "Events and statistics"), or when an earlier header in the common
order uses it in that cycle or still waits for it. A header that finds its
bank taken waits, and every later header of either direction on that bank of
that table waits behind it, so the accesses to one bank keep the common
order. Headers on other banks go ahead of it, because two headers on
different banks never share a tag.

The headers of a group that wait for their banks can move into one waiting
entry, which both directions share, and the group is then done, so its
direction goes on with its next group. The headers move when the entry is
empty at the start of the cycle and the group does not end its flit, and
those of the second group of a cycle move only when the first group is
applied whole. Otherwise the group stays at the head of its queue until its
last header has its bank. A group that ends a flit of direction d is applied
no earlier than the cycle in which the last header of d in the waiting entry
has its bank, so the flit's events hold the results of all its headers. A
group with a cause is applied no earlier than the cycle in which the entry
empties.

At full rate the checker keeps pace with beats of up to eight headers in both
directions at once, 32 headers per flit time in each direction, which
covers one-dword posted writes (29.5 a flit) in both directions, because the
groups of the two directions alternate in the common order. Reads and
completions need their banks as well. With random tags about 15 headers a
flit in both directions, half of them reads and completions, leave no header
unchecked, although bank conflicts can hold a beat for some cycles. A table
that takes reads and completions near four a cycle falls behind on its
banks. Denser runs wait in the hold memory behind the framer's ready.

From the flush cycle on, the checker takes nothing from the framers and
applies no group whose headers it has not begun to apply. It works off both
group queues from their front instead, at most one group a cycle in each
queue, as the following table states. A flit loses a group when that group
is dropped, and the entry of unchecked headers belongs to the flit of its
first beat.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Group at the front of a queue
     - Outcome
   * - Applied before the flush cycle, with headers that still wait for
       their banks
     - Its headers, and those of the waiting entry, keep their turns on their
       banks until each has made its tag access
   * - A group without headers, or the entry of unchecked headers, of a flit
       that has lost no group
     - Applied, in the common order of the two queue fronts
   * - A group with headers that the checker has not begun to apply
     - Dropped
   * - Any group of a flit that has lost a group
     - Dropped

The checker clears its tables, counts and queues in the second cycle after
the last of these headers is served and the last of these groups is applied
or dropped, which is the cycle after the last tag access. This is the clear
cycle. Every group that the checker took before the flush cycle is therefore
applied or dropped before the clear cycle, and nothing of it is applied
after. Meanwhile the sweep finds no timeouts, so it takes no bank, and the
timer queues keep sending their timeouts to ``check_timer_event``. The clear
cycle comes within 76 cycles after the flush. That bound covers up to 12
waiting headers (four in the waiting entry and four at the head of each group
queue) on one bank of one table, each of which can find a timeout and hold
its table for up to five cycles until the timeout leaves, behind the eight
timeouts that the timer queues can hold at the flush, and then the up to four
groups behind them (two in each queue).

An item that a framer shows from the flush cycle up to and including the
clear cycle waits behind the ready and is taken after the clear, because a
flit that arrives just after the flush can reach the checker within about 40
cycles. The framers evict nothing in that time, because the hold memory is
empty after the flush. A beat that the checker took before the flush can
therefore lose some or all of its headers without an eviction. The headers of
a dropped group are neither checked nor counted as unchecked. The headers of a
dropped entry were counted as unchecked when their beat was evicted. The
events collected for a flit that loses a group are discarded, and a flit whose
last group is applied reports its events as after any last group. Every header
that ``check_trig_txn`` shows up to and including the flush cycle is checked
in full and counted in the statistics, and its violations are reported as
"Gaps, overruns and doubt" states. A reset drops everything that the checker
holds, and the headers that ``check_trig_txn`` showed before it are the ones
that were applied.

Credits
~~~~~~~

For each direction d and class k the checker keeps the limit that the credit
updates of direction 1-d carried and the count of credits that direction d
has consumed, both modulo 2^16. A count exceeds a limit when
``(count - limit) mod 2^16`` lies between 1 and 32767.

The count has one of three bases:

.. list-table::
   :header-rows: 1

   * - Base
     - Meaning
   * - Exact
     - The count is the number of credits that d has consumed since the link
       started
   * - Lower
     - The count is a lower bound on that number
   * - None
     - The count is not known

After reset and after a flush every count has no base and no limit is known.
The first credit update of class k from direction 1-d gives the count a base.
When it is the first update of the class since reset, its limit equals
``CREDIT_POOL`` of d and k, and direction d has consumed no credit of the
class since reset, the count becomes exact at 0, because the far end has
granted nothing beyond its pool, which is the case when the link starts after
the reset. Otherwise the count becomes the limit minus the pool, a lower
bound, because the far end frees no more credits than it has received. After
a flush, a gap or an overrun the base is therefore always lower, because
credits consumed before it may still be outstanding. A transaction that finds
no base while a limit is known gives the count a lower base in the same way
before it adds its credits.

A credit update whose class field is 3 and which is not a NOP changes no
limit. Bits 27:16 of a credit update are not checked.

Each item applies as follows, in the common order.

.. list-table::
   :header-rows: 1

   * - Item
     - Effect
   * - Credit update of class k from direction 1-d
     - The limit of d and k becomes its value. A count without a base takes
       one as stated above
   * - Posted write, read or completion of direction d in class k
     - Its credits are added to the count of d and k (when the count has a
       base), and the check is decided on the count after the addition
   * - A beat or marker with the framer's ``gap`` flag (a gap marker or a
       framing error), or unchecked headers of an overrun, in direction d
     - Every count of d loses its base, and the limits of direction 1-d (those
       that d's updates carried) are forgotten
   * - Credit update of class 3 that is not a NOP
     - None

.. list-table::
   :header-rows: 1

   * - State after the addition
     - Outcome
   * - No base, or no limit known
     - Unverifiable
   * - Count exceeds the limit
     - Credit overflow
   * - Exact count within the limit
     - Pass
   * - Lower count within the limit
     - Unverifiable

A lower count keeps its base until the next reset or flush. It still finds
every overflow beyond the lower bound, and a legal link never shows a false
overflow, because the lower bound never exceeds the true count and the true
count never exceeds the limit.

Outstanding-read tables
~~~~~~~~~~~~~~~~~~~~~~~

Table T holds the outstanding reads of direction T. Each of its 256 tags is
free or holds a read, with the read's length, requester fold, flit sequence
and tick. Reads of direction T and completions of direction 1-T use table T.
The per-read data lies in four banks of 64 rows. Tag t uses bank ``t[1:0]``
and row ``t[7:2]``. Four consecutive tags lie in four banks and are served in
one cycle, and tags in steps of two use two banks. Tags in steps of four or a
multiple of four share one bank and are applied one a cycle.

The checker ages reads in ticks of order time. The tick period P is
``CPL_TICK.CYCLES`` rounded up to a power of two, at least 256 and at most
2^24, and the tick of order time t is ``floor(t / P)``, taken from bits 31:0
of t. ``CPL_TICK.CYCLES`` set to 0 stops aging, and no read then times out.
Change ``CPL_TICK``, ``CHECK_CTRL`` and ``CREDIT_POOL`` only while the link
is idle or just before a flush, because the checker applies items some tens
to hundreds of cycles after their order time, and a changed period is also
applied to the ticks of reads already in the table. A read that was applied at order time r is due at order time
``(floor(r / P) + 4) P``, so a read times out three to four periods after its
arrival, and a check at order time t finds it timed out when
``floor(t / P) - floor(r / P)`` is 4 or more.

.. list-table::
   :header-rows: 1

   * - Item at order time t
     - Entry of its tag
     - Outcome
   * - Read of direction T
     - Free, or a read that t finds timed out
     - The read is stored
   * - Read of direction T
     - A read that is not timed out
     - Tag reuse. The new read replaces the entry
   * - Completion of direction 1-T
     - A read that is not timed out
     - The completion is compared with the read and frees the entry. A
       different ``len_m1`` or requester fold is a length error
   * - Completion of direction 1-T
     - Free, or a read that t finds timed out
     - Unexpected completion

A timed-out read is reported as a completion timeout and its entry freed.
The sweep finds it when both watermarks have passed its due time, and a read
or completion of its tag that finds it first reports it in the same way. The
event is the same either way and leaves on ``check_timer_event``:
``EV_COMPLETION_TIMEOUT`` with the read's direction, its flit sequence, a
count of 1 and bits 31:0 of its due time in bits 31:0 of ``ts`` (bits 63:32
of ``ts`` are those of ``now`` when the event leaves). Each table is swept one
row of four tags a cycle, so a sweep of the table takes 64 cycles, and every
timed-out read is found within 65 cycles after the lower of the two
watermarks passes its due time, plus the cycles in which the sweep waits for
room in the timer queue. The sweep stays one more cycle on a row when
a read in the bank of one of its timed-out reads finds a timeout of its own
in the same cycle, because that read writes its data in the next.

Each tag keeps its tick modulo 8. A read or completion at order time t finds
the read timed out when ``(floor(t / P) - floor(r / P)) mod 8`` is 4 or more.
The sweep compares with the lower watermark w of two cycles before, which can
lie up to two ticks behind reads applied since, so it takes a read as timed
out when ``(floor(w / P) - floor(r / P)) mod 8`` is 4 or 5, and as not yet
due when it is 6 or 7. The tables are therefore exact while every item is
applied less than 512 cycles of order time after the lower watermark, and
while the sweep finds every timed-out read before the lower watermark passes
its due time by two periods. The 65 cycles of a sweep and its waits for room
in the timer queue must fit in that time. The timer port takes one timeout a
cycle for both tables, so at the shortest period of 256 cycles fewer than 400
reads of both tables may fall due within one period.

The timer queue keeps the tick of the due time modulo 256 and rebuilds bits
31:0 of the due time from the lower watermark as the event leaves, so ``ts``
is exact for an event that leaves less than 127 periods after its due time
(about 32,500 cycles at the shortest period).

A timeout is therefore reported about ``OrderLag`` plus up to 65 cycles plus
its wait on the timer port after its due time, and the tests measure
timeouts apart from the 64-cycle reporting requirement, which is about the
violations that a flit shows.

Gaps, overruns and doubt
~~~~~~~~~~~~~~~~~~~~~~~~

A gap marker in direction d, a framing error in d (beat 0 of a flit whose
``start`` does not match, which the framer shows with ``gap`` set), and the
unchecked headers of an overrun in d mean that transactions of d are missing.
Reads of d that the checker never saw make later completions of direction 1-d
look unexpected, and completions of d that it never saw leave reads of 1-d to
time out. Each such item is a cause at its order time c (the marker's, or that
of the beat with ``gap`` set or whose headers were left unchecked, also when
the item is evicted), and puts both tables in doubt for every check that comes
after it in the common order at an order time up to the end of tick
``floor(c / P) + 7``. A check of the other direction at order time c that
comes before the cause, because direction 0 wins the tie, is not in doubt.
The unchecked headers of a beat come after the headers of that beat that the
checker applied. A flush clears the tables and counts and is a cause for both
tables with every order time after it up to the end of tick
``floor(f / P) + 7``, where f is the cycle of the flush. The events of a flit
are reported, also when they leave after the flush, when beat 3 of the flit
left the framer's output before the flush cycle (taken by the checker or
evicted) and every header of the flit that the checker took was applied
before the flush cycle. A flit whose beat 3 holds no header is therefore
decided by the cycle in which the checker took that beat, and never by when
its group without headers is applied, because that cycle depends on the other
direction's watermark. The events collected for every other flit, and the
timeouts still in the timer queues at the clear cycle, are discarded, and
their violations stay counted in the statistics. A read that has timed out
but that neither the sweep nor an access has found when the flush comes is
cleared with its table and is neither reported nor counted. Reset is no
cause, because the link is taken to start after the reset. While aging is
stopped, P is 256 for doubt.

A tag reuse, unexpected completion or length error found in doubt, and a
completion timeout whose due time is in doubt, is counted as unverifiable and
not reported. A timeout is ordered before every item at its due time D. It is
in doubt when a cause at an order time c below D covers D
(``floor(D / P) <= floor(c / P) + 7``), and a cause at D itself leaves it
out. The timeout can then be decided as soon as the lower watermark or a
read or completion of its tag reaches D, because every cause that comes
later lies at D or after it. A read whose completion was lost in a gap is
due within four ticks of the gap, and a completion of a read lost in a gap
comes before the read is due on a legal link, so the doubt covers both. A
link with no gap, overrun or flush shows no unverifiable check once every
``CREDIT_POOL`` field is set to the far end's pool.

Overruns
~~~~~~~~

When ``frame_check_evict[d]`` is high, the beat at the framer's output leaves
at the end of the cycle. The checker takes one more group of the beat in that
cycle when its group queue has room, and every header of the beat that it has
not taken is unchecked. Headers already in the group queue are applied in the
common order as usual. The unchecked headers are a cause of doubt and take the
base of the counts of d, as a gap would, at the group order time of the
beat's next group, after the headers of the beat that were taken. The flit
that holds them reports one ``EV_CHECK_OVERRUN`` with the number of its
unchecked headers as the count, saturating at 255. A take and an eviction in
one cycle leave no header of the beat unchecked. The unchecked headers of an
evicted beat wait in one extra entry behind the group queue, and the
unchecked headers of further beats evicted before that entry is applied are
added to it. The last beat of a flit that is evicted without headers while
the queue is full also opens the entry, because the entry then ends its flit.
The headers of the entry are reported in one ``EV_CHECK_OVERRUN`` of the flit
of its first beat and are one cause at the group order time of that beat's
unchecked headers. A beat evicted in the cycle in which the entry is applied
opens a new entry. The queue also counts as full while the entry waits, so a
beat evicted then adds all its headers to the entry, even after the count has
saturated. The rebuilder releases without the ready only when it must make
room (see "Release and the framer's ready"), so which beats are evicted
depends on timing, and the checker's trigger port (``check_trig_txn``) shows
which headers were applied.

Events and statistics
~~~~~~~~~~~~~~~~~~~~~

The events of a flit are collected while its headers are applied and
reported after its last headers, one event per code with the number of
violations as its count, in the order ``EV_CHECK_OVERRUN``,
``EV_CREDIT_OVERFLOW``, ``EV_TAG_REUSE``, ``EV_UNEXPECTED_COMPLETION`` and
``EV_LENGTH_ERROR``. Every event carries the direction, sequence number and
arrival time of the flit that shows it. Completion timeouts leave on
``check_timer_event``, one per read. A timeout that finds the timer port
busy waits in a queue of four per table. The sweep of a table stays on its
row while the table's queue has no room for the row's timeouts. A table is
full while its queue holds a timeout, while a timeout is on its way to the
queue, and while the sweep's row holds one. A read or completion of a full
table waits, with every later read and completion of that table, until the
table is no longer full, because any access could find a timeout and the
checker learns that only after it has served the access. On a link whose
reads are answered no table is ever full. No timeout is therefore lost in
the checker, and each one leaves on ``check_timer_event``, later by one
cycle for each timeout queued ahead of it.

``CHECK_CTRL.CREDIT_EN`` and ``CHECK_CTRL.TAG_EN`` enable the credit and the
tag checks. A disabled check reports and counts nothing, and the counts and
tables behind it are kept up to date. Overruns are always reported.

The statistics count every violation, every unchecked header and every
unverifiable check, one per check, even when events are coalesced. A
completion timeout is counted when the checker finds it, so one that a flush
discards from the timer queue stays counted. A
credit check is counted for the direction of its transaction. A tag reuse,
unexpected completion and length error is counted for the direction of the
transaction that shows it, and a completion timeout for the direction of
the read.

A flit's events leave the checker one code per cycle, the first no earlier
than the fifth cycle after its last group is applied and within nine cycles
after it, plus one cycle for each event of earlier flits of its direction
that is still waiting. This holds also for a flit whose last group the
checker applies between a flush and its clear cycle (see "Applying the
headers"), so its events can leave before or after the clear cycle. On a
link without holds, a beat of direction d waits for the watermark of the other direction, which follows ``now`` minus
``OrderLag`` while that direction is idle, so a violation is reported within
``OrderLag`` plus about 16 cycles of the last lane beat of its flit.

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
     - Sequence number of that flit as the FEC decoder passed it on, or of
       the NAK, acknowledgement or gap named
   * - ``count``
     - Number of coalesced repeats, 1 to 255. For a gap event, the number of
       positions its decision declared (saturating at 255), and 1 for a
       realign gap
   * - ``ts``
     - Arrival time of the flit that shows it, or the cycle in which a timer
       expired or a gap was declared

The rebuilder issues one gap event for each decision that declares
positions, two cycles after the decision, and its ``ts`` is the cycle of the
decision (see "Stream rebuilding"). The ``ts`` of a gap marker on the stream
is the cycle in which the marker is shown.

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

The monitor keeps no copy of a flit as it arrived, so the ``seq`` of every
flit event, like every byte of a capture record, is taken after the FEC
decoder. For a miscorrected flit the wrong correction can change the link
header, and the reported sequence and the recorded header bytes then differ
from those on the wire.

The timestamp is one free-running 64-bit counter. It reads 0 in the first
cycle in which the synchronized reset is released and increments by one every
cycle after that. A flush does not change it.

Statistics counters take their increments straight from the units, so every
occurrence is counted even when events are coalesced or lost. Events go
through one merger that presents at most one event per cycle on
``lmon_host_event``, to the event log and to the interrupt logic. Each source
has a queue whose depth follows the rate at which it can report, as the table
below gives. In a queue that merges repeats, an event equal in code,
direction and sequence to the newest entry of its queue, arriving one to three
cycles after the event that opened that entry (within one flit time), adds its
count to that entry (saturating at 255) instead of taking a new one. The entry keeps the first event's
timestamp. An entry that has left the queue is never merged into. An entry
leaves at the clock edge at which the merger takes it, and an event that
arrives at that edge takes the room the entry frees instead of merging. An
event reaches ``lmon_host_event`` two cycles after its unit issues it when
every queue is empty, and repeats issued in consecutive cycles are then
presented as separate events. The merger serves the queues round robin, with
events shown by flits ahead of timer events. An event that finds its queue
full is counted in ``EVENT_LOST``, once whatever its count, and raises the
event-lost interrupt. No event is dropped without being counted.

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
repeats. The CRC checker, the tracker, the matchers and the framers present at
most one event per flit. The trigger presents one EV_TRIGGER each time it
fires, which ARM writes less than four cycles apart can repeat within one flit
time. These queues have no merge logic, so a repeat takes its own entry or is
counted in EVENT_LOST. These sources always present a count of 1, and their
queues keep no count.

A queue stores only the bits of an event's code and direction that its source
can vary, because the code table above fixes the rest for each source.

The queues of the aligners, the CRC checker, the tracker, the rebuilders, the
matchers and the trigger keep bits 15:0 of an event's ``ts``, and the other
queues keep bits 31:0. As the event leaves, the merger takes the missing upper
bits from the current time, one less when the kept bits of the current time
are below the stored ones. The timestamp on ``lmon_host_event`` is therefore
exact for an event that leaves less than 2^16 cycles after its ``ts`` from a
short queue, or 2^32 cycles (about 10 s) from the others. The units with
short queues must present an event less than 2^15 cycles after its ``ts``, and
every other unit less than 2^31 cycles, which leaves the other half of each
range for the wait in the merger.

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
``lmon_host_event``, unless its merger queue is full, and can match an event
comparator after a later ARM.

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
In a build with fewer rows, the row fields keep only the bits that the ring
needs (5:0 at 64 rows), the other bits read as 0, and record positions wrap at
the ring's size.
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
     - Link header bytes 0 to 5, as corrected by the FEC decoder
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
     - Aging tick of the outstanding-read tables, in cycles of order time.
       The period used is this value rounded up to a power of two, at least
       256. 0 stops aging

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
     - Enables the replay mismatch, unsent replay, NAK-with-no-replay and
       unsent acknowledgement checks

These fields also reach the units in the cycle after the write completes.
While a group is disabled, its checks set no interrupt bit.

.. list-table:: CREDIT_POOL_POSTED, CREDIT_POOL_NONPOSTED, CREDIT_POOL_COMPLETION
   :header-rows: 1
   :widths: 8 16 16 6 6 12 36

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x04C
     - CREDIT_POOL_POSTED
     - DIR0
     - 15:0
     - RW
     - 0x4000
     - Pool of posted credits that the far receiver of direction 0 grants
       when the link starts
   * -
     -
     - DIR1
     - 31:16
     - RW
     - 0x4000
     - The same for direction 1
   * - 0x050
     - CREDIT_POOL_NONPOSTED
     - DIR0
     - 15:0
     - RW
     - 0x4000
     - Pool of non-posted credits of direction 0
   * -
     -
     - DIR1
     - 31:16
     - RW
     - 0x4000
     - Pool of non-posted credits of direction 1
   * - 0x054
     - CREDIT_POOL_COMPLETION
     - DIR0
     - 15:0
     - RW
     - 0x4000
     - Pool of completion credits of direction 0
   * -
     -
     - DIR1
     - 31:16
     - RW
     - 0x4000
     - Pool of completion credits of direction 1

The pools set how the checker gives a credit count its base (see
"Credits"). A lower count trails the true count by up to the configured pool,
and the true count trails the limit by up to the far end's pool, so each
field must be at least the far end's pool and at most 32,768 minus it, or the
modular comparison can read a legal count as an overflow. With a pool above
the far end's, counts stay lower bounds and their checks within the limit
are unverifiable, but no false overflow is reported. The reset value 0x4000
suits every far end with a pool of up to 16,384 credits.

Status
~~~~~~

Each direction's alignment status occupies one byte. The mode fields hold the
width, reversal and rate sampled when the direction last acquired alignment.
They keep that mode after a loss of alignment, a flush or a write of 0 to
CTRL.ENABLE, and read 0 only until the first acquisition after reset.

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
     - A pulse of TRACK_ACK_UNSENT of either direction while
       CHECK_CTRL.SEQ_EN is 1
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
largest step). A snapshot or a clear sees a unit's pulse as an increment of
its live counter at the second clock edge after the pulse. Every counter
saturates: a counter at all ones stays there. The bits of a register above
its counter's width read as 0.

The flit counters are 48 bits wide. Counters that follow the traffic, such
as ordered-set beats, headers, corrected flits, acknowledgements and replays,
are wide enough not to saturate within half a second at the worst rate they
can see, so you never read a saturated traffic count if you snapshot and
clear the counters at least twice a second. A direction completes at most one
flit every eight cycles, which is 53.1 million flits a second at 425 MHz, and
no beat carries more than 16 transaction headers.

Counters of faults and violations are 16 bits wide and saturate at 65,535.
Such a count tells you how often the link failed since the last clear, and a
saturated one means that it failed at least that often. At the highest error
rate of the requirements' throughput target, one flit in 1,000 in error, an
uncorrectable-flit counter takes more than a second to saturate.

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
     - ALIGN_OS_BEAT, CRC_SYMBOLS, FRAME_HEADERS, CHECK_UNCHECKED
     - Up to 16 a cycle (FRAME_HEADERS). CHECK_UNCHECKED can add 62 in one
       cycle, but never counts more headers than are framed
     - 0.63 s
   * - 25
     - CRC_CORRECTED, TRACK_REPEAT, TRACK_ACK, TRACK_NAK_SELECTIVE,
       TRACK_NAK_GOBACK, REBUILD_DUPLICATE, MATCH_SELECTIVE, MATCH_GOBACK,
       MATCH_TIMEOUT
     - One a flit
     - 0.63 s
   * - 16
     - ALIGN_ACQUIRED, ALIGN_LOST, ALIGN_OVERFLOW, CRC_UNCORRECTABLE,
       CRC_MISCORRECTED, CRC_ERROR, TRACK_RESERVED, TRACK_ACK_UNSENT,
       REBUILD_WINDOW_DROP, REBUILD_GAP, REBUILD_LATE_REPLAY, MATCH_MISMATCH,
       MATCH_UNSENT, MATCH_NAK_NO_REPLAY, MATCH_NAK_UNSEEN, FRAME_ERROR and
       the CHECK counters other than CHECK_UNCHECKED, and EVENT_LOST
     - Up to 17 a cycle (EVENT_LOST)
     - 9 us

You never read a live counter. Writing 1 to CTRL.SNAPSHOT copies every live
counter, and the timestamp of the write's access phase, the cycle that ends
with the completing edge, into read-only shadows at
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
     - 31:0
     - RO
     - 0
     - Ordered-set beats
   * - 0x40C
     - ALIGN_ACQUIRED
     - COUNT
     - 15:0
     - RO
     - 0
     - Acquisitions of alignment
   * - 0x410
     - ALIGN_LOST
     - COUNT
     - 15:0
     - RO
     - 0
     - Losses of alignment
   * - 0x414
     - ALIGN_OVERFLOW
     - COUNT
     - 15:0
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
     - 15:0
     - RO
     - 0
     - Uncorrectable flits
   * - 0x430
     - CRC_MISCORRECTED
     - COUNT
     - 15:0
     - RO
     - 0
     - Miscorrected flits
   * - 0x434
     - CRC_ERROR
     - COUNT
     - 15:0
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
     - 15:0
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
     - 15:0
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
     - 15:0
     - RO
     - 0
     - Flits dropped beyond the window while a NAK was pending, and held
       flits discarded at a realign gap
   * - 0x480
     - REBUILD_GAP
     - COUNT
     - 15:0
     - RO
     - 0
     - Gap markers shown
   * - 0x484
     - REBUILD_LATE_REPLAY
     - COUNT
     - 15:0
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
     - 15:0
     - RO
     - 0
     - Replays whose content differs from the original
   * - 0x498
     - MATCH_UNSENT
     - COUNT
     - 15:0
     - RO
     - 0
     - Replays of a flit that was never sent
   * - 0x49C
     - MATCH_NAK_NO_REPLAY
     - COUNT
     - 15:0
     - RO
     - 0
     - NAKs whose no-replay timer expired
   * - 0x4A0
     - MATCH_NAK_UNSEEN
     - COUNT
     - 15:0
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
     - 15:0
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
     - 15:0
     - RO
     - 0
     - Credit overflows, up to 8 a cycle
   * - 0x4B4
     - CHECK_TAG_REUSE
     - COUNT
     - 15:0
     - RO
     - 0
     - Tag reuses, up to 8 a cycle
   * - 0x4B8
     - CHECK_UNEXPECTED
     - COUNT
     - 15:0
     - RO
     - 0
     - Unexpected completions, up to 8 a cycle
   * - 0x4BC
     - CHECK_LENGTH_ERROR
     - COUNT
     - 15:0
     - RO
     - 0
     - Length errors, up to 8 a cycle
   * - 0x4C0
     - CHECK_TIMEOUT
     - COUNT
     - 15:0
     - RO
     - 0
     - Completion timeouts
   * - 0x4C4
     - CHECK_UNVERIFIABLE
     - COUNT
     - 15:0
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
     - 15:0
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
``rst_n`` rises at which an APB access can complete. The transaction framers
release the synchronized reset through a stage of their own and leave reset
two cycles later than the other units (see "Transaction framer").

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
     - Both are queued in a fixed order, or coalesced by the rule above. The
       aligner at a ``sod`` beat inside a flit and the NAK timers of one
       direction issue the second event one cycle later instead, with the
       first event's ``ts`` (see "Alignment" and "Replay matching"). A
       rebuilder never has two (see "Stream rebuilding")
   * - Events of several sources in one cycle
     - Queued per source; the order between sources is free
   * - The write of an arriving beat and a release read of one bank
     - The write wins and the release waits a cycle. The stream order is
       unchanged
   * - The write of a flit's last row and a beat read of one bank
     - The read wins and the write waits, but never past the next flit's
       beat 3 and never past a read of that row
   * - A flush and groups of headers that the checker took but has not
       applied
     - Each group is applied or dropped before the checker clears, as
       "Applying the headers" states, and none is applied after

Reporting latency
-----------------

Every violation is reported within 64 cycles of the last lane beat of the flit
that shows it, with its sequence number and timestamp. The tests measure it
per event as the cycle in which the event appears on ``lmon_host_event``
minus the event's ``ts``, and print the maximum. ``EV_CHECK_OVERRUN`` reports
the monitor's own loss of checks and is not bound by the 64 cycles. Gap
events are issued two cycles after their decision, whatever the release is
doing, so they are bound by the 64 cycles like the other link events.

A flit held behind a missing flit cannot be checked in order until the replay
arrives. The release reads the metadata of the next flit while the beats of
the flit before it go out, so a run of k held flits drains at four cycles per
flit at best, and slower while arriving flits take the hold banks or the
checker takes dense beats. A stream-level violation in held flit k is
therefore reported about 37 + 4k cycles or more after the replay's last beat.
Flits of either direction that wait in the common order behind such a drain
are reported late by the same wait. No release rate within the area budget
meets 64 cycles for a full hold of 32 flits. These cases are measured from
each flit's last lane beat, and stand in the known-issues list with their
figures.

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
     - 20
     - 10
   * - Rebuilder tags (sequence positions the slot map and the decision
       pointer's map tell apart)
     - 128
     - 64
     - 32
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

The distances that "Stream rebuilding" and "Release and the framer's ready"
give at full size scale with these sizes. With W window positions, S hold
slots and T tags, the release goes without the ready from E+W-3 and with
three or fewer free slots, an owed gap more than T-S-W positions beyond E
waits for E (51 at full size, 36 reduced, 14 at the proof sizes), a flit T-S
or more positions ahead of E waits in the park queue (88, 44 and 22), and a
step of the scan passes at most T-S-W-1 positions (50, 35 and 13).

Design notes
------------

A few rules above differ from the first plan of the block. Each change was
made because a concrete case failed under the plan's rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - The hold window is 37 positions with 40 slots, and the window and
       duplicate tests are made at the verdict
     - With E to E+32, a full hold released after its replay advances E only
       after the release ends, about 14 cycles after the replay's verdict. New
       flit E+33 arrives before that, falls outside the window and is lost,
       although the far end never resends it. Testing at arrival also lets two
       back-to-back copies of one flit both bind a slot.
   * - The window, duplicate and late-replay tests are made against the
       decision pointer P, and the slot table's tags span 128 positions
     - E moves only when beat 3 of a flit is read, so it follows the framer's
       ready. Tested against E, one flit was stored, dropped as a window drop
       or counted as a late replay depending on the checker's pace, and the
       reference model could not predict which. P follows only arrivals,
       verdicts and acknowledgements. P runs ahead of E by at most the 40
       held flits and 51 owed gaps, so the held positions lie from E to
       E+127 and tags of 128 positions never alias, where the 64 of the
       first plan did. The slots still suffice with P up to 40 held flits
       ahead of E, because at most W+2 slots are ever busy, as "Release and
       the framer's ready" derives (the bound checker asserts the bound and
       that every beat 0 finds a free slot). A drain that read each flit's
       metadata again and lost cycles to the last-row write took 8 to 10
       cycles a flit while x4 arrivals came every 8, and in the reduced build
       with 10 slots a beat 0 found no free slot. The reduced build has 20
       slots, so that its bound of W+2 = 10 busy slots leaves slots to
       spare, as the 40 slots of the full size leave one, and the bank
       layout allows only 10, 20 or 40. The proofs keep 10 slots,
       because their stimulus sends a flit every four cycles, faster than any
       link, and may run out of slots in any case. The
       test of slots left at the decision of a flit beyond the window was
       dropped for the same reason, since it read the release's progress. A
       missing position takes the reason of the decision that passed it,
       because the reason in force when E reached it also followed the
       release. In synthesis of
       the rebuilder alone the pointer, its map and the step over the map take
       1,823 cells, and the rebuilder grows from 8,931 to 11,056 cells
       (``make synth SYNTH_TOP=blm_stream_rebuild SYNTH_HIERARCHY=in_place``).
   * - The scan steps E over a whole run of owed positions at once, up to 50
       positions a step
     - With one position a cycle, the owed positions between held flits took
       the release's free cycles. In the reduced build, with both directions
       at one beat a cycle, 0.8% of flits with two or three symbol errors
       ahead of the monitor and a far end 100 to 220 cycles away, E stepped
       through 12 overflow positions after a drain while the flits behind
       them waited and new flits kept arriving, and 11 of 20 slots were busy
       against the bound of 10. A step reads the next 49 positions of the
       decision pointer's map and stops at the first bound or claimed one, so
       every position it passes is owed and unclaimed, and the late-replay
       history marks them all as gapped in one write. The step length covers
       every run that a wait at a missing flit can leave in front of held
       flits. In synthesis of the rebuilder alone (``make synth
       SYNTH_TOP=blm_stream_rebuild SYNTH_HIERARCHY=in_place
       SDC=pnr/blm_unit.sdc``) this took the rebuilder from 14,936 to
       16,276 cells: 685 in the scanner, for the lookahead over the map and
       the limits of a step, and 599 in the rebuilder itself, for the
       history marks and the step of E.
   * - A gap event is issued for each decision, two cycles after it, and
       names the positions that the decision declared
     - One event per marker carried the cycle in which the marker was shown,
       which follows the release and the framer's ready, so a marker behind a
       drain reported a loss about 100 cycles after the acknowledgement that
       declared it. Keeping the declaration cycle of every position at which
       a run could start took a 46-entry queue of cycles per direction and a
       check of the held positions behind each decision, about 5,000 cells
       per rebuilder, and still missed a run started inside the positions of
       a decision that took no entry. An event per decision needs only the
       decision's own fields and the bound positions of its stretch, so its
       time is exact and it meets the 64 cycles of "Reporting latency". The
       event leaves from a register, because counting the held flits of the
       stretch in the cycle of the declaration made the event port the latest
       path and grew the decision pointer by about 1,600 cells. In synthesis
       of the rebuilder alone the rebuilder falls from 14,936 to 11,123 cells
       (``make synth SYNTH_TOP=blm_stream_rebuild SYNTH_HIERARCHY=in_place
       SDC=pnr/blm_unit.sdc``).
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
   * - A NAK's cover ends at a good first copy that shows bad flits since the
       highest sequence that were not new, one after a selective NAK and two
       after a go-back NAK, and a go-back NAK's cover also at a good replay
       ahead of N
     - The replay of P can be bad at the monitor and good at the far end,
       which then accepts later first copies and never resends them. Ending a
       selective NAK's cover at any bad flit also ended it at a first copy bad
       at the monitor alone while the far receiver still held, so the flits
       it then dropped beyond the window were stored behind overflow gaps.
       Ending a go-back NAK's cover only at a good replay ahead of P kept it
       after the train whenever P lay past the train's last good copy. At
       full size, with a far-end turnaround of about 420 cycles, a first copy
       bad at the monitor alone right after a train that was good throughout
       held P, and the 18 first copies that then arrived beyond the window
       were dropped, although the far receiver accepted them, and were later
       declared lost. A single bad flit that was not new cannot end a
       go-back NAK's cover, because the selective replay of N that often comes
       just before the train is one, and the far receiver drops the first
       copies sent before the train and needs the train again.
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
   * - Every group of headers has an order time of its own, ``ot - 3 + j``,
       raised to the group before it
     - With one order time for all groups of a beat, the other direction
       could pair only with the last group of the beat, and one-dword writes
       in both directions needed 10 checker cycles a flit time of 9.06 at some
       phases between the directions. With a time for each group, the groups
       of the two directions alternate and ``tb_txn_dense_writes`` leaves no
       header unchecked. The base starts three cycles below the item, so the
       last group of a flit never lies above its arrival time.
   * - The raise compares with the last group's time only until the
       direction's bound has passed it by three cycles
     - The checker compares bits 15:0 of order times, and a direction can be
       idle for longer than 2^15 cycles. No group after that point can be
       raised, so the stale time is dropped rather than compared.
   * - A group's credits come in its first cycle, a header whose bank is taken
       waits only for that bank, and the held headers of one group can wait
       in a waiting entry while its direction goes on
     - With random tags a bank conflict held the rest of its group and every
       group of both directions behind it. In ``tb_order_full_rate`` (15.25
       headers a flit in both directions, half of them reads and completions)
       the checker spent 33,437 of about 181,000 cycles on groups split by a
       bank, 66,373 on one direction alone, and left 107,706 and 98,924
       headers unchecked. Accesses to different banks never share a tag, and
       credits and causes do not use the banks, so only the accesses to one
       bank need the common order. With the waiting entry the same test
       spends 7,984 cycles on split groups, pairs the directions in 103,142
       cycles and leaves no header unchecked. A second entry, or an entry per
       direction, gained under 5% in a model of the same streams. The entry,
       the third source of every bank's access and the group order times take
       about 2,600 cells, and the checker alone synthesizes to 34,549 cells
       against 31,972 before.
   * - The unchecked headers of an evicted beat always wait in the entry
       behind the group queue
     - They take the time of the beat's next group. Carried with the group
       loaded in the same cycle, their cause came before groups of the other
       direction that lie between the two times.
   * - The watermark of a direction with nothing queued or shown does not fall
       below its last group, and the sweep also waits for the waiting entry
     - ``frame_check_bound`` minus 3 can lie below the last group of a beat
       with four groups, and the sweep's bound must never fall. A completion
       that waits for its bank must reach its read before the sweep can time
       that read out.
   * - Headers that wait for a bank at a flush make their tag checks before
       the checker clears, and the framers' items wait for the clear
     - Clearing the tables in the cycle after the flush dropped the tag checks
       of those headers after their credit checks were made, and no port
       showed which ones, so the reference model could not predict them.
   * - At a flush the checker applies the groups without headers and the
       entry of unchecked headers that its queues hold before it clears, and
       drops the rest of a flit that lost a group
     - Kept through the clear, such a group was applied among the first
       groups after it, in an order that the restarted watermarks no longer
       kept, and a group of one direction came after a later one of the
       other.
   * - The rebuilder releases without the framer's ready when three or fewer
       hold slots or window positions are left, or while a flit beyond the
       window waits
     - A release that waited for the ready kept holding until new flits fell
       outside its window and were declared lost, although the link had
       delivered them.
   * - The release reads the slot's metadata row before beat 0, on a port of
       its own, and reads the next flit's row while the flit before it goes
       out
     - The checker must not wait for a later beat of a flit before it takes
       the flit's first headers, because a stalled framer holds that beat
       back and the release would wait on itself. Keeping the arrival time of
       40 slots in flops would take 2,560 flops. The extra read needs no ready
       and shows nothing on the stream. The flit's status is taken from the
       same row, so the slot table no longer keeps a status bit per slot. In
       synthesis of the rebuilder alone the two changes together moved it
       from 6,876 to 6,929 cells. With the metadata read between flits, a
       drain took five cycles a flit. Reading it on a second port beside the
       beat read, into a second arrival time of 64 bits, brings a drain to
       four cycles a flit for about 320 cells (``make synth
       SYNTH_TOP=blm_stream_rebuild SYNTH_HIERARCHY=in_place``).
   * - The rebuilder's bound follows ``now`` minus ``OrderLag`` only while the
       rebuilder is idle, and otherwise holds until the stream passes it
     - The check mark it replaces bounded the arrival time of every stored
       flit, with the stored flits split into two epochs and a countdown per
       epoch, about 490 cells of the rebuilder. Order times are raised to the
       item before them, so a held flit's order time comes from the replay or
       marker that frees it, and only the items decided next need a bound.
       A busy rebuilder shows those items before any later one, so a held
       bound is never passed and no record per flit is needed. The order
       times, the three marker times, the bound and its counter of ``now``
       minus ``OrderLag`` took about 2,100 cells of the rebuilder at 64 bits,
       most of them in registers and comparisons, and are now 32 bits wide
       (see the note on order times of 32 bits). The bound is the floor
       while the rebuilder is idle and the last order time is below it, and
       otherwise the last order time of the cycle before, so it needs no
       comparison of its own.
   * - Gaps that a later ``ack`` adds while an earlier one is ahead of E take
       the earlier ``ack``'s base time
     - An exact base time for each ``ack`` would need a queue of acks and
       their times, because acks keep coming while a backlog drains. The
       earlier time can only order a gap sooner, never after a transaction of
       the flit that acknowledges it.
   * - The framer frames each item in the cycle in which it arrives and holds
       three items, behind a registered ready
     - The ready reaches the release one cycle after the framer decides it, and
       a beat read in that cycle reaches the framer one cycle later, so the
       framer keeps two places beyond the item at its output. The earlier
       framer took two cycles, held two items at full rate and needed four
       places (two stages and a skid of two beats) to keep the ready high.
       Framing in the arrival cycle holds one item at full rate, so three
       places keep the ready high while the checker takes every beat, and the
       release can drain a hold at one beat per cycle. The header chains of
       both halves and the selection by position then fit one cycle. The
       position after the beat is kept as the chain's exit and the slots that
       the beat passed, and their difference is formed in the next cycle,
       because the subtraction after the selection missed 425 MHz by 59 ps
       behind the rebuilder's bank selection in the in-place synthesis of the
       whole block. In synthesis of the framer alone (``make synth
       SYNTH_TOP=blm_txn_frame SYNTH_HIERARCHY=in_place``) the framer has
       210.8 ps of setup slack. That synthesis took 6,846 cells with four
       places and no order time, and takes 4,859 with three. The chains are
       a function of the framer rather than a module of their own, because
       the border of each chain held 28 buffers where its outputs repeat one
       another. Each place holds 639 bits
       (the beat's 16 dwords, the header mask, sequence number, arrival time,
       order time and flags), and the places with the selection of the head
       take about 3,200 of those cells.
   * - The outstanding-read table keeps each read's length and flit sequence
     - Every length code is legal, so a length error can only come from
       comparing a completion with its read, and each timeout must be reported
       with the sequence of the read's own flit.
   * - The per-tag data of the outstanding-read tables sits in eight
       64 x 28 SRAM macros, four per table by a fold of the tag's 2-bit
       fields, and keeps a 12-bit fold of the requester ID
     - Length (6 bits), flit sequence (10) and requester (16) of 512 reads
       take 16,384 bits, as flops or as SRAM. The block already holds
       54.125 KiB of SRAM and must stay under 56 KiB, which leaves 15,360
       bits. With the fold the tables take 14,336 bits, 55.875 KiB in all.
       The fold catches every requester that differs in one bit or only in
       bits 15:12, which the low 12 bits alone would miss.
   * - A tag's bank is ``t[1:0]``, not a fold of the tag's 2-bit fields
     - A fold spreads tags in steps of four over the banks, but runs of
       consecutive tags then collide. At full rate with random tags the fold
       reported violations up to 97 cycles after their flit's last beat, 60
       with ``t[1:0]``. The reporting requirement on a link without holds
       comes first, so tags in steps of four are applied one a cycle.
   * - A table holds all its reads and completions while a timeout is queued
       or on its way, and the sweep waits for room in the timer queue
     - A far end that stalls with many reads outstanding times them out four
       a row, faster than the timer port takes them, and the queue of four
       dropped the rest. The checker learns whether an access finds a
       timeout only after it has served the access, so every access of the
       table must wait while the queue could not take four more. The flag
       comes from the table's lookup late in the cycle, and it takes every
       bank of its table, as a reservation does. On a link whose reads are
       answered the queue stays empty.
   * - Completion timeouts are counted when they are found
     - Counting them as they left the timer port lost those that a flush
       discarded from the queue.
   * - The timer port rebuilds a due time from the bound's tick and a carry
       into its high bits
     - The due tick is kept modulo 256 in the queue. Rebuilding it with a
       32-bit add after the queue's read selection missed 425 MHz by 13 to
       46 ps in synthesis of the checker alone.
   * - Each tag keeps a 3-bit tick count, and the sweep reads one row of four
       tags a cycle
     - The sweep reaches every tag in 64 cycles, well within the four tick
       periods of at least 256 cycles each that the count leaves before it
       wraps. The third bit keeps the timeout at three to four periods, as
       before, for 256 flops per table.
   * - One unit keeps the spans of doubt, the bound's tick and the tick
       period for both outstanding-read tables, and ticks each access source
       once
     - Both tables take the same causes, bound and period, so each kept its
       own copy of the spans and of the shifters behind them, and each of the
       eight banks shifted the order time of its own access. The shared unit
       ticks the two applied groups and the waiting entry, and each bank
       selects one of the three ticks. A span retires after a sweep pass of
       both tables, which can only keep it longer. The timer port turns the
       due tick of the timeout that it takes into a time after its flop, with
       one shifter for both tables. In synthesis of the checker alone
       (``make synth SYNTH_TOP=blm_proto_check SYNTH_HIERARCHY=in_place``)
       each table went from 6,054 to about 5,130 cells. The shared unit takes
       about 710, because its shifters take only the steps of the tick
       period from 2^8 to 2^24.
   * - A credit check compares the credits of the group up to the header with
       the room left below the limit
     - The credits of one group stay below 512, so ``(count + credits -
       limit) mod 2^16`` lies between 1 and 32767 exactly when the room
       ``(limit - count) mod 2^16`` is below the credits or at least 32,769
       above them. Two 9-bit compares per header replace a 16-bit addition
       and comparison, the decision stage keeps the room instead of the count
       and the limit, and the seed of a count without a base is formed from
       the limit when it is needed instead of being kept. Each credit unit
       went from 1,867 to about 1,400 cells in the same synthesis.
   * - A table access carries the length, the row and the requester fold of
       its header, and the fold is formed before the bank accesses are
       selected
     - Synthesis keeps the logic behind every bit that crosses a module
       border, used or not. Each of the eight bank accesses selects its
       header from twelve places (four lanes of each applied group and of the
       waiting entry), the largest logic at the checker's own level.
       Selecting 24 bits instead of 32, and keeping the folded record in the
       waiting entry, took about 400 cells off that level.
   * - Each event of the checker keeps 16 bits of its time in its flop and
       takes bits 63:16 from ``now`` after it, with one borrow for both
       directions
     - An arrival stamp at the event port is far less than 2^16 cycles old,
       so bits 63:16 of its time are those of ``now``, or one less when the
       stamp lies above bits 15:0 of ``now``, in the cycle of the flop and in
       the next alike. Each report unit went from about 1,280 to about 1,060
       cells.
   * - The checker keeps bits 15:0 of every time
     - Every credit and tag decision compares times. With 32-bit times the
       checker took 66,564 cells in its first synthesis, and the comparisons
       were about a tenth of the gates. Sixteen bits cover 77 us, far beyond
       the longest hold.
   * - The checker applies both directions in one common order of order
       times, and decides every check at once
     - Deciding a check when its own direction reached it, and the apparent
       failures later when the other direction caught up, took watch records,
       early-completion queues, pending credit records and a history of
       limits, about 30,000 cells in all. Their outcomes depended on how many
       records fitted, so the reference model could not predict them, and
       flits with many reused tags or a limit raised during a hold were
       judged wrongly. In one order the checker needs no record, and a
       direction waits only behind older beats of the other direction.
   * - Order times come from the cycle of a flit's last lane beat, spread
       over the flit's four beats, and never decrease within a direction
     - With the arrival time of each beat, beat 0 of a flit at x1 and 8 Gb/s
       waited about 80 cycles for the rest of its flit, and the other
       direction's headers waited behind it. Raising each time to the one
       before it keeps the stream's own order, and a held flit takes the time
       of the replay that frees it.
   * - The rebuilder forms order times of 32 bits, and the last one follows
       ``now`` minus ``OrderLag`` while the rebuilder is idle
     - The checker compares 16 bits and the framer keeps 32, but the raise
       to the item before needs a comparison that stays right after any quiet
       period: a direction idle for more than 2^16 cycles showed its next
       beat as older than the last one when compared on 16 bits, and
       raising it to that time stalled the direction for tens of thousands
       of cycles. At the width of the timestamp the order times, the marker
       times, the bound and its counter took about 2,100 cells of each
       rebuilder. On 32 bits the last order time follows the bound's floor
       while the rebuilder is idle, which changes no order time, because
       every later item's base time is at least the floor, and a flit held
       for more than 2^30 cycles keeps the time of the item before it, so
       no comparison spans 2^31 cycles. ``tb_order_idle`` and
       ``tb_order_unaligned`` keep one direction quiet for 70,000 cycles,
       beyond 2^16, and no test can reach 2^31 cycles, so the rule is kept
       exact by construction and checked by the bound assertions, which
       compare in the same modular order. In synthesis of the rebuilder
       alone (``make synth SYNTH_TOP=blm_stream_rebuild
       SYNTH_HIERARCHY=in_place``) this took the rebuilder from 11,393 to
       10,141 cells. Taking the ``ack`` that the gap times follow from the
       scanner rather than from a copy of its register, and one lookup of
       the late history for the flit or the parked flit, which are never
       decided in one cycle, brought it to 9,963 cells: 1,634 in the
       rebuilder itself (2,575 before), 3,374 in the release with the
       banks (3,663), 1,998 in the slot table (2,007), 1,790 in the
       decision pointer (1,905), 515 in the scanner (585), 420 in the
       decision (427) and 232 in the arrival queue (231).
   * - Ticks are periods of order time of a power of two
     - The tick of any order time is then a slice of its bits, so a timeout
       is decided the same whether the sweep or a read or completion of the
       tag finds it first, and no divide is needed.
   * - A count without a base takes one from the limit minus ``CREDIT_POOL``
     - Credit updates carry limits only, so after a reset, flush, gap or
       overrun in mid-traffic the count restarts far from the true one.
       Starting it at zero made a legal write read as an overflow modulo
       2^16. The far end frees no more than it received, so the limit minus
       its pool never exceeds the true count.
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
   * - The queues of the CRC checker, tracker, matchers, framers and trigger
       have no merge logic
     - The merge logic of all 16 queues took about 1,300 of the merger's
       4,650 cells in synthesis of the merger alone. Leaving it out of these
       seven queues saved about 540 cells. The CRC checker, the tracker, the
       matchers and the framers present at most one event per flit, which the
       top level's bound checker asserts. The trigger repeats EV_TRIGGER
       within one flit time only when ARM is written less than four cycles
       apart. Each such repeat takes its own entry or is counted in
       EVENT_LOST, and the merger's bound checker checks it like any other
       push or loss. These sources always present a count of 1, which the
       checker also asserts, so their queues keep no count.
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
   * - Only the flit counters are 48 bits wide, traffic counters take the
       width of their worst rate, and fault and violation counters are 16 bits
     - A counter bit costs about three cells: a live flop, a shadow flop and
       its share of the read multiplexer. A shadow that keeps only the change
       since the snapshot would need as many bits as a copy, because the
       shadows must hold for as long as you wait before the next snapshot, so
       the copy stays and the widths shrink instead. The live counters other
       than EVENT_LOST keep their high parts in one ring per width and step,
       which takes the carries of narrow local low parts one counter a cycle,
       and the snapshot copies the rings, the low parts and the pending
       carries. A low part of five to seven bits that steps by one counts
       along a shift register sequence, which a table turns back into a count
       when it is read. A carry that finds its high part at all ones stays
       pending, and that pair reads as a saturated counter, so no counter
       keeps a saturation flag. Sizing the fault and violation counters for
       half a second at one a cycle gave them 25 to 32 bits, although software
       reads and clears them and only needs to know how often the link failed.
       At 16 bits the counter bank went from 10,661 to 9,413 cells in the
       in-place synthesis of the whole block
       (``make synth SYNTH_HIERARCHY=in_place``). Each counter also keeps a
       low part, its carry and its share of the ring's selection, about 40
       cells whatever its width, so narrower counters save less than the bit
       count suggests.
   * - The checker takes groups of headers into a queue of two per direction
       and applies them from there
     - The framer stalls on ``check_frame_take``. Deciding the take from the
       order comparisons and the bank conflicts of both directions made that
       path too long for 425 MHz, so the take depends only on the held beat
       and the queue count. An eviction therefore leaves unchecked only the
       headers that the queue could not take.
   * - Unchecked headers of beats evicted behind a full group queue are added
       into one entry
     - Each evicted beat would otherwise need a queue entry of its own while
       the checker waits for the other direction. The merged entry keeps the
       first beat's order time, so the doubt starts no later than it should.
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
