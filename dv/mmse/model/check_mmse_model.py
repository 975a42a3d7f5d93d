#!/usr/bin/env python3
# =============================================================================
# check_mmse_model.py : Model stage results against Python and NumPy
# =============================================================================
"""Check the stage results the model self-check writes.

Each case is a line "case ID MODE K S2 SHIFT RES DROPPED FAILED", then "h"
(64 x 16 channel words), "a" (136 upper-triangle entries of A), "b" (256
entries of B, row-major), "v" (16 values), "w" (the bank, tile, row, column)
and "e" (16 row exponents), then per RE a line "r" with the sample words, "o"
and the output words. Complex binary32 entries are 64-bit hex with the
imaginary part in the upper half.

Gram, weights and apply are integer stages and are recomputed exactly here.
The inverse and the per-layer values are compared with float64 NumPy on the
model's own A within a bound that grows with the condition number and with
the cancellation in the smallest mu_k or ||w_k||^2 / X_kk.
"""

import argparse
import sys

import numpy as np

REPORT_LIMIT = 20
EPS32 = 2.0 ** -24


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def f32(word):
    return float(np.array([word], dtype=np.uint32).view(np.float32)[0])


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def cplx64(word):
    return complex(f32(word & 0xFFFFFFFF), f32(word >> 32))


def q15(word):
    return signed16(word & 0xFFFF), signed16(word >> 16)


def rnd_shift(value, shift):
    """rnd(value * 2^shift) with ties away from zero, exact."""
    if shift >= 0:
        return value << shift
    mag = abs(value)
    result = (mag + (1 << (-shift - 1))) >> (-shift)
    return -result if value < 0 else result


def sat16(value):
    return max(-32768, min(32767, value))


def int_to_f32(value):
    # float64 holds every Gram sum exactly, so one rounding to binary32
    return f32_bits(np.float32(float(value)))


class Case:
    def __init__(self, fields):
        self.index = int(fields[0])
        self.mode = int(fields[1])
        self.k = int(fields[2])
        self.s2_word = int(fields[3], 16)
        self.s2 = f32(self.s2_word)
        self.shift = int(fields[4])
        self.res = int(fields[5])
        self.dropped = int(fields[6], 16)
        self.failed = int(fields[7])
        self.res_lines = []


def read_cases(path):
    cases = []
    with open(path) as dump:
        for line in dump:
            tokens = line.split()
            if not tokens:
                continue
            tag = tokens[0]
            if tag == "case":
                cases.append(Case(tokens[1:]))
            elif tag in ("h", "w"):
                setattr(cases[-1], tag, [q15(int(t, 16)) for t in tokens[1:]])
            elif tag in ("a", "b"):
                setattr(cases[-1], tag, [int(t, 16) for t in tokens[1:]])
            elif tag == "v":
                cases[-1].v = [int(t, 16) for t in tokens[1:]]
            elif tag == "e":
                cases[-1].e = [int(t) for t in tokens[1:]]
            elif tag == "r":
                split = tokens.index("o")
                cases[-1].res_lines.append(([q15(int(t, 16)) for t in tokens[1:split]],
                                            [q15(int(t, 16)) for t in tokens[split + 1:]]))
            else:
                raise ValueError("unknown line '%s'" % tag)
    return cases


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= REPORT_LIMIT:
                print("FAIL %s" % what)


def gram_words(case):
    h = case.h
    words = []
    for i in range(16):
        for j in range(i, 16):
            if j < case.k:
                sum_re = sum(h[m * 16 + i][0] * h[m * 16 + j][0] + h[m * 16 + i][1] * h[m * 16 + j][1]
                             for m in range(64))
                sum_im = sum(h[m * 16 + i][0] * h[m * 16 + j][1] - h[m * 16 + i][1] * h[m * 16 + j][0]
                             for m in range(64))
                if i == j:
                    re = f32_bits(np.float32(f32(int_to_f32(sum_re))) + np.float32(case.s2))
                    words.append(re)
                else:
                    words.append((int_to_f32(sum_im) << 32) | int_to_f32(sum_re))
            elif i == j:
                words.append(0x3F800000)
            else:
                words.append(0)
    return words


def row_integers(words):
    """Row conversion of 32 binary32 components: integers and the row exponent."""
    parts = []
    for word in words:
        for bits in (word & 0xFFFFFFFF, word >> 32):
            parts.append(bits)
    exponents = []
    for bits in parts:
        if bits & 0x7FFFFFFF:
            biased = (bits >> 23) & 0xFF
            exponents.append(-126 if biased == 0 else biased - 127)
    if not exponents:
        return [0] * 32, 0
    row_exp = max(exponents)
    values = []
    for bits in parts:
        if not bits & 0x7FFFFFFF:
            values.append(0)
            continue
        biased = (bits >> 23) & 0xFF
        e = -126 if biased == 0 else biased - 127
        m = (bits & 0x7FFFFF) | (0 if biased == 0 else 0x800000)
        q = rnd_shift(m, e - row_exp)
        values.append(-q if bits >> 31 else q)
    return values, row_exp


def weight_bank(case):
    bank = [[[(0, 0)] * 16 for _ in range(16)] for _ in range(4)]
    exponents = [0] * 16
    for k in range(16):
        values, row_exp = row_integers(case.b[k * 16:(k + 1) * 16])
        w = []
        for m in range(64):
            w_re = w_im = 0
            for j in range(16):
                q_re, q_im = values[2 * j], values[2 * j + 1]
                h_re, h_im = case.h[m * 16 + j]
                w_re += q_re * h_re + q_im * h_im
                w_im += q_im * h_re - q_re * h_im
            w.append((w_re, w_im))
        if case.mode == 0:
            peak = max(max(abs(a), abs(b)) for a, b in w)
            if peak == 0:
                exponents[k] = 0
                continue
            msb = peak.bit_length() - 1
            for m in range(64):
                bank[m // 16][k][m % 16] = (sat16(rnd_shift(w[m][0], 14 - msb)),
                                            sat16(rnd_shift(w[m][1], 14 - msb)))
            exponents[k] = max(-64, min(63, msb + row_exp - 22))
        else:
            for m in range(64):
                bank[m // 16][m % 16][k] = (sat16(rnd_shift(w[m][0], row_exp - 8)),
                                            sat16(rnd_shift(-w[m][1], row_exp - 8)))
            exponents[k] = -15
    return bank, exponents


def apply_outputs(case, bank, exponents, samples):
    outputs = []
    if case.mode == 0:
        for k in range(16):
            s_re = s_im = 0
            for m in range(64):
                w_re, w_im = bank[m // 16][k][m % 16]
                y_re, y_im = samples[m]
                s_re += w_re * y_re - w_im * y_im
                s_im += w_re * y_im + w_im * y_re
            shift = exponents[k] + case.shift
            outputs.append((sat16(rnd_shift(s_re, shift)), sat16(rnd_shift(s_im, shift))))
    else:
        for m in range(64):
            s_re = s_im = 0
            for k in range(16):
                w_re, w_im = bank[m // 16][m % 16][k]
                x_re, x_im = samples[k]
                s_re += w_re * x_re - w_im * x_im
                s_im += w_re * x_im + w_im * x_re
            shift = -15 + case.shift
            outputs.append((sat16(rnd_shift(s_re, shift)), sat16(rnd_shift(s_im, shift))))
    return outputs


def inverse_errors(case):
    """Normwise error of B and worst value error against float64 on the model's A."""
    a = np.zeros((16, 16), dtype=complex)
    index = 0
    for i in range(16):
        for j in range(i, 16):
            a[i, j] = cplx64(case.a[index])
            a[j, i] = np.conj(a[i, j])
            index += 1
    k = case.k
    ak = a[:k, :k]
    cond = np.linalg.cond(ak)
    x = np.linalg.inv(ak)
    diag = np.real(np.diag(x))
    if case.mode == 0:
        mu = 1.0 - case.s2 * diag
        scale = 1.0 / mu
        with np.errstate(divide="ignore"):
            values = 1.0 / (case.s2 * diag) - 1.0
        drop_metric = mu
    else:
        norm2 = diag - case.s2 * np.sum(np.abs(x) ** 2, axis=1)
        scale = 1.0 / np.sqrt(np.maximum(norm2, 1e-300))
        values = scale
        drop_metric = norm2 / diag
    b_ref = x * scale[:, None]
    b = np.array([cplx64(w) for w in case.b]).reshape(16, 16)
    keep = np.array([not (case.dropped >> layer) & 1 for layer in range(k)])
    b_err = 0.0
    if np.any(keep):
        b_err = np.linalg.norm(b[:k, :k][keep] - b_ref[keep]) / np.linalg.norm(b_ref[keep])
    v_err = 0.0
    for layer in range(k):
        if not keep[layer]:
            continue
        got = f32(case.v[layer])
        if np.isinf(values[layer]) or np.isinf(got):
            v_err = max(v_err, 0.0 if got == values[layer] else np.inf)
        else:
            v_err = max(v_err, abs(got - values[layer]) / abs(values[layer]))
    return cond, b_err, v_err, drop_metric, b


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stage")
    args = parser.parse_args()
    try:
        cases = read_cases(args.stage)
    except (OSError, ValueError, IndexError) as error:
        print("check_mmse_model: cannot read %s: %s" % (args.stage, error))
        print("0 passed, 1 failed")
        return 1

    checker = Checker()
    worst_b = worst_v = 0.0
    for case in cases:
        name = "case %d (mode %d K %d)" % (case.index, case.mode, case.k)

        # Gram, exact
        expected = gram_words(case)
        mismatch = [i for i in range(136) if expected[i] != case.a[i]]
        checker.check(not mismatch, "%s: Gram entry %s differs" % (name, mismatch[:4]))

        # inverse against float64
        cond, b_err, v_err, drop_metric, b = inverse_errors(case)
        # the row scales cancel as mu_k or ||w_k||^2 / X_kk goes to zero
        kept = [drop_metric[layer] for layer in range(case.k) if not (case.dropped >> layer) & 1]
        margin = min(kept) if kept else 1.0
        bound = 16.0 * EPS32 * max(cond, 1.0) / max(min(margin, 1.0), 2.0 ** -8)
        worst_b = max(worst_b, b_err / bound)
        worst_v = max(worst_v, v_err / bound)
        checker.check(not case.failed, "%s: inversion failed" % name)
        checker.check(b_err <= bound, "%s: B error %.3g above %.3g (cond %.1f)" % (name, b_err, bound, cond))
        checker.check(v_err <= bound, "%s: value error %.3g above %.3g (cond %.1f)" % (name, v_err, bound, cond))
        for layer in range(case.k):
            dropped = (case.dropped >> layer) & 1
            if drop_metric[layer] > 2.0 ** -7:
                checker.check(not dropped, "%s: layer %d dropped" % (name, layer))
            elif drop_metric[layer] < 2.0 ** -9:
                checker.check(dropped, "%s: layer %d not dropped" % (name, layer))
        unused = all(b[i, j] == 0 for i in range(16) for j in range(16) if i >= case.k or j >= case.k)
        checker.check(unused, "%s: B has entries outside K" % name)

        # weights and apply, exact
        bank, exponents = weight_bank(case)
        flat = [bank[t][r][c] for t in range(4) for r in range(16) for c in range(16)]
        mismatch = [i for i in range(1024) if flat[i] != case.w[i]]
        checker.check(not mismatch, "%s: bank word %s differs" % (name, mismatch[:4]))
        checker.check(exponents == case.e, "%s: exponents %s, expected %s" % (name, case.e, exponents))
        for number, (samples, outputs) in enumerate(case.res_lines):
            expected = apply_outputs(case, bank, exponents, samples)
            checker.check(expected == outputs, "%s: RE %d outputs differ" % (name, number))

    print("inverse error over its bound, worst: B %.3g, values %.3g" % (worst_b, worst_v))
    if not cases:
        checker.check(False, "no case in %s" % args.stage)
    print("%d passed, %d failed" % (checker.passed, checker.failed))
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
