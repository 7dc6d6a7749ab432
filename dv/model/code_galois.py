import ctypes
import sys

import galois
import numpy as np

from tvn_code import COLS, INFO_COLS, ROWS, read_shifts

GF2 = galois.GF2


def parity_matrix(shifts, z, columns):
    h = np.zeros((ROWS * z, len(columns) * z), dtype=np.uint8)
    lanes = np.arange(z)
    for r in range(ROWS):
        for index, c in enumerate(columns):
            s = shifts[r][c]
            if s >= 0:
                h[r * z + lanes, index * z + (lanes + s) % z] = 1
    return GF2(h)


def determinant(matrix):
    # Laplace expansion along the first row, skipping empty blocks
    size = len(matrix)
    if size == 1:
        return matrix[0][0]
    total = galois.Poly([0], field=GF2)
    for c in range(size):
        if matrix[0][c] == 0:
            continue
        minor = [row[:c] + row[c + 1:] for row in matrix[1:]]
        total += matrix[0][c] * determinant(minor)
    return total


def check_rank(shifts, z):
    x = galois.Poly.Degrees([1], field=GF2)
    modulus = galois.Poly.Degrees([z, 0], field=GF2)
    zero = galois.Poly([0], field=GF2)
    blocks = [[x ** (shifts[r][c] % z) if shifts[r][c] >= 0 else zero
               for c in range(INFO_COLS, COLS)] for r in range(ROWS)]
    det = determinant(blocks) % modulus
    unit = galois.gcd(det, modulus) == galois.Poly([1], field=GF2)
    print(f"Z = {z}: parity determinant {det} mod x^{z} + 1, coprime: {unit}")
    ok = unit
    if z <= 64:
        hp = parity_matrix(shifts, z, range(INFO_COLS, COLS))
        rank = np.linalg.matrix_rank(hp)
        print(f"Z = {z}: GF(2) rank of the parity part {rank} of {ROWS * z}")
        ok &= rank == ROWS * z
    return ok


def check_encoding(shifts, z, lib, count, rng):
    k, n = INFO_COLS * z, COLS * z
    lib.tvn_init(z)
    rows = [parity_matrix(shifts, z, range(COLS))[r * z:(r + 1) * z] for r in range(ROWS)] \
        if z > 64 else [parity_matrix(shifts, z, range(COLS))]
    hi = hp = None
    if z <= 64:
        hi = parity_matrix(shifts, z, range(INFO_COLS))
        hp = parity_matrix(shifts, z, range(INFO_COLS, COLS))
    ok = True
    for _ in range(count):
        info = rng.integers(0, 2, k, dtype=np.uint8)
        codeword = np.zeros(n, dtype=np.uint8)
        lib.tvn_encode(info.ctypes.data_as(ctypes.c_void_p), codeword.ctypes.data_as(ctypes.c_void_p))
        vector = GF2(codeword)
        weight = sum(int(np.count_nonzero(h @ vector)) for h in rows)
        ok &= weight == 0 and np.array_equal(codeword[:k], info)
        if hp is not None:
            parity = np.linalg.solve(hp, hi @ GF2(info))
            ok &= np.array_equal(np.asarray(parity), codeword[k:])
    solved = " and equals the galois solve" if hp is not None else ""
    print(f"Z = {z}: {count} random information blocks, systematic with zero syndrome{solved}: {ok}")
    return ok


def main():
    shifts = read_shifts(sys.argv[1])
    lib = ctypes.CDLL(sys.argv[2])
    rng = np.random.default_rng(11)
    ok = True
    for z in (64, 512):
        ok &= check_rank(shifts, z)
        ok &= check_encoding(shifts, z, lib, 8 if z == 64 else 3, rng)
    print("PASS code_galois" if ok else "FAIL code_galois")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
