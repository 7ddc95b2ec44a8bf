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
  replayed copy still in the pipeline. The hold memory is also the
  checker's queue: the release reads the next flit's arrival time while the
  beats before it go out, and sends each beat only on the framer's ready,
  unless it must make room. Every beat and marker carries an order time, and
  the rebuilder publishes a lower bound on the order times it can still show.
- A transaction framer per direction that locates every header of a 64-byte
  beat in the cycle it arrives, resynchronizes on the link header's start,
  and holds its output beat until the checker has taken it, in three places
  behind a registered ready, with the order time of each beat and a bound on
  those behind it.
- A protocol checker that applies the transactions of both directions in one
  common order of order times, up to four headers of the framer's held beat
  each cycle per direction, and decides every check at once against exact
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
  coalesces repeats and counts every event it cannot queue. Each counter is
  as wide as its worst rate needs for half a second, and the flit counters
  are 48 bits.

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
list still runs and its failure is printed, but it does not fail the run. It
takes about 19 minutes on eight cores.

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab`, `coverage`, `formal` without the uniqueness proof's `bmc`, and `mutants`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz. `SYNTH_HIERARCHY=in_place` keeps each unit's logic inside its own border for per-unit figures |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of `rtl/` and run against its test, and the equivalence proofs of the rows that no port can show |
| `make formal` | The SymbiYosys proofs of the stream rebuilder and the replay matcher at the proof sizes |
| `make soak` | The constrained-random mixed test on eight more seeds (101 to 108) with 3,000,000 cycles of new traffic each, from `dv/soak.list` (outside CI) |
| `make pnr` | Synthesis and place and route of each unit in `PNR_UNITS` (by default all twelve units of the layout table below, each alone) at the reduced sizes (`BLM_REDUCED`: an 8-flit hold window, a 64-entry replay table and a 64-row capture ring) from `pnr/config.mk` and `pnr/blm_unit.sdc`, at the slow and fast corners, failing on an unrouted net, a router DRC violation or negative setup or hold slack (outside CI) |
| `make pnr-equiv` | Equivalence of each routed netlist of `make pnr` with its RTL (outside CI) |
| `make gls` | The `smoke` test on the netlist of `make synth`, from unknown register contents, failing on any unknown control output after reset (outside CI) |
| `make coverage` | Line and branch coverage of the RTL and the test plan's cover points from the tests in `dv/coverage/tests.txt`, built in Verilator |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
from the ASAP7 slow corner at 425 MHz (a 2,353 ps clock), before placement.

| Figure | Target | Result |
| --- | --- | --- |
| Tests | `make test` | 181 passed, 10 failed, and every failure is a known issue below |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,118 flits delivered of 200,118 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (67,227 uncorrectable, 32,773 miscorrected) |
| Reporting latency of link-level events | `make test` (`tb_latency`) | 20 cycles at most, against 64 |
| Reporting latency of checker violations on a link without holds, every width and rate, the other direction slow or stopped mid-flit | `make test` (`tb_order_latency_modes`) | 36 to 37 cycles, against 64 |
| Reporting latency after a direction idle or unaligned for 70,000 cycles | `make test` (`tb_order_idle`, `tb_order_unaligned`) | 43 cycles at most, against 64 |
| Reporting latency of an unexpected completion after a reset in mid-traffic | `make test` (`tb_txn_check_reset_mid`) | 41 cycles at most, against 64 |
| Reporting latency of held flits and of flits behind a drain | `make test` (`tb_order_drain_latency`, `tb_txn_review_r5`) | held flits up to 461 cycles after their own last beat, flits behind the drain up to 228 (dir 0) and 233 (dir 1), and held flit E+k up to 221 cycles after the replay's last beat |
| Cells, whole design | `make synth` | 124,011 cells, against under 120,000 required |
| SRAM macros | `make synth` | 55.875 KiB in 24 macros (10 hold-buffer, 2 replay-table, 8 tag-data and 4 capture macros), against under 56 KiB |
| Worst setup slack, ideal clocks and no buffering | `make synth` | -43.0 ps, on a path from the lane aligner's read selection into the FEC decoder |
| Timing with the synthesis tool's layout estimate | `make synth` | met with 70 ps to spare |
| Layout of twelve units at the reduced sizes | `make pnr` | every net routed and no router DRC violation in all twelve, and setup and hold slack positive at both corners in all twelve |
| Equivalence of the routed netlists | `make pnr-equiv` | eleven equivalent, and the framer's proof ends without an answer since its reset stage was added |
| Gate-level test of the full-size netlist | `make gls` | `smoke` passes on the RTL of commit 606eb6f, 6,061 cycles checked after reset with no unknown control output (not run on this landing's RTL) |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 12 of 12 pass, every one bounded (depths 23 to 48), the `unique` proof's `bmc` included, on the rebuilder with order times |
| Matcher proofs at 8 entries and 6-bit sequence numbers | `make formal` | the bounded proof passes at depth 28 and the cover task reaches its cover points |
| Line and branch coverage of the RTL | `make coverage` | 98.9% of lines and 95.8% of branches from 67 tests, and 52 of 52 cover-point bins |
| Protocol models | `make model` | 5 of 5 configurations pass, and each rejected rule fails with its expected check |
| Planted faults | `make mutants` | 30 rows (15 in control logic): 24 killed, 4 proved equivalent, 2 waived with their reasons |
| Soak, seeds 101 to 108 | `make soak` | 3 of 8 pass (101, 105, 106), on the link-level fixes before the checker's common order was merged (see the known issues) |

Cells per unit from `make synth SYNTH_HIERARCHY=in_place`, which keeps each
unit's logic inside its own border, against the budget in the
specification's design notes. That run totals 132,502 cells with a worst
slack of -146.1 ps, and the layout estimate meets the clock with 18 ps to
spare. The plain `make synth` lets logic move across unit borders and comes
out 8,491 cells smaller.

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,789 + 8,809 | 18,000 |
| FEC decoder | 8,658 | 9,000 |
| CRC checker | 9,218 | 9,000 |
| Link tracker | 1,777 | 2,000 |
| Replay matchers (2) | 3,912 + 3,901 | 8,000 |
| Stream rebuilders (2) | 9,093 + 9,058 | 8,000 |
| Transaction framers (2) | 5,021 + 5,041 | 8,000 |
| Protocol checker | 32,323 | 24,000 |
| Trigger and filter | 4,914 | 5,000 |
| Capture ring | 4,402 | 5,000 |
| Register file and event merger | 12,800 + 4,418 | 12,000 |
| Top level, timestamp and reset synchronizer | 368 | 2,000 |
| Total | 132,502 | 110,000 planned, under 120,000 required |

Layout of each unit by `make pnr` at the reduced sizes, with the equivalence
of its routed netlist by `make pnr-equiv`. Slack is the worst after routing,
in ps, at the slow (WC) and fast (BC) corners. Layout cells include the
port, hold and tie buffers of the flow, and the minimum input delay of the
constraints makes the flow add hold buffers on the input paths. The first
eight rows ran on the RTL of commit 67a1e78, the rebuilder, checker and event
merger on that of commit 606eb6f, and the framer on that of commit e2da471.
The rebuilder and the checker have changed since, and their rows are not
repeated on this landing's RTL.

| Unit | Synthesis cells | Layout cells | Die (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Lane aligner | 8,833 | 12,102 | 5,500.6 | 873.9 | 32.4 | 1,492.9 | 12.2 | 0 | equivalent |
| FEC decoder | 8,584 | 10,988 | 4,507.5 | 1,014.4 | 25.5 | 1,251.2 | 10.2 | 0 | equivalent |
| CRC checker | 7,593 | 9,754 | 3,272.9 | 937.1 | 59.0 | 1,275.8 | 26.4 | 0 | equivalent |
| Link tracker | 1,650 | 2,165 | 818.4 | 625.3 | 47.2 | 1,273.2 | 42.3 | 0 | equivalent |
| Replay matcher | 11,619 | 13,076 | 4,924.4 | 630.7 | 39.4 | 1,274.1 | 42.1 | 0 | equivalent |
| Capture (2 x 64x256 macros) | 2,764 | 5,118 | 9,528.3 | 1,053.6 | 48.9 | 1,471.4 | 27.0 | 0 | equivalent |
| Trigger | 5,399 | 6,327 | 2,836.7 | 1,063.5 | 62.4 | 1,411.7 | 43.7 | 0 | equivalent |
| Register file | 14,238 | 18,805 | 9,025.2 | 370.6 | 45.5 | 1,159.4 | 16.0 | 0 | equivalent |
| Stream rebuilder (hold memory in flops at the reduced size) | 79,558 | 92,633 | 31,253.6 | 89.9 | 38.2 | 798.7 | 30.0 | 0 | equivalent |
| Transaction framer | 5,039 | 8,451 | 2,559.9 | 670.3 | 35.9 | 1,190.1 | 27.8 | 0 | no answer |
| Protocol checker (8 x 64x28 macros) | 54,042 | 61,096 | 22,024.3 | 224.3 | 53.4 | 909.6 | 23.7 | 0 | equivalent |
| Event merger (its default queue depths) | 5,191 | 9,094 | 2,930.8 | 768.4 | 30.6 | 1,549.7 | 33.2 | 0 | equivalent |

## Known issues

Each line gives the issue and its reason.

- The block is over the required 120,000 cells: 124,011 by `make synth`
  (149,350 before the checker's common order). In place, the protocol
  checker takes 32,323 cells against its line of 24,000 (two tag tables of
  about 6,500 cells each, two header takes of about 3,000, and the order,
  credit and report logic), the two rebuilders 18,151 against 8,000 (their
  64-bit order times, bound and marker times take about 2,100 cells each),
  the register file and event merger 17,218 against 12,000, the framers
  10,062 against 8,000 and the CRC checker 9,218 against 9,000. Keeping the
  rebuilders' order times at 32 bits and writing the metadata with beat 3
  were measured or estimated at about 600 to 1,000 cells a rebuilder and have
  not been done.
- Worst setup slack is -43.0 ps in synthesis, on a path from the lane
  aligner's read selection into the FEC decoder's syndrome stage (-146.1 ps
  with strict unit borders). The synthesis tool's layout estimate meets the
  clock. In synthesis of the checker alone its worst path is -39.9 ps, in the
  tag table's due-time adder.
- The checker is slower than the specification's rate claim. At full rate in
  both directions with random tags it takes about 10 cycles a flit time of
  9.06: table bank conflicts add 0.38 cycles a group, and the two directions
  share a cycle only when their groups are next to each other in the common
  order, so one-dword writes need 10 cycles a flit when the flits of the two
  directions are two cycles apart (design review N1). The hold memory then
  fills, the release goes ahead without the ready and headers are counted as
  unchecked and reported as overruns on legal traffic. Tests that show it,
  each failing and listed as known in `dv/tests.list` with its figures:
  `tb_order_full_rate` (107,706 and 98,924 headers unchecked at 15.25 a flit),
  `tb_txn_dense_writes`, `tb_txn_dense_reads`, `tb_txn_table_mix`,
  `tb_txn_review_s3` and `tb_order_overrun_rate`. In `tb_order_overrun_rate`
  the backlog keeps the window of dir 0 within three positions of full, so a
  selective NAK overflows it and one flit of 20,025 is lost, an overflow gap
  on a legal link.
- `tb_txn_review_r6`: 236 reads that are never answered time out within one
  tick, and the timeouts that find the table's timer queue of four full are
  counted only in `EVENT_LOST`, not in the completion timeout counter, so
  the counter reads 67. The sweep does not wait for room in the queue
  (design review N5).
- Reporting latency misses 64 cycles for held flits and for the flits of
  either direction that wait behind their drain: up to 461 cycles after a
  held flit's own last beat, 228 and 233 for the flits behind the drain
  (`tb_order_drain_latency`), and up to 221 cycles after the replay's last
  beat for held flit E+32 (`tb_txn_review_r5`). No release rate within the
  area budget meets the requirement for a full hold.
- The written common order was reviewed on its own text, and these cases have
  no fix yet (design review rows N3, N4, N7, N11, N15, N17 and N20): a
  replayed copy that the rebuilder waits for is ordered after the flit whose
  acknowledgement passed it, so that flit's completion and credit-using write
  can be reported as violations on a legal link; after a long outage that
  loses a direction's state, completions of reads the monitor never saw are
  reported as unexpected; a read whose completion was lost between its due
  time and the gap marker times out without doubt; reads with tags in steps
  of four share one bank and are applied one a cycle; a held write is checked
  against the limit in force when its replay frees it; a jump of the lower
  watermark by more than four ticks can hide a timeout; and a flit with all
  five checker codes can fill the merger's queue for the checker. None of
  them has a test yet.
- A timeout discarded from the timer queue by a flush is not counted in the
  statistics, although the specification says it stays counted.
- The transaction model takes the order time of some gap markers from the
  stream and checks only a bound on it: 8 markers in `tb_txn_credit_wrap`
  and 1 in `tb_txn_check_replay`, where the arrival window of the deciding
  acknowledgement does not decide. It also cannot decide two cases that no
  test reaches: a flit whose last group holds no header when a flush comes,
  and an event whose flit's last header was applied 7 or 8 cycles before a
  reset.
- `make soak` passes 3 of 8 seeds (101, 105 and 106). The remaining failures
  (102, 103, 104, 107 and 108) come from one cause: the window, duplicate and
  late-replay tests are made against E, which moves only when beat 3 of a
  flit is read and so follows the framer's ready, and the reference model
  cannot know where E is when a flit is decided. A decision pointer that
  follows the bound slots rather than the release makes these tests exact;
  it passed every link-level check of all eight seeds in an experiment, but
  it changes the rebuilder's tags and window tests and is not merged. Seeds
  102 and 103 then fail only on `a_overrun_reported` of the checker, the rate
  issue above. The soak ran before the checker's common order was merged.
- `tb_coverage_park_full`: whether the two-entry park queue for flits far
  beyond the window is full depends on how E steps over gaps cycle by cycle,
  which the reference model does not follow, so it expects the flit that a
  full queue drops to be delivered.
- The framer's routed netlist is no longer proved equivalent: since the framer
  releases its reset through a local synchronizer stage, the equivalence
  checker finds no partner for the stage's second flop and ends without an
  answer (exit 2), on the routed and on the synthesized netlist. With the
  control rule turned off it proves equivalent, which is not counted as a
  pass. The reset stage fixed the framer's hold miss on the removal check
  from `rst_n` (now +35.9 ps at the slow corner).
- The layout of the rebuilder and the checker, and the gate-level test, were
  not run on this landing's RTL.
- Branch coverage is below 90% in three modules: `blm_check_report` (81.2%),
  `blm_rebuild_arrival` (83.3%) and `blm_txn_frame` (86.7%).
- The requester ID is compared as a 12-bit fold in the completion check,
  because the full 16 bits of 512 tags do not fit the SRAM limit, so
  differences that cancel in the fold are missed.
- The layout runs each unit alone at the reduced sizes only, so the hold
  memory of the rebuilder is in flops there, the event merger has its
  default queue depths rather than the top level's, and the top level itself
  is not laid out. The port budgets of the shared constraints make the flow
  add hold buffers on input paths, so layout cell counts are above the
  synthesis counts.
- The gate-level test runs one test at zero delay with the timing checks
  off.
- Every proof is bounded, and no proof covers the order times or the bound;
  the simulation assertions do.
- Verilator simulates two states, so the `$isunknown` checks of the outputs
  cannot fail in `make coverage`, and it draws other random numbers than the
  simulator for the same seed.
- The capture ring keeps two tail entries, enough while a flit's record comes
  at most about 10 cycles after its beat 0 (7 at the top level). The bound
  checker `a_tail_free` stops a test that breaks this.
- The event log keeps 4 entries, so a burst overruns it sooner. Every event
  that does not fit is counted in EVENT_LOST and raises its interrupt.
- After more than 511 consecutive bad flits, or an outage of 4,096 data
  beats, a direction's state is placed again from the far end's
  acknowledgement. A direction whose opposite direction never sends a good
  flit stays lost, and its flits are dropped.
- A third flit 64 or more positions beyond a full window is dropped and later
  gapped. It takes a second fault to get there.
- Two planted faults are waived on their reasons alone. M008 only shows with
  `RESEED_CFG.CYCLES` below the supported minimum of 64. M021 changes the
  reset value of a capture register that is loaded before every read, and its
  equivalence proof could not be run with the ring macros as black boxes.
  Rows whose lines are gone left the table and new rows were drawn in their
  place (M020, M035 and M038 to M042 in this landing, and M043, whose slice
  past the beat does not build). M045 and M046 survived their drawn test and
  are caught by `check_overrun_s1` and `tb_txn_requester_mismatch_s1`, and
  M049 is proved equivalent. M033 is caught only by `regs_evlog_ts`, a unit
  test of the event log with timestamps above 2^32.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached at full width in simulation time. The ring counters are
  checked at narrow widths by their unit tests.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
  They model the checker's hold on the release as a pause, which the
  framer's ready now carries.
