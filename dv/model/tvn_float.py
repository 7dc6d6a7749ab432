import argparse
import ctypes
import math
import sys

import numpy as np

from tvn_code import COLS, INFO_COLS, ROWS, read_shifts

ITER_CAP = 20
READS = 7


class LayeredMinSum:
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

    def syndrome_weight(self, hard):
        return sum(np.bitwise_xor.reduce(hard[:, index], axis=1).sum(axis=1) for index, _, _ in self.layers)

    def decode(self, llr, offset, limit=ITER_CAP):
        count = llr.shape[0]
        app = llr.astype(np.float32).copy()
        message = np.zeros((count, self.blocks, self.z), dtype=np.float32)
        active = np.arange(count)
        done = np.zeros(count, dtype=bool)
        decision = (app < 0).astype(np.uint8)

        for _ in range(limit):
            a = app[active]
            m = message[active]
            for index, first, last in self.layers:
                q = a[:, index] - m[:, first:last]
                magnitude = np.abs(q)
                order = np.argsort(magnitude, axis=1)[:, :2]
                m1 = np.take_along_axis(magnitude, order[:, :1], axis=1)
                m2 = np.take_along_axis(magnitude, order[:, 1:2], axis=1)
                sign = np.where(np.logical_xor.reduce(q < 0, axis=1, keepdims=True), -1.0, 1.0)
                new = np.where(np.arange(last - first)[None, :, None] == order[:, :1], m2, m1)
                new = np.maximum(new - offset, 0.0) * sign * np.where(q < 0, -1.0, 1.0)
                a[:, index] = q + new
                m[:, first:last] = new
            app[active] = a
            message[active] = m
            hard = (a < 0).astype(np.uint8)
            finished = self.syndrome_weight(hard) == 0
            decision[active] = hard
            done[active[finished]] = True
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


def soft_channel(codewords, raw_ber, step, rng):
    # states at -1 (bit 1) and +1 (bit 0), seven reads centred between them
    sigma = 1.0 / q_inverse(raw_ber)
    voltage = np.where(codewords == 1, -1.0, 1.0) + sigma * rng.standard_normal(codewords.shape)
    thresholds = (np.arange(READS) - READS // 2) * step
    counts = (voltage[..., None] < thresholds).sum(axis=-1)
    return counts, 2.0 * voltage / sigma ** 2, sigma


def count_table(sigma, step, scale):
    # mean LLR of each 3-bit count, scaled and rounded into the 4-bit range
    thresholds = np.concatenate(([-np.inf], (np.arange(READS) - READS // 2) * step, [np.inf]))
    def cdf(x, mean):
        return 0.5 * math.erfc(-(x - mean) / (sigma * math.sqrt(2)))

    table = []
    for count in range(READS + 1):
        upper, lower = thresholds[READS - count + 1], thresholds[READS - count]
        p0 = cdf(upper, 1.0) - cdf(lower, 1.0)
        p1 = cdf(upper, -1.0) - cdf(lower, -1.0)
        table.append(int(np.clip(np.round(scale * math.log(max(p0, 1e-300) / max(p1, 1e-300))), -7, 7)))
    return np.array(table, dtype=np.int8)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("package")
    parser.add_argument("library")
    parser.add_argument("--z", type=int, default=512)
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--ber", type=float, nargs="+", default=[1.6e-2, 1.8e-2, 2e-2, 2.2e-2, 2.4e-2])
    parser.add_argument("--step", type=float, default=0.15)
    parser.add_argument("--scale", type=float, default=1.5)
    parser.add_argument("--beta", type=int, default=1)
    parser.add_argument("--batch", type=int, default=200)
    args = parser.parse_args()

    z = args.z
    n = COLS * z
    shifts = read_shifts(args.package)
    lib = ctypes.CDLL(args.library)
    lib.tvn_init(z)
    float_decoder = LayeredMinSum(shifts, z)
    rng = np.random.default_rng(2026)
    info = np.zeros(INFO_COLS * z, dtype=np.uint8)
    decision = np.zeros(n, dtype=np.uint8)
    iterations = ctypes.c_int()
    corrected = ctypes.c_int()

    print(f"Z = {z}, {args.codewords} codewords a point, iteration cap {ITER_CAP}, "
          f"read step {args.step}, LLR scale {args.scale}, offset {args.beta}")
    print(f"{'raw BER':>9} {'measured':>9} {'LLR table':>26} {'C FER':>8} {'float FER':>10} {'ratio':>6}")
    passed = True
    for raw_ber in args.ber:
        c_fail = float_fail = 0
        measured = 0.0
        table = None
        for first in range(0, args.codewords, args.batch):
            count = min(args.batch, args.codewords - first)
            codewords = np.zeros((count, n), dtype=np.uint8)
            for i in range(count):
                lib.tvn_make_codeword(0, first + i, 0, int(rng.integers(1 << 32)),
                                      info.ctypes.data_as(ctypes.c_void_p),
                                      codewords[i].ctypes.data_as(ctypes.c_void_p))
            counts, llr, sigma = soft_channel(codewords, raw_ber, args.step, rng)
            table = count_table(sigma, args.step, args.scale)
            measured += float(((counts >= 4) != codewords).mean()) * count
            fixed = table[counts]
            for i in range(count):
                row = np.ascontiguousarray(fixed[i])
                ok = lib.tvn_ms_decode(row.ctypes.data_as(ctypes.c_void_p), args.beta, ITER_CAP,
                                       decision.ctypes.data_as(ctypes.c_void_p),
                                       ctypes.byref(iterations), ctypes.byref(corrected))
                c_fail += not ok or not np.array_equal(decision, codewords[i])
            hard, done = float_decoder.decode(llr, args.beta / args.scale)
            float_fail += int((~done | (hard != codewords).any(axis=1)).sum())
        c_fer = c_fail / args.codewords
        float_fer = float_fail / args.codewords
        ratio = c_fer / float_fer if float_fer else (0.0 if c_fer == 0 else math.inf)
        passed &= c_fail <= 2 * float_fail
        print(f"{raw_ber:9.2e} {measured / args.codewords:9.2e} {' '.join(f'{v:+d}' for v in table):>26} "
              f"{c_fer:8.4f} {float_fer:10.4f} {ratio:6.2f}")
        sys.stdout.flush()
    print("PASS ber: C model within a factor of two of the float model" if passed
          else "FAIL ber: C model worse than twice the float model failure rate")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
