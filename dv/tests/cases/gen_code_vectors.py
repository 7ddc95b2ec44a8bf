#!/usr/bin/env python3
# This script generated fec_vectors.txt and crc_vectors.txt in this folder.
#
# Run again from the repository root with:
#   python3 -m venv build/fec_tb/venv
#   build/fec_tb/venv/bin/pip install reedsolo==1.7.0 galois==0.4.12
#   build/fec_tb/venv/bin/python dv/tests/cases/gen_code_vectors.py
#
# The seeds are fixed, so a second run writes the same files.

import pathlib
import random
import sys

import galois
import numpy as np
import reedsolo

HERE = pathlib.Path(__file__).resolve().parent
FEC_FILE = HERE / "fec_vectors.txt"
CRC_FILE = HERE / "crc_vectors.txt"

FLIT_BYTES = 256
CRC_FIRST = 242
FEC_FIRST = 250
INTERLEAVES = 3
CHECK_SYMBOLS = 2
PRIMITIVE_POLY = 0x11D
CRC_POLY = 0x42F0E1EBA9EA3693
CRC_MASK = (1 << 64) - 1

GOOD_FLITS = 40
BAD_CRC_FLITS = 8
CRC_MESSAGES = 64
SEED_FLITS = 20251
SEED_CRC = 64182

RESULT_NAMES = ("CLEAN", "CORRECTED", "UNCORRECTABLE")


# Build the field tables
EXP = [0] * 512
LOG = [0] * 256
value = 1
for power in range(255):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x100:
        value ^= PRIMITIVE_POLY
for power in range(255, 512):
    EXP[power] = EXP[power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_div(a, b):
    if a == 0:
        return 0
    return EXP[(LOG[a] - LOG[b]) % 255]


def interleave_bytes(interleave):
    return list(range(interleave, FLIT_BYTES, INTERLEAVES))


# Compute the CRC bit by bit
def crc64(message):
    crc = 0
    for byte in message:
        crc ^= byte << 56
        for _ in range(8):
            if crc & (1 << 63):
                crc = ((crc << 1) ^ CRC_POLY) & CRC_MASK
            else:
                crc = (crc << 1) & CRC_MASK
    return crc


def flit_crc(flit):
    return crc64(flit[:CRC_FIRST])


def stored_crc(flit):
    return int.from_bytes(bytes(flit[CRC_FIRST:FEC_FIRST]), "big")


# Zero the acknowledged sequence, NAK kind and replay flag
def signature(flit):
    masked = bytearray(flit[:CRC_FIRST])
    masked[0] &= 0xE3
    masked[2] = 0x00
    masked[3] &= 0x3F
    return crc64(masked) >> 32


GF = galois.GF(2**8, irreducible_poly=PRIMITIVE_POLY, primitive_element=2)
GALOIS_RS = galois.ReedSolomon(255, 255 - CHECK_SYMBOLS, field=GF, c=0)
REEDSOLO_RS = reedsolo.RSCodec(CHECK_SYMBOLS, nsize=255, fcr=0, prim=PRIMITIVE_POLY, generator=2)


def gf_array_bytes(array):
    return [int(symbol) for symbol in np.asarray(array, dtype=np.uint8)]


# Encode with both libraries and require the same check symbols
def fec_encode(flit):
    for interleave in range(INTERLEAVES):
        positions = interleave_bytes(interleave)
        message = [flit[p] for p in positions[:-CHECK_SYMBOLS]]
        by_reedsolo = list(REEDSOLO_RS.encode(bytearray(message)))
        by_galois = gf_array_bytes(GALOIS_RS.encode(GF(message)))
        if by_reedsolo != by_galois:
            sys.exit(f"encoders disagree on interleave {interleave}")
        for p, symbol in zip(positions, by_reedsolo):
            flit[p] = symbol


# Apply the one-symbol syndrome-ratio rule to one interleave
def rule_decode(codeword):
    length = len(codeword)
    s0 = 0
    s1 = 0
    for index, symbol in enumerate(codeword):
        degree = length - 1 - index
        s0 ^= symbol
        s1 ^= gf_mul(symbol, EXP[degree])
    if s0 == 0 and s1 == 0:
        return "clean", list(codeword)
    if s0 == 0 or s1 == 0:
        return "uncorrectable", list(codeword)
    degree = LOG[gf_div(s1, s0)]
    if degree >= length:
        return "uncorrectable", list(codeword)
    fixed = list(codeword)
    fixed[length - 1 - degree] ^= s0
    return "corrected", fixed


def reedsolo_decode(codeword):
    try:
        _, corrected, _ = REEDSOLO_RS.decode(bytearray(codeword))
    except reedsolo.ReedSolomonError:
        return None
    return list(corrected)


def galois_decode(codeword):
    corrected, errors = GALOIS_RS.decode(GF(codeword), output="codeword", errors=True)
    if errors < 0:
        return None
    return gf_array_bytes(corrected)


# Name a library's outcome against the rule
def library_outcome(library_word, rule_state, rule_word, received):
    if library_word is None:
        return "u", rule_state == "uncorrectable"
    if library_word == received:
        return "-", rule_state == "clean"
    if library_word == rule_word:
        return "c", rule_state == "corrected"
    return "c*", False


def decode_flit(received):
    output = list(received)
    corrected = 0
    uncorrectable = False
    records = {"rs": [], "gf": []}
    notes = []
    for interleave in range(INTERLEAVES):
        positions = interleave_bytes(interleave)
        codeword = [received[p] for p in positions]
        state, fixed = rule_decode(codeword)
        for tag, decoder in (("rs", reedsolo_decode), ("gf", galois_decode)):
            word = decoder(codeword)
            outcome, agrees = library_outcome(word, state, fixed, codeword)
            records[tag].append(outcome)
            if not agrees:
                notes.append(f"interleave {interleave}: {tag} gave {outcome}, the rule gave {state}")
        if state == "uncorrectable":
            uncorrectable = True
        elif state == "corrected":
            corrected += 1
            for p, symbol in zip(positions, fixed):
                output[p] = symbol
    if uncorrectable:
        return 2, 0, list(received), records, notes
    if corrected:
        return 1, corrected, output, records, notes
    return 0, 0, output, records, notes


def flit_status(result, output):
    crc_good = flit_crc(output) == stored_crc(output)
    if result == 2:
        return "UNCORRECTABLE"
    if result == 1:
        return "CORRECTED" if crc_good else "MISCORRECTED"
    return "CLEAN" if crc_good else "CRC_ERROR"


def random_flit(rng, good_crc):
    flit = [rng.randrange(256) for _ in range(FLIT_BYTES)]
    crc = flit_crc(flit)
    if not good_crc:
        crc ^= 1 << rng.randrange(64)
    flit[CRC_FIRST:FEC_FIRST] = list(crc.to_bytes(8, "big"))
    flit[FEC_FIRST:] = [0] * (FLIT_BYTES - FEC_FIRST)
    fec_encode(flit)
    return flit


def random_errors(rng, interleave, count):
    positions = rng.sample(interleave_bytes(interleave), count)
    return [(p, rng.randrange(1, 256)) for p in sorted(positions)]


# Pick three error values whose syndromes cancel
def cancelling_errors(rng, interleave):
    positions = sorted(rng.sample(interleave_bytes(interleave), 3))
    length = len(interleave_bytes(interleave))
    degrees = [length - 1 - (p - interleave) // INTERLEAVES for p in positions]
    first = rng.randrange(1, 256)
    alpha = [EXP[d] for d in degrees]
    # Solve e1 + e2 + e3 = 0 and e1 a1 + e2 a2 + e3 a3 = 0 for e2 and e3
    second = gf_div(gf_mul(first, alpha[0] ^ alpha[2]), alpha[1] ^ alpha[2])
    third = first ^ second
    return list(zip(positions, [first, second, third]))


def hex_flit(flit):
    return "".join(f"{b:02x}" for b in flit)


def slots(pairs):
    padded = list(pairs) + [(0, 0)] * (3 - len(pairs))
    return " ".join(f"{p} {v:02x}" for p, v in padded)


def case_line(flit_id, label, base, errors, summary):
    received = list(base)
    for p, v in errors:
        received[p] ^= v
    result, symbols, output, records, notes = decode_flit(received)
    fixes = [(p, output[p]) for p in range(FLIT_BYTES) if output[p] != received[p]]
    status = flit_status(result, output)
    summary["cases"] += 1
    summary[status] = summary.get(status, 0) + 1
    lines = []
    for note in notes:
        summary["disagreements"] += 1
        lines.append(f"# flit {flit_id} {label}: {note}")
    if result == 1 and output != list(base):
        summary["wrong_codeword"] += 1
    lines.append(
        f"case {flit_id} {label} {len(errors)} {slots(errors)} "
        f"{RESULT_NAMES[result]} {symbols} {len(fixes)} {slots(fixes)} {status} "
        f"{' '.join(records['rs'])} {' '.join(records['gf'])}"
    )
    return lines


def fec_cases(rng, flit_id, base, good_crc, summary):
    lines = [case_line(flit_id, "clean", base, [], summary)]
    for interleave in range(INTERLEAVES):
        errors = random_errors(rng, interleave, 1)
        lines.append(case_line(flit_id, f"single{interleave}", base, errors, summary))
    if not good_crc:
        return lines
    every = [random_errors(rng, i, 1)[0] for i in range(INTERLEAVES)]
    lines.append(case_line(flit_id, "single_all", base, sorted(every), summary))
    for count, label in ((2, "double"), (2, "double"), (3, "triple"), (3, "triple")):
        interleave = rng.randrange(INTERLEAVES)
        errors = random_errors(rng, interleave, count)
        lines.append(case_line(flit_id, f"{label}{interleave}", base, errors, summary))
    single, double = rng.sample(range(INTERLEAVES), 2)
    errors = sorted(random_errors(rng, single, 1) + random_errors(rng, double, 2))
    lines.append(case_line(flit_id, f"mixed{single}{double}", base, errors, summary))
    if flit_id % 4 == 0:
        interleave = rng.randrange(INTERLEAVES)
        errors = cancelling_errors(rng, interleave)
        lines.append(case_line(flit_id, f"hidden{interleave}", base, errors, summary))
    return lines


def write_fec_vectors():
    rng = random.Random(SEED_FLITS)
    summary = {"cases": 0, "disagreements": 0, "wrong_codeword": 0}
    body = []
    total = GOOD_FLITS + BAD_CRC_FLITS
    for flit_id in range(total):
        good_crc = flit_id < GOOD_FLITS
        base = random_flit(rng, good_crc)
        body.append(f"flit {flit_id} {hex_flit(base)}")
        body.append(f"crc {flit_id} {flit_crc(base):016x} {stored_crc(base):016x} {signature(base):08x}")
        body.extend(sum(fec_cases(rng, flit_id, base, good_crc, summary), []))
        print(f"flit {flit_id + 1}/{total} written", flush=True)

    header = [
        "# FEC and CRC vectors for the flit code (reedsolo 1.7.0, galois 0.4.12)",
        "#",
        "# flit ID BYTES        encoded flit, byte 0 first",
        "# crc ID COMPUTED STORED SIGNATURE",
        "#                      CRC-64 over bytes 0..241, CRC held in bytes 242..249, content signature",
        "# case ID LABEL N P1 X1 P2 X2 P3 X3 RESULT SYMBOLS M Q1 V1 Q2 V2 Q3 V3 STATUS RS0 RS1 RS2 GF0 GF1 GF2",
        "#                      the flit ID received with byte Pi XORed with Xi (N of them),",
        "#                      decoded by the one-symbol rule to RESULT with SYMBOLS interleaves corrected",
        "#                      (0 when uncorrectable, as the bytes then pass uncorrected),",
        "#                      byte Qi replaced by Vi (M of them), flit status STATUS;",
        "#                      RSk and GFk are the outcomes of reedsolo and galois on interleave k:",
        "#                      '-' no error found, 'c' corrected as the rule, 'c*' corrected to another word,",
        "#                      'u' declared uncorrectable",
        "#",
        "# The expected result always comes from the one-symbol rule. Where a library",
        "# disagrees with it, a comment line before the case says so.",
        f"# cases {summary['cases']}, library disagreements {summary['disagreements']}, "
        f"corrections to a wrong codeword {summary['wrong_codeword']}",
        "# flit status " + ", ".join(f"{name} {summary.get(name, 0)}" for name in
                         ("CLEAN", "CORRECTED", "UNCORRECTABLE", "MISCORRECTED", "CRC_ERROR")),
    ]
    FEC_FILE.write_text("\n".join(header + body) + "\n")
    print(f"wrote {FEC_FILE.name}: {total} flits, {summary['cases']} cases, "
          f"{summary['disagreements']} library disagreements", flush=True)


def write_crc_vectors():
    rng = random.Random(SEED_CRC)
    check = crc64(b"123456789")
    if check != 0x6C40DF5F0B497347:
        sys.exit(f"CRC-64 check value is {check:016x}")
    lines = [
        "# CRC-64 (ECMA-182, initial value 0, no reflection, no final XOR), bitwise reference",
        "# LENGTH CRC BYTES (byte 0 first, '-' for an empty message)",
        f"{9} {check:016x} {b'123456789'.hex()}",
    ]
    lengths = [0, 1, 2, 7, 8, 63, 64, 65, 241, 242]
    lengths += [rng.randrange(0, CRC_FIRST + 1) for _ in range(CRC_MESSAGES - len(lengths))]
    for length in lengths:
        message = bytes(rng.randrange(256) for _ in range(length))
        lines.append(f"{length} {crc64(message):016x} {message.hex() or '-'}")
    CRC_FILE.write_text("\n".join(lines) + "\n")
    print(f"wrote {CRC_FILE.name}: {len(lengths) + 1} messages", flush=True)


# Check the field tables against galois
def check_field():
    for a in (1, 2, 0x53, 0xCA, 0xFF):
        for b in (1, 3, 0x8E, 0xFF):
            if gf_mul(a, b) != int(GF(a) * GF(b)):
                sys.exit(f"field tables disagree with galois at {a:02x} * {b:02x}")


if __name__ == "__main__":
    check_field()
    write_crc_vectors()
    write_fec_vectors()
