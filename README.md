# Basinet-LMON

Basinet-LMON is a passive monitor for both directions of a four-lane
flit-mode link, built to sit on the digital side of a retimer's receivers. It
unstripes each direction's lanes into 256-byte flits, checks them through one
FEC decoder and one CRC-64 checker that both directions share, tracks the
link's sequence numbers, acknowledgements and NAKs, matches every replay with
the NAK or timeout that caused it, and rebuilds each direction's flit stream
in sequence order across selective and go-back replays. A framer and a
protocol checker follow the transactions in the rebuilt streams, and a
trigger decides what a 32 KiB capture ring keeps. Software reads its status,
statistics, events and captures over APB4. The block never drives anything
back into the link.

The specification is `doc/interface.rst`. The design review table is
`doc/design_review.rst`, the test plan is `doc/test_plan.rst`, and the
protocol model behind the replay rules is described in
`doc/replay_model.rst`.

## Block diagram

```
 pcs dir 0 --> lane aligner 0 --+                                  +--> replay matcher 0 --> stream rebuilder 0 --> framer 0 --+
                                +--> FEC decoder --> CRC checker --> link tracker                                                +--> protocol checker
 pcs dir 1 --> lane aligner 1 --+   (shared, one flit per 4 cycles)  +--> replay matcher 1 --> stream rebuilder 1 --> framer 1 --+
                                          |                               |        |                                              |
                                          +---> capture ring (32 KiB) <---+        +--> trigger sequencer and filter <-----------+
                                          +----------- statistics and events ----------> event merger --> event port
                                  APB4 register file: control, status, counters, snapshot, interrupts, event log, unit register blocks
```

## Features

Every unit of the block is built and wired in:

- x1, x2 and x4 lane widths, lane reversal and the three lane rates, with
  ordered-set removal, alignment on a start-of-data marker or after any
  ordered set, confirmation by two good flits and loss-of-alignment detection.
- A two-flit gearbox per direction into 64-byte beats, with clock-gated rows.
- One FEC decoder for both directions: round-robin arbitration per flit,
  syndromes of the three interleaves over four beats and correction of one
  symbol per interleave.
- A 512-bit-per-cycle CRC-64 checker with five flit status codes, which keeps
  miscorrections apart from uncorrectable flits, and the content signature.
- Per-direction sequence tracking with outages counted in data beats, a lost
  state placed again from the far end's acknowledgement, and routing of
  acknowledgements and NAKs to the opposite direction.
- A replay matcher per direction with a 256-entry SRAM table: selective,
  go-back and timeout classification, pairing of every replay with one NAK or
  timeout, content comparison, replays of unsent flits and NAKs with no
  replay, one record per replay on the replay port.
- Per-direction stream rebuilding with a 37-position hold window in 40 SRAM
  slots, duplicate drop, gap markers with their reason, and a wait for a
  replayed copy still in the pipeline. Window, duplicate and late-replay
  decisions are made against a decision pointer that follows arrivals and
  acknowledgements, never the pace of the release. The hold memory is also the
  checker's queue: the release reads the next flit's arrival time while the
  beats before it go out, and sends each beat only on the framer's ready,
  unless it must make room, so that at most the window positions plus two
  slots are ever busy. Every beat and marker carries an order time, and
  the rebuilder publishes a lower bound on the order times it can still show.
  Each decision that declares missing positions issues one gap event with
  the decision's cycle, the first position it declares and the number of
  positions it declares, held flits left out, and a good copy of a position
  that is owed a gap is dropped as a late replay.
- A transaction framer per direction that locates every header of a 64-byte
  beat in the cycle it arrives, resynchronizes on the link header's start,
  and holds its output beat until the checker has taken it, in three places
  behind a registered ready, with the order time of each beat and a bound on
  those behind it.
- A protocol checker that applies the transactions of both directions in one
  common order, up to four headers of the framer's held beat each cycle per
  direction, each group of headers at an order time of its own so that the
  two directions interleave, and decides every check at once against exact
  state: credit accounting for three classes with counts that take their
  base from the credit pool registers, 256-tag outstanding-read tables with
  tag reuse, unexpected completion, length and completion timeout checks in
  ticks of order time, doubt after gaps, overruns and flushes, and overrun
  and unverifiable counts.
- A trigger with eight comparators on flit records, transactions and events,
  a four-state sequencer with occurrence counts, and the capture filter.
- A 32 KiB capture ring with pre- and post-trigger depth, header-only or full
  records with 64-bit timestamps, and a readout window.
- An APB4 register file with saturating statistics counters, atomic
  snapshot, interrupts and a 4-entry event log, fed by an event merger that
  coalesces repeats and counts every event it cannot queue. The flit
  counters are 48 bits, the other traffic counters are as wide as their worst
  rate needs for half a second, and fault and violation counters are 16 bits.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module per file, with `blm_lmon.f` (the full-size design), `blm_lmon_assert.f` (bound checkers) and `blm_macro_sim.f` (SRAM and clock-gate cell models) |
| `rtl/assert/` | Checker modules bound into the units for simulation |
| `dv/` | Testbenches, the test list, code vectors, protocol models, proofs, planted-fault tests and the gate-level test's checker |
| `doc/` | The specification, the design review and the protocol model report |
| `syn/` | Timing constraints of the full-size synthesis |
| `pnr/` | The layout's one config, constraints and hooks for every unit, and the script that reads its reports |
| `sw/` | The C register header and the script that generates it from the specification |
| `tools/` | Everything specific to the synthesis, simulation, layout and equivalence tools, described in `tools/README.rst` |

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang), every
test in `dv/tests.list` in the simulator with the bound checkers on, an
elaboration check that refuses latches, combinational loops and undriven or
multiply driven nets, line and branch coverage in Verilator, every proof but
the longest, and the planted-fault table. A test marked `known:` in the test
list, and a proof listed in `FORMAL_KNOWN` of the Makefile, still runs and
its failure is printed, but it does not fail the run. On a clean clone on
eight cores, `make ci` took 43 minutes, of which coverage took 5 and formal
30 (all of it waiting on the owner proof's bounded task that is a known
issue).

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab`, `coverage`, `formal` without the uniqueness proof's `bmc`, and `mutants`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz. `SYNTH_HIERARCHY=in_place` keeps each unit's logic inside its own border for per-unit figures. `SYNTH_TOP=UNIT SYNTH_DEFINES=BLM_REDUCED SDC=pnr/blm_unit.sdc SYNTH_HIERARCHY=flat SYNTH_DIR=build/synth_UNIT` synthesizes one unit as `make pnr` does |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of `rtl/` and run against its test, and the equivalence proofs of the rows that no port can show |
| `make formal` | The SymbiYosys proofs of the stream rebuilder and the replay matcher at the proof sizes |
| `make soak` | The constrained-random mixed test on eight more seeds (101 to 108) with 3,000,000 cycles of new traffic each, from `dv/soak.list` (outside CI) |
| `make pnr` | Synthesis and place and route of each unit in `PNR_UNITS` (by default all twelve units of the layout table below, each alone) at the reduced sizes (`BLM_REDUCED`: an 8-flit hold window with 20 slots, a 64-entry replay table and a 64-row capture ring) from `pnr/config.mk` and `pnr/blm_unit.sdc`, at the slow and fast corners, failing on an unrouted net, a router DRC violation or negative setup, hold, recovery or removal slack (outside CI) |
| `make pnr-equiv` | Equivalence of each routed netlist of `make pnr` with its RTL (outside CI) |
| `make gls` | The `smoke` test on the netlist of `make synth`, from unknown register contents, failing on any unknown control output after reset (outside CI) |
| `make coverage` | Line and branch coverage of the RTL and the test plan's cover points from the tests in `dv/coverage/tests.txt`, built in Verilator |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
from the ASAP7 slow corner at 425 MHz (a 2,353 ps clock), before placement.
Figures without a commit are from commit 6e2e62c, whose RTL and constraints are
the current ones.

| Figure | Target | Result |
| --- | --- | --- |
| Tests | `make test` | 273 of 286 pass, and each of the 13 failures is a known issue below |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,043 flits delivered of 200,043 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (66,980 uncorrectable, 33,019 miscorrected, 1 with a CRC error) |
| Events lost in full merger queues, counted in EVENT_LOST | `make test` (`tb_event_lost_flit`, `tb_event_lost_merge`, `tb_event_lost_shared`) | 155, 68 and 66 events lost in the merger, in the queues of both checkers, both aligners, both NAK timers, the completion timer, the CRC checker and the trigger, and EVENT_LOST reads exactly these plus the log's losses (14,355, 18,868 and 11,081) |
| TRIG_CTRL.ARM written on back-to-back transfers while both aligners keep their merger queues full | `make test` (`tb_trigger_rearm_flood`, at both sizes) | 220 pulses for 220 writes, 147 EV_TRIGGER shown and 73 lost, each where the one-entry queue rule puts it, and EVENT_LOST reads exactly 563 (73 of them the trigger's). In a trial where the log refuses nothing, one lost EV_TRIGGER alone sets IRQ_STATUS.EVENT_LOST |
| Reporting latency of link-level events, gap events included | `make test` (`tb_latency`) | 20 cycles at most, against 64, and gap events 4 cycles at most |
| Reporting latency of checker violations on a link without holds, every width and rate, the other direction slow or stopped mid-flit | `make test` (`tb_order_latency_modes`) | 38 cycles at most, against 64 |
| Reporting latency of checker violations with both directions at x4 and 24 Gb/s and 15.25 headers a flit | `make test` (`tb_order_full_rate`) | 59 cycles at most, against 64 |
| Reporting latency after a direction idle or unaligned for 70,000 cycles | `make test` (`tb_order_idle`, `tb_order_unaligned`) | 39 cycles at most, against 64 |
| Reporting latency of an unexpected completion after a reset in mid-traffic | `make test` (`tb_txn_check_reset_mid`) | 39 cycles at most, against 64 |
| Reporting latency of held flits and of flits behind a drain | `make test` (`tb_order_drain_latency`, `tb_txn_review_r5`) | held flits up to 459 cycles after their own last beat, flits behind the drain up to 206 (dir 0) and 211 (dir 1), and held flit E+k up to 202 cycles after the replay's last beat |
| Gap event times | `make test` (`tb_gap_time_drain`, `tb_gap_time_merge`, `tb_gap_declare_reach`, the scoreboard in every test and the rebuilder checker's `a_gap_event`, `a_realign_event` and `a_late_event`) | every gap event leaves two cycles after its decision with the decision's cycle as `ts`, the first position it declares and the number it declares, held flits left out, and matches the reference model exactly in every test but `tb_coverage_park_full` |
| Busy hold slots, at most the window positions plus two (bound checker `a_busy_bound` in every test) | `make test` (`tb_room_slow_acks`, `tb_room_both_lossy`, `tb_hold_room_drain`, `tb_hold_room_random`, `tb_room_owed_run`, `tb_room_owed_random`, at both sizes) | at most 39 of 40 at full size and 10 of 20 in the reduced build, and every beat 0 finds a free slot |
| Cells, whole design | `make synth` | 119,225 cells, against under 120,000 required |
| SRAM macros | `make synth` | 55.875 KiB in 24 macros (10 hold-buffer, 2 replay-table, 8 tag-data and 4 capture macros), against under 56 KiB |
| Worst setup slack, ideal clocks and no buffering | `make synth` | -280.2 ps (total -16,711 ps), from the checker's applied groups (`applied_n_q`) through the credit sums into a credit unit's state, and -242.6 ps on the rebuilder's path from its copy of E (`expect_point_q`) into the gap event register |
| Timing with the synthesis tool's layout estimate | `make synth` | met with 46 ps to spare |
| Recovery of the asynchronously reset flops, whole design | `make synth` | worst slack +1,760.7 ps over 14,011 reset pins, with ideal clocks and the estimated buffer tree of the reset net. Removal is not timed |
| Layout of twelve units at the reduced sizes | `make pnr` (commits in the layout table) | every net routed, no router DRC violation, and setup, hold, recovery and removal slack positive at both corners in all twelve, each on its current RTL, constraints and layout settings |
| Equivalence of the routed netlists | `make pnr-equiv` (commits in the layout table) | twelve of twelve equivalent |
| Gate-level test of the full-size netlist | `make gls` | `smoke` passes, 5,941 cycles checked after reset with no unknown control output |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 11 of the 12 rebuilder tasks that `make ci` runs pass: the owner slot properties for every depth by induction (`prove`), the order, data (three bytes) and progress `bmc` tasks, bounded at depths 28, 23 and 48, and every cover task. The reach of the decision pointer (`point`, depth 30) reached step 27 in its 30 minutes and is a known issue. The uniqueness `bmc` task, outside CI, last passed in 78 minutes before the overflow-range fix and was not run again |
| Matcher proofs at 8 entries and 6-bit sequence numbers | `make formal` | the bounded proof passes at depth 28 and the cover task reaches its cover points |
| Line and branch coverage of the RTL | `make coverage` | 99.1% of lines (3,712 of 3,744) and 96.7% of branches (1,126 of 1,165) from 75 tests, and 52 of 52 cover-point bins. Every module has 90% of its lines and of its branches or more, except the branches of `blm_rebuild_scan` (32 of 38, 84.2%) and the lines of `blm_rebuild_decide` (75 of 86, 87.2%) |
| Protocol models | `make model` | 6 of 6 configurations pass, and each of the 15 rejected rules fails with its expected check, with two checker threads and a 900-second limit (figures in "Replay model") |
| Planted faults | `make mutants` | 30 rows (15 in control logic): 24 killed, 4 proved equivalent (M001, M007, M014 and M049), 2 waived with their reasons (M008 and M021) |
| Soak, seeds 101 to 108 | `make soak` (c76a3a4) | 8 of 8 pass, 3,000,000 cycles of traffic each. With the checker compared, 5 of 8 pass and seeds 101, 102 and 108 are known issues below. Not run on the current RTL, whose stimulus generators give every seed other traffic |

Cells per unit from `make synth SYNTH_HIERARCHY=in_place`, which keeps each
unit's logic inside its own border, against the budget in the
specification's design notes. That run totals 124,208 cells with a worst
slack of -282.7 ps, and the layout estimate meets the clock with 24 ps to
spare. The plain `make synth` lets logic move across unit borders and comes
out 4,983 cells smaller.

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,210 + 8,186 | 18,000 |
| FEC decoder | 7,334 | 9,000 |
| CRC checker | 7,979 | 9,000 |
| Link tracker | 1,614 | 2,000 |
| Replay matchers (2) | 3,213 + 3,215 | 8,000 |
| Stream rebuilders (2) | 11,838 + 11,806 | 8,000 |
| Transaction framers (2) | 4,894 + 4,896 | 8,000 |
| Protocol checker | 27,438 | 24,000 |
| Trigger and filter | 4,931 | 5,000 |
| Capture ring | 4,050 | 5,000 |
| Register file and event merger | 10,686 + 3,421 | 12,000 |
| Top level, timestamp and reset synchronizer | 497 | 2,000 |
| Total | 124,208 | 110,000 planned, under 120,000 required |

Every unit is laid out from `pnr/blm_unit.sdc`, which gives every net
between two units one arrival time after the clock edge. The receiving
unit takes it as its input delay and the sending unit gets the rest of the
period as its output delay, so the two sides of every border add up to
exactly one period, also along a chain through a unit that passes an input
to an output through logic (the CRC checker's beat, the checker's take and
the framer's bound). Every sender keeps its old
value for 0.05T after the edge, and every receiver's hold check counts on
that. The reset synchronizer and the timestamp are top-level flops, so the
units meet hold and removal on their changes at the edge instead. Ports
that are pins of the block keep the block's 0.2T budgets of
`syn/blm_lmon.sdc`.

Layout of each unit by `make pnr` at the reduced sizes, with the equivalence
of its routed netlist by `make pnr-equiv`. Slack is the worst after routing,
in ps, at the slow (WC) and fast (BC) corners. Recovery and removal are the
worst slack of the paths from the unit's `rst_n` over both corners. Layout
cells include the port, hold and tie buffers of the flow, and the hold
budgets of the constraints make the flow add hold buffers at inputs and
outputs. Hold is repaired to 20 ps at both corners (`pnr/config.mk`), and
after the clock tree the flow repairs hold once more with a higher buffer
limit (`pnr/hold_repair.tcl`), which the event merger needs because nearly
all of its inputs go straight into gated flops. Each row gives the commit it
ran on, whose RTL, constraints and layout settings are the unit's current
ones.

| Unit | Synthesis cells | Layout cells | Die (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Recovery | Removal | DRC | Equivalence | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Lane aligner | 8,191 | 11,722 | 5,404.0 | 111.4 | 41.2 | 396.0 | 25.8 | 1,080.6 | 35.0 | 0 | equivalent | bf68235 |
| FEC decoder | 7,353 | 10,719 | 4,261.6 | 182.5 | 36.7 | 319.1 | 7.7 | 1,684.7 | 37.9 | 0 | equivalent | bf68235 |
| CRC checker | 6,842 | 9,358 | 3,014.1 | 47.4 | 27.2 | 83.5 | 16.5 | 1,575.1 | 39.2 | 0 | equivalent | 1726330 |
| Link tracker | 1,545 | 2,692 | 776.8 | 148.1 | 39.2 | 316.2 | 17.1 | 1,662.7 | 57.3 | 0 | equivalent | 1726330 |
| Replay matcher | 10,946 | 13,630 | 4,809.1 | 219.8 | 34.7 | 398.7 | 15.8 | 1,492.7 | 48.9 | 0 | equivalent | bf68235 |
| Capture (2 x 64x256 macros) | 2,279 | 4,830 | 9,485.2 | 110.1 | 52.4 | 398.6 | 28.1 | 1,603.7 | 61.2 | 0 | equivalent | bf68235 |
| Trigger | 4,922 | 6,516 | 2,317.7 | 278.3 | 32.6 | 434.3 | 17.6 | 1,366.6 | 65.7 | 0 | equivalent | bf68235 |
| Register file | 10,449 | 14,683 | 6,537.0 | 27.6 | 34.3 | 194.7 | 18.5 | 1,020.9 | 56.4 | 0 | equivalent | bf68235 |
| Stream rebuilder (5 x 64x256 macros) | 9,116 | 18,311 | 23,824.5 | 7.1 | 39.6 | 227.6 | 22.7 | 1,029.7 | 105.5 | 0 | equivalent | 6e2e62c |
| Transaction framer | 4,838 | 8,309 | 2,589.0 | 196.8 | 28.7 | 275.3 | 25.9 | 1,777.4 | 33.8 | 0 | equivalent | 1726330 |
| Protocol checker (8 x 64x28 macros) | 26,184 | 35,442 | 13,626.6 | 73.7 | 39.6 | 374.1 | 18.7 | 1,222.0 | 31.8 | 0 | equivalent | bf68235 |
| Event merger (its default queue depths) | 4,889 | 9,640 | 2,861.2 | 245.2 | 30.4 | 420.9 | 16.4 | 1,587.7 | 46.2 | 0 | equivalent | 1726330 |


## Known issues

Each line gives the issue and its reason.

- The protocol checker and the rebuilders are over their lines in the
  specification's design notes, although the block is under 120,000 cells.
  In place the checker takes 27,438 against 24,000 (tag tables, header
  takes, and the credit, report, order, bank and waiting-entry logic), and
  the two rebuilders 11,838 and 11,806 against 8,000 for both (the decision
  pointer and its map, the scan's step over a whole owed run, the
  64-position late history and the slot table). The block total of
  `make synth` is 775 cells under the limit, and a change in one unit moves
  the cells of others by up to a few hundred, so each change needs its own
  `make synth`.
- Worst setup slack in synthesis, with ideal clocks and no buffering, is
  -280.2 ps (-282.7 ps in place). The worst path is the checker's credit
  count loop: a group's valid, order and credit plan fan out to the 16-bit
  sums that feed the counts back. Registering half of that loop would move
  credit results by a cycle, which the specification's event timing does not
  allow. The rebuilder's path from its copy of E through the distances of
  the declared frontier, the held positions of the stretch and their count
  into the gap event's register follows at -242.6 ps. The synthesis tool's
  layout estimate meets the clock with 46 ps to spare (24 ps in place). The
  ideal-clock figure moves by 100 to 200 ps between runs of nearly the same
  RTL, because synthesis trades spare time for area, and each unit meets the
  clock in its layout (the rebuilder with 7.1 ps to spare at the slow
  corner).
- The checker keeps pace with one-dword writes in both directions
  (`tb_txn_dense_writes`) and leaves no header unchecked at 15.25 headers a
  flit with random tags, but not with every mix within the specification's
  rates. Each group of headers has its own order time, a header whose bank
  is taken waits alone, and the held headers of one group can wait in a
  shared waiting entry (specification, "Applying the headers"). Bank
  conflicts between random tags still queue behind that entry. Tests that
  show it, each failing and listed as known in `dv/tests.list` with its
  figures: `tb_order_full_rate` (no header unchecked and every violation
  reported within 59 cycles, but a beat waits up to 9 cycles for the other
  direction against the test's 8), `tb_txn_table_mix` (29,570 and 15,901
  headers unchecked at 31.4 table entries a flit time, below the
  specification's 36), `tb_txn_dense_reads` (beyond the specification's
  table rate) and `tb_txn_review_s3` (44 headers of dir 1 unchecked when
  both directions drain a hold one after the other).
- A tag's bank is its bits 1:0, so tags in steps of four share one bank and
  are applied one a cycle. A flit of 32 such reads is reported 81 to 86
  cycles after its last beat (`tb_review_n11_tag_steps`, design review N11).
  A fold of the tag bits spreads those tags but makes runs of consecutive
  tags collide, which took `tb_order_full_rate` to 97 cycles.
- While a table's timer queue holds a timeout, or one is on its way to it,
  the checker holds every read and completion of that table. A far end that
  stalls with many reads outstanding therefore slows the checker for the
  cycles in which their timeouts leave, one a cycle.
- Reporting latency misses 64 cycles for held flits and for the flits of
  either direction that wait behind their drain: up to 459 cycles after a
  held flit's own last beat, 206 and 211 for the flits behind the drain
  (`tb_order_drain_latency`), and up to 202 cycles after the replay's last
  beat for held flit E+32 (`tb_txn_review_r5`). No release rate within the
  area budget meets the requirement for a full hold.
- Design review rows N3, N4 and N7 have no fix, and their tests fail and are
  listed as known: a replayed copy that the rebuilder waits for is ordered
  after the flit whose acknowledgement passed it, so that flit's completion
  and credit-using write are reported as violations on a legal link
  (`tb_review_n3_waited_copy`); after a long outage that loses a direction's
  state, completions of reads the monitor never saw are reported as
  unexpected (`tb_review_n4_outage_answers`); and a read whose completion
  was lost at the monitor between its due time and the gap marker is
  reported as a completion timeout (`tb_review_n7_lost_answer`). In
  `tb_review_n3_waited_copy` the link model also expects a lost gap where
  the rebuilder waited for a copy taken as the very next flit, which the
  specification requires. N15 (a held write is checked against the limit in
  force when its replay frees it) is the specification's rule and
  `tb_review_n15_held_limit` asserts it. N17 (a jump of the lower watermark
  by more than four ticks) could not be built on a legal link and has no
  test.
- The transaction model takes the order time of some gap markers from the
  stream and checks only a bound on it: 8 markers in `tb_txn_credit_wrap`
  and 222 in `tb_review_n4_outage_answers`, runs of consecutive lost flits
  whose acknowledgements arrive 9 cycles apart. The specification gives only
  an upper bound (19 cycles) on when an acknowledgement reaches the
  rebuilder and compares it with E, so it does not decide whether the later
  acknowledgement takes the earlier one's base time. The design gives every
  one of them the later acknowledgement's own base. The model also cannot
  decide an event whose flit's last header was applied 7 or 8 cycles before
  a reset, which no test reaches. Near the end of an epoch it bounds when
  each timeout is found and leaves, later by one cycle for every timeout
  queued ahead of it, and does not predict one whose bound crosses a flush
  or reset.
- In soak seeds 101, 102 and 108 the rebuilder gives a dir 1 lost gap the
  base time of a later acknowledgement than the one that decided it. In seed
  101 the dir 0 flit that arrived at 170,715 carries `ack` 202 and the
  marker at sequence 202 takes 170,737 from the flit at 170,744, where
  "Order times" gives 170,708. In the same epochs dir 1 reports credit
  overflows that the model does not predict (17 and 86 in seed 101, 16 in
  seed 102 and 369 in seed 108). Seed 102 also counts 9 more unverifiable
  checks in dir 0 at one checkpoint, because the checker finds 131
  completion timeouts in doubt one a cycle and the specification does not
  say whether such a timeout takes a place in the timer queue. Both seeds
  report some unexpected completions 65 to 112 cycles after their flit with
  no hold on the way. The three seeds are listed as known in `dv/soak.list`.
  These soak runs were made before each source of stimulus had a random
  generator of its own, so every seed now carries other traffic.
- The model judges a release without the framer's ready against every room
  condition of "Release and the framer's ready", but not exactly, because
  the specification bounds a flit's verdict only at 21 cycles after its
  arrival and does not say when a flit counts as seen or in which cycle the
  conditions are sampled. It accepts a release that a condition allows with
  any verdict time within the bound, every good flit counted from its
  arrival, and up to two cycles of sampling lag.
- `tb_coverage_park_full` fails on its own reach check. It hides 100 flits
  of one direction to fill the rebuilder's two-entry park queue with flits
  88 or more positions beyond E, but E now passes each owed run in one step,
  so the first parked flit leaves the queue before a third arrives and the
  queue never fills. The model and scoreboard report no error. The case of
  a full park queue is not reached by any test.
- The owner proof's `point` task (the decision pointer's reach, at depth 30)
  has not finished: it reached step 27 in half an hour with the slot
  properties assumed, and `make formal` runs it for half an hour as a listed
  known issue and prints the last step it reached. The slot properties
  themselves are proved by induction in the `prove` task. The reach holds in
  every top-level test through the rebuilder's bound checker.
- In `make coverage`, 6 of the 38 branches of `blm_rebuild_scan` are never
  taken, among them the limits of a step over an owed run at the run's
  length limit and at the start of the overflow range while an
  acknowledgement is active, which the coverage tests do not reach. The bound checker's `a_step_behind_point` and `a_expect_moves`
  check every step that is taken.
- In `make coverage`, 11 of the 86 lines of `blm_rebuild_decide` are never
  reached: the late replay of a flit owed a gap ahead of P, a flit that
  finds the park queue full, a parked flit that is behind E or already
  bound when it leaves the queue, and the load of the queue's second entry.
  The coverage tests park at most one flit at a time (see
  `tb_coverage_park_full` above).
- In `make coverage`, lines 160 to 165 of `blm_check_ticks`, which merge two
  spans of doubt, are never reached and stay counted as missed. The bound
  assertions `a_span_room` and `a_cause_near_bound` check in every test that
  the arm is not taken, and Verilator places that arm's point on a line shared with an
  arm that tests do reach, so no line exclusion can take it alone. The arm
  would also put the ticks between the two spans in doubt, which the
  specification does not.
- `tb_mixed_txn_s11` and `_s12` passed before every source of stimulus had
  a random generator of its own. Their new traffic reaches a known fault of
  the soak seeds below (unexpected completions reported 70 to 95 cycles
  after their flit with no hold on the way), so they are listed as known.
- The rebuilder keeps one range of positions that an overflow passed before
  the far end's acknowledgement covered them. A later overflow run that does
  not continue that range replaces it, which is only right when E has passed
  the end of the first one. The release clears a flit in about 5 cycles and
  a new flit arrives at most every 8, so E is expected to get there first,
  but no test or proof shows it.
- The scoreboard checks the timestamps of alignment events only in
  `tb_align_cut_events`. The specification's rule for an acquisition that
  waits behind two losses (a start-of-data marker inside a flit followed by
  an ordered-set beat) has no top-level test, because the PCS driver cannot
  yet send an ordered-set beat right after a marker cut.
- The requester ID is compared as a 12-bit fold in the completion check,
  because the full 16 bits of 512 tags do not fit the SRAM limit, so
  differences that cancel in the fold are missed.
- The layout runs each unit alone at the reduced sizes only, so the event
  merger has its default queue depths rather than the top level's, and the
  top level itself is not laid out. The hold budgets make the flow add hold buffers at the
  units' inputs and outputs, so layout cell counts are above the synthesis
  counts.
- Timing across unit borders is checked against the budgets of
  `pnr/blm_unit.sdc`, never on an assembled layout. The budgets add up to
  one period for setup and meet in the 0.05T hold budget at every border,
  but the top level's wires between units and the clock skew between the
  units' clock pins are budgeted nowhere, because the top level is not laid
  out. Setup across borders is also timed by `make synth` at full size, with
  ideal clocks, and hold across borders by no run.
- The release of the synchronized reset is timed in parts. `make synth`
  times recovery at every asynchronously reset flop of the full-size block
  (+1,760.7 ps worst), but with ideal clocks and its own estimate of the
  reset net's buffer tree, and it times no removal, because synthesis times
  no hold. Each unit's layout times recovery with the release at 0.2T after
  the edge and removal with the release at the edge, from its `rst_n`. The
  units therefore leave reset on the edges that the specification gives
  only if the top level's tree brings the release to every unit within 0.2T
  at the slow corner, which only that estimate checks.
- The gate-level test runs one test at zero delay with the timing checks
  off. The netlist keeps none of the four internal nets that the transaction
  model reads, so a shell declares them unknown and the gate-level run
  compares no transactions.
- Every proof is bounded, and no proof covers the order times or the bound;
  the simulation assertions do.
- Verilator simulates two states, so the `$isunknown` checks of the outputs
  cannot fail in `make coverage`, and it draws other random numbers than the
  simulator for the same seed.
- The capture ring keeps two tail entries, enough while a flit's record
  comes at most about 10 cycles after its beat 0 (7 at the top level). The
  bound checker `a_tail_free` stops a test that breaks this.
- The event log keeps 4 entries, so a burst overruns it sooner. Every event
  that does not fit is counted in EVENT_LOST and raises its interrupt.
- The merger queues of the tracker, the matchers, the framers and the
  rebuilders lose no event in any test (the floods of `tb_event_lost_flit`,
  `tb_event_lost_merge` and `tb_event_lost_shared` fill the others), so a
  register file that failed to count the losses of one of them would pass
  every test. In the floods tried, round robin served each of these queues
  before its source's next event came. Their sources report at most one
  event a flit, so such a queue loses only while many other flit-shown
  queues stay full, and framing errors, which would add the framers, put
  the checker's tables in doubt and take away most of its events.
- Two merger queues lose an event at the same clock edge in only two
  cycles of `tb_event_lost_flit` and two of `tb_event_lost_shared` (seed 1),
  and only those show that EVENT_LOST adds every merger loss of a cycle
  rather than one. In `tb_event_lost_shared` every cycle with a merger loss
  also has a loss at the full log. These counts were taken once from a copy
  of the register file that prints its loss inputs, and no make target
  measures them.
- `tb_txn_review_r6` and `tb_review_n20_five_codes` accept any EVENT_LOST at
  or above the event log's losses. Neither loses an event in the merger.
- "Trigger requests that meet" gives no outcome for an ARM written in the
  cycle in which the running sequence's last count is evaluated, when the
  pulse that this count completes is due in the next cycle. Whether that
  pulse and its EV_TRIGGER still come is left open, and no test writes ARM
  in that cycle. A state that holds at once is evaluated in the cycle after
  its arming write, before a back-to-back ARM can reach it.
- After more than 511 consecutive bad flits, or an outage of 4,096 data
  beats, a direction's state is placed again from the far end's
  acknowledgement. A direction whose opposite direction never sends a good
  flit stays lost, and its flits are dropped.
- A third flit 88 or more positions beyond E is dropped from the full park
  queue and later gapped. It takes an outage of 88 or more flits, or a run
  of 51 or more missing positions while flits are held.
- The rebuilder's NAK cover can end too early or last too long (design
  review K4 and K5). A bad idle flit or the count that an outage adds ends a
  selective NAK's cover, and two such flits before a go-back train, or a good
  copy ahead of N from an older train after a second go-back NAK, end a
  go-back NAK's cover. First copies beyond the window that come before the
  train are then stored behind overflow gaps, and the train's copies are late
  replays. The other way, a timer replay of N that passes the monitor bad just
  before the far receiver's NAK for N, and reaches the far receiver good,
  lets the far receiver take P while the cover lasts, and the first copies it
  accepts beyond the window are dropped and later declared lost. Each needs a
  bad flit of that kind within about one NAK round trip, while a hold reaches
  past the window. The protocol model shows the second case
  (`link_cover_crossed`), and no test has either yet.
- At the fastest input, one valid beat a cycle, a drain finds just the four
  write-free cycles a flit needs, so the bound of W+2 busy hold slots rests
  on the drain losing no cycle (design review G3). A cycle is lost when a
  metadata read meets the beat read's banks, and when a wait at a missing
  flit leaves two runs of different reasons back to back in front of held
  flits, which take two steps and two markers. The bound checker asserts the
  bound in every test, and no test yet drains a whole window at that rate
  with the ready held low.
- Two planted faults are waived on their reasons alone. M008 only shows with
  `RESEED_CFG.CYCLES` below the supported minimum of 64. M021 changes the
  reset value of a capture register that is loaded before every read, and
  its equivalence proof could not be run with the ring macros as black
  boxes. Rows whose lines are gone left the table and new rows were drawn in
  their place (M047, drawn again as M051, M051, drawn again as M052, M010,
  drawn again as M053, and M017, drawn again as M054). M054 survived its
  drawn test, `tb_reset_s1`, and is caught by `tb_regs_reset_values_s1`.
  M045, M046 and M052 survived their drawn test and are caught by
  `check_overrun_s1`, `tb_txn_requester_mismatch_s1` and `check_events_s1`,
  and M049 is proved equivalent. M033 is
  caught only by `regs_evlog_ts`, a unit test of the event log with
  timestamps above 2^32.
- No test shows the cycle in which a snapshot or a clear takes a unit's
  statistics pulse. A register file that took them one cycle late passed
  every test and was found only by comparing it cycle by cycle with the
  register file before the counters' inputs lost their registers.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached at full width in simulation time. The ring counters are
  checked at narrow widths by their unit tests.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
  They model the checker's hold on the release as a pause, which the
  framer's ready now carries.
