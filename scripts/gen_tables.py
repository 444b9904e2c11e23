#!/usr/bin/env python3
"""Generate the CRC and Reed-Solomon constant tables in rtl/include/."""

import argparse
import os
import random
import sys
import zlib

import reedsolo

CRC_BYTES = 244
HDR_BITS = 32
RS_NSYM = 4
RS_NSIZE = 128
RS_PRIM = 0x11D
CRC_POLY_REFLECTED = 0xEDB88320
SHIFT_STEPS = 8
CHECK_FLITS = 200


# CRC algebra
def crc_delta(position, bit):
    """CRC change caused by flipping one bit of the 244 CRC bytes."""
    message = bytearray(CRC_BYTES)
    message[position] ^= 1 << bit
    return zlib.crc32(bytes(message)) ^ zlib.crc32(bytes(CRC_BYTES))


def crc_zero_byte(state):
    """Linear part of the reflected CRC-32 register after one zero byte."""
    for _ in range(8):
        state = (state >> 1) ^ (CRC_POLY_REFLECTED if state & 1 else 0)
    return state


def mat_apply(columns, vector):
    result = 0
    for index, column in enumerate(columns):
        if (vector >> index) & 1:
            result ^= column
    return result


def mat_mul(left, right):
    return [mat_apply(left, column) for column in right]


def crc_tables():
    hdr_cols = [crc_delta(bit // 8, bit % 8) for bit in range(HDR_BITS)]
    last_cols = [crc_delta(CRC_BYTES - 1, bit) for bit in range(8)]
    step = [crc_zero_byte(1 << bit) for bit in range(32)]
    shift_mats = [step]
    for _ in range(1, SHIFT_STEPS):
        shift_mats.append(mat_mul(shift_mats[-1], shift_mats[-1]))
    nop_base = zlib.crc32(bytes(CRC_BYTES))
    return hdr_cols, last_cols, shift_mats, nop_base


def crc_position_delta(last_cols, shift_mats, position, bit):
    """Rebuild a byte's CRC delta the way the hardware will, from the tables."""
    distance = CRC_BYTES - 1 - position
    value = last_cols[bit]
    for step in range(SHIFT_STEPS):
        if (distance >> step) & 1:
            value = mat_apply(shift_mats[step], value)
    return value


# GF(2^8) and RS generator
def gf_tables():
    exp = [0] * 256
    log = [0] * 256
    value = 1
    for power in range(255):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= RS_PRIM
    exp[255] = exp[0]
    inv = [0] * 256
    for value in range(1, 256):
        inv[value] = exp[(255 - log[value]) % 255]
    return exp, log, inv


def gf_mul(exp, log, left, right):
    if left == 0 or right == 0:
        return 0
    return exp[(log[left] + log[right]) % 255]


def rs_generator(exp, log):
    """Coefficients of prod (x - alpha^i), lowest degree first."""
    poly = [1]
    for root in range(RS_NSYM):
        next_poly = [0] * (len(poly) + 1)
        for degree, coefficient in enumerate(poly):
            next_poly[degree + 1] ^= coefficient
            next_poly[degree] ^= gf_mul(exp, log, coefficient, exp[root])
        poly = next_poly
    return poly


def rs_parity(exp, log, gen, data):
    """Systematic parity by LFSR division, highest-degree parity first."""
    remainder = [0] * RS_NSYM
    for symbol in data:
        feedback = symbol ^ remainder[RS_NSYM - 1]
        for degree in range(RS_NSYM - 1, 0, -1):
            remainder[degree] = remainder[degree - 1] ^ gf_mul(exp, log, feedback, gen[degree])
        remainder[0] = gf_mul(exp, log, feedback, gen[0])
    return remainder[::-1]


# self-check against zlib and reedsolo
def check(hdr_cols, last_cols, shift_mats, nop_base, exp, log, inv, gen):
    failures = []
    rng = random.Random(0x4D525431)
    codec = reedsolo.RSCodec(RS_NSYM, nsize=RS_NSIZE, fcr=0, prim=RS_PRIM, generator=2, c_exp=8)

    for _ in range(CHECK_FLITS):
        old = bytearray(rng.getrandbits(8) for _ in range(CRC_BYTES))
        new = bytearray(old)
        for position in range(4):
            new[position] = rng.getrandbits(8)
        hdr_old = int.from_bytes(old[0:4], "little")
        hdr_new = int.from_bytes(new[0:4], "little")
        predicted = zlib.crc32(bytes(old)) ^ mat_apply(hdr_cols, hdr_old ^ hdr_new)
        if predicted != zlib.crc32(bytes(new)):
            failures.append("header delta matrix")
            break

    nop = bytearray(CRC_BYTES)
    nop[0:4] = rng.getrandbits(32).to_bytes(4, "little")
    hdr = int.from_bytes(nop[0:4], "little")
    if zlib.crc32(bytes(nop)) != nop_base ^ mat_apply(hdr_cols, hdr):
        failures.append("NOP base")

    for position in range(CRC_BYTES):
        for bit in range(8):
            if crc_position_delta(last_cols, shift_mats, position, bit) != crc_delta(position, bit):
                failures.append(f"position delta byte {position} bit {bit}")
    for _ in range(CHECK_FLITS):
        flit = bytearray(rng.getrandbits(8) for _ in range(CRC_BYTES))
        position = rng.randrange(CRC_BYTES)
        error = rng.randrange(1, 256)
        delta = 0
        for bit in range(8):
            if (error >> bit) & 1:
                delta ^= crc_position_delta(last_cols, shift_mats, position, bit)
        bad = bytearray(flit)
        bad[position] ^= error
        if zlib.crc32(bytes(bad)) ^ zlib.crc32(bytes(flit)) != delta:
            failures.append("byte error delta")
            break

    rs_exp = [int(value) for value in reedsolo.gf_exp[:256]]
    rs_log = [int(value) for value in reedsolo.gf_log[:256]]
    if rs_exp != exp or any(rs_log[value] != log[value] for value in range(1, 256)):
        failures.append("GF exp/log")
    if any(gf_mul(exp, log, value, inv[value]) != 1 for value in range(1, 256)):
        failures.append("GF inverse")
    expected_gen = list(reedsolo.rs_generator_poly(RS_NSYM, fcr=0, generator=2))
    if expected_gen != gen[::-1]:
        failures.append("RS generator")

    for _ in range(CHECK_FLITS):
        data = bytearray(rng.getrandbits(8) for _ in range(RS_NSIZE - RS_NSYM))
        encoded = codec.encode(bytes(data))
        if list(encoded[-RS_NSYM:]) != rs_parity(exp, log, gen, data):
            failures.append("RS parity")
            break
    return failures


# Verilog output
def hex_literal(width, value):
    return f"{width}'h{value:0{width // 4}x}"


def packed_lines(name, width, values, per_line, label):
    lines = [f"localparam [{width * len(values) - 1}:0] {name} = {{"]
    groups = []
    for high in range(len(values) - 1, -1, -per_line):
        low = max(high - per_line + 1, 0)
        value = 0
        for index in range(high, low - 1, -1):
            value = (value << width) | values[index]
        groups.append((hex_literal(width * (high - low + 1), value), f"{label} {high}:{low}"))
    for number, (literal, comment) in enumerate(groups):
        separator = "," if number < len(groups) - 1 else ""
        lines.append(f"  {literal}{separator}  // {comment}")
    lines.append("};")
    return lines


def write_file(path, body):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(body) + "\n")


def crc_file(hdr_cols, last_cols, shift_mats, nop_base):
    body = [
        "// Generated by scripts/gen_tables.py, do not edit.",
        "// CRC-32 deltas: header columns, byte 243 columns, and byte-shift matrices Z^(2^j).",
        "/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole table",
        "",
        "// Column i is the CRC change from flipping header bit i (flit byte i/8, bit i%8).",
    ]
    for bit, column in enumerate(hdr_cols):
        body.append(f"localparam [31:0] MRT_CRC_HDR_COL_{bit} = {hex_literal(32, column)};")
    body.append("")
    body.append("// header delta matrix M, column i at bits 32i+31:32i")
    body.append("localparam [1023:0] MRT_CRC_HDR_MAT = {")
    for bit in range(HDR_BITS - 1, -1, -1):
        separator = "," if bit else ""
        body.append(f"  MRT_CRC_HDR_COL_{bit}{separator}")
    body.append("};")
    body += [
        "",
        "// CRC of a NOP with zero payload is MRT_CRC_NOP_BASE ^ M * hdr",
        f"localparam [31:0] MRT_CRC_NOP_BASE = {hex_literal(32, nop_base)};",
        "",
        "// The CRC change from flipping bit k of byte p (0 to 243) is",
        "// Z^(243-p) * MRT_CRC_LAST_COLS[32k+31:32k], where Z advances a CRC difference",
        "// by one zero byte. MRT_CRC_SHIFT_MATS holds Z^(2^j) at bits 1024j+1023:1024j",
        "// (column i at 32i+31:32i), so bit j of 243-p selects matrix j.",
    ]
    body += packed_lines("MRT_CRC_LAST_COLS", 32, last_cols, 1, "bit")
    body.append("")
    flat = [column for matrix in shift_mats for column in matrix]
    body += packed_lines("MRT_CRC_SHIFT_MATS", 32, flat, 4, "columns")
    body += ["", "/* verilator lint_on UNUSEDPARAM */"]
    return body


def rs_file(exp, log, inv, gen):
    body = [
        "// Generated by scripts/gen_tables.py, do not edit.",
        "// RS(128,124) generator and GF(2^8) tables (poly 0x11D), entry i at bits 8i+7:8i.",
        "/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole table",
        "",
        "// g(x) = x^4 + g3 x^3 + g2 x^2 + g1 x + g0 = (x - 1)(x - a)(x - a^2)(x - a^3)",
    ]
    for degree in range(RS_NSYM):
        body.append(f"localparam [7:0] MRT_RS_GEN_{degree} = {hex_literal(8, gen[degree])};")
    names = ", ".join(f"MRT_RS_GEN_{degree}" for degree in range(RS_NSYM - 1, -1, -1))
    body.append(f"localparam [31:0] MRT_RS_GEN = {{{names}}};")
    body += ["", "// alpha^i, with entry 255 = alpha^0 = 1"]
    body += packed_lines("MRT_GF_EXP", 8, exp, 16, "entries")
    body += ["", "// log of x for x = 1 to 255, entry 0 is 0 and must not be used"]
    body += packed_lines("MRT_GF_LOG", 8, log, 16, "entries")
    body += ["", "// multiplicative inverse, entry 0 is 0"]
    body += packed_lines("MRT_GF_INV", 8, inv, 16, "entries")
    body += ["", "/* verilator lint_on UNUSEDPARAM */"]
    return body


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("--out", default=os.path.join(root, "rtl", "include"))
    args = parser.parse_args()

    hdr_cols, last_cols, shift_mats, nop_base = crc_tables()
    exp, log, inv = gf_tables()
    gen = rs_generator(exp, log)

    failures = check(hdr_cols, last_cols, shift_mats, nop_base, exp, log, inv, gen)
    if failures:
        for failure in failures[:20]:
            print(f"FAIL gen_tables: {failure}")
        sys.exit(1)
    print("PASS gen_tables self-check")

    write_file(os.path.join(args.out, "mrt_crc_tab.vh"), crc_file(hdr_cols, last_cols, shift_mats, nop_base))
    write_file(os.path.join(args.out, "mrt_rs_tab.vh"), rs_file(exp, log, inv, gen))
    print(f"wrote mrt_crc_tab.vh and mrt_rs_tab.vh in {args.out}")


if __name__ == "__main__":
    main()
