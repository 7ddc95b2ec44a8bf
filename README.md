# Basinet-LMON

Basinet-LMON is a passive monitor for both directions of a four-lane
flit-mode link, built to sit on the digital side of a retimer's receivers. It
unstripes each direction's lanes into 256-byte flits, checks them through one
FEC decoder and one CRC-64 checker that both directions share, tracks the
link's sequence numbers, acknowledgements and NAKs, and rebuilds each
direction's flit stream in sequence order across selective and go-back
replays. Software reads its status, statistics and events over APB4. The
block never drives anything back into the link.

The specification is `doc/interface.rst`. The design review table is
`doc/design_review.rst`, and the protocol model behind the replay rules is
described in `doc/replay_model.rst`.

## Block diagram

```
 pcs dir 0 --> lane aligner 0 --+                               +--> stream rebuilder 0 --> stream port 0
                                +--> FEC decoder --> CRC checker --> link tracker
 pcs dir 1 --> lane aligner 1 --+   (shared, one flit per 4 cycles) +--> stream rebuilder 1 --> stream port 1
                                          |               |                |
                                          +---- statistics and events -----+--> event merger --> event port
                                  APB4 register file: control, status, counters, snapshot, interrupts, event log
```

## Features

Built and tested today:

- x1, x2 and x4 lane widths, lane reversal and the three lane rates, with
  ordered-set removal, alignment on a start-of-data marker or after any
  ordered set, confirmation by two good flits and loss-of-alignment detection.
- A two-flit gearbox per direction into 64-byte beats, with clock-gated rows.
- One FEC decoder for both directions: round-robin arbitration per flit,
  syndromes of the three interleaves over four beats and correction of one
  symbol per interleave.
- A 512-bit-per-cycle CRC-64 checker with five flit status codes, which keeps
  miscorrections apart from uncorrectable flits, and the content signature.
- Per-direction sequence tracking, routing of acknowledgements and NAKs to the
  opposite direction, and detection of acknowledgements of unsent flits.
- Per-direction stream rebuilding with a 37-position hold window in 40 SRAM
  slots, duplicate drop, and gap markers with their reason.
- An APB4 register file with saturating statistics counters, atomic snapshot,
  interrupts and a 16-entry event log, fed by an event merger that coalesces
  repeats and counts every event it cannot queue.

Not built yet: the replay matcher, the transaction framers, the protocol
checker, the trigger sequencer and the capture ring. Their ports exist on the
top level and are held idle (`lmon_host_replay` reads zero and
`lmon_host_trigger` stays low), and their register ranges are reserved.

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
multiply driven nets, and the planted-fault table. It takes about five
minutes on eight cores.

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab` and `mutants`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each planted in a copy of `rtl/` and run against its test, and the equivalence proofs of the rows that no port can show |
| `make formal` | The SymbiYosys proofs of the stream rebuilder at the proof sizes (about 13 minutes, outside CI) |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
from the ASAP7 slow corner at 425 MHz (a 2,353 ps clock), before placement.

| Figure | Target | Result |
| --- | --- | --- |
| Tests | `make test` | 56 passed, 0 failed |
| Throughput: both directions at x4 and 24 Gb/s, back-to-back flits, one flit in 1,000 in error | `make test` (`tb_throughput`) | 200,094 flits delivered of 200,094 accepted by the far ends, none lost, duplicated or corrupted |
| Correction: every single-symbol error of every interleave | `make test` (`fec_single`, `tb_correction`) | all corrected, in both directions |
| Correction: 100,000 flits with two or three errors in one interleave | `make test` (`fec_multi`, `tb_correction`) | none delivered as good (67,227 uncorrectable, 32,773 miscorrected) |
| Reporting latency of link-level events | `make test` (`tb_latency`) | 20 cycles at most, against 64 |
| Cells, whole design as built | `make synth` | 64,952 cells |
| SRAM macros | `make synth` | 20 KiB (10 hold-buffer macros) |
| Worst setup slack, ideal clocks and no buffering | `make synth` | +39.2 ps |
| Timing with the synthesis tool's layout estimate | `make synth` | met, with 92 ps to spare |
| Rebuilder proofs at 8-flit buffers and 6-bit sequence numbers | `make formal` | 12 of 12 pass, every one bounded (depths 23 to 48) |
| Protocol models | `make model` | 5 of 5 configurations pass, and each of 13 rejected rules fails with its expected check |
| Planted faults | `make mutants` | 18 of 30 drawn so far: 14 killed, 3 proved equivalent, 1 waived with its reason |

Cells per unit from `make synth`, against the budget in the specification's
design notes:

| Unit | Cells | Budget |
| --- | --- | --- |
| Lane aligners (2) | 8,729 + 8,704 | 18,000 |
| FEC decoder | 8,661 | 9,000 |
| CRC checker | 7,811 | 9,000 |
| Link tracker | 923 | 2,000 |
| Stream rebuilders (2) | 4,949 + 4,945 | 8,000 |
| Register file and event merger | 13,154 + 4,345 | 12,000 |
| Top level, timestamp and reset synchronizer | 2,731 | 2,000 |
| Total as built | 64,952 | 110,000 planned for the whole block, 120,000 required |

## Known issues

Each line gives the issue and its reason.

- The replay matcher, transaction framers, protocol checker, trigger and
  capture ring are not built. `lmon_host_replay` reads zero, the trigger stays
  low, and their register blocks answer with `pslverr`. The scoreboard's check
  that every duplicate pairs with exactly one NAK or timeout is written but
  stays off (`+check_replay`) until the matcher exists.
- The stream rebuilders take 9,894 cells against a budget of 8,000 after two
  attempts at their area. A trial with clock-gated slot tags reached 8,278
  cells but made timing worse, so it was not kept.
- The register file and event merger take 17,499 cells against 12,000 after
  two attempts. The counters, their shadows, the event log and the merger
  queues alone need about 7,200 flops, which the specification's counter
  widths and depths fix.
- The top level counts 2,731 cells against 2,000. Synthesis moves part of the
  units' output selects across their borders into it, so the figure is not
  the top level's own logic alone.
- Timing is shown by synthesis only. Place and route, equivalence of the
  routed netlist and the gate-level test are not set up yet, so closure at
  425 MHz after layout is not shown.
  `make pnr` is to run unit by unit with the reduced sizes of the
  specification (an 8-flit hold window, a 64-entry replay table and a 4 KiB
  capture ring, set by `BLM_REDUCED`).
- The reporting latency of a violation in a held flit (design review R5) is
  not measured, because the checker that reports such violations is not
  built.
- Line and branch coverage are not measured, and there is no coverage target
  yet.
- Every rebuilder proof is bounded (depths 23 to 48). Unbounded engines did
  not close within 25 minutes. `make formal` takes about 13 minutes and is not
  part of CI. The link tracker has no proof.
- A proof trace shows the rebuilder waiting 16 cycles to start releasing a
  bound flit while a parked flit and hold-bank writes contend, against 8 in
  the plan's latency budget.
- An outage is counted in cycles with training included, so a long retrain
  that misses no flit still shows one realign gap (`tb_model_retrain` prints
  it). The protocol model's rule, which counts data beats only and places E
  from the far end's acknowledgement, is not adopted yet.
- A replayed copy of a flit that is still in the pipeline when the far end's
  acknowledgement arrives is not waited for, so the flit becomes a lost gap
  and the copy a late replay (`tb_model_ack_during_replay`). The protocol
  model recommends waiting for the copy.
- After more than 511 consecutive bad flits in one direction, the tracker's
  highest sequence lies half the sequence space behind, and the next new
  flits of that direction are classed as repeats until it catches up. This
  follows the specification and matters once the matcher uses the class.
- A third flit 64 or more positions beyond a full window is dropped and later
  gapped. It takes a second fault to get there.
- Counter saturation and carries between the halves of a 48-bit counter
  cannot be reached in simulation time, so they are checked by the design of
  the counters only.
- 12 of the 30 planted faults wait for the units not yet built. M008 is waived
  because it only shows with `RESEED_CFG.CYCLES` below the supported minimum
  of 64. `tb_realign_twice` runs with 12 anyway, as a stress case outside the
  specification.
- The protocol models check 4-bit sequence numbers and small windows. The
  full-size window of 37 positions and the 40 slots are derived from them,
  not checked, and a model with two errors and an outage was cut for time.
