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
| Tests | `make test` | 168 passed, 15 failed, and every failure is a known issue below |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,340 flits delivered of 200,340 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (67,228 uncorrectable, 32,772 miscorrected) |
| Reporting latency of link-level events | `make test` (`tb_latency`) | 20 cycles at most, against 64 |
| Reporting latency of an unexpected completion after a reset in mid-traffic | `make test` (`tb_txn_check_reset_mid`) | 64 cycles at most, against 64 |
| Reporting latency of a violation in held flit E+k | `make test` (`tb_txn_review_r5`) | 44 cycles for E+1 to 252 cycles for E+32 after the replay's last beat, 29 of 32 beyond 64. The 8 flits released behind the drain are reported up to 250 cycles after their own arrival |
| Cells, whole design | `make synth` | 149,350 cells, against under 120,000 required |
| SRAM macros | `make synth` | 55.875 KiB in 24 macros (10 hold-buffer, 2 replay-table, 8 tag-data and 4 capture macros), against under 56 KiB |
| Worst setup slack, ideal clocks and no buffering | `make synth` | -220.5 ps, in the protocol checker |
| Timing with the synthesis tool's layout estimate | `make synth` | met with 41 ps to spare |
| Layout of twelve units at the reduced sizes | `make pnr` | every net routed and no router DRC violation in all twelve. Setup and hold slack are positive at both corners in eleven, and the framer misses hold by 55 ps at the slow corner |
| Equivalence of the routed netlists | `make pnr-equiv` | all twelve equivalent to their RTL |
| Gate-level test of the full-size netlist | `make gls` | `smoke` passes on the RTL of commit 606eb6f, 6,061 cycles checked after reset with no unknown control output |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 12 of 12 pass, every one bounded (depths 23 to 48). The `unique` proof's `bmc` runs only in `make formal`, and passed on the release and framer change one revision before its last edit, which changed only the stream's status field |
| Matcher proofs at 8 entries and 6-bit sequence numbers | `make formal` | the bounded proof passes at depth 28 and the cover task reaches its cover points |
| Line and branch coverage of the RTL | `make coverage` | 98.8% of lines and 94.8% of branches from 67 tests (one of them a known failure whose data is not counted), and 52 of 52 cover-point bins |
| Protocol models | `make model` | 5 of 5 configurations pass, and each of 13 rejected rules fails with its expected check (the models have not changed since that run) |
| Planted faults | `make mutants` | 30 rows (15 in control logic): 25 killed, 3 proved equivalent, 2 waived with their reasons |
| Soak, seeds 101 to 108 | `make soak` | 0 of 8 pass, on the code before the checker's rebuild (see the known issues) |

Cells per unit from `make synth SYNTH_HIERARCHY=in_place`, which keeps each
unit's logic inside its own border, against the budget in the
specification's design notes. That run totals 153,400 cells with a worst
slack of -203.6 ps, and the layout estimate meets the clock with 49 ps to
spare. The plain `make synth` lets logic move across unit borders, comes out
4,050 cells smaller and counts 8,025 cells of the units at the top level.

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,817 + 8,820 | 18,000 |
| FEC decoder | 8,671 | 9,000 |
| CRC checker | 8,778 | 9,000 |
| Link tracker | 1,804 | 2,000 |
| Replay matchers (2) | 3,868 + 3,950 | 8,000 |
| Stream rebuilders (2) | 7,104 + 7,061 | 8,000 |
| Transaction framers (2) | 6,857 + 6,863 | 8,000 |
| Protocol checker | 53,927 | 24,000 |
| Trigger and filter | 5,135 | 5,000 |
| Capture ring | 4,451 | 5,000 |
| Register file and event merger | 12,481 + 4,438 | 12,000 |
| Top level, timestamp and reset synchronizer | 375 | 2,000 |
| Total | 153,400 | 110,000 planned, under 120,000 required |

Layout of each unit by `make pnr` at the reduced sizes, with the equivalence
of its routed netlist by `make pnr-equiv`. Slack is the worst after routing,
in ps, at the slow (WC) and fast (BC) corners. Layout cells include the
port, hold and tie buffers of the flow, and the minimum input delay of the
constraints makes the flow add hold buffers on the input paths. The first
eight rows ran on the RTL of commit 67a1e78, before this landing's changes to
the FEC syndromes, the trigger and the register file. The last four ran on
the RTL of commit 606eb6f.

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
| Transaction framer | 6,616 | 11,970 | 3,202.9 | 1,092.0 | -55.0 | 1,278.1 | 18.4 | 0 | equivalent |
| Protocol checker (8 x 64x28 macros) | 54,042 | 61,096 | 22,024.3 | 224.3 | 53.4 | 909.6 | 23.7 | 0 | equivalent |
| Event merger (its default queue depths) | 5,191 | 9,094 | 2,930.8 | 768.4 | 30.6 | 1,549.7 | 33.2 | 0 | equivalent |

## Known issues

Each line gives the issue and its reason.

- The block is over the required 120,000 cells (149,350 by `make synth`). The
  protocol checker takes 53,927 cells against its line of 24,000. It no
  longer keeps beat queues (it takes its headers from the framer's held
  beat), but its two tag tables take about 15,700 cells each, with their
  watch records, sweep and a 16-entry early queue, and its credit units
  about 6,150 each. The early queue (about 8,200 cells for both tables) was
  added so that a burst of unexpected completions after a reset is reported
  within 64 cycles. An earlier version of the rebuilt checker without it
  measured 45,459 cells alone.
- The framers grew from about 3,100 to 6,860 cells each, because a framer
  holds up to four beats (two stages and a two-beat skid) behind the
  checker's take. With three places a 32-flit hold drained no faster than
  flits arrive at full rate. Overlapping the release's arrival-time read with
  the previous flit might let three places serve, which would save about
  1,800 cells a framer. It has not been tried.
- The stream rebuilders take 14,165 cells against 8,000, the register file
  and event merger 16,919 against 12,000 (after narrowing each counter to
  its worst rate and a 4-entry event log), and the trigger 5,135 against
  5,000 in place (4,885 to 4,943 in other runs of the same code). The
  rebuilders' redesign (slots chosen by sequence number, or the arrival time
  taken with beat 3) has not been started. What remains of the register
  file is mostly the counters, their snapshot copies and the merger rows
  that the specification requires.
- Worst setup slack is -220.5 ps at 425 MHz in synthesis, in the protocol
  checker (a path from `now` to the timer event port, and one inside the
  credit units). The synthesis tool's layout estimate meets the clock.
- The protocol checker misses checks in these tests, each failing and listed
  as known in `dv/tests.list` with its figures. The transaction model now
  follows the specification's rules exactly instead of windows of its own,
  so six tests that passed with the windows now fail on the checker's
  deviations (`tb_txn_link_errors`, `tb_txn_gap_resync`,
  `tb_txn_review_r11`, `tb_txn_review_r6`, `tb_txn_check_latency` and
  `tb_txn_check_replay`).
  - `tb_order_full_rate`, `tb_order_overrun_rate`, `tb_txn_dense_reads`,
    `tb_txn_dense_writes`, `tb_txn_table_mix` and `tb_txn_review_s3`: the
    checker applies fewer headers than the traffic carries, so the hold
    memory fills, the release goes ahead without the ready and headers are
    left unchecked on legal traffic. Table bank conflicts add 0.38 cycles a
    group at 15.25 headers a flit with random tags, and only adjacent groups
    of the two directions share a cycle, so one-dword writes need 10 cycles a
    flit time of 9.06 when the flits of the two directions are two cycles
    apart. `tb_txn_table_mix` overruns at 30.5 headers and 31.6 table entries
    a flit time, under both of the specification's rates. In
    `tb_order_overrun_rate` the backlog keeps the window of dir 0 within three
    positions of full, so a selective NAK overflows it and one flit is lost.
  - `tb_txn_tag_reuse`: a reuse in a held flit is missed when the older
    read's completion is taken first but arrived later, because later
    completions displace the answered record.
  - `tb_txn_review_r6`: a flit with 59 reused tags reports none of the 28
    reuses the rules give, because the two watch-record places of a table
    fill.
  - `tb_txn_credit_wrap`: false credit overflows when a limit is more than
    32,767 above a count that lost credits in a gap, which the
    specification's comparison still allows.
  - `tb_txn_review_r11`: extra credit overflows. `tb_txn_hold_answers`: dir 1 meets the cross-direction rule,
    but dir 0 counts 36 checks unverifiable while its hold drains.
  - `tb_txn_check_latency` and `tb_latency`: an `EV_CHECK_OVERRUN` is
    reported on legal traffic one flit behind a replay, up to 409 cycles
    after its flit, because the release goes ahead without the ready when
    hold room runs low.
  - `tb_txn_link_errors`, `tb_txn_gap_resync`, `tb_txn_check_replay`: the
    unverifiable counts differ from the rules by 1 to 197.
- The checker's own timer queue drops a table's timer event without counting
  it when the queue is full, and when two reads of one table pair with early
  completions in one cycle only one event is kept. Both are silent losses
  found in a reading of the RTL, and no test shows them yet.
- The design review of the checker on the hold memory (rows H1 to H20 of the
  design review) names eleven covering tests that are not written yet, so
  those findings are not shown fixed.
- The transaction model still leaves some outcomes open: a 40-cycle window
  while the other direction drains a stored run, the event delay of an
  overrun, credit checks after a reset in mid-traffic and counts near the
  2^15 edge. It prints how many checks it left open, and the tests on a
  clean link with no hold require none.
- A completion timeout is reported three to four `CPL_TICK` periods after
  its read plus the sweep, and `CPL_TICK` values from 1 to 255 age as 256.
- The requester ID is compared as a 12-bit fold in the completion check,
  because the full 16 bits of 512 tags do not fit the SRAM limit, so
  differences that cancel in the fold are missed.
- A violation in held flit E+k is reported up to 252 cycles after the
  replay's last beat (`tb_txn_review_r5`), against 64, and 29 of 32 held
  flits miss it. The release now reads each flit's arrival time before its
  beat 0, so a hold drains at about 6.7 cycles a flit while new flits arrive.
- `make soak` failed on all eight seeds, run on the code before the checker's
  rebuild and not traced: seed 101, lost gaps at 978 to 985 although every
  copy was good at the monitor, and the model agrees with the design; 102,
  window drops, duplicates and late replays of dir 1 three under the model,
  and a go-back NAK whose 22 copies pair with a timeout; 103, an unexpected
  `EV_LATE_REPLAY` and 16 flits delivered from another copy than the model
  expects; 104, an unexpected `EV_LATE_REPLAY` and a lost gap; 105, an
  unexpected `EV_ALIGN_ACQUIRED` right after a flush and 39 unexpected
  flits; 106, an unexpected `EV_LATE_REPLAY`; 107, go-back NAKs whose
  copies pair with a timeout; 108, 13 flits delivered from a replayed copy
  about 700 cycles later than the model expects.
- `tb_coverage_park_full`: the reference model has no park queue, so it
  expects delivered the flit that the rebuilder drops when its two-entry
  queue for flits far beyond the window is full. `tb_coverage_flush_os`: an
  ordered-set beat in the flush cycle is counted in `ALIGN_OS_BEAT`, one more
  than the model, and the cause is not traced.
- The late-replay event that a reading of the RTL said could be lost when a
  gap is shown in the same cycle was not reproduced: `tb_late_at_gap` sweeps
  a late copy across a gap marker in 27 trials and every event arrives.
- The framer misses hold by 55 ps at the slow corner in `make pnr` (12
  violations), on the removal check of its flops from the `rst_n` input. At
  the unit level the reset comes straight from a port whose minimum input
  delay is shorter than the clock tree latency, and the flow's hold buffers
  did not cover it. In the block the reset comes from the reset
  synchronizer. A second attempt with a hold repair margin of 60 ps gave
  -58.6 ps, so the best figure is -55.0 ps, and the constraints were not
  changed.
- The layout runs each unit alone at the reduced sizes only, so the hold
  memory of the rebuilder is in flops there, the event merger has its
  default queue depths rather than the top level's, and the top level itself
  is not laid out. The port budgets of the shared constraints make the flow
  add hold buffers on input paths, so layout cell counts are above the
  synthesis counts.
- The gate-level test runs one test at zero delay with the timing checks
  off.
- Every proof is bounded, and the uniqueness proof's `bmc` runs only in
  `make formal`, not in CI.
- Verilator simulates two states, so the `$isunknown` checks of the outputs
  cannot fail in `make coverage`, and it draws other random numbers than the
  simulator for the same seed.
- Branch coverage is below 90% in a few modules (`blm_check_report` and `blm_rebuild_arrival` at 83.3%, `blm_txn_frame` at 86.0%).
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
  place (M025 to M029, M031, M036 and M037 of the checker, with M016, M018,
  M024 and M030 earlier). M041 survived its drawn test and is caught by
  `check_late_length`, written for it. M033 is caught only by
  `regs_evlog_ts`, a unit test of the event log with timestamps above 2^32.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached at full width in simulation time. The ring counters are
  checked at narrow widths by their unit tests.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
  They model the checker's hold on the release as a pause, which the
  framer's ready now carries.
