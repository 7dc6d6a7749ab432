import argparse
import ctypes
import math
import multiprocessing
import sys

import numpy as np

from tvn_code import COLS, INFO_COLS, ROWS, read_shifts

ITER_CAP = 20
READS = 7
STEP = 0.15

# five points across the waterfall of the floating-point decode at Z = 512
BER_POINTS = [1.90e-2, 1.95e-2, 2.00e-2, 2.05e-2, 2.10e-2]

# register reset of the 3-bit soft table, nibble v for count v
SOFT3_RESET = 0xADEF1236

# hard input: one read at 0 through the reset hard table (+4 for bit 0, -4 for bit 1), at
# points across the hard waterfall of the floating-point decode at Z = 512
HARD_BER_POINTS = [7.50e-3, 7.75e-3, 8.00e-3, 8.50e-3, 9.00e-3]
HARD_RESET = 0x000000C4

# app bits, message magnitude bits, channel shift, offset
CHOSEN = (8, 5, 2, 3)

# offset of the floating-point decode, the better of 0.5 and 0.75 in a pilot run, and for
# hard input the best of 0.5, 0.75 and 1.0
FLOAT_OFFSET = 0.5
HARD_FLOAT_OFFSET = 0.75


class LayeredMinSum:
    """Layered offset min-sum in floating point with the stop rule of the RTL."""

    def __init__(self, shifts, z):
        self.z = z
        lanes = np.arange(z)
        self.layers = []
        first = 0
        for r in range(ROWS):
            columns = [c for c in range(COLS) if shifts[r][c] >= 0]
            index = np.array([c * z + (lanes + shifts[r][c] % z) % z for c in columns])
            self.layers.append((index, first, first + len(columns)))
            first += len(columns)
        self.blocks = first

    def decode(self, llr, offset, limit=ITER_CAP):
        count = llr.shape[0]
        app = llr.astype(np.float32).copy()
        message = np.zeros((count, self.blocks, self.z), dtype=np.float32)
        decision = (app < 0).astype(np.uint8)
        done = np.zeros(count, dtype=bool)
        run = np.zeros(count, dtype=np.int32)
        active = np.arange(count)

        for _ in range(limit):
            a = app[active]
            m = message[active]
            r_run = run[active]
            finished = np.zeros(active.size, dtype=bool)
            for index, first, last in self.layers:
                old = a[:, index]
                satisfied = ~np.logical_xor.reduce(old < 0, axis=1).any(axis=1)
                q = old - m[:, first:last]
                magnitude = np.abs(q)
                k1 = np.argmin(magnitude, axis=1)[:, None, :]
                m1 = np.take_along_axis(magnitude, k1, axis=1)
                np.put_along_axis(magnitude, k1, np.inf, axis=1)
                m2 = magnitude.min(axis=1, keepdims=True)
                flip = np.logical_xor.reduce(q < 0, axis=1, keepdims=True)
                position = np.arange(last - first)[None, :, None]
                new = np.maximum(np.where(position == k1, m2, m1) - offset, 0.0)
                new = np.where(flip ^ (q < 0), -new, new)
                updated = q + new
                stable = ~((updated < 0) != (old < 0)).any(axis=(1, 2))
                a[:, index] = updated
                m[:, first:last] = new
                # a decode that met the stop rule keeps the decisions of that layer
                r_run = np.where(satisfied & stable & ~finished, r_run + 1, 0)
                now = (r_run >= ROWS) & ~finished
                if now.any():
                    decision[active[now]] = (a[now] < 0).astype(np.uint8)
                    finished |= now
            app[active] = a
            message[active] = m
            run[active] = r_run
            done[active[finished]] = True
            decision[active[~finished]] = (a[~finished] < 0).astype(np.uint8)
            active = active[~finished]
            if active.size == 0:
                break
        return decision, done


def q_inverse(probability):
    low, high = 0.0, 10.0
    for _ in range(100):
        middle = (low + high) / 2
        if 0.5 * math.erfc(middle / math.sqrt(2)) > probability:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def sigma_of(raw_ber):
    # states at -1 (bit 1) and +1 (bit 0), raw BER of one read at 0
    return 1.0 / q_inverse(raw_ber)


def read_levels(hard):
    return np.zeros(1) if hard else (np.arange(READS) - READS // 2) * STEP


def soft_counts(codewords, sigma, rng, thresholds):
    voltage = np.where(codewords == 1, -1.0, 1.0) + sigma * rng.standard_normal(codewords.shape)
    counts = (voltage[..., None] < thresholds).sum(axis=-1).astype(np.int8)
    return counts, (2.0 * voltage / sigma ** 2).astype(np.float32)


def exact_llr(sigma, thresholds):
    # log ratio of the two states' probabilities for each count
    reads = thresholds.size
    edges = np.concatenate(([-np.inf], thresholds, [np.inf]))

    def cdf(x, mean):
        return 0.5 * math.erfc(-(x - mean) / (sigma * math.sqrt(2)))

    values = []
    for count in range(reads + 1):
        upper, lower = edges[reads - count + 1], edges[reads - count]
        p0 = cdf(upper, 1.0) - cdf(lower, 1.0)
        p1 = cdf(upper, -1.0) - cdf(lower, -1.0)
        values.append(math.log(max(p0, 1e-300) / max(p1, 1e-300)))
    return np.array(values)


def table_values(word):
    values = []
    for count in range(READS + 1):
        nibble = word >> (4 * count) & 0xF
        values.append(max(nibble - 16 if nibble >= 8 else nibble, -7))
    return np.array(values, dtype=np.int8)


def parse_arith(text):
    fields = [int(v) for v in text.split("/")]
    if len(fields) != 4:
        raise argparse.ArgumentTypeError("arithmetic is app/msg/shift/offset, for example 8/5/2/3")
    return tuple(fields)


def measure_point(settings, raw_ber):
    z = settings["z"]
    n = COLS * z
    lib = ctypes.CDLL(settings["library"])
    lib.tvn_init(z)
    float_decoder = LayeredMinSum(read_shifts(settings["package"]), z)
    table = table_values(settings["table"])
    info = np.zeros(INFO_COLS * z, dtype=np.uint8)
    decision = np.zeros(n, dtype=np.uint8)
    iterations = ctypes.c_int()
    corrected = ctypes.c_int()
    arith = settings["arith"]
    codewords_total = settings["codewords"]
    batch = settings["batch"]

    rng = np.random.default_rng([settings["seed"], int(round(raw_ber * 1e6))])
    sigma = sigma_of(raw_ber)
    thresholds = read_levels(settings["hard"])
    exact = exact_llr(sigma, thresholds).astype(np.float32)
    float_fail = unquantized_fail = mismatches = 0
    fixed_fail = [0] * len(arith)
    for first in range(0, codewords_total, batch):
        count = min(batch, codewords_total - first)
        codewords = np.zeros((count, n), dtype=np.uint8)
        for i in range(count):
            lib.tvn_make_codeword(0, first + i, 0, int(rng.integers(1 << 32)),
                                  info.ctypes.data_as(ctypes.c_void_p),
                                  codewords[i].ctypes.data_as(ctypes.c_void_p))
        counts, unquantized = soft_counts(codewords, sigma, rng, thresholds)
        float_llr = exact[counts]
        hard = np.zeros((count, n), dtype=np.uint8)
        done = np.zeros(count, dtype=bool)
        for i in range(count):
            row = np.ascontiguousarray(float_llr[i])
            done[i] = lib.tvn_ms_decode_float(row.ctypes.data_as(ctypes.c_void_p),
                                              ctypes.c_float(settings["float_offset"]), ITER_CAP,
                                              hard[i].ctypes.data_as(ctypes.c_void_p),
                                              ctypes.byref(iterations))
        float_fail += int((~done | (hard != codewords).any(axis=1)).sum())

        # the C copy of the floating-point decode must agree with NumPy exactly
        checked = max(0, min(count, settings["check"] - first))
        if checked:
            numpy_hard, numpy_done = float_decoder.decode(float_llr[:checked], settings["float_offset"])
            mismatches += int(((numpy_done != done[:checked]) |
                               (numpy_hard != hard[:checked]).any(axis=1)).sum())
        fixed = table[counts]
        for a, option in enumerate(arith):
            app_bits, msg_bits, shift, offset = option
            if lib.tvn_ms_arith(app_bits, msg_bits, shift, max(2, offset.bit_length())) != 0:
                raise ValueError(f"arithmetic {option} refused by the model")
            for i in range(count):
                row = np.ascontiguousarray(fixed[i])
                ok = lib.tvn_ms_decode(row.ctypes.data_as(ctypes.c_void_p), offset, ITER_CAP,
                                       decision.ctypes.data_as(ctypes.c_void_p),
                                       ctypes.byref(iterations), ctypes.byref(corrected))
                fixed_fail[a] += not ok or not np.array_equal(decision, codewords[i])
        if settings["unquantized"]:
            for i in range(count):
                row = np.ascontiguousarray(unquantized[i])
                done[i] = lib.tvn_ms_decode_float(row.ctypes.data_as(ctypes.c_void_p),
                                                  ctypes.c_float(settings["float_offset"]), ITER_CAP,
                                                  hard[i].ctypes.data_as(ctypes.c_void_p),
                                                  ctypes.byref(iterations))
            unquantized_fail += int((~done | (hard != codewords).any(axis=1)).sum())
    return float_fail, unquantized_fail, fixed_fail, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("package")
    parser.add_argument("library")
    parser.add_argument("--z", type=int, default=512)
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--ber", type=float, nargs="+")
    parser.add_argument("--hard", action="store_true",
                        help="one hard read at 0 instead of the seven reads of the 3-bit count")
    parser.add_argument("--table", type=lambda v: int(v, 0))
    parser.add_argument("--arith", type=parse_arith, nargs="+", default=[CHOSEN],
                        help="fixed-point options as app/msg/shift/offset, the first one is judged")
    parser.add_argument("--float-offset", type=float,
                        help="offset of the floating-point decode in natural LLR units")
    parser.add_argument("--unquantized", action="store_true",
                        help="add a floating-point decode of the unquantized channel LLR")
    parser.add_argument("--float-only", action="store_true")
    parser.add_argument("--batch", type=int, default=100)
    parser.add_argument("--check", type=int, default=50,
                        help="codewords a point also decoded by the NumPy model")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=5,
                        help="points measured side by side")
    args = parser.parse_args()
    if args.ber is None:
        args.ber = HARD_BER_POINTS if args.hard else BER_POINTS
    if args.table is None:
        args.table = HARD_RESET if args.hard else SOFT3_RESET
    if args.float_offset is None:
        args.float_offset = HARD_FLOAT_OFFSET if args.hard else FLOAT_OFFSET

    table = table_values(args.table)
    arith = [] if args.float_only else args.arith
    settings = {"package": args.package, "library": args.library, "z": args.z,
                "codewords": args.codewords, "table": args.table, "arith": arith,
                "float_offset": args.float_offset, "unquantized": args.unquantized,
                "batch": args.batch, "seed": args.seed, "check": args.check, "hard": args.hard}

    channel = "one hard read at 0" if args.hard else f"seven reads, step {STEP}"
    print(f"Z = {args.z}, {args.codewords} codewords a point, iteration cap {ITER_CAP}, "
          f"{channel}, table {args.table:#010x} ({' '.join(f'{v:+d}' for v in table)}), "
          f"floating-point offset {args.float_offset}")
    header = f"{'raw BER':>9} {'float':>8}"
    if args.unquantized:
        header += f" {'unquant':>8}"
    for option in arith:
        header += f" {'/'.join(map(str, option)):>9} {'ratio':>6}"
    print(header)
    sys.stdout.flush()

    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        results = pool.starmap(measure_point, [(settings, raw_ber) for raw_ber in args.ber])

    passed = True
    mismatch_total = 0
    for raw_ber, (float_fail, unquantized_fail, fixed_fail, mismatches) in zip(args.ber, results):
        mismatch_total += mismatches
        line = f"{raw_ber:9.2e} {float_fail / args.codewords:8.4f}"
        if args.unquantized:
            line += f" {unquantized_fail / args.codewords:8.4f}"
        for a in range(len(arith)):
            ratio = fixed_fail[a] / float_fail if float_fail else (0.0 if fixed_fail[a] == 0 else math.inf)
            line += f" {fixed_fail[a] / args.codewords:9.4f} {ratio:6.2f}"
            if a == 0:
                passed &= fixed_fail[a] <= 2 * float_fail
        print(line)
    print(f"floating point, C against NumPy: {min(args.check, args.codewords) * len(args.ber)} "
          f"codewords, {mismatch_total} mismatches")
    passed &= mismatch_total == 0
    if arith:
        print("PASS ber: fixed point within a factor of two of floating point" if passed
              else "FAIL ber: fixed point fails more than twice as often as floating point")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
