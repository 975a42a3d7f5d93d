#!/usr/bin/env python3
# =============================================================================
# inv_accuracy.py : Inversion unit results against float64 NumPy
# =============================================================================
"""Accuracy of the scaled inverse and the per-layer values of the inversion.

The testbench dump holds per set a line "set MODE K S2 ILLEGAL DROPPED
FAILED LABEL", a line "a" with the 136 upper-triangle entries of A, a line
"b" with the 256 entries of B as the unit sent them (row-major) and a line
"v" with the 16 values. Complex entries are 64-bit hex with the binary32
imaginary part in the upper half.

The float64 reference works on the same binary32 A: X = A^-1, and B = D^-1 X
with mu_k = 1 - s2 X_kk in detection or B_k = X_k / ||w_k|| with ||w_k||^2 =
X_kk - s2 ||X_k||^2 in precoding. The B error of a set is the normwise
relative error over the rows of layers that were not dropped, the value
error the worst relative error of the SINR or 1/||w_k||. Sets with a legal
descriptor, a successful inversion and a condition number up to the limit
are judged, provided that A - s2 I can be the Gram matrix of Q15 channels
(off-diagonal components and diagonal up to 2^37). The margin printed with a set is the smallest mu_k, or
||w_k||^2 / X_kk in precoding, over its layers that were not dropped.
"""

import argparse
import sys

import numpy as np

ERROR_LIMIT = 1e-3
COND_LIMIT = 1000.0
GRAM_MAX = 2.0 ** 37 * (1.0 + 2.0 ** -20)


def f32(word):
    return float(np.array([word], dtype=np.uint32).view(np.float32)[0])


def cplx(word):
    return complex(f32(word & 0xFFFFFFFF), f32(word >> 32))


def read_dump(path):
    sets = []
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            tokens = line.split()
            if not tokens:
                continue
            tag = tokens[0]
            if tag == "set":
                if len(tokens) != 8:
                    raise ValueError("line %d: set line with %d fields" % (number, len(tokens) - 1))
                sets.append({
                    "mode": int(tokens[1]),
                    "k": int(tokens[2]),
                    "s2": f32(int(tokens[3], 16)),
                    "illegal": int(tokens[4]),
                    "dropped": int(tokens[5], 16),
                    "failed": int(tokens[6]),
                    "label": tokens[7],
                })
            elif tag in ("a", "b", "v"):
                sets[-1][tag] = [int(t, 16) for t in tokens[1:]]
            else:
                raise ValueError("line %d: unknown line '%s'" % (number, tag))
    for item in sets:
        if len(item.get("a", [])) != 136 or len(item.get("b", [])) != 256 or len(item.get("v", [])) != 16:
            raise ValueError("incomplete set in dump")
    return sets


def gram_range(ak, s2):
    """Whether A - s2 I can be the Gram matrix of 64 Q15 channel rows."""
    off = ak - np.diag(np.diag(ak))
    diag = np.real(np.diag(ak)) - s2
    if np.any(np.abs(off.real) > GRAM_MAX) or np.any(np.abs(off.imag) > GRAM_MAX):
        return False
    slack = 2.0 ** -22 * np.abs(np.real(np.diag(ak)))
    return bool(np.all(diag >= -slack) and np.all(diag <= GRAM_MAX + slack))


def errors(item):
    k = item["k"]
    s2 = item["s2"]
    a = np.zeros((16, 16), dtype=complex)
    index = 0
    for i in range(16):
        for j in range(i, 16):
            a[i, j] = cplx(item["a"][index])
            a[j, i] = np.conj(a[i, j])
            index += 1
    ak = a[:k, :k]
    if not np.all(np.isfinite(ak)):
        return np.inf, None, None, None
    if not gram_range(ak, s2):
        return None, None, None, None
    cond = np.linalg.cond(ak)
    x = np.linalg.inv(ak)
    diag = np.real(np.diag(x))
    if item["mode"] == 0:
        margin = 1.0 - s2 * diag
        scale = 1.0 / margin
        values = 1.0 / (s2 * diag) - 1.0
    else:
        margin = (diag - s2 * np.sum(np.abs(x) ** 2, axis=1)) / diag
        scale = 1.0 / np.sqrt(margin * diag + 0j).real
        values = scale
    keep = np.array([not (item["dropped"] >> layer) & 1 for layer in range(k)])
    if not np.any(keep):
        return cond, None, None, None
    b_ref = (x * scale[:, None])[keep]
    b = np.array([cplx(w) for w in item["b"]]).reshape(16, 16)[:k, :k][keep]
    b_error = np.linalg.norm(b - b_ref) / np.linalg.norm(b_ref)
    value_error = 0.0
    for layer in np.nonzero(keep)[0]:
        got, want = f32(item["v"][layer]), values[layer]
        if np.isinf(want) or np.isinf(got):
            value_error = max(value_error, 0.0 if got == want else np.inf)
        else:
            value_error = max(value_error, abs(got - want) / abs(want))
    return cond, b_error, value_error, np.min(margin[keep])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--cond", type=float, default=COND_LIMIT)
    parser.add_argument("--limit", type=float, default=ERROR_LIMIT)
    args = parser.parse_args()
    try:
        sets = read_dump(args.dump)
    except (OSError, ValueError, IndexError) as error:
        print("inv_accuracy: cannot read %s: %s" % (args.dump, error))
        return 1

    judged = failures = outside = 0
    worst_b = worst_v = 0.0
    worst_b_at = worst_v_at = ""
    for item in sets:
        if item["illegal"] or item["failed"] or not 1 <= item["k"] <= 16:
            continue
        with np.errstate(all="ignore"):
            cond, b_error, value_error, margin = errors(item)
        if cond is None:
            outside += 1
            continue
        if cond > args.cond or b_error is None:
            continue
        judged += 1
        where = "%s mode %d K %d cond %.1f margin %.3g" % (item["label"], item["mode"], item["k"], cond, margin)
        if b_error > worst_b:
            worst_b, worst_b_at = b_error, where
        if value_error > worst_v:
            worst_v, worst_v_at = value_error, where
        if b_error > args.limit or value_error > args.limit:
            failures += 1
            if failures <= 10:
                print("FAIL %s: B error %.3g, value error %.3g" % (where, b_error, value_error))
    print("worst B error %.3g (%s)" % (worst_b, worst_b_at))
    print("worst value error %.3g (%s)" % (worst_v, worst_v_at))
    print("inv_accuracy: %d sets outside the range of a Gram matrix of Q15 channels, not judged" % outside)
    if judged == 0:
        print("inv_accuracy: no set to judge")
        return 1
    print("inv_accuracy: %d sets judged, %d above %g" % (judged, failures, args.limit))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
