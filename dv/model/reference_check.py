import ctypes
import random
import sys

import galois
import numpy as np

from tvn_code import COLS, INFO_COLS, ROWS, read_shifts

TAPS = (31, 21, 1, 0)

# min-sum arithmetic of the decoding specification
APP_MAX = 127
MESSAGE_MAX = 31
CHANNEL_SCALE = 4


def seed(die, page_addr, cw_index):
    bits = "1" + format(page_addr, "024b") + format(die, "05b") + format(cw_index, "02b")
    return int(bits, 2)


def scrambler_stream(state, count):
    register = [(state >> (31 - i)) & 1 for i in range(32)]  # register[0] is s[31]
    out = []
    for _ in range(count):
        out.append(register[0])
        feedback = 0
        for tap in TAPS:
            feedback ^= register[31 - tap]
        register = register[1:] + [feedback]
    return out


def crc32_bzip2(bits):
    value = 0xFFFFFFFF
    for bit in bits:
        top = (value >> 31) ^ bit
        value = (value << 1) & 0xFFFFFFFF
        if top:
            value ^= 0x04C11DB7
    return value ^ 0xFFFFFFFF


def fixed_min_sum(shifts, z, llr, beta, limit):
    # layered offset min-sum as the decoding specification states it
    lanes = np.arange(z)
    layers = []
    for r in range(ROWS):
        columns = [c for c in range(COLS) if shifts[r][c] >= 0]
        layers.append(np.array([c * z + (lanes + shifts[r][c] % z) % z for c in columns]))
    app = np.clip(llr.astype(np.int32), -7, 7) * CHANNEL_SCALE
    channel = app < 0
    messages = [np.zeros(index.shape, dtype=np.int32) for index in layers]
    run = 0
    for iteration in range(1, limit + 1):
        for r, index in enumerate(layers):
            a = app[index]
            satisfied = not np.logical_xor.reduce(a < 0, axis=0).any()
            q = np.clip(a - messages[r], -APP_MAX, APP_MAX)
            magnitude = np.abs(q)
            k1 = np.argmin(magnitude, axis=0)
            m1 = magnitude[k1, lanes]
            others = magnitude.copy()
            others[k1, lanes] = 1 << 20
            m2 = others.min(axis=0)
            flip = np.logical_xor.reduce(q < 0, axis=0)
            mag1 = np.clip(m1 - beta, 0, MESSAGE_MAX)
            mag2 = np.clip(m2 - beta, 0, MESSAGE_MAX)
            new_magnitude = np.where(np.arange(len(index))[:, None] == k1, mag2, mag1)
            message = np.where(flip ^ (q < 0), -new_magnitude, new_magnitude)
            updated = np.clip(q + message, -APP_MAX, APP_MAX)
            stable = not ((updated < 0) != (a < 0)).any()
            app[index] = updated
            messages[r] = message
            run = run + 1 if satisfied and stable else 0
            if run == ROWS:
                hard = (app < 0).astype(np.uint8)
                return 1, iteration, hard, int((hard != channel).sum())
    hard = (app < 0).astype(np.uint8)
    return 0, limit, hard, int((hard != channel).sum())


def check_min_sum(lib, shifts, z, rng):
    n = COLS * z
    lib.tvn_init(z)
    info = np.zeros(64 * z, dtype=np.uint8)
    codeword = np.zeros(n, dtype=np.uint8)
    decision = np.zeros(n, dtype=np.uint8)
    iterations = ctypes.c_int()
    corrected = ctypes.c_int()
    failures = 0
    outcomes = {0: 0, 1: 0}
    cases = 0
    for trial in range(16):
        lib.tvn_make_codeword(1, trial, 0, trial + 100, info.ctypes.data_as(ctypes.c_void_p),
                              codeword.ctypes.data_as(ctypes.c_void_p))
        noise = rng.normal(0.0, 0.9 + 0.1 * (trial % 8), n)
        llr = np.clip(np.round(np.where(codeword == 1, -4.0, 4.0) + noise), -8, 9).astype(np.int8)
        beta, limit = trial % 4, 12 if trial % 3 else 1 + trial % 6
        ok = lib.tvn_ms_decode(llr.ctypes.data_as(ctypes.c_void_p), beta, limit,
                               decision.ctypes.data_as(ctypes.c_void_p),
                               ctypes.byref(iterations), ctypes.byref(corrected))
        expected = fixed_min_sum(shifts, z, llr, beta, limit)
        cases += 1
        outcomes[expected[0]] += 1
        if (ok, iterations.value, corrected.value) != (expected[0], expected[1], expected[3]) \
                or not np.array_equal(decision, expected[2]):
            failures += 1
            print(f"FAIL min-sum trial {trial}: model {ok} {iterations.value} {corrected.value}, "
                  f"reference {expected[0]} {expected[1]} {expected[3]}")
    print(f"min-sum against the python reference at Z = {z}: {cases} decodes "
          f"({outcomes[1]} successes, {outcomes[0]} failures), {failures} mismatches")
    return failures


def parity_check_matrix(shifts, z):
    h = np.zeros((ROWS * z, COLS * z), dtype=np.uint8)
    lanes = np.arange(z)
    for r in range(ROWS):
        for c in range(COLS):
            if shifts[r][c] >= 0:
                h[r * z + lanes, c * z + (lanes + shifts[r][c]) % z] = 1
    return h


def bit_flip(shifts, h, z, hard, limit=8, delay=4, solve_weight=8):
    # weighted bit flipping as the decoding specification states it
    lanes = np.arange(z)
    checks = [[r * z + (lanes - shifts[r][c] % z) % z for r in range(ROWS) if shifts[r][c] >= 0]
              for c in range(COLS)]
    x = hard.copy()
    syndrome = h.astype(np.int64) @ x % 2
    if not syndrome.any():
        return 1, 0, x, False
    pending = {}
    cycle = 0
    run = 0
    previous = None
    escape_used = escape_next = False
    weight = int(syndrome.sum())
    while run < limit:
        run += 1
        escape, escape_next = escape_next, False
        flips = 0
        for j in range(COLS):
            if cycle - delay in pending:
                column, mask = pending.pop(cycle - delay)
                for rows in checks[column]:
                    syndrome[rows[mask]] ^= 1
            weight = int(syndrome.sum())
            if weight == 0 and not pending:
                return 1, run if j else run - 1, x, False
            threshold = 3 if run == 1 else 1
            if escape and j < INFO_COLS:
                threshold = -1
            unsatisfied = sum(syndrome[rows] for rows in checks[j])
            bits = slice(j * z, (j + 1) * z)
            score = 2 * unsatisfied - len(checks[j]) + np.where(x[bits] != hard[bits], 1, -1)
            mask = score >= threshold
            if mask.any():
                x[bits] ^= mask.astype(np.uint8)
                pending[cycle] = (j, mask)
                flips += int(mask.sum())
            cycle += 1
        stalled = run > 1 and (flips == 0 or previous <= weight <= solve_weight)
        previous = weight
        if stalled and escape_used and not escape:
            break
        if stalled and not escape:
            escape_used = escape_next = True
    for column, mask in pending.values():
        for rows in checks[column]:
            syndrome[rows[mask]] ^= 1
    weight = int(syndrome.sum())
    if weight == 0:
        return 1, run, x, False
    if weight > solve_weight:
        return 0, run, x, False
    gf2 = galois.GF2
    error = np.linalg.solve(gf2(h[:, INFO_COLS * z:]), gf2(syndrome.astype(np.uint8)))
    x[INFO_COLS * z:] ^= np.asarray(error, dtype=np.uint8)
    return 1, run, x, True


def check_bit_flip(lib, shifts, z, rng):
    n = COLS * z
    h = parity_check_matrix(shifts, z)
    lib.tvn_init(z)
    info = np.zeros(INFO_COLS * z, dtype=np.uint8)
    codeword = np.zeros(n, dtype=np.uint8)
    decision = np.zeros(n, dtype=np.uint8)
    passes = ctypes.c_int()
    failures = 0
    kinds = {"success": 0, "solved": 0, "failed": 0}
    for trial in range(40):
        lib.tvn_make_codeword(2, trial, 1, trial + 7, info.ctypes.data_as(ctypes.c_void_p),
                              codeword.ctypes.data_as(ctypes.c_void_p))
        received = codeword.copy()
        count = [2, 8, 20, 40, 60][trial % 5]
        received[rng.choice(n, count, replace=False)] ^= 1
        if trial % 4 == 0:
            lane = int(rng.integers(z))
            column = int(rng.integers(65, 71))
            received[[column * z + lane, (column + 1) * z + lane]] ^= 1
        ok = lib.tvn_bf_decode(received.ctypes.data_as(ctypes.c_void_p), 8,
                               decision.ctypes.data_as(ctypes.c_void_p), ctypes.byref(passes))
        solved = lib.tvn_bf_last_solved()
        expected = bit_flip(shifts, h, z, received)
        kinds["solved" if expected[3] else "success" if expected[0] else "failed"] += 1
        if (ok, passes.value, bool(solved)) != (expected[0], expected[1], expected[3]) \
                or not np.array_equal(decision, expected[2]):
            failures += 1
            print(f"FAIL bit flipping trial {trial}: model {ok} {passes.value} {solved}, "
                  f"reference {expected[0]} {expected[1]} {expected[3]}")
    print(f"bit flipping against the python reference at Z = {z}: 40 decodes "
          f"({kinds['success']} flipped, {kinds['solved']} solved, {kinds['failed']} failed), "
          f"{failures} mismatches")
    return failures


HEADER_FIELDS = ((8, 5), (16, 5), (24, 3), (32, 24), (64, 2))  # tag, die, type, page, codeword


def write_packet(h, z, header, data, beats):
    # write path of the interface specification, parity by a GF(2) solve
    k = INFO_COLS * z
    taken = min(beats, k // 128)
    info = np.zeros(k, dtype=np.uint8)
    info[:taken * 128] = data[:taken * 128]
    crc = crc32_bzip2(info[:k - 32].tolist())
    info[k - 32:] = [(crc >> (31 - i)) & 1 for i in range(32)]
    field = [int("".join(str(b) for b in header[low:low + width][::-1]), 2)
             for low, width in HEADER_FIELDS]
    info ^= np.array(scrambler_stream(seed(field[1], field[3], field[4]), k), dtype=np.uint8)
    gf2 = galois.GF2
    target = h[:, :k].astype(np.int64) @ info % 2
    parity = np.asarray(np.linalg.solve(gf2(h[:, k:]), gf2(target.astype(np.uint8))), dtype=np.uint8)
    program_header = np.zeros(128, dtype=np.uint8)
    for low, width in HEADER_FIELDS:
        program_header[low:low + width] = header[low:low + width]
    length_error = int(beats != k // 128)
    return field[0] | length_error << 8, np.concatenate([program_header, info, parity]), length_error


def check_write_packet(lib, shifts, z, rng):
    n = COLS * z
    k = INFO_COLS * z
    h = parity_check_matrix(shifts, z)
    lib.tvn_init(z)
    program_beats = 1 + n // 128
    program = np.zeros(128 * program_beats, dtype=np.uint8)
    user = np.zeros(2 * program_beats, dtype=np.uint8)
    failures = 0
    beat_counts = [k // 128, 0, 1, k // 256, k // 128 - 1, k // 128 + 1, k // 128 + 3]
    for beats in beat_counts:
        header = rng.integers(0, 2, 128, dtype=np.uint8)
        data = rng.integers(0, 2, 128 * max(beats, 1), dtype=np.uint8)
        word = lib.tvn_write_packet(header.ctypes.data_as(ctypes.c_void_p),
                                    data.ctypes.data_as(ctypes.c_void_p), beats,
                                    program.ctypes.data_as(ctypes.c_void_p),
                                    user.ctypes.data_as(ctypes.c_void_p))
        expected_word, expected_program, length_error = write_packet(h, z, header, data, beats)
        expected_user = np.zeros(2 * program_beats, dtype=np.uint8)
        expected_user[0] = 1
        expected_user[-1] = length_error
        if word != expected_word or not np.array_equal(program, expected_program) \
                or not np.array_equal(user, expected_user):
            failures += 1
            print(f"FAIL write packet of {beats} data beats: completion {word:#06x}, "
                  f"reference {expected_word:#06x}")
    print(f"write packets against the python reference at Z = {z}: {len(beat_counts)} packets, "
          f"{failures} mismatches")
    return failures


def main():
    lib = ctypes.CDLL(sys.argv[1])
    lib.tvn_seed.restype = ctypes.c_uint32
    lib.tvn_crc32.restype = ctypes.c_uint32
    rng = random.Random(7)
    failures = 0
    cases = 0

    for _ in range(40):
        die, page, cw = rng.randrange(32), rng.randrange(1 << 24), rng.randrange(4)
        expected_seed = seed(die, page, cw)
        count = rng.choice([32, 100, 4096, 32768])
        bits = [rng.randrange(2) for _ in range(count)]
        buffer = (ctypes.c_uint8 * count)(*bits)
        got_seed = lib.tvn_seed(die, page, cw)
        lib.tvn_scramble(ctypes.c_uint32(expected_seed), buffer, count)
        expected = [b ^ s for b, s in zip(bits, scrambler_stream(expected_seed, count))]
        cases += 1
        if got_seed != expected_seed or list(buffer) != expected:
            failures += 1
            print(f"FAIL scrambler die {die} page {page:#x} cw {cw}")
        if lib.tvn_crc32(buffer, count) != crc32_bzip2(expected):
            failures += 1
            print(f"FAIL crc over {count} bits")

    check = [int(b) for ch in b"123456789" for b in format(ch, "08b")]
    if crc32_bzip2(check) != 0xFC891918:
        failures += 1
        print("FAIL reference crc check value")

    print(f"scrambler and crc against the python reference: {cases} cases, {failures} failures")
    failures += check_min_sum(lib, read_shifts(sys.argv[2]), 64, np.random.default_rng(3))
    failures += check_bit_flip(lib, read_shifts(sys.argv[2]), 64, np.random.default_rng(4))
    failures += check_write_packet(lib, read_shifts(sys.argv[2]), 64, np.random.default_rng(5))
    print("PASS reference_check" if failures == 0 else "FAIL reference_check")
    sys.exit(failures != 0)


if __name__ == "__main__":
    main()
