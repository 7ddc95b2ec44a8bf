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
test in `dv/tests.list` in the simulator with the bound checkers on, and an
elaboration check that refuses latches, combinational loops and undriven or
multiply driven nets.

| Target | What it does |
| --- | --- |
| `make ci` | `lint`, `test` and `elab`, as CI runs them |
| `make test TESTS=REGEX` | Only the tests whose names match |
| `make synth` | Full-size synthesis at the ASAP7 slow corner at 425 MHz |
| `make model` | The Murphi protocol models (outside CI) |
| `make mutants` | The planted-fault runs listed in `dv/mutants/mutants.tsv` |
| `make formal` | The SymbiYosys proofs of the stream rebuilder |

`.ci/run` installs what the build needs and calls `make ci`.

## Measured results

## Known issues
