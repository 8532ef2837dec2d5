#!/usr/bin/env python3
# =============================================================================
# spa.py : floating-point sum-product reference decoder
# =============================================================================

import argparse
import math
import os
import subprocess
import sys
from multiprocessing import Pool

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SENSES = ("hard", "soft1", "soft2", "soft3")
SOFT_THRESHOLDS = (0.15, 0.30, 0.55)
TARGET_FER = 1e-2
DIGEST_STEP = 0x9E3779B97F4A7C15
DIGEST_BASE = 0x632BE59BD9B4E019

# Stands in for a missing edge, so its tanh is exactly 1
ABSENT_V2C = 1e3


# -----------------------------------------------------------------------------
# Code
# -----------------------------------------------------------------------------
def resolve_code(name):
    names = [name] if name.endswith(".qct") else [name, name + ".qct"]
    folders = [""]
    if not name.startswith("/"):
        if os.environ.get("QLD_CODE_DIR"):
            folders.append(os.environ["QLD_CODE_DIR"])
        folders += ["codes", os.path.join(ROOT, "codes")]
    for folder in folders:
        for candidate in names:
            path = os.path.join(folder, candidate)
            if os.path.isfile(path):
                return path
    sys.exit(f"spa.py: code '{name}' not found")


def load_code(path):
    code = {"circs": []}
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "code" and len(words) == 2:
                code["name"] = words[1]
            elif words[0] in ("z", "rows", "cols", "data_cols") and len(words) == 2:
                code[words[0]] = int(words[1])
            elif words[0] == "circ" and len(words) == 4:
                code["circs"].append(tuple(int(word) for word in words[1:]))
            else:
                sys.exit(f"spa.py: {path}:{number}: cannot parse '{line.strip()}'")
    for key in ("name", "z", "rows", "cols", "data_cols"):
        if key not in code:
            sys.exit(f"spa.py: {path}: no {key} line")
    return code


class Graph:
    """Edges in check order, padded to the largest row weight."""

    def __init__(self, code):
        z = code["z"]
        self.n = code["cols"] * z
        self.k = code["data_cols"] * z
        self.checks = code["rows"] * z

        # Edge list
        check_list, bit_list = [], []
        index = np.arange(z)
        for row, col, shift in code["circs"]:
            check_list.append(row * z + index)
            bit_list.append(col * z + (index + shift) % z)
        check = np.concatenate(check_list)
        bit = np.concatenate(bit_list)

        # Check layout: slot (c, j) of a checks x row_degree array
        order = np.lexsort((bit, check))
        check, bit = check[order], bit[order]
        row_weight = np.bincount(check, minlength=self.checks)
        self.row_degree = int(row_weight.max())
        start = np.concatenate(([0], np.cumsum(row_weight)[:-1]))
        check_slot = check * self.row_degree + (np.arange(check.size) - start[check])
        self.check_slots = self.checks * self.row_degree

        # Bit layout: slot (v, j) of an n x col_degree array
        by_bit = np.lexsort((check, bit))
        col_weight = np.bincount(bit, minlength=self.n)
        self.col_degree = int(col_weight.max())
        start = np.concatenate(([0], np.cumsum(col_weight)[:-1]))
        bit_sorted = bit[by_bit]
        bit_slot = np.empty(check.size, dtype=np.int64)
        bit_slot[by_bit] = bit_sorted * self.col_degree + (np.arange(check.size) - start[bit_sorted])
        self.bit_slots = self.n * self.col_degree

        # Gathers between the layouts. The last element of each extended array
        # is the stand-in for a padding slot.
        self.to_bits = np.full(self.bit_slots, self.check_slots, dtype=np.int64)
        self.to_bits[bit_slot] = check_slot
        self.to_checks = np.full(self.check_slots, self.bit_slots, dtype=np.int64)
        self.to_checks[check_slot] = bit_slot
        self.check_bits = np.full(self.check_slots, self.n, dtype=np.int64)
        self.check_bits[check_slot] = bit


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def upper_tail(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sigma_for_rber(rber):
    low, high = 0.0, 40.0
    for _ in range(200):
        middle = 0.5 * (low + high)
        if upper_tail(middle) > rber:
            low = middle
        else:
            high = middle
    return 1.0 / (0.5 * (low + high))


def normal_interval(low, high):
    if high <= 0.0:
        return upper_tail(-high) - upper_tail(-low)
    if low >= 0.0:
        return upper_tail(low) - upper_tail(high)
    return 1.0 - upper_tail(-low) - upper_tail(high)


def region_llr(rber, sense):
    sigma = sigma_for_rber(rber)
    llr = [0.0] * 8
    for hard in (0, 1):
        for count in range(sense + 1):
            inner = 0.0 if count == 0 else SOFT_THRESHOLDS[count - 1]
            outer = math.inf if count == sense else SOFT_THRESHOLDS[count]
            low, high = (-outer, -inner) if hard else (inner, outer)
            zero = normal_interval((low - 1.0) / sigma, (high - 1.0) / sigma)
            one = normal_interval((low + 1.0) / sigma, (high + 1.0) / sigma)
            llr[hard * 4 + count] = math.log(zero) - math.log(one)
    return llr


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
GRAPH = None
SETUP = None


def start_worker(code_path, iter_cap):
    global GRAPH, SETUP
    GRAPH = Graph(load_code(code_path))
    SETUP = {"iter_cap": iter_cap}


def syndrome_weights(graph, hard):
    extended = np.zeros((hard.shape[0], graph.n + 1), dtype=np.uint8)
    extended[:, : graph.n] = hard
    gathered = extended[:, graph.check_bits].reshape(hard.shape[0], graph.checks, graph.row_degree)
    return (gathered.sum(axis=2, dtype=np.uint8) & 1).sum(axis=1)


def decode_batch(task):
    """Decode a batch of frames. Pass p matches pass p of the model: pass 0
    checks the channel decisions, and every later pass runs one check update
    and one bit update."""
    llr_table, frames = task
    graph = GRAPH
    iter_cap = SETUP["iter_cap"]
    count = frames.shape[0]
    codeword = (frames >> 3) & 1
    channel = np.asarray(llr_table)[frames & 7]

    iterations = np.full(count, iter_cap, dtype=np.int64)
    decided = np.zeros((count, graph.n), dtype=np.uint8)
    converged = np.zeros(count, dtype=bool)

    # Pass 0
    active = np.arange(count)
    hard = (channel < 0).astype(np.uint8)
    done = syndrome_weights(graph, hard) == 0
    decided[done] = hard[done]
    converged[done] = True
    iterations[done] = 0
    keep = ~done
    active, channel = active[keep], channel[keep]
    v2c_bits = np.empty((active.size, graph.bit_slots + 1))
    v2c_bits[:, : graph.bit_slots] = np.repeat(channel, graph.col_degree, axis=1)
    v2c_bits[:, graph.bit_slots] = ABSENT_V2C
    c2v_checks = np.zeros((active.size, graph.check_slots + 1))
    limit = np.nextafter(1.0, 0.0)

    for iteration in range(1, iter_cap + 1):
        if active.size == 0:
            break
        batch = active.size

        # Check update, tanh rule with exclusive products
        tanh = v2c_bits[:, graph.to_checks]
        tanh *= 0.5
        np.tanh(tanh, out=tanh)
        tanh = tanh.reshape(batch, graph.checks, graph.row_degree)
        before = np.ones_like(tanh)
        after = np.ones_like(tanh)
        np.cumprod(tanh[:, :, :-1], axis=2, out=before[:, :, 1:])
        np.cumprod(tanh[:, :, :0:-1], axis=2, out=after[:, :, -2::-1])
        before *= after
        np.clip(before, -limit, limit, out=before)
        np.arctanh(before, out=before)
        before *= 2.0
        c2v_checks[:, : graph.check_slots] = before.reshape(batch, graph.check_slots)

        # Bit update
        c2v = c2v_checks[:, graph.to_bits].reshape(batch, graph.n, graph.col_degree)
        posterior = c2v.sum(axis=2)
        posterior += channel
        hard = (posterior < 0).astype(np.uint8)
        np.subtract(posterior[:, :, None], c2v, out=v2c_bits[:, : graph.bit_slots].reshape(c2v.shape))

        # Early stop
        zero = syndrome_weights(graph, hard) == 0
        done = zero | (iteration == iter_cap)
        finished = active[done]
        decided[finished] = hard[done]
        iterations[finished] = iteration
        converged[finished] = zero[done]
        keep = ~done
        active, channel = active[keep], channel[keep]
        v2c_bits, c2v_checks = v2c_bits[keep], c2v_checks[keep]

    data_ok = (decided[:, : graph.k] == codeword[:, : graph.k]).all(axis=1)
    failed = int((~converged | ~data_ok).sum())
    miscorrected = int((converged & ~data_ok).sum())
    return failed, miscorrected, int(iterations.sum())


# -----------------------------------------------------------------------------
# Sense data from the model
# -----------------------------------------------------------------------------
def read_exactly(stream, size):
    data = stream.read(size)
    if data is None or len(data) != size:
        raise RuntimeError("qld_ref sense ended early")
    return data


def frame_batches(args, rber, graph, batch, digest):
    command = [args.qld_ref, "sense", "--code", args.code, "--sense", args.sense, "--rber", repr(rber),
               "--frames", str(args.frames), "--seed", str(args.seed)]
    process = subprocess.Popen(command, stdout=subprocess.PIPE)
    try:
        words = process.stdout.readline().decode().split()
        if len(words) < 2 or words[0] != "QLDSENSE":
            raise RuntimeError("qld_ref sense wrote no header")
        header = dict(zip(words[1::2], words[2::2]))
        if int(header["n"]) != graph.n or int(header["frames"]) != args.frames:
            raise RuntimeError("qld_ref sense header does not match the code")

        # The model's region LLRs, checked against this file's own
        model_llr = [float(word) for word in header["llr"].split(",")]
        own_llr = region_llr(rber, SENSES.index(args.sense))
        for model, own in zip(model_llr, own_llr):
            if abs(model - own) > 1e-9 * max(1.0, abs(own)):
                raise RuntimeError(f"region LLRs differ: model {model_llr}, own {own_llr}")
        yield model_llr

        for first in range(0, args.frames, batch):
            count = min(batch, args.frames - first)
            data = read_exactly(process.stdout, count * graph.n)
            frames = np.frombuffer(data, dtype=np.uint8).reshape(count, graph.n)
            position = np.arange(first * graph.n, (first + count) * graph.n, dtype=np.uint64)
            weight = position * np.uint64(DIGEST_STEP) + np.uint64(DIGEST_BASE)
            values = frames.reshape(-1).astype(np.uint64) + np.uint64(1)
            digest[0] = (digest[0] + int((values * weight).sum())) % (1 << 64)
            yield frames
        if process.stdout.read(1):
            raise RuntimeError("qld_ref sense wrote more frames than asked")
    finally:
        process.stdout.close()
        if process.wait() != 0:
            raise RuntimeError(f"qld_ref sense failed with status {process.returncode}")


# -----------------------------------------------------------------------------
# Comparison with the model
# -----------------------------------------------------------------------------
def read_model_sweep(path):
    points, threshold = {}, None
    with open(path) as text:
        for line in text:
            words = line.split()
            if len(words) == 7 and words[0][0].isdigit():
                points[words[0]] = (int(words[1]), words[6])
            elif len(words) == 2 and words[0] == "threshold":
                threshold = words[1]
    if threshold is None:
        raise RuntimeError(f"{path} holds no threshold line")
    return points, None if threshold == "none" else float(threshold)


def compare(args, rows, threshold):
    """Returns 0 when the model's threshold is within the margin of this one."""
    points, model = read_model_sweep(args.against)
    for rber, digest in rows:
        if points.get(rber) != (args.frames, digest):
            print(f"frames differ from the model's at rber {rber}")
            return 1
    print(f"frames      identical to the model's at all {len(rows)} points")
    if model is None or threshold is None:
        print("result      missed (a threshold is not bracketed)")
        return 1
    ratio = model / threshold
    verdict = "met" if abs(ratio - 1.0) <= args.margin else "missed"
    print(f"model       {model:.4e}")
    print(f"sum-product {threshold:.4e}")
    print(f"ratio       {ratio:.4f}")
    print(f"result      {verdict} (within {args.margin:.0%})")
    return 0 if verdict == "met" else 1


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
def crossing(below, above):
    fer_low, fer_high = below[1], above[1]
    if not (fer_low < TARGET_FER <= fer_high):
        return None
    if fer_low > 0.0:
        fraction = (math.log(TARGET_FER) - math.log(fer_low)) / (math.log(fer_high) - math.log(fer_low))
    else:
        fraction = (TARGET_FER - fer_low) / (fer_high - fer_low)
    return below[0] + fraction * (above[0] - below[0])


def parse_args():
    parser = argparse.ArgumentParser(description="Sum-product FER sweep on the model's sense data")
    parser.add_argument("--code", required=True)
    parser.add_argument("--sense", choices=SENSES, default="hard")
    parser.add_argument("--rber", required=True, help="A or A:B")
    parser.add_argument("--points", type=int, default=0)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iter-cap", type=int, default=20)
    parser.add_argument("--threads", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--batch", type=int, default=16, help="frames decoded together")
    parser.add_argument("--qld-ref", default=os.path.join(ROOT, "model", "qld_ref"))
    parser.add_argument("--against", help="qld_ref fer output of the same sweep, to compare thresholds")
    parser.add_argument("--margin", type=float, default=0.08, help="allowed threshold difference, relative")
    args = parser.parse_args()

    low, _, high = args.rber.partition(":")
    args.low = float(low)
    args.high = float(high) if high else args.low
    if not (0.0 < args.low <= args.high < 0.5):
        parser.error("--rber must rise within (0, 0.5)")
    if args.points == 0:
        args.points = 5 if high else 1
    if (args.points > 1) != bool(high) or args.points < 1:
        parser.error("--points needs an RBER range, and a range needs two or more points")
    if not 0 <= args.iter_cap <= 255 or args.frames < 1 or args.threads < 1 or args.batch < 1:
        parser.error("bad --iter-cap, --frames, --threads or --batch")
    if not os.access(args.qld_ref, os.X_OK):
        parser.error(f"{args.qld_ref} is not built (make model)")
    return args


def main():
    args = parse_args()
    code_path = resolve_code(args.code)
    code = load_code(code_path)
    graph = Graph(code)

    print(f"code        {code['name']} (Z {code['z']}, {code['rows']} x {code['cols']}, n {graph.n}, k {graph.k})")
    print(f"decoder     sum-product, flooding, iter_cap {args.iter_cap}")
    print(f"run         sense {args.sense}, {args.frames} frames a point, seed {args.seed}, {args.threads} processes")
    print()
    print("rber        frames  failed  fer         miscorrected  mean_iter  digest")
    sys.stdout.flush()

    points, rows = [], []
    with Pool(args.threads, initializer=start_worker, initargs=(code_path, args.iter_cap)) as pool:
        for p in range(args.points):
            rber = args.low if args.points == 1 else args.low + (args.high - args.low) * p / (args.points - 1)
            digest = [0]
            source = frame_batches(args, rber, graph, args.batch, digest)
            llr_table = next(source)
            failed = miscorrected = iterations = 0
            for result in pool.imap_unordered(decode_batch, ((llr_table, frames) for frames in source)):
                failed += result[0]
                miscorrected += result[1]
                iterations += result[2]
            fer = failed / args.frames
            points.append((rber, fer))
            rows.append((f"{rber:.4e}", f"{digest[0]:016x}"))
            print(f"{rber:.4e}  {args.frames:6d}  {failed:6d}  {fer:.4e}  {miscorrected:12d}  "
                  f"{iterations / args.frames:9.2f}  {digest[0]:016x}")
            sys.stdout.flush()

    threshold = None
    for below, above in zip(points, points[1:]):
        threshold = crossing(below, above)
        if threshold is not None:
            break
    print()
    print(f"threshold {threshold:.4e}" if threshold is not None else "threshold none")
    if args.against:
        print()
        return compare(args, rows, threshold)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except RuntimeError as error:
        sys.exit(f"spa.py: {error}")
