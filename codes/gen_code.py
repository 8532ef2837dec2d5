#!/usr/bin/env python3
# =============================================================================
# gen_code.py : QC-LDPC code search and generator tables
# =============================================================================
import argparse
import os
import sys
import time

import galois
import numpy as np

GF2 = galois.GF(2)

LANES = 4
MAX_ROWS = 20
MAX_COLS = 160
MAX_CIRCULANTS = 704
MAX_LANE_CIRCULANTS = 176
MAX_ROW_WEIGHT = 160
MAX_SLOTS = 296
VERIFY_FRAMES = 24
MAX_ATTEMPTS = 2000


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def fixed_column(text):
    column, rows = text.split(":")
    return int(column), tuple(int(r) for r in rows.split(","))


def weight_profile(text):
    profile = []
    for item in text.split(","):
        weight, count = item.split(":")
        profile += [int(weight)] * int(count)
    return profile


def parse_arguments():
    parser = argparse.ArgumentParser(description="Search a QC-LDPC code and write its table and generator.")
    parser.add_argument("--name", required=True)
    parser.add_argument("--z", type=int, required=True)
    parser.add_argument("--rows", type=int, required=True)
    parser.add_argument("--cols", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--light", type=int, default=0, help="columns of weight 3")
    parser.add_argument("--column", type=fixed_column, action="append", default=[],
                        help="fixed column as COL:ROW,ROW,...")
    parser.add_argument("--edge-shifts", type=int, default=0,
                        help="force shift 0 and Z-1 in this many columns each")
    parser.add_argument("--deal", choices=("lanes", "rows"), default="lanes",
                        help="lanes: one row of each residue mod 4 a column; rows: any rows, balanced")
    parser.add_argument("--profile", type=weight_profile, default=None,
                        help="weights of the other data columns as W:COUNT,... (rows deal only, default 4)")
    parser.add_argument("--parity-weight", type=int, default=4,
                        help="weight of the parity columns (rows deal only)")
    parser.add_argument("--parity-identity", action="store_true",
                        help="parity column j holds block row j alone (rows deal only)")
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    return parser.parse_args()


# -----------------------------------------------------------------------------
# Base matrix
# -----------------------------------------------------------------------------
def base_pattern(args, rng):
    fixed = dict(args.column)
    free = [c for c in range(args.cols) if c not in fixed]
    light = sorted(rng.choice(free, args.light, replace=False).tolist())

    # lane skipped by each weight-3 column
    load = np.full(LANES, len(free))
    for rows in fixed.values():
        for r in rows:
            load[r % LANES] += 1
    skip = {}
    for c in light:
        lane = int(np.argmax(load))
        load[lane] -= 1
        skip[c] = lane

    # balanced rows within each lane
    columns = {c: list(rows) for c, rows in fixed.items()}
    columns.update({c: [] for c in free})
    for lane in range(LANES):
        lane_rows = list(range(lane, args.rows, LANES))
        count = {r: sum(r in rows for rows in fixed.values()) for r in lane_rows}
        takers = [c for c in free if skip.get(c) != lane]
        handout = []
        for _ in takers:
            row = min(lane_rows, key=lambda r: count[r])
            count[row] += 1
            handout.append(row)
        rng.shuffle(handout)
        for c, row in zip(takers, handout):
            columns[c].append(row)
    return [sorted(columns[c]) for c in range(args.cols)]


def dealt_rows(args, rng):
    fixed = dict(args.column)
    weight = {}
    data_cols = args.cols - args.rows
    if args.parity_identity:
        fixed.update({data_cols + r: (r,) for r in range(args.rows)})
    for c in range(data_cols, args.cols):
        if c not in fixed:
            weight.setdefault(c, args.parity_weight)
    free = [c for c in range(data_cols) if c not in fixed and c not in weight]
    profile = args.profile if args.profile is not None else [4] * len(free)
    if len(profile) != len(free):
        sys.exit(f"{args.name}: --profile gives {len(profile)} weights for {len(free)} data columns")
    for c, w in zip(free, rng.permutation(profile).tolist()):
        weight[c] = w

    # heaviest columns first, each from the lightest rows. Columns of one
    # weight go in random order, because dealing the parity columns in a run
    # would give them disjoint row sets and a parity part of low rank.
    count = np.zeros(args.rows, int)
    for rows in fixed.values():
        count[list(rows)] += 1
    columns = {c: sorted(rows) for c, rows in fixed.items()}
    key = dict(zip(sorted(weight), rng.random(len(weight)).tolist()))
    drawn = sorted(weight, key=lambda c: (-weight[c], key[c]))
    for c in drawn:
        order = np.lexsort((rng.random(args.rows), count))
        rows = sorted(order[:weight[c]].tolist())
        count[rows] += 1
        columns[c] = rows
    return [columns[c] for c in range(args.cols)]


def lift(columns, z, edge_shifts, rng):
    differences = {}
    shift = {}
    for c, rows in enumerate(columns):
        for k, r in enumerate(rows):
            banned = set()
            for q in rows[:k]:
                banned.update((shift[q, c] + d) % z for d in differences.get((r, q), ()))
            if k == 0 and c < 2 * edge_shifts:
                shift[r, c] = 0 if c % 2 == 0 else z - 1
                continue
            allowed = [v for v in range(z) if v not in banned]
            if not allowed:
                return None
            shift[r, c] = allowed[rng.integers(len(allowed))]
        for r in rows:
            for q in rows:
                if q != r:
                    differences.setdefault((r, q), set()).add((shift[r, c] - shift[q, c]) % z)
    return shift


def rank2(matrix):
    return int(np.linalg.matrix_rank(GF2(matrix)))


def parity_screen(code):
    # With Z a power of two, x^Z + 1 = (x + 1)^Z, and H_p reaches its least rank
    # deficiency only if it does modulo (x + 1)^2. That depends on the shift
    # parities alone, so candidates are screened at base size first.
    rows, cols, data_cols = code["rows"], code["cols"], code["data_cols"]
    base = np.zeros((rows, cols), np.uint8)
    odd = np.zeros((rows, cols), np.uint8)
    for (r, c), s in code["shift"].items():
        base[r, c] = 1
        odd[r, c] = s & 1
    parity_base, parity_odd = base[:, data_cols:], odd[:, data_cols:]
    needed = rank2(parity_base)
    if needed != rank2(base):
        return False
    lifted = np.block([[parity_base, np.zeros_like(parity_base)], [parity_odd, parity_base]])
    return rank2(lifted) == rows + needed


# -----------------------------------------------------------------------------
# Matrix products
# -----------------------------------------------------------------------------
def multiply(code, bits):
    z = code["z"]
    out = np.zeros((code["rows"], z) + bits.shape[1:], np.uint8)
    for (r, c), s in code["shift"].items():
        out[r] ^= np.roll(bits[c * z:(c + 1) * z], -s, axis=0)
    return out.reshape((code["rows"] * z,) + bits.shape[1:])


def multiply_left(code, vectors):
    z = code["z"]
    out = np.zeros((len(vectors), code["cols"], z), np.uint8)
    for (r, c), s in code["shift"].items():
        out[:, c] ^= np.roll(vectors[:, r * z:(r + 1) * z], s, axis=1)
    return out.reshape(len(vectors), code["cols"] * z)


def parity_matrix(code):
    z, data_cols = code["z"], code["data_cols"]
    n = code["rows"] * z
    matrix = np.zeros((n, n), np.uint8)
    i = np.arange(z)
    for (r, c), s in code["shift"].items():
        if c >= data_cols:
            matrix[r * z + i, (c - data_cols) * z + (i + s) % z] = 1
    return matrix


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------
def eliminate(code):
    n = code["rows"] * code["z"]
    augmented = GF2(np.hstack([parity_matrix(code), np.eye(n, dtype=np.uint8)]))
    reduced = augmented.row_reduce(ncols=n).view(np.ndarray)
    left, right = reduced[:, :n], reduced[:, n:]
    rank = int(left.any(axis=1).sum())
    pivots = left[:rank].argmax(axis=1)
    generator = np.zeros((n, n), np.uint8)
    generator[pivots] = right[:rank]
    dependent = right[rank:]
    return generator, rank, dependent


def write_generator(path, code, generator, free):
    n = generator.shape[0]
    words = -(-n // 64)
    packed = np.zeros((n, words * 8), np.uint8)
    packed[:, :-(-n // 8)] = np.packbits(generator, axis=1, bitorder="little")
    header = (f"QLDGEN {code['name']} {code['z']} {code['rows']} {code['cols']} {code['data_cols']} {free} "
              f"generated by codes/gen_code.py\n")
    with open(path, "wb") as f:
        f.write(header.encode("ascii"))
        f.write(packed.tobytes())


def read_generator(path):
    with open(path, "rb") as f:
        header = f.readline().split()
        data = f.read()
    z, rows = int(header[2]), int(header[3])
    n = rows * z
    words = -(-n // 64)
    raw = np.frombuffer(data, "<u8").reshape(n, words).view(np.uint8)
    return np.unpackbits(raw, axis=1, bitorder="little")[:, :n]


def encode_check(code, generator, rng):
    z = code["z"]
    info = rng.integers(0, 2, (code["data_cols"] * z, VERIFY_FRAMES), dtype=np.uint8)
    padded = np.vstack([info, np.zeros((code["rows"] * z, VERIFY_FRAMES), np.uint8)])
    syndrome = multiply(code, padded)

    # float32 sums stay exact below 2^24 terms
    parity = (generator.astype(np.float32) @ syndrome.astype(np.float32)) % 2
    codewords = np.vstack([info, parity.astype(np.uint8)])
    return int(multiply(code, codewords).any(axis=0).sum())


# -----------------------------------------------------------------------------
# Girth
# -----------------------------------------------------------------------------
def cycle_counts(code):
    z = code["z"]
    pairs = {}
    for (r1, c), s1 in code["shift"].items():
        for (r2, c2), s2 in code["shift"].items():
            if c2 == c and r1 < r2:
                pairs.setdefault((r1, r2), []).append((c, (s1 - s2) % z))
    pairs = {key: np.array(value) for key, value in pairs.items()}

    four = 0
    for value in pairs.values():
        _, counts = np.unique(value[:, 1], return_counts=True)
        four += int((counts * (counts - 1) // 2).sum())

    # one orientation per row triple, so each base 6-cycle counts once
    six = 0
    rows = code["rows"]
    for r1 in range(rows):
        for r2 in range(r1 + 1, rows):
            for r3 in range(r2 + 1, rows):
                if (r1, r2) not in pairs or (r2, r3) not in pairs or (r1, r3) not in pairs:
                    continue
                a, b, c = pairs[r1, r2], pairs[r2, r3], pairs[r1, r3]
                total = a[:, None, None, 1] + b[None, :, None, 1] - c[None, None, :, 1]
                distinct = ((a[:, None, None, 0] != b[None, :, None, 0])
                            & (b[None, :, None, 0] != c[None, None, :, 0])
                            & (a[:, None, None, 0] != c[None, None, :, 0]))
                six += int(((total % z == 0) & distinct).sum())
    return four, six


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def check_limits(code):
    weights = np.zeros(code["rows"], int)
    column_weights = np.zeros(code["cols"], int)
    for r, c in code["shift"]:
        weights[r] += 1
        column_weights[c] += 1
    slots = np.maximum(1, -(-column_weights // LANES))
    assert code["rows"] <= MAX_ROWS and code["cols"] <= MAX_COLS
    assert len(code["shift"]) <= MAX_CIRCULANTS
    assert weights.max() <= MAX_ROW_WEIGHT and slots.sum() <= MAX_SLOTS
    assert -(-len(code["shift"]) // LANES) <= MAX_LANE_CIRCULANTS
    return weights, int(slots.sum()), int(slots.max()) - 1


def write_table(path, code, summary):
    lines = [
        f"# {code['name']}: generated by codes/gen_code.py {' '.join(sys.argv[1:])}; do not edit",
        f"# {summary}",
        f"code {code['name']}",
        f"z {code['z']}",
        f"rows {code['rows']}",
        f"cols {code['cols']}",
        f"data_cols {code['data_cols']}",
    ]
    for (r, c), s in sorted(code["shift"].items(), key=lambda item: (item[0][1], item[0][0])):
        lines.append(f"circ {r} {c} {s}")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def main():
    args = parse_arguments()
    start = time.time()
    rng = np.random.default_rng(args.seed)
    code = {"name": args.name, "z": args.z, "rows": args.rows, "cols": args.cols,
            "data_cols": args.cols - args.rows}

    deal = dealt_rows if args.deal == "rows" else base_pattern
    for attempt in range(1, MAX_ATTEMPTS + 1):
        shift = lift(deal(args, rng), args.z, args.edge_shifts, rng)
        if shift is None:
            continue
        code["shift"] = shift
        if not parity_screen(code):
            continue
        generator, rank, dependent = eliminate(code)
        if not multiply_left(code, dependent).any():
            break
        print(f"{args.name}: attempt {attempt} has unsatisfied dependent checks, retrying")
    else:
        sys.exit(f"{args.name}: no encodable 4-cycle-free code in {MAX_ATTEMPTS} attempts")

    # table and generator
    weights, slots, hold = check_limits(code)
    free = code["rows"] * code["z"] - rank
    four, six = cycle_counts(code)
    girth = 4 if four else 6 if six else 8
    summary = (f"rank of H_p {rank}, free parity bits {free}, 4-cycles {four}, "
               f"girth {'at least 8' if girth == 8 else girth}, search attempt {attempt}, "
               f"slots {slots}, hold {hold}")
    write_table(os.path.join(args.out, f"{args.name}.qct"), code, summary)
    gen_path = os.path.join(args.out, f"{args.name}.gen")
    write_generator(gen_path, code, generator, free)

    # encode through the file just written
    failures = encode_check(code, read_generator(gen_path), rng)
    elapsed = time.time() - start
    print(f"{args.name}: rows {args.rows} cols {args.cols} circulants {len(code['shift'])} "
          f"row weight {weights.min()}..{weights.max()} slots {slots} hold {hold} rank(H_p) {rank} free {free} "
          f"4-cycles {four} 6-cycle classes {six} attempts {attempt} time {elapsed:.1f} s "
          f"encode failures {failures}/{VERIFY_FRAMES}")
    if four or failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
