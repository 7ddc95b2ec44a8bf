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
  it is still in its pipeline. A replayed copy that is still in the pipeline
  when the acknowledgement arrives is not waited for. The flit is then
  declared lost and the copy counted as a late replay.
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

The partial flit is discarded. Whole flits already in the gearbox continue to
the decoder. A ``sod`` beat that causes the loss acquires again at once. An
ordered-set beat that causes it lets the next data beat acquire. A lane-width
downshift therefore appears as a loss at the mode change, ordered sets during
retraining, and acquisition at the first data beat in the new width.

A loss of alignment does not clear the direction's sequence state. Only an
outage longer than ``RESEED_CFG.CYCLES`` cycles (reset value 2,048, which is
256 flits at the fastest rate) makes it unknown, as described under
"Sequence tracking".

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

The tracker keeps, per direction, whether the sequence state is known, the
highest sequence number seen in a good payload flit, and the number of bad
flits since that flit. Sequence arithmetic is modulo 1,024. Sequence S is
ahead of R when ``(S - R) mod 1024`` is between 1 and 511, and behind R
when it is between 512 and 1023. S is not behind R when the difference is
below 512, which includes S equal to R.

.. list-table::
   :header-rows: 1

   * - Flit
     - Class
     - Action
   * - Bad verdict
     - bad
     - Bad-flit count increments
   * - Good, reserved type or NAK kind
     - reserved
     - ``EV_FLIT_RESERVED``, fields ignored
   * - Good idle
     - idle
     - ``ack`` and ``nak`` routed to the opposite direction
   * - Good payload, state unknown, ``replay`` clear
     - new, seed
     - Highest set, state known, ``ack`` routed
   * - Good payload, state unknown, ``replay`` set
     - repeat
     - ``ack`` routed. An old copy never seeds the state, because after a long
       outage the transmitter's replay timer may resend flits the rebuilder
       delivered long ago
   * - Good payload, ``seq`` ahead of highest, ``replay`` clear
     - new
     - Highest set, bad count cleared, ``ack`` routed
   * - Good payload, ``seq`` ahead of highest by d, ``replay`` set
     - new
     - Highest set, bad count lowered by d (not below 0), ``ack`` routed.
       A replay of a flit that was bad at the monitor fills only the
       sequence numbers it passes
   * - Good payload, otherwise
     - repeat
     - ``ack`` routed

The state becomes unknown after reset, after a flush, and when the direction
has been unaligned for more than ``RESEED_CFG.CYCLES`` consecutive cycles
(at least 64, so that every flit of the old state has left the pipeline and
its realign gap has been shown before the state can be lost again). A
shorter outage keeps it, so replays of flits delivered before the outage are
recognized as duplicates and dropped.

An acknowledgement names the opposite direction's flits. When that direction's
state is known and ``ack`` is ahead of its highest sequence by more than its
bad-flit count, the flit acknowledges a flit that was never sent, and
``EV_ACK_UNSENT`` is reported with the direction of the flit that carries the
acknowledgement and the ``ack`` value as its sequence. The acknowledgement,
NAK and unsent-acknowledgement counters also count under the direction of the
carrying flit.

A direction that loses alignment may miss any number of flits, which the
bad-flit count cannot show. From the loss of alignment until its next good
payload flit whose last lane beat came after the loss, acknowledgements of
that direction's flits are not checked for this rule. A flit that was already
whole in the gearbox at the loss does not end the exemption.

Replay matching
---------------

Each direction has a 256-entry table indexed by sequence bits 7 to 0 that
holds the content signature and sequence bits 9 and 8 of the last good
payload flit with that index. A good payload flit is a replay when its
``replay`` flag is set, or when the tracker does not class it as new and its
sequence number is already recorded. A new flit whose three predecessors with
the same index were all bad can find an entry from 1,024 flits earlier, so the
tracker's class decides. A replay
whose sequence is ahead of the highest sequence by more than the bad-flit
count is a replay of a flit never sent (``EV_REPLAY_UNSENT``). When the
original was seen good, the replay's signature must equal the stored one, or
``EV_REPLAY_MISMATCH`` is reported.

The far end's NAKs of a direction arrive in the opposite direction and are
matched as follows.

* A selective NAK for N is pending until its replay arrives, until the far
  end's ``ack`` is no longer behind N, or until a go-back NAK supersedes it.
  The replay of N is classified selective and paired with it. At most one
  selective NAK is pending per direction.
* A go-back NAK for N opens a record that pairs every replay at or after N
  with this NAK and classifies it go-back. The first such replay, or an
  ``ack`` that is no longer behind N, marks the NAK answered and stops its
  no-replay timer, but the record stays open. The first good new flit (replay
  flag clear) after the NAK is answered closes the record, because a
  transmitter sends new flits only after its replay train.
* A second go-back NAK that arrives while a record is open keeps the older
  start and moves only the latest NAKed sequence. Replacing the start would
  lose the older train when the second NAK reaches the monitor before the
  transmitter has begun the first.
* A go-back NAK for N that arrives while a selective NAK for N is pending
  leaves the selective NAK pending, and the first copy of N pairs with it. The
  selective replay is usually still on its way, and superseding it would pair
  that copy with the wrong kind of NAK. A go-back NAK can never name a
  sequence before a pending selective NAK, because both name ``ack + 1`` and
  the ``ack`` never moves backwards.
* A replay that no pending NAK covers is a timeout replay. Consecutive timeout
  replays in ascending order, up to the next flit that is not a replay, pair
  with one timeout, identified by the arrival time of the first of them.
* When the direction that carries the NAKs has not been seen for more than
  256 flit times, the pending NAKs of the other direction are retired as
  answered but unseen, because their acknowledgements may have passed
  unseen.
* Every NAK starts a no-replay timer of ``NAK_TIMEOUT`` cycles. The first
  replay paired with the NAK, or an ``ack`` that is no longer behind N, stops
  it. A NAK retired by the ``ack`` without a replay seen good at the monitor
  is counted as answered but unseen, not reported. A timer that expires
  reports ``EV_NAK_NO_REPLAY`` with N as its sequence.

The table is a single-port SRAM read at beat 0 and written at the decision.
When a read and a write-back fall in one cycle the read wins, the write waits
in a one-entry buffer, and the buffer is forwarded to a younger flit whose
header has the same index, so two back-to-back copies of one flit are
classified as if the table were updated in arrival order.

Each replay produces one record on ``lmon_host_replay`` with its sequence,
class, whether its content matched, the NAK's sequence and the NAK's or the
timeout's arrival time. The matcher classifies and pairs only. It never
decides what the rebuilder stores.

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
   * - First good payload flit after an outage made the state unknown
     - One realign gap, held flits discarded, E set to its ``seq``, store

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

While a direction's sequence state is unknown, the far end's acknowledgements
of that direction are ignored, so no gap is declared for flits the monitor did
not see during a long outage. The realign gap covers them instead.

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
Beats of one flit may be spaced by idle cycles while a hold bank is written.
When a realign gap is declared while a flit is being released, that flit is
still delivered and the marker names the position after it.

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
       unknown after an outage)
   * - ``status``
     - Flit status, clean or corrected, on every beat
   * - ``ts``
     - Arrival time of the flit (the cycle of its last lane beat) on beat 3
       and zero on beats 0 to 2, or the time a gap marker is shown
   * - ``data``
     - Flit bytes, byte j of beat b at ``[8j +: 8]`` for flit byte 64b+j.
       Zero for a gap marker

In the rebuilt stream, bytes 242 to 249 carry the arrival time, most
significant byte first, byte 250 carries the status in bits 2:0, and bytes
251 to 255 are zero, in place of the CRC and FEC bytes. No other byte of a
delivered flit differs from what its transmitter sent.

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

The framer of a direction locates every header of a 64-byte beat in the cycle
it receives the beat. At each flit boundary its position is compared with the
flit's ``start``. A mismatch is ``EV_FRAMING_ERROR``. After a gap or a
mismatch the framer resynchronizes at the next flit's ``start``, and the
transactions it skipped are counted as unchecked.

Protocol checker
----------------

The checker accepts up to eight transaction headers per cycle per direction,
which covers the densest legal traffic (59 one-dword reads in one flit) at
full rate, so legal traffic is never left unchecked. Headers are queued per
direction. Release of held flits pauses while a queue is nearly full, unless
three or fewer hold slots are free, and headers that still do not fit are counted as unchecked and reported as one
``EV_CHECK_OVERRUN`` per flit.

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
     - A completion's length differs from its read's, or its requester ID
       differs
     - ``EV_LENGTH_ERROR``
   * - Completion timeout
     - A read has no completion within four periods of ``CPL_TICK``
     - ``EV_COMPLETION_TIMEOUT``, one per read, with the read's flit sequence

The outstanding-read table of a direction holds, per tag, a valid bit, a
two-bit age, the read's length and the sequence number of the flit that
carried it. A programmable tick ages outstanding entries, and a read whose age
reaches 3 and then sees another tick has timed out, so a read times out
between three and four periods of ``CPL_TICK`` after it was seen. Timed-out reads are reported one
per cycle, each with its own sequence number.

The two directions reach the checker with different delays, because one may be
holding flits for a replay. Each transaction carries its flit's arrival time,
and each direction publishes a delivered watermark, the arrival time of its
oldest flit not yet checked. A check that the state already known satisfies
passes at once. Credit limits only grow, so a transaction within the latest
known limit passes without waiting. Only an apparent failure whose outcome
depends on the other direction waits, in a small parked queue per direction,
until the other direction's watermark passes the transaction's arrival time.
Headers behind a parked check are not blocked, and neither is the watermark.
A parked queue that is full makes the new apparent failure unverifiable.

A credit check uses the limit in force at the transaction's arrival time,
taken from a short history of the other direction's limits per class. Where
the history does not reach back far enough the check is unverifiable. After a
gap in a direction, checks that depend on its missing transactions are
unverifiable: its credit counts are lower bounds until the next credit update
of the other direction that the rebuilt stream shows after the gap, and
completions without an outstanding read are unverifiable until one completion
timeout period after the gap. Unverifiable checks are counted, not reported.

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
has a queue of four entries. An event equal in code, direction and sequence
to the newest entry of its queue, arriving one to three cycles after the event
that opened that entry (within one flit time), adds its count to that entry
(saturating at 255) instead of taking a new one. The entry keeps the first
event's timestamp. An event reaches ``lmon_host_event`` two cycles after its
unit issues it when its queue is empty. The merger serves the queues round robin,
with events shown by flits ahead of timer events. An event that finds its
queue full is counted in ``EVENT_LOST`` and raises the event-lost interrupt.
No event is dropped without being counted.

Trigger and filter
------------------

The trigger has eight comparators. Each selects a source (flit record,
transaction or event), a direction (0, 1 or either), a field, a 32-bit value
and a 32-bit mask, and matches in a cycle when any item of its source in that
cycle has ``(field & mask) == (value & mask)``. In one cycle a source presents
at most one flit record, eight transactions per direction and one event.

The sequencer has four states. Each state has a condition, an occurrence
count, a next state and a fire flag. The condition selects a set of
comparators and whether all or any of them must match. It is evaluated once
per cycle on the comparators' match bits, so two comparators ANDed in one
condition may match on two different items of the same cycle, and one cycle
adds at most one occurrence however many items match. When the occurrences
reach the count, the sequencer moves to the next state and clears the count.
A state with the fire flag fires the trigger instead: ``lmon_host_trigger``
pulses, ``EV_TRIGGER`` is logged and the capture ring starts its post-trigger
count. The sequencer then stays idle until it is armed again.

The filter selects which observed flits are recorded, by direction and by
class (good new, duplicate, replay, bad), and whether a record is header-only
or full.

Capture ring
------------

The ring holds 512 rows of 64 bytes. A header-only record is 32 bytes, half a
row: the 6 header bytes, the status, replay class and direction, the content
signature and the arrival time. A full record is four rows holding the whole
flit, with the record's metadata in bytes 242 to 255. Records are taken after
the matcher, so they show bad flits, duplicates and their classification.

Arming the ring starts recording. It keeps at least the configured
pre-trigger depth of rows before the trigger, records the configured number of
post-trigger rows after it, then stops, and latches the row of the trigger
record. Software reads the ring through a 64-byte window only while capture
is stopped. A window read while capture is armed returns zero with
``pslverr`` high.

Registers
---------

The register file is an APB4 completer with 32-bit data and a 12-bit byte
address, so the map spans 4 KiB. Every register is one aligned 32-bit word.
Transfers complete with zero wait states: once the block is out of reset,
``pready`` is high in every access phase. The register file holds the link
configuration, the alignment status, the interrupt registers, a 16-entry log
of merged events and the shadow copies of the statistics counters.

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
     - RSVD_CHECK
     - Reserved for the matcher and checker configuration (``NAK_TIMEOUT``,
       ``CPL_TICK``, ``CHECK_CTRL``)
   * - 0x100
     - 0x100
     - RSVD_TRIGGER
     - Reserved for the trigger comparators, sequencer states and filter
   * - 0x200
     - 0x100
     - RSVD_CAPTURE
     - Reserved for the capture configuration and status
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
     - RSVD_WINDOW
     - Reserved for the capture window
   * - 0x800
     - 0x800
     - RSVD_UPPER
     - Reserved

Inside STATS_DIR0 and STATS_DIR1, offsets 0x88 to 0xFF are reserved for the
counters of the matcher, framer and checker. Inside STATS_GLOBAL, offsets from
0x0C are reserved.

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
     - Cycles a direction may stay unaligned before its sequence state
       becomes unknown. Values below 64 are not supported

The configuration fields reach the units in the cycle after the write
completes.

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
pulse sets its bit at the second clock edge after the pulse. The two event
causes set their bits at the clock edge at which the merged event is logged or
found lost.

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
     - 7:0
     - RW
     - 0
     - One enable per IRQ_STATUS bit, in the same positions

Bits 31:8 of both registers are reserved for the interrupts of later units and
read as 0.

Event log
~~~~~~~~~

Every event that leaves the merger on ``lmon_host_event`` is also written into
the event log, a FIFO of 16 entries, at the end of the cycle in which it is
presented. You read the oldest entry through EVLOG_EVENT, EVLOG_TS_LO and
EVLOG_TS_HI in any order, because the entry does not change until you remove
it with a write to EVLOG_POP. Reading an empty log returns 0. A pop of an
empty log does nothing.

When the log holds 16 entries, a new event is counted in EVENT_LOST and sets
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
     - 4:0
     - RO
     - 0
     - Entries in the log, 0 to 16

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
cycle, and the symbols counter adds 0 to 3 at a time. A unit's pulse is
registered once on entry, so it reaches its live counter at the second clock
edge after the pulse. The flit counters are 48 bits wide and the others 32
bits. Every counter saturates: a counter at all ones stays there.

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
     - 31:0
     - RO
     - 0
     - Ordered-set beats
   * - 0x40C
     - ALIGN_ACQUIRED
     - COUNT
     - 31:0
     - RO
     - 0
     - Acquisitions of alignment
   * - 0x410
     - ALIGN_LOST
     - COUNT
     - 31:0
     - RO
     - 0
     - Losses of alignment
   * - 0x414
     - ALIGN_OVERFLOW
     - COUNT
     - 31:0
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
     - 31:0
     - RO
     - 0
     - Corrected flits
   * - 0x42C
     - CRC_UNCORRECTABLE
     - COUNT
     - 31:0
     - RO
     - 0
     - Uncorrectable flits
   * - 0x430
     - CRC_MISCORRECTED
     - COUNT
     - 31:0
     - RO
     - 0
     - Miscorrected flits
   * - 0x434
     - CRC_ERROR
     - COUNT
     - 31:0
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
     - 31:0
     - RO
     - 0
     - Repeated payload flits
   * - 0x454
     - TRACK_RESERVED
     - COUNT
     - 31:0
     - RO
     - 0
     - Good flits with a reserved type or NAK kind
   * - 0x458
     - TRACK_ACK
     - COUNT
     - 31:0
     - RO
     - 0
     - Acknowledgements routed to the opposite direction
   * - 0x45C
     - TRACK_NAK_SELECTIVE
     - COUNT
     - 31:0
     - RO
     - 0
     - Selective NAKs
   * - 0x460
     - TRACK_NAK_GOBACK
     - COUNT
     - 31:0
     - RO
     - 0
     - Go-back NAKs
   * - 0x464
     - TRACK_ACK_UNSENT
     - COUNT
     - 31:0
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
     - 31:0
     - RO
     - 0
     - Duplicates dropped
   * - 0x47C
     - REBUILD_WINDOW_DROP
     - COUNT
     - 31:0
     - RO
     - 0
     - Flits dropped beyond the window while a NAK was pending, and held
       flits discarded at a realign gap
   * - 0x480
     - REBUILD_GAP
     - COUNT
     - 31:0
     - RO
     - 0
     - Gaps declared
   * - 0x484
     - REBUILD_LATE_REPLAY
     - COUNT
     - 31:0
     - RO
     - 0
     - Late replays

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

Registers of the units still to be built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay matcher, the framers, the checker, the trigger and the capture ring
take the reserved blocks above. Their registers are fixed below so that the
units can be built against them. Until a unit is built, its block stays
reserved (an access gives ``pslverr``), and its registers are not in the C
header. All fields reset to the value given, and unlisted bits read as 0.

.. list-table:: Planned registers
   :header-rows: 1
   :widths: 10 18 44 8 20

   * - Offset
     - Name
     - Fields (bits)
     - Access
     - Reset
   * - 0x040
     - NAK_TIMEOUT
     - CYCLES (23:0), the no-replay timer of a NAK
     - RW
     - 0x004000
   * - 0x044
     - CPL_TICK
     - CYCLES (23:0), the aging tick of the outstanding-read tables
     - RW
     - 0x001000
   * - 0x048
     - CHECK_CTRL
     - CREDIT_EN (0), TAG_EN (1), SEQ_EN (2), enables of the check groups
     - RW
     - 0x7
   * - 0x100
     - TRIG_CTRL
     - ARM (0), DISARM (1)
     - W1P
     - 0
   * - 0x104
     - TRIG_STATUS
     - STATE (1:0), ARMED (2), FIRED (3)
     - RO
     - 0
   * - 0x110 + 16k
     - CMP_SEL_k (k = 0 to 7)
     - SOURCE (1:0): 0 flit record, 1 transaction, 2 event. DIR (3:2): 0
       direction 0, 1 direction 1, 2 either. FIELD (7:4), from the field
       table below
     - RW
     - 0
   * - 0x114 + 16k
     - CMP_VALUE_k
     - VALUE (31:0)
     - RW
     - 0
   * - 0x118 + 16k
     - CMP_MASK_k
     - MASK (31:0)
     - RW
     - 0
   * - 0x190 + 8s
     - STATE_COND_s (s = 0 to 3)
     - COMPARATORS (7:0), ALL (8): 1 all selected comparators, 0 any of them.
       NEXT (11:10). FIRE (12)
     - RW
     - 0
   * - 0x194 + 8s
     - STATE_COUNT_s
     - COUNT (15:0), occurrences before the state is left (0 acts as 1)
     - RW
     - 0
   * - 0x1B0
     - FILTER
     - DIR0 (0), DIR1 (1), GOOD_NEW (2), DUPLICATE (3), REPLAY (4), BAD (5),
       FULL (8): 1 full records, 0 header-only records
     - RW
     - 0x3F
   * - 0x200
     - CAP_CTRL
     - ARM (0), STOP (1)
     - W1P
     - 0
   * - 0x204
     - CAP_STATUS
     - ARMED (0), TRIGGERED (1), STOPPED (2), WRITE_ROW (24:16)
     - RO
     - 0
   * - 0x208
     - CAP_PRE
     - ROWS (9:0), pre-trigger depth
     - RW
     - 0x100
   * - 0x20C
     - CAP_POST
     - ROWS (9:0), post-trigger count
     - RW
     - 0x0FF
   * - 0x210
     - CAP_TRIGGER_ROW
     - ROW (8:0), row of the trigger record
     - RO
     - 0
   * - 0x214
     - CAP_WINDOW_ROW
     - ROW (8:0), ring row shown in the window
     - RW
     - 0
   * - 0x700 + 4w
     - CAP_WINDOW_w (w = 0 to 15)
     - DATA (31:0), bytes 4w to 4w+3 of the selected row, byte 4w in bits
       7:0. Returns 0 with ``pslverr`` while capture is armed
     - RO
     - 0

.. list-table:: Comparator fields
   :header-rows: 1

   * - Source
     - FIELD codes
   * - Flit record
     - 0 ``ftype``, 1 ``seq``, 2 ``ack``, 3 ``nak``, 4 ``replay``, 5 status,
       6 replay class, 7 ``start``
   * - Transaction
     - 0 ``ttype``, 1 ``len_m1``, 2 ``tag``, 3 ``requester``, 4 the whole
       header dword
   * - Event
     - 0 ``code``, 1 ``seq``, 2 ``count``

The statistics blocks of both directions will take these counters at offsets
0x88 onwards, in this order, each 32 bits: selective, go-back and timeout
replays, replay content mismatches, replays of unsent flits, NAKs with no
replay, NAKs answered but unseen, transaction headers framed, framing errors,
unchecked headers, credit overflows, tag reuses, unexpected completions,
length errors, completion timeouts and unverifiable checks. IRQ_STATUS and
IRQ_ENABLE will take four more bits: trigger fired (8), capture stopped (9),
sequence violation (10) and protocol violation (11).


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
arrives. A run of k held flits drains at four cycles per flit, so a
stream-level violation in held flit k is reported up to about 37 + 4k cycles
after the replay's last beat. No release rate within the area budget meets 64
cycles for a full hold of 32 flits. This case is measured separately from the
replay's last beat, and stands in the known-issues list with its figure.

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
       reseeds
     - After a short loss, the transmitter replays from its oldest
       unacknowledged flit. Reseeding at that flit would deliver the flits
       between it and E a second time, and the checker would see their
       transactions twice.
   * - A go-back NAK pairs with every replay in its range, up to the highest
       sequence sent when it arrived
     - Retiring it at the first replay, or at the far end's ACK, classifies the
       rest of the go-back replay as timeout replays paired with a timeout
       that never happened.
   * - The checker takes eight headers per cycle per direction
     - One-dword posted writes carry 29.5 headers per flit, and one-dword
       reads 59. Two headers per cycle leave 11 headers of every flit
       unchecked at full rate, and a single dense flit overruns a 32-entry
       queue.
   * - The outstanding-read table keeps each read's length and flit sequence
     - Every length code is legal, so a length error can only come from
       comparing a completion with its read, and each timeout must be reported
       with the sequence of the read's own flit.
   * - Checks that the known state already satisfies pass at once, and only
       apparent failures wait for the other direction's watermark
     - When both directions hold flits for a replay, each waits for the
       other's watermark and neither moves. Credit limits only grow, so a
       transaction within the latest known limit can pass at once.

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
