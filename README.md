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
- A protocol checker for both directions: credit accounting for three
  classes, 256-tag outstanding-read tables with tag reuse, unexpected
  completion, length and completion timeout checks, parked checks behind the
  other direction's watermark, and overrun and unverifiable counts.
- A trigger with eight comparators on flit records, transactions and events,
  a four-state sequencer with occurrence counts, and the capture filter.
- A 32 KiB capture ring with pre- and post-trigger depth, header-only or full
  records with 64-bit timestamps, and a readout window.
- An APB4 register file with saturating statistics counters, atomic
  snapshot, interrupts and a 16-entry event log, fed by an event merger that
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
multiply driven nets, and the planted-fault table. A test marked `known:` in
the test list still runs and its failure is printed, but it does not fail the
run. It takes about 11 minutes on eight cores.

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab` and `mutants`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of `rtl/` and run against its test, and the equivalence proofs of the rows that no port can show |
| `make formal` | The SymbiYosys proofs of the stream rebuilder and the replay matcher at the proof sizes (outside CI) |
| `make soak` | The constrained-random mixed test on eight more seeds (101 to 108) with 3,000,000 cycles of new traffic each, from `dv/soak.list` (outside CI) |
| `make coverage` | Line and branch coverage of the RTL from the tests in `dv/coverage/tests.txt`, built in Verilator (outside CI) |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
from the ASAP7 slow corner at 425 MHz (a 2,353 ps clock), before placement.

| Figure | Target | Result |
| --- | --- | --- |
| Tests | `make test` | 149 passed, 8 failed, and every failure is a known issue below |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,076 flits delivered of 200,076 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (67,228 uncorrectable, 32,772 miscorrected) |
| Reporting latency of link-level events | `make test` (`tb_latency`) | 20 cycles at most, against 64 |
| Reporting latency of a violation in held flit E+k | `make test` (`tb_txn_review_r5`) | 33 cycles for E+1 to 208 cycles for E+31, after the replay's last beat |
| Cells, whole design | `make synth` | 177,258 cells, against under 120,000 required |
| SRAM macros | `make synth` | 55.875 KiB in 24 macros (10 hold-buffer, 2 replay-table, 8 tag-data and 4 capture macros), against under 56 KiB |
| Worst setup slack, ideal clocks and no buffering | `make synth` | -1,216.2 ps, in the protocol checker |
| Timing with the synthesis tool's layout estimate | `make synth` | missed by 851 ps |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 11 of 12 pass, every one bounded (depths 23 to 48). The `unique` proof was stopped at its one-hour limit with no failure up to step 29 of 32 |
| Matcher proofs at 8 entries and 6-bit sequence numbers | `make formal` | the bounded proof passes at depth 28 and the cover task reaches its 7 cover points |
| Line and branch coverage of the RTL, 59 top-level tests in Verilator | `make coverage` | 97.6% of lines, 92.9% of branches, 47 of 52 cover-point bins |
| Protocol models | `make model` | 5 of 5 configurations pass, and each of 13 rejected rules fails with its expected check (the models have not changed since that run) |
| Planted faults | `make mutants` | 30 of 30 drawn (15 in control logic): 24 killed, 4 proved equivalent, 2 waived with their reasons |

Cells per unit from `make synth`, against the budget in the specification's
design notes. Synthesis moves logic across unit borders, mostly out of the
protocol checker, into the top-level line. The checker synthesized alone
(`make synth SYNTH_TOP=blm_proto_check`) takes 77,990 cells.

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,595 + 8,671 | 18,000 |
| FEC decoder | 8,658 | 9,000 |
| CRC checker | 8,324 | 9,000 |
| Link tracker | 1,474 | 2,000 |
| Replay matchers (2) | 3,450 + 3,455 | 8,000 |
| Stream rebuilders (2) | 5,625 + 5,975 | 8,000 |
| Transaction framers (2) | 2,725 + 2,717 | 8,000 |
| Protocol checker | 66,023 | 24,000 |
| Trigger and filter | 8,921 | 5,000 |
| Capture ring | 4,801 | 5,000 |
| Register file and event merger | 12,565 + 4,901 | 12,000 |
| Top level, timestamp and reset synchronizer | 20,378 | 2,000 |
| Total | 177,258 | 110,000 planned, under 120,000 required |

## Known issues

Each line gives the issue and its reason.

- The block is far over the required 120,000 cells (177,258) and misses
  425 MHz, and the protocol checker is the cause. It takes eight headers a
  cycle per direction with multi-port tag tables, deep header queues and a
  wait path, and came to 77,990 cells alone against its line of 24,000. It
  must be redesigned, for example at four headers a cycle with the rebuilder
  pausing every release while the checker's queue is nearly full, which the
  legal rates allow. Its worst path (a parked-check decision into the credit
  counters and the tag banks) sets the whole block's slack.
- The trigger takes 8,921 cells against 5,000. Its comparator array compares
  16 transaction headers with 8 comparators every cycle. Letting only four
  comparators take transactions measured 6,468 cells, but that changes the
  register map and was not adopted.
- The register file and event merger take 17,466 cells against 12,000. The
  counters, their shadows and the event log need about 7,900 flops, which the
  specification's counter widths and log depth fix, and the counters now
  carry through shared adders in a ring.
- The stream rebuilders take 11,600 cells against 8,000. The check mark that
  the protocol checker needs added about 300 cells each.
- The protocol checker misses checks in these tests, each failing and listed
  as known in `dv/tests.list`: `tb_txn_tag_reuse` (two tag reuses whose
  completions race the parked check), `tb_txn_review_r6` (mass completion
  timeouts not reported), `tb_txn_review_s3` and `tb_txn_review_r11` (checks
  in held flits missed, unverifiable counts above the model's bound),
  `tb_txn_review_r5` (length errors of held flits), `tb_txn_dense_reads`
  (overruns and window drops with dense one-dword reads, so dense legal
  traffic is not yet checked in full), and `check_random_s2` and
  `check_random_s3` (a parked check reaches the event port 63 cycles after its
  flit's arrival, one over the budget).
- The requester ID is compared as a 12-bit fold in the completion check,
  because the full 16 bits of 512 tags do not fit the SRAM limit, so
  differences that cancel in the fold are missed.
- A violation in held flit E+k is reported up to 208 cycles after the
  replay's last beat (`tb_txn_review_r5`), against 64. Held flits drain at 7
  to 13 cycles a flit while new flits arrive, not 4, because arrivals take the
  hold banks first.
- `make coverage` fails. Seven top-level tests fail only in Verilator
  (among them `tb_regs_reset_values`, `tb_review_r9_outage` and
  `tb_bad_burst`, which pass in the simulator), and five cover-point bins are
  never hit (two corrected symbols in one flit, the reserved tracker class,
  and a loss of alignment from a marker inside a flit, from the uncorrectable
  limit or from clearing CTRL.ENABLE). Coverage, the proofs and a longer soak
  (`make soak`, never run) are outside CI, which runs lint, test, elab and
  mutants.
- Timing is shown by synthesis only. Place and route, equivalence of the
  routed netlist and the gate-level test are not set up yet. `make pnr` is to
  run unit by unit with the reduced sizes of the specification (an 8-flit hold
  window, a 64-entry replay table and a 4 KiB capture ring, set by
  `BLM_REDUCED`), and the layout needs the 64x28 macro as well.
- Every proof is bounded. The rebuilder proofs ran before the last change to
  the check mark, which none of them reads.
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
  Three rows left the table because their lines are gone, and new rows were
  drawn in their place: M016 and M018 (the statistics counters were
  rebuilt) and M030 (an unreachable bank-conflict branch of the checker,
  replaced by the assertion `a_lookup_has_bank`). M033 is caught only by
  `regs_evlog_ts`, a unit test of the event log with timestamps above 2^32,
  which no top-level simulation reaches.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached at full width in simulation time. The ring counters are
  checked at narrow widths by their unit test.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
