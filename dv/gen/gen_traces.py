#!/usr/bin/env python3
"""Fixed-seed generators for the top-level traces and the rounding vectors.

Writes dv/tests/cases/*.hex, read by $readmemh in the testbench, or the same
files into the folder given as the only argument. Run from the repository
root: python3 dv/gen/gen_traces.py [FOLDER]
"""
import os
import sys

import ml_dtypes
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "dv", "tests", "cases")
COMMAND = "python3 dv/gen/gen_traces.py"
MASK64 = np.uint64(0xFFFFFFFFFFFFFFFF)

FP32_NAN = 0x7FC00000
BF16_NAN = 0x7FC0
OP_LOOKUP = 0
OP_UPDATE = 1
FMT_FP32 = 0
FMT_BF16 = 1
TRACE_MAGIC = 0xB27E
POOL_ROWS = 32


def header(handle, what):
    handle.write(f"// Generated file, do not edit. {what}\n")
    handle.write(f"// Written by {COMMAND} (fixed seeds).\n")


# Memory default contents, the same function as mem_default_word in the testbench
def splitmix64(values):
    with np.errstate(over="ignore"):
        z = (values + np.uint64(0x9E3779B97F4A7C15)) & MASK64
        z = ((z ^ (z >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)) & MASK64
        z = ((z ^ (z >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)) & MASK64
        return z ^ (z >> np.uint64(31))


def default_half(bits):
    sign = bits & 1
    exponent = 120 + ((bits >> 1) & 7)
    mantissa = (bits >> 4) & 0x7F
    return (sign << 15) | (exponent << 7) | mantissa


def default_row_words(row_addr):
    """64 words of the 256-byte row at byte address row_addr, word 0 first."""
    line = np.uint64(row_addr >> 6)
    index = line * np.uint64(16) + np.arange(64, dtype=np.uint64)
    z = splitmix64(index)
    low = default_half(z & np.uint64(0xFFFF))
    high = default_half((z >> np.uint64(16)) & np.uint64(0xFFFF))
    return ((high << np.uint64(16)) | low).astype(np.uint32)


# Row packing: element 0 in the low bits of beat 0
def beats_of_words(words):
    lines = []
    for beat in range(4):
        chunk = words[beat * 16:(beat + 1) * 16]
        lines.append("".join(f"{int(w):08x}" for w in chunk[::-1]))
    return lines


def add_rows(fmt, row_words, grad_words):
    if fmt == FMT_FP32:
        with np.errstate(over="ignore", invalid="ignore"):
            total = row_words.view(np.float32) + grad_words.view(np.float32)
        bits = total.view(np.uint32).copy()
        bits[np.isnan(total)] = FP32_NAN
        return bits
    row_halves = row_words.view(np.uint16).view(ml_dtypes.bfloat16)
    grad_halves = grad_words.view(np.uint16).view(ml_dtypes.bfloat16)
    with np.errstate(over="ignore", invalid="ignore"):
        total = row_halves + grad_halves
    bits = total.view(np.uint16).copy()
    bits[np.isnan(total.astype(np.float32))] = BF16_NAN
    return bits.view(np.uint32)


def payload_pool(rng, fmt):
    rows = []
    for _ in range(POOL_ROWS):
        if fmt == FMT_FP32:
            values = rng.normal(0.0, 0.05, 64).astype(np.float32)
            rows.append(values.view(np.uint32))
        else:
            values = rng.normal(0.0, 0.05, 128).astype(ml_dtypes.bfloat16)
            rows.append(values.view(np.uint16).view(np.uint32))
    return rows


def write_pool(name, rows, fmt):
    with open(os.path.join(CASES, name), "w") as handle:
        header(handle, f"{POOL_ROWS} update payload rows, {'FP32' if fmt == FMT_FP32 else 'BF16'}, four beats each.")
        for words in rows:
            for line in beats_of_words(words):
                handle.write(line + "\n")


def write_trace(name, table, fmt, base, row_count, ops, pool):
    """ops is a list of (opcode, row, payload index). Writes the trace and its image."""
    with open(os.path.join(CASES, name + "_trace.hex"), "w") as handle:
        header(handle, f"Trace of {len(ops)} requests to table {table}.")
        handle.write("// word 0: magic, table, format, op count; word 1: base; then\n")
        handle.write("// one word per request: opcode [63:60], payload index [51:44], row [27:0]\n")
        handle.write(f"{(TRACE_MAGIC << 48) | (table << 40) | (fmt << 32) | len(ops):016x}\n")
        handle.write(f"{base:016x}\n")
        for opcode, row, pay in ops:
            handle.write(f"{(opcode << 60) | (pay << 44) | row:016x}\n")

    # Accumulate in trace order
    image = {}
    for opcode, row, pay in ops:
        if opcode != OP_UPDATE:
            continue
        current = image.get(row)
        if current is None:
            current = default_row_words(base + row * 256)
        image[row] = add_rows(fmt, current, pool[pay])

    with open(os.path.join(CASES, name + "_image.hex"), "w") as handle:
        header(handle, f"Expected image of the {len(image)} updated rows of table {table} after the trace.")
        handle.write("// Five words a row: row index, then beats 0 to 3. Other rows keep their default.\n")
        handle.write(f"{len(image):0128x}\n")
        for row in sorted(image):
            handle.write(f"{row:0128x}\n")
            for line in beats_of_words(image[row]):
                handle.write(line + "\n")
    return len(image)


def zipf_trace(rng, row_count, length, update_share):
    ranks = rng.zipf(1.2, size=length * 4)
    ranks = ranks[ranks <= row_count][:length] - 1
    order = rng.permutation(row_count)
    ops = []
    for rank in ranks:
        opcode = OP_UPDATE if rng.random() < update_share else OP_LOOKUP
        ops.append((opcode, int(order[rank]), int(rng.integers(POOL_ROWS))))
    return ops


def scan_trace(rng, scan_rows, hot_rows, length):
    ops = []
    scan_next = 0
    for index in range(length):
        if index % 8 == 7:
            ops.append((OP_UPDATE, int(scan_rows + rng.integers(hot_rows)), int(rng.integers(POOL_ROWS))))
        elif index % 8 == 3:
            ops.append((OP_LOOKUP, int(scan_rows + rng.integers(hot_rows)), 0))
        else:
            ops.append((OP_LOOKUP, scan_next, 0))
            scan_next = (scan_next + 1) % scan_rows
    return ops


# Rounding vectors for the DPI self-test
def fp_vectors(rng):
    vectors = []
    specials32 = np.array([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                           0x7F800001, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF,
                           0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x33800000, 0x34000000], dtype=np.uint32)
    randoms = rng.integers(0, 2**32, size=400, dtype=np.uint64).astype(np.uint32)
    normals = rng.normal(0.0, 1.0, 400).astype(np.float32).view(np.uint32)
    subnormals = rng.integers(0, 0x00800000, size=100, dtype=np.uint32) | (rng.integers(0, 2, 100, dtype=np.uint32) << 31)
    pool = np.concatenate([specials32, randoms, normals, subnormals])
    left = rng.choice(pool, 700)
    right = rng.choice(pool, 700)
    # Exact ties: half an ulp of the left operand, once and three times
    tie_left = normals[:100]
    tie_exp = (tie_left >> 23) & 0xFF
    tie_right = (((tie_exp - 24).clip(1, 254)) << 23).astype(np.uint32)
    tie_right[50:] = (tie_right[50:] | 0x00400000)
    left = np.concatenate([left, tie_left, specials32.repeat(len(specials32))])
    right = np.concatenate([right, tie_right, np.tile(specials32, len(specials32))])
    sums = add_rows(FMT_FP32, left.astype(np.uint32), right.astype(np.uint32))
    for a, b, s in zip(left, right, sums):
        vectors.append((FMT_FP32, int(a), int(b), int(s)))

    specials16 = specials32 >> 16
    randoms16 = rng.integers(0, 2**16, size=400, dtype=np.uint32)
    normals16 = rng.normal(0.0, 1.0, 400).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.uint32)
    subnormals16 = rng.integers(0, 0x80, size=100, dtype=np.uint32) | (rng.integers(0, 2, 100, dtype=np.uint32) << 15)
    pool16 = np.concatenate([specials16, randoms16, normals16, subnormals16])
    left16 = rng.choice(pool16, 700)
    right16 = rng.choice(pool16, 700)
    tie_left16 = normals16[:100]
    tie_exp16 = (tie_left16 >> 7) & 0xFF
    tie_right16 = (((tie_exp16 - 8).clip(1, 254)) << 7).astype(np.uint32)
    tie_right16[50:] = tie_right16[50:] | 0x40
    left16 = np.concatenate([left16, tie_left16, specials16.repeat(len(specials16))])
    right16 = np.concatenate([right16, tie_right16, np.tile(specials16, len(specials16))])
    # Pack pairs so that the high half exercises the second lane
    count = len(left16) // 2 * 2
    lw = (left16[1:count:2] << 16) | left16[0:count:2]
    rw = (right16[1:count:2] << 16) | right16[0:count:2]
    sums16 = add_rows(FMT_BF16, lw.astype(np.uint32), rw.astype(np.uint32))
    for a, b, s in zip(lw, rw, sums16):
        vectors.append((FMT_BF16, int(a), int(b), int(s)))
    return vectors


def main():
    os.makedirs(CASES, exist_ok=True)

    # Rounding vectors
    rng = np.random.default_rng(20260101)
    vectors = fp_vectors(rng)
    with open(os.path.join(CASES, "fp_vectors.hex"), "w") as handle:
        header(handle, "Addition vectors: format, row word, payload word, NumPy and ml_dtypes sum.")
        handle.write(f"{len(vectors):032x}\n")
        for fmt, a, b, s in vectors:
            handle.write(f"{fmt:08x}{a:08x}{b:08x}{s:08x}\n")
    print(f"gen_traces: {len(vectors)} rounding vectors")

    # Payload pools
    pools = {}
    rng = np.random.default_rng(20260102)
    for fmt, name in ((FMT_FP32, "pay_fp32.hex"), (FMT_BF16, "pay_bf16.hex")):
        pools[fmt] = payload_pool(rng, fmt)
        write_pool(name, pools[fmt], fmt)
    print(f"gen_traces: payload pools of {POOL_ROWS} rows")

    # Zipf trace, FP32 table
    rng = np.random.default_rng(20260103)
    ops = zipf_trace(rng, 4096, 3000, 0.15)
    rows = write_trace("zipf", 9, FMT_FP32, 0x0123400000, 4096, ops, pools[FMT_FP32])
    print(f"gen_traces: zipf trace of {len(ops)} requests, {rows} updated rows")

    # Scan trace with a hot set, BF16 table
    rng = np.random.default_rng(20260104)
    ops = scan_trace(rng, 768, 16, 1600)
    rows = write_trace("scan", 17, FMT_BF16, 0x0200000000, 1024, ops, pools[FMT_BF16])
    print(f"gen_traces: scan trace of {len(ops)} requests, {rows} updated rows")


if __name__ == "__main__":
    main()
