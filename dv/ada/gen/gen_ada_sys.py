#!/usr/bin/env python3
"""Fixed-seed Zipf bag traces of the pooling engine, the Adagrad engine and the cache in a chain.

Writes dv/tests/cases/ada/ada_sys.txt, or the same file into FOLDER/ada when a
folder is given as the only argument. Run from the repository root:
python3 dv/ada/gen/gen_ada_sys.py [FOLDER]
"""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "pool", "gen"))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import gen_pool_cases as pool  # noqa: E402
import gen_traces as cache  # noqa: E402

CASES = os.path.join(sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "dv", "tests", "cases"), "ada")
COMMAND = "python3 dv/ada/gen/gen_ada_sys.py"

FMT_FP32 = 0
FMT_BF16 = 1
FORWARD = 0
BACKWARD = 1
ZIPF_EXPONENT = 1.1
FP32_NAN = 0x7FC00000
ST_OKAY = 0
ST_POISON = 1
AXI_SLVERR = 2
AXI_DECERR = 3

LAYOUT = [
    "tenant <tenant>: the tenant of the three blocks, owner of every table",
    "table <id> <format> <base> <rows> <adagrad> <state base> <state rows>: format 0 FP32, 1 BF16, "
    "cache base in hex",
    "lr <value>, eps <value>, init <table> <value>, write <word> <value>: Adagrad settings and state",
    "commands, each run with no request in the chain, before the next run",
    "run <bags>: the next bags, sent as one stream; the chain is drained after the last",
    "during <bags out> init <table> <value>: an INIT once that many bags of the run are out, under traffic",
    "during <bags out> flush <scope> <table>, during <bags out> invalidate <scope> <table>: cache",
    "maintenance under traffic, scope 0 table and 1 tenant",
    "during <bags out> pause <cycles>: CTRL.enable of the Adagrad engine cleared for that many cycles",
    "fail <table> <row> <resp>: from the next run on, the memory model answers every read of the row with",
    "resp (2 SLVERR, 3 DECERR), so every request of the row gets POISON and leaves its weights unchanged",
    "bag <direction> <bag id> <entries> <status>: direction 0 forward and 1 backward, bag id in hex,",
    "status 0 OKAY and 1 POISON. The data of a POISON forward bag is not to be used and is written as zero",
    "ent <empty> <table> <row> <weight>: one entry, row and weight in hex",
    "pay <row>: after each stepped update entry, the payload that the Adagrad engine forwards to the cache.",
    "A raw update forwards the pooling engine's payload unchanged",
    "grad <row>: the gradient row of a backward bag, after its entries",
    "out <row>: the pooled row of a forward bag, after its entries",
    "counts <lookups> <stepped> <raw>: requests that the Adagrad engine forwards",
    "errors <lookups> <stepped> <raw>: those of them to failing rows, each answered POISON",
    "image <rows>, then row <table> <row> <row data>: every updated row after the final flush",
    "state <words>, then word <word> <value>: every word of every state region at the end",
    "A row is 512 hex digits, element 0 in the last ones. Other rows keep the memory default.",
]

MAIN_TABLES = (5, 6, 17, 40, 45)
LR_START = 0x3DCCCCCD  # 0.1
EPS_START = 0x322BCC77  # 1e-8
LR_LATER = 0x3D4CCCCD  # 0.05
EPS_LATER = 0x3A83126F  # 1e-3


# ---------------------------------------------------------------------------
# Row-wise Adagrad in FP32, one step as the interface specification states it
# ---------------------------------------------------------------------------

def f32(bits):
    return np.atleast_1d(np.asarray(bits, dtype=np.uint32)).view(np.float32)


def canon(values):
    values = np.atleast_1d(np.asarray(values, dtype=np.float32))
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_NAN
    return bits


def adagrad_step(fmt, m, lr, eps, payload):
    """New m and the forwarded payload of a stepped update whose host payload is payload."""
    g = pool.elements(fmt, payload)
    with np.errstate(all="ignore"):
        # Squares, then the pairwise sum level by level
        level = canon(f32(g) * f32(g))
        while len(level) > 1:
            level = canon(f32(level[0::2]) + f32(level[1::2]))

        # Mean square, state, and the factor k = lr / (sqrt(m) + eps)
        scale = 0x3C800000 if fmt == FMT_FP32 else 0x3C000000
        mean = canon(f32(level) * f32(scale))
        state = canon(f32(m) + f32(mean))
        root = canon(np.sqrt(f32(state)))
        divisor = canon(f32(root) + f32(eps))
        factor = canon(f32(lr) / f32(divisor))

        # Payload -(k x g), negated after the product is made canonical
        products = canon(f32(np.full(g.shape, factor[0], dtype=np.uint32)) * f32(g))
        negated = canon(-f32(products))
    if fmt == FMT_BF16:
        negated = pool.narrow(negated)
    return int(state[0]), pool.row_of(fmt, negated)


# ---------------------------------------------------------------------------
# Tables and trace
# ---------------------------------------------------------------------------

class Table:
    def __init__(self, table_id, fmt, base, rows, adagrad, state_base, rng):
        self.table_id = table_id
        self.fmt = fmt
        self.base = base
        self.rows = rows
        self.adagrad = adagrad
        self.state_base = state_base
        self.state_rows = rows if adagrad else 0
        self.order = rng.permutation(rows)

    def zipf_row(self, rng):
        while True:
            rank = int(rng.zipf(ZIPF_EXPONENT))
            if rank <= self.rows:
                return int(self.order[rank - 1])


def gradient_row(rng, fmt):
    if fmt == FMT_FP32:
        return rng.normal(0.0, 0.05, 64).astype(np.float32).view(np.uint32)
    return pool.row_of(fmt, pool.random_bf16(rng, 128, 115, 124))


# Zeros and subnormals, values whose squares or products overflow, infinities and NaNs
FP32_SMALL = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000]
BF16_SMALL = [0x0000, 0x8000, 0x0001, 0x807F, 0x0040]
FP32_HUGE = [0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x5F800000]
BF16_HUGE = [0x7F7F, 0xFF7F, 0x7F00, 0x5F80]
FP32_NONFINITE = [0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00000]
BF16_NONFINITE = [0x7F80, 0xFF80, 0x7FC0, 0xFFA0]


def special_gradient_row(rng, fmt):
    """A gradient row with a few zeros and subnormals, and now and then a huge or non-finite element."""
    values = pool.elements(fmt, gradient_row(rng, fmt))
    if fmt == FMT_FP32:
        small, huge, nonfinite = FP32_SMALL, FP32_HUGE, FP32_NONFINITE
    else:
        values >>= 16
        small, huge, nonfinite = BF16_SMALL, BF16_HUGE, BF16_NONFINITE
    mask = rng.random(len(values)) < 0.04
    values[mask] = rng.choice(np.array(small, dtype=np.uint32), int(mask.sum()))
    if rng.random() < 0.12:
        values[int(rng.integers(len(values)))] = int(rng.choice(huge))
    if rng.random() < 0.06:
        values[int(rng.integers(len(values)))] = int(rng.choice(nonfinite))
    return pool.row_of(fmt, values)


def make_bags(rng, tables, first_id, count, backward_share, max_entries, no_update=(), only=None, specials=False,
              failing=None, failing_share=0.0):
    """Bags of one run, each (direction, format, bag id, entries, gradient row).

    With failing, a table's entry names one of its failing rows with probability failing_share.
    """
    bags = []
    for bag_id in range(first_id, first_id + count):
        direction = BACKWARD if rng.random() < backward_share else FORWARD
        fmt = FMT_BF16 if rng.random() < 0.45 else FMT_FP32
        choices = [table for table in tables if table.fmt == fmt and
                   (direction == FORWARD or table.table_id not in no_update) and
                   (only is None or table.table_id in only)]
        entries = []
        if rng.random() < 0.03:
            entries.append((1, choices[0].table_id, 0, 0))
        else:
            for _ in range(int(rng.integers(1, max_entries + 1))):
                table = choices[int(rng.integers(len(choices)))]
                empty = 1 if rng.random() < 0.02 else 0
                weight = int(pool.random_fp32(rng, 1, 121, 129)[0])
                row = 0 if empty else table.zipf_row(rng)
                if not empty and failing and failing.get(table.table_id) and rng.random() < failing_share:
                    rows = failing[table.table_id]
                    row = rows[int(rng.integers(len(rows)))]
                entries.append((empty, table.table_id, row, weight))
        grad = None
        if direction == BACKWARD:
            grad = special_gradient_row(rng, fmt) if specials else gradient_row(rng, fmt)
        bags.append((direction, fmt, bag_id % 0x10000, entries, grad))
    return bags


class Chain:
    """Rows of the cache and words of the Adagrad state, in acceptance order."""

    def __init__(self, tables):
        self.tables = {table.table_id: table for table in tables}
        self.rows = {}
        self.updated = set()
        self.state = {}
        self.lr = 0
        self.eps = 0
        self.counts = {"lookups": 0, "stepped": 0, "raw": 0, "shared": 0, "reads_after_update": 0}
        self.failing = set()
        self.errors = {"lookups": 0, "stepped": 0, "raw": 0}
        self.steps_per_word = {}

    def init(self, table_id, value):
        table = self.tables[table_id]
        for word in range(table.state_base, table.state_base + table.state_rows):
            self.state[word] = value

    def row(self, table, row):
        key = (table.table_id, row)
        if key not in self.rows:
            self.rows[key] = cache.default_row_words(table.base + row * 256)
        return self.rows[key]

    def run_bag(self, bag):
        """Status and pooled row of a forward bag, or status and the forwarded payloads of a backward bag.

        A request of a failing row is answered POISON and leaves the row as it was. A stepped update
        of it still takes its state step, which the Adagrad engine makes at admission.
        """
        direction, fmt, _, entries, grad = bag
        weights, looked_up, payloads = [], [], []
        status = ST_OKAY
        for empty, table_id, row, weight in entries:
            if empty:
                continue
            table = self.tables[table_id]
            current = self.row(table, row)
            failed = (table_id, row) in self.failing
            if failed:
                status = ST_POISON
                kind = "lookups" if direction == FORWARD else "stepped" if table.adagrad else "raw"
                self.errors[kind] += 1
            if direction == FORWARD:
                self.counts["lookups"] += 1
                self.counts["reads_after_update"] += (table_id, row) in self.updated
                weights.append(weight)
                looked_up.append(current)
                continue
            payload = pool.backward(fmt, weight, grad)
            if table.adagrad:
                word = table.state_base + row
                self.state[word], payload = adagrad_step(fmt, self.state[word], self.lr, self.eps, payload)
                self.counts["stepped"] += 1
                self.counts["shared"] += table_id == 5 and word >= self.tables[6].state_base
                self.steps_per_word[word] = self.steps_per_word.get(word, 0) + 1
                payloads.append(payload)
            else:
                self.counts["raw"] += 1
                payloads.append(None)
            if not failed:
                self.rows[(table_id, row)] = cache.add_rows(fmt, current, payload)
                self.updated.add((table_id, row))
        if direction == FORWARD:
            if status != ST_OKAY:
                return status, np.zeros_like(pool.forward(fmt, weights, looked_up)), []
            return status, pool.forward(fmt, weights, looked_up), []
        return status, None, payloads


def hottest_word(chain, first, last):
    """The state word in [first, last) stepped most often so far."""
    words = [(count, word) for word, count in chain.steps_per_word.items() if first <= word < last]
    return max(words)[1]


def main():
    os.makedirs(CASES, exist_ok=True)
    rng = np.random.default_rng(0xADA5)

    # Two FP32 Adagrad tables whose regions share their last 64 words, a BF16 Adagrad table past
    # table 31, a raw table of each format, and two small Adagrad tables for the gradients with
    # edge values. The cache base is in bytes, the state base in words.
    specs = [(5, FMT_FP32, 0x1050000000, 512, 1, 0x000), (6, FMT_FP32, 0x1060000000, 64, 1, 0x1C0),
             (17, FMT_FP32, 0x1170000000, 1024, 0, 0), (40, FMT_BF16, 0x1400000000, 384, 1, 0x200),
             (45, FMT_BF16, 0x1450000000, 1024, 0, 0), (50, FMT_FP32, 0x1500000000, 32, 1, 0x380),
             (51, FMT_BF16, 0x1510000000, 32, 1, 0x3A0)]
    tables = [Table(*spec, rng) for spec in specs]
    chain = Chain(tables)
    lines = ["tenant 2"]
    for table in tables:
        lines.append(f"table {table.table_id} {table.fmt} {table.base:010x} {table.rows} {table.adagrad} "
                     f"{table.state_base:x} {table.state_rows}")

    def setting(name, value):
        setattr(chain, name, value)
        lines.append(f"{name} {value:08x}")

    def init(table_id, value):
        chain.init(table_id, value)
        lines.append(f"init {table_id} {value:08x}")

    def write(word, value):
        chain.state[word] = value
        lines.append(f"write {word:x} {value:08x}")

    def run(bags, during):
        lines.append(f"run {len(bags)}")
        lines.extend(during)
        for bag in bags:
            status, out, payloads = chain.run_bag(bag)
            direction, _, bag_id, entries, grad = bag
            lines.append(f"bag {direction} {bag_id:04x} {len(entries)} {status}")
            updates = iter(payloads)
            for empty, table_id, row, weight in entries:
                lines.append(f"ent {empty} {table_id} {row:07x} {weight:08x}")
                payload = next(updates) if direction == BACKWARD and not empty else None
                if payload is not None:
                    lines.append(f"pay {pool.row_hex(payload)}")
            lines.append(f"grad {pool.row_hex(grad)}" if direction == BACKWARD else f"out {pool.row_hex(out)}")

    # Run 1: every table from its initial state, the overlap of tables 5 and 6 set by the later INIT,
    # and a table flush under traffic
    setting("lr", LR_START)
    setting("eps", EPS_START)
    init(5, 0x3DCCCCCD)
    init(6, 0x3F800000)
    init(40, 0x00000000)
    bags = make_bags(rng, tables, 0, 128, 0.45, 32, only=MAIN_TABLES)
    run(bags, ["during 64 flush 0 5"])

    # With the chain drained, new lr and eps, and the hottest words of tables 5 and 40 rewritten
    setting("lr", LR_LATER)
    setting("eps", EPS_LATER)
    write(hottest_word(chain, 0x000, 0x200), 0x40000000)
    write(hottest_word(chain, 0x200, 0x380), 0x3F000000)

    # Run 2: no update of table 40, whose region an INIT rewrites under traffic, which fences the
    # updates of tables 5 and 6 for the walk, and a tenant flush
    bags = make_bags(rng, tables, 128, 96, 0.45, 32, no_update=(40,), only=MAIN_TABLES)
    init_value = 0x3C23D70A
    run(bags, [f"during 24 init 40 {init_value:08x}", "during 60 flush 1 0"])
    chain.init(40, init_value)

    # Run 3: every table again, the Adagrad engine disabled for a while, and a table invalidate,
    # both under traffic
    bags = make_bags(rng, tables, 224, 128, 0.45, 32, only=MAIN_TABLES)
    run(bags, ["during 32 pause 3000", "during 64 invalidate 0 40"])

    # Run 4: gradients with zeros, subnormals, overflowing values, infinities and NaNs, stepped on
    # tables of their own so that the rows and words they reach stay apart from the other runs
    init(50, 0x3F800000)
    init(51, 0x00000000)
    bags = make_bags(rng, tables, 352, 64, 0.6, 16, only=(50, 51, 17, 45), specials=True)
    run(bags, ["during 32 flush 0 51"])

    # Run 5: reads of two rows of each of tables 5, 40, 17 and 45 fail at the memory, so every
    # request of those rows is answered POISON. The rows are untouched by the earlier runs, so no copy
    # of them is in the cache, and their stepped updates still step the state. A tenant flush runs
    # under traffic.
    failing = {}
    for table_id in (5, 40, 17, 45):
        table = chain.tables[table_id]
        untouched = [row for row in range(table.rows) if (table_id, row) not in chain.rows]
        failing[table_id] = sorted(int(row) for row in rng.choice(untouched, 2, replace=False))
    for index, (table_id, rows) in enumerate(failing.items()):
        for row in rows:
            chain.failing.add((table_id, row))
            lines.append(f"fail {table_id} {row:07x} {AXI_SLVERR if index % 2 == 0 else AXI_DECERR}")
    bags = make_bags(rng, tables, 416, 48, 0.5, 16, only=MAIN_TABLES, failing=failing, failing_share=0.15)
    run(bags, ["during 24 flush 1 0"])

    # Expected counters, image and state
    lines.append(f"counts {chain.counts['lookups']} {chain.counts['stepped']} {chain.counts['raw']}")
    lines.append(f"errors {chain.errors['lookups']} {chain.errors['stepped']} {chain.errors['raw']}")
    image = {key: chain.rows[key] for key in sorted(chain.updated)}
    lines.append(f"image {len(image)}")
    for (table_id, row), words in image.items():
        lines.append(f"row {table_id} {row:07x} {pool.row_hex(words)}")
    words = sorted({word for table in tables for word in range(table.state_base, table.state_base + table.state_rows)})
    lines.append(f"state {len(words)}")
    for word in words:
        lines.append(f"word {word:x} {chain.state[word]:08x}")

    entries = sum(1 for line in lines if line.startswith("ent "))
    bag_lines = sum(1 for line in lines if line.startswith("bag "))
    backward = sum(1 for line in lines if line.startswith("bag 1 "))
    poisoned = sum(1 for line in lines if line.startswith("bag ") and not line.endswith(" 0"))
    what = (f"{bag_lines} bags ({backward} backward, {poisoned} POISON) in 5 runs, {entries} entries, {chain.counts['lookups']} "
            f"lookups ({chain.counts['reads_after_update']} of updated rows), {chain.counts['stepped']} stepped "
            f"updates of {len(chain.steps_per_word)} words (table 5 stepping {chain.counts['shared']} times on words that table 6 shares), {chain.counts['raw']} raw "
            f"updates, {len(image)} rows updated, {sum(chain.errors.values())} requests to {len(chain.failing)} failing rows "
            f"({chain.errors['lookups']} lookups, {chain.errors['stepped']} stepped and {chain.errors['raw']} raw updates).")
    path = os.path.join(CASES, "ada_sys.txt")
    with open(path, "w") as handle:
        handle.write(f"// Generated by {COMMAND} (fixed seed), do not edit. {what}\n")
        for line in LAYOUT:
            handle.write(f"// {line}\n")
        handle.write("\n".join(lines) + "\n")
    print(f"gen_ada_sys: {path}: {what}")


if __name__ == "__main__":
    main()
