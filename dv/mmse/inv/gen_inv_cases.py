#!/usr/bin/env python3
# =============================================================================
# gen_inv_cases.py : Gram matrix cases for the inversion testbench
# =============================================================================
"""Write inversion cases.

Each case is a line "case SOURCE MODE K S2 ILLEGAL LABEL" and one data line.
SOURCE h gives a line "h" with 64 x 16 channel words (antenna-major, complex
Q15 in 32-bit hex), which the testbench turns into A with the model's Gram.
SOURCE a gives a line "a" with the 136 upper-triangle entries of A, each
64-bit hex with the binary32 imaginary part in the upper half. K is the
descriptor field (0 to 31), S2 a binary32 word and ILLEGAL the DESC_ILLEGAL
bit of the set record.
"""

import argparse

import numpy as np

F32_NAN = 0x7FC00000
F32_INF = 0x7F800000
F32_NEG_ONE = 0xBF800000
F32_NEG_ZERO = 0x80000000


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def q15_word(value):
    re = int(np.clip(np.rint(value.real), -32768, 32767)) & 0xFFFF
    im = int(np.clip(np.rint(value.imag), -32768, 32767)) & 0xFFFF
    return (im << 16) | re


def channel(rng, layers, cond, amplitude):
    basis, _ = np.linalg.qr(rng.standard_normal((64, layers)) + 1j * rng.standard_normal((64, layers)))
    mixing, _ = np.linalg.qr(rng.standard_normal((layers, layers)) + 1j * rng.standard_normal((layers, layers)))
    singular = np.exp(-0.5 * np.log(cond) * np.linspace(0.0, 1.0, layers))
    rng.shuffle(singular)
    h = basis @ np.diag(singular) @ mixing.conj().T
    h *= amplitude / max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
    full = np.zeros((64, 16), dtype=complex)
    full[:, :layers] = np.rint(h.real) + 1j * np.rint(h.imag)
    full[:, layers:] = rng.integers(-2000, 2000, (64, 16 - layers)) + 1j * rng.integers(-2000, 2000, (64, 16 - layers))
    return full


class Writer:
    def __init__(self, out):
        self.out = out
        self.count = 0

    def h_case(self, mode, k, s2_word, illegal, label, h):
        self.out.write("case h %d %d %08x %d %s\n" % (mode, k, s2_word, illegal, label))
        self.out.write("h " + " ".join("%08x" % q15_word(h[m, j]) for m in range(64) for j in range(16)) + "\n")
        self.count += 1

    def a_case(self, mode, k, s2_word, illegal, label, words):
        self.out.write("case a %d %d %08x %d %s\n" % (mode, k, s2_word, illegal, label))
        self.out.write("a " + " ".join("%016x" % w for w in words) + "\n")
        self.count += 1


def a_words(matrix, pad_from=16):
    """Upper triangle as binary32 words, identity beyond pad_from."""
    words = []
    for i in range(16):
        for j in range(i, 16):
            if j >= pad_from:
                value = 1.0 if i == j else 0.0
            else:
                value = matrix[i, j]
            re = f32_bits(np.float32(value.real))
            im = 0 if i == j else f32_bits(np.float32(value.imag))
            words.append((im << 32) | re)
    return words


def hermitian_pd(rng, size, cond, scale):
    basis, _ = np.linalg.qr(rng.standard_normal((size, size)) + 1j * rng.standard_normal((size, size)))
    eigen = np.exp(np.log(cond) * np.linspace(0.0, 1.0, size))
    rng.shuffle(eigen)
    matrix = basis @ np.diag(eigen) @ basis.conj().T
    matrix = (matrix + matrix.conj().T) / 2.0
    full = np.eye(16, dtype=complex)
    full[:size, :size] = matrix * scale / cond
    return full


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    with open(args.out, "w") as out:
        writer = Writer(out)

        # every K in both modes from random channels, condition 1 to 10^4
        for k in range(1, 17):
            for mode in (0, 1):
                for _ in range(2):
                    cond = float(np.exp(rng.uniform(0.0, np.log(1e4))))
                    h = channel(rng, k, cond, rng.uniform(800.0, 30000.0) / np.sqrt(k))
                    power = np.sum(np.abs(h[:, :k]) ** 2) / k
                    s2 = power / 10.0 ** (rng.uniform(0.0, 30.0) / 10.0)
                    writer.h_case(mode, k, f32_bits(s2), 0, "channel", h)

        # zero forcing
        for k in (1, 4, 16):
            for mode in (0, 1):
                h = channel(rng, k, 10.0, 8000.0)
                writer.h_case(mode, k, 0, 0, "s2_zero", h)
                writer.h_case(mode, k, F32_NEG_ZERO, 0, "s2_neg_zero", h)

        # noise far above the channel, where the precoding norms underflow
        for mode in (0, 1):
            h = channel(rng, 6, 3.0, 20000.0)
            writer.h_case(mode, 6, f32_bits(2.0 ** 59), 0, "s2_extreme", h)

        # zero and near-zero layers
        for mode in (0, 1):
            for weak in (0.0, 1.0, 1.0, 2.0, 2.0, 3.0, 3.0, 5.0, 20.0):
                k = int(rng.integers(2, 17))
                h = channel(rng, k, 4.0, 10000.0)
                layer = int(rng.integers(0, k))
                h[:, layer] = 0
                if weak:
                    h[:, layer] = np.rint(weak * (rng.standard_normal(64) + 1j * rng.standard_normal(64)))
                power = np.sum(np.abs(h[:, :k]) ** 2) / k
                writer.h_case(mode, k, f32_bits(power / 100.0), 0, "weak_layer", h)
            h = np.zeros((64, 16), dtype=complex)
            writer.h_case(mode, 16, f32_bits(1.0), 0, "zero_channel", h)
            writer.h_case(mode, 3, 0, 0, "zero_channel_s2_zero", h)

        # direct Hermitian positive-definite matrices, condition 1 to 10^9
        for index in range(40):
            k = 16 if index % 3 else int(rng.integers(1, 17))
            cond = 10.0 ** (9.0 * index / 39.0)
            scale = 2.0 ** float(rng.integers(-20, 37))
            matrix = hermitian_pd(rng, k, cond, scale)
            eigen_min = scale / cond
            s2 = eigen_min * rng.uniform(0.0, 1.0)
            mode = index % 2
            writer.a_case(mode, k, f32_bits(s2), 0, "direct", a_words(matrix, k))

        # singular and indefinite
        for mode in (0, 1):
            matrix = hermitian_pd(rng, 16, 10.0, 1e6)
            vector = rng.standard_normal(16) + 1j * rng.standard_normal(16)
            rank_one = np.outer(vector, vector.conj())
            writer.a_case(mode, 16, f32_bits(1.0), 0, "rank_one", a_words(rank_one))
            indefinite = matrix.copy()
            indefinite[5, 5] = -indefinite[5, 5]
            writer.a_case(mode, 16, f32_bits(1.0), 0, "indefinite", a_words(indefinite))
            for pivot, label in ((0.0, "pivot_zero"), (1e-40, "pivot_subnormal"),
                                 (-3.0, "pivot_negative"), (np.inf, "pivot_infinite")):
                bad = np.eye(16, dtype=complex) * 4.0
                bad[0, 0] = pivot
                writer.a_case(mode, 16, f32_bits(1.0), 0, label, a_words(bad))

        # non-finite entries and overflow
        for mode in (0, 1):
            words = a_words(hermitian_pd(rng, 16, 5.0, 100.0))
            nan_words = list(words)
            nan_words[7] = (F32_NAN << 32) | nan_words[7] & 0xFFFFFFFF
            writer.a_case(mode, 16, f32_bits(1.0), 0, "entry_nan", nan_words)
            inf_words = list(words)
            inf_words[20] = F32_INF
            writer.a_case(mode, 16, f32_bits(1.0), 0, "entry_inf", inf_words)
            tiny = hermitian_pd(rng, 16, 3.0, 1e-36)
            writer.a_case(mode, 16, f32_bits(1e-38), 0, "inverse_overflow", a_words(tiny))
            huge = hermitian_pd(rng, 16, 3.0, 1e38)
            writer.a_case(mode, 16, f32_bits(1e37), 0, "entries_huge", a_words(huge))
            writer.a_case(mode, 16, f32_bits(3e38), 0, "s2_huge", a_words(hermitian_pd(rng, 16, 3.0, 1.0)))

        # illegal descriptors: the flag decides, whatever the fields hold
        h = channel(rng, 8, 5.0, 6000.0)
        for mode in (0, 1):
            for k, s2_word, label in ((0, f32_bits(1e6), "k_zero"), (17, f32_bits(1e6), "k_17"),
                                      (31, f32_bits(1e6), "k_31"), (8, F32_NAN, "s2_nan"),
                                      (8, F32_INF, "s2_inf"), (8, F32_NEG_ONE, "s2_negative"),
                                      (8, f32_bits(1e6), "reserved_bit")):
                writer.h_case(mode, k, s2_word, 1, "illegal_" + label, h)
        print("gen_inv_cases: %d cases" % writer.count)


if __name__ == "__main__":
    main()
