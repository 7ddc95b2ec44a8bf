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
  replayed copy still in the pipeline.
- A transaction framer per direction that locates every header of a 64-byte
  beat in the cycle it arrives and resynchronizes on the link header's start.
- A protocol checker for both directions that takes the next four headers
  of a beat each cycle per direction: credit accounting for three classes,
  256-tag outstanding-read tables with tag reuse, unexpected completion,
  length and completion timeout checks, parked checks behind the other
  direction's watermark, and overrun and unverifiable counts.
- A trigger with eight comparators on flit records, transactions and events,
  a four-state sequencer with occurrence counts, and the capture filter.
- A 32 KiB capture ring with pre- and post-trigger depth, header-only or full
  records with 64-bit timestamps, and a readout window.
- An APB4 register file with saturating statistics counters, atomic
  snapshot, interrupts and an 8-entry event log, fed by an event merger that
  coalesces repeats and counts every event it cannot queue.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module per file, with `blm_lmon.f` (the full-size design), `blm_lmon_assert.f` (bound checkers) and `blm_macro_sim.f` (SRAM and clock-gate cell models) |
| `rtl/assert/` | Checker modules bound into the units for simulation |
| `dv/` | Testbenches, the test list, code vectors, protocol models, proofs and planted-fault tests |
| `doc/` | The specification, the design review and the protocol model report |
| `syn/` | Timing constraints |
| `sw/` | The C register header and the script that generates it from the specification |
| `tools/` | Everything specific to the synthesis, simulation, layout and equivalence tools, described in `tools/README.rst` |

## Building and testing

The test command is `make ci`. It runs lint (Verilator and slang), every
test in `dv/tests.list` in the simulator with the bound checkers on, an
elaboration check that refuses latches, combinational loops and undriven or
multiply driven nets, line and branch coverage in Verilator, every proof but
the longest, and the planted-fault table. A test marked `known:` in the test
list still runs and its failure is printed, but it does not fail the run. It
takes about 21 minutes on eight cores.

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab`, `coverage`, `formal` without the uniqueness proof's `bmc`, and `mutants`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz. `SYNTH_HIERARCHY=in_place` keeps each unit's logic inside its own border for per-unit figures |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of `rtl/` and run against its test, and the equivalence proofs of the rows that no port can show |
| `make formal` | The SymbiYosys proofs of the stream rebuilder and the replay matcher at the proof sizes |
| `make soak` | The constrained-random mixed test on eight more seeds (101 to 108) with 3,000,000 cycles of new traffic each, from `dv/soak.list` (outside CI) |
| `make coverage` | Line and branch coverage of the RTL and the test plan's cover points from the tests in `dv/coverage/tests.txt`, built in Verilator |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
from the ASAP7 slow corner at 425 MHz (a 2,353 ps clock), before placement.

| Figure | Target | Result |
| --- | --- | --- |
| Tests | `make test` | 156 passed, 5 failed, and every failure is a known issue below |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,076 flits delivered of 200,076 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (67,228 uncorrectable, 32,772 miscorrected) |
| Reporting latency of link-level events | `make test` (`tb_latency`) | 20 cycles at most, against 64 |
| Reporting latency of a violation in held flit E+k | `make test` (`tb_txn_review_r5`) | 43 cycles for E+1 to 216 cycles for E+32 after the replay's last beat, 29 of 32 beyond 64 |
| Cells, whole design | `make synth` | 148,743 cells, against under 120,000 required |
| SRAM macros | `make synth` | 55.875 KiB in 24 macros (10 hold-buffer, 2 replay-table, 8 tag-data and 4 capture macros), against under 56 KiB |
| Worst setup slack, ideal clocks and no buffering | `make synth` | -270.0 ps, in the protocol checker's tag service |
| Timing with the synthesis tool's layout estimate | `make synth` | met with 68 ps to spare |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 12 of 12 pass, every one bounded (depths 23 to 48). The `unique` proof's `bmc` took 42 minutes and runs only in `make formal` |
| Matcher proofs at 8 entries and 6-bit sequence numbers | `make formal` | the bounded proof passes at depth 28 and the cover task reaches its 7 cover points |
| Line and branch coverage of the RTL, 62 tests in Verilator | `make coverage` | 98.5% of lines, 94.1% of branches, 52 of 52 cover-point bins |
| Protocol models | `make model` | 5 of 5 configurations pass, and each of 13 rejected rules fails with its expected check (the models have not changed since that run) |
| Planted faults | `make mutants` | 30 of 30 drawn (15 in control logic): 24 killed, 4 proved equivalent, 2 waived with their reasons |

Cells per unit from `make synth SYNTH_HIERARCHY=in_place`, which keeps each
unit's logic inside its own border, against the budget in the
specification's design notes. That run totals 152,452 cells with a worst
slack of -173.8 ps. The plain `make synth` lets logic move across unit
borders and comes out 3,709 cells smaller, but it counts 11,585 cells of the
units at the top level.

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,815 + 8,821 | 18,000 |
| FEC decoder | 9,254 | 9,000 |
| CRC checker | 8,965 | 9,000 |
| Link tracker | 1,763 | 2,000 |
| Replay matchers (2) | 3,930 + 3,908 | 8,000 |
| Stream rebuilders (2) | 6,892 + 6,876 | 8,000 |
| Transaction framers (2) | 3,119 + 3,128 | 8,000 |
| Protocol checker | 58,425 | 24,000 |
| Trigger and filter | 5,394 | 5,000 |
| Capture ring | 4,423 | 5,000 |
| Register file and event merger | 14,158 + 4,208 | 12,000 |
| Top level, timestamp and reset synchronizer | 373 | 2,000 |
| Total | 152,452 | 110,000 planned, under 120,000 required |

## Known issues

Each line gives the issue and its reason.

- The block is over the required 120,000 cells (148,743 by `make synth`), and
  the protocol checker is the cause. After two attempts it takes 58,425 cells
  against its line of 24,000 (59,984 alone). The second attempt takes four
  headers a cycle per direction instead of eight, finds timeouts by a sweep,
  registers the flush locally and moved the worst slack from -1,216 ps to
  -270 ps. Its two header queues of eight 64-byte beats take about 10,000
  cells each. Four beats overran legal traffic and six broke the two-limit
  credit history, so meeting the line needs the release to stop beat by beat
  into the hold memory, which the specification does not provide today.
- Worst setup slack is -270.0 ps at 425 MHz in synthesis, in the checker's
  tag service (the lookups that find apparent failures), which needs a
  pipeline stage. The synthesis tool's layout estimate meets the clock.
- The stream rebuilders take 13,768 cells against 8,000 after two attempts
  (the check mark is now 32 bits). Passing the flit's arrival time with
  beat 3 would let the timestamp row be written at once and save about 400
  cells per direction, but it changes the CRC checker's beat interface.
- The register file and event merger take 18,366 cells against 12,000 after
  three attempts. The counters, their snapshot copies, the log and the merger
  rows need about 8,900 flops, which the specification's counter widths fix.
- The trigger takes 5,394 cells against 5,000 after two attempts. Keeping only
  the compiled masks measured 4,832 cells, but CMP_VALUE and CMP_MASK would
  then read back only the field's bits, so it was not adopted.
- The FEC decoder takes 9,254 cells against 9,000 when its logic stays inside
  its border (8,746 in the plain `make synth`).
- The protocol checker misses checks in these tests, each failing and listed
  as known in `dv/tests.list`: `tb_txn_tag_reuse` (a reuse passes when the
  completion of the older read reaches the checker before the reuse is
  queued, although it arrived later), `tb_txn_dense_reads` (one-dword reads
  overrun the checker on a clean link once the rebuilder releases despite the
  pause near a full hold, so dense legal traffic is not yet checked in full),
  and `check_random_s2` and `check_random_s3` (a parked check reaches the
  event port 63 cycles after its flit's arrival, one over the budget).
- When both kept credit limits arrived after a transaction, an overflow is
  judged against the later limit by a 16-bit wraparound comparison, which
  reads more than 32,767 credits of headroom as an overflow. A parked credit
  check decided late can therefore report a false overflow.
- On busy traffic a credit check that must wait is parked only when the
  checker's queue is empty, and otherwise counted unverifiable, as the
  specification allows. The credit tests therefore require one reported
  overflow per direction and accept the others as unverifiable.
- The transaction model judges some timing-dependent outcomes with windows
  of its own, not from the specification: 8 cycles for a reuse racing its
  completion, -8 to +16 cycles for the credit-limit history and a 64-cycle
  margin for tables in doubt.
- A completion timeout is reported up to about 32 cycles after its tick, plus
  one cycle per timeout already waiting, because the tables are swept eight
  tags a cycle. `CPL_TICK` values from 1 to 255 age as 256.
- The requester ID is compared as a 12-bit fold in the completion check,
  because the full 16 bits of 512 tags do not fit the SRAM limit, so
  differences that cancel in the fold are missed.
- A violation in held flit E+k is reported up to 216 cycles after the
  replay's last beat (`tb_txn_review_r5`), against 64, and 29 of 32 held
  flits miss it. Held flits drain at 7 to 13 cycles a flit while new flits
  arrive, not 4, because arrivals take the hold banks first.
- The uniqueness proof's `bmc` (42 minutes) runs only in `make formal`, not
  in CI, and the constrained-random soak (`make soak`) has never been run.
- Verilator simulates two states, so the `$isunknown` checks of the outputs
  cannot fail in `make coverage`, and it draws other random numbers than the
  simulator for the same seed. Each of the three tests written for cover
  points hits its bin on one seed.
- Branch coverage is below 90% in a few modules (`blm_rebuild_decide` at
  73.5%, among others), although the total passes.
- The capture ring keeps two tail entries, enough while a flit's record comes
  at most about 10 cycles after its beat 0 (7 at the top level). The bound
  checker `a_tail_free` stops a test that breaks this.
- The event log keeps 8 entries, so a burst overruns it sooner. Every event
  that does not fit is counted in EVENT_LOST and raises its interrupt.
- A late-replay event of the rebuilder may be dropped without a count when a
  gap is shown in the same cycle. This was seen in a reading of the RTL and
  has not been checked by a test.
- Timing is shown by synthesis only. Place and route, equivalence of the
  routed netlist and the gate-level test are not set up yet. `make pnr` is to
  run unit by unit with the reduced sizes of the specification (an 8-flit hold
  window, a 64-entry replay table and a 4 KiB capture ring, set by
  `BLM_REDUCED`), and the layout needs the 64x28 macro as well.
- Every proof is bounded.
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
  Four rows left the table because their lines are gone, and new rows were
  drawn in their place: M016 and M018 (the statistics counters were
  rebuilt), M030 (an unreachable bank-conflict branch of the checker,
  replaced by the assertion `a_lookup_has_bank`) and M024 (the trigger's
  comparators were rewritten). M033 is caught only by
  `regs_evlog_ts`, a unit test of the event log with timestamps above 2^32,
  which no top-level simulation reaches.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached at full width in simulation time. The ring counters are
  checked at narrow widths by their unit test.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
