#!/usr/bin/env python3
# =============================================================================
# mmse_accuracy.py : MMSE block outputs against a float64 detector
# =============================================================================
"""Accuracy of the MMSE reference model dump against float64 NumPy.

The dump holds one group per set: for each RE a line "i" with the sample
words and a line "o" with the output words, then "set SEQ MODE K S2 SHIFT
STATUS DROPPED RES", "v" with the 16 per-layer values, "h" with the 64 x 16
channel words (antenna-major) and "end". Words are 32-bit hex, complex Q15
with the imaginary part in the upper half, values binary32.

For each set the float64 unbiased MMSE detector D^-1 (H^H H + s2 I)^-1 H^H y,
or the normalized precoder P s, is scaled to the Q15 outputs by 2^15 in
detection and by 2^SHIFT in both modes. The error of a set is the normwise
relative error over its unsaturated outputs of the layers that were not
dropped, and each layer value is compared with the float64 SINR or 1/||w_k||.
Sets whose regularized Gram matrix has a condition number up to the limit
must meet the targets.
"""

import argparse
import sys

import numpy as np

ERROR_LIMIT = 1e-3
COND_LIMIT = 1000.0

DESC_ILLEGAL = 1 << 0
INV_FAILED = 1 << 6


def binary32(word):
    return float(np.array([word], dtype=np.uint32).view(np.float32)[0])


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def complex_words(words):
    return np.array([complex(signed16(w & 0xFFFF), signed16(w >> 16)) for w in words])


def read_sets(path):
    sets = []
    inputs, outputs = [], []
    current = None
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            tokens = line.split()
            if not tokens:
                continue
            tag, rest = tokens[0], tokens[1:]
            if tag == "i":
                inputs.append(complex_words(int(t, 16) for t in rest))
            elif tag == "o":
                outputs.append(complex_words(int(t, 16) for t in rest))
            elif tag == "set":
                if len(rest) != 8:
                    raise ValueError("line %d: set line with %d fields" % (number, len(rest)))
                current = {
                    "seq": int(rest[0], 16),
                    "mode": int(rest[1]),
                    "k": int(rest[2]),
                    "s2": binary32(int(rest[3], 16)),
                    "shift": int(rest[4]),
                    "status": int(rest[5], 16),
                    "dropped": int(rest[6], 16),
                    "res": int(rest[7]),
                    "inputs": inputs,
                    "outputs": outputs,
                }
                inputs, outputs = [], []
            elif tag == "v":
                current["values"] = [binary32(int(t, 16)) for t in rest]
            elif tag == "h":
                current["h"] = complex_words(int(t, 16) for t in rest).reshape(64, 16)
            elif tag == "end":
                if current is None or "h" not in current or "values" not in current:
                    raise ValueError("line %d: incomplete set" % number)
                if len(current["inputs"]) != current["res"] or len(current["outputs"]) != current["res"]:
                    raise ValueError("line %d: RE lines do not match RES" % number)
                sets.append(current)
                current = None
            else:
                raise ValueError("line %d: unknown line '%s'" % (number, tag))
    if current is not None or inputs or outputs:
        raise ValueError("dump ends inside a set")
    return sets


def reference(item):
    """Float64 outputs (RE x component), layer values and the condition number."""
    k = item["k"]
    s2 = item["s2"]
    h = item["h"][:, :k]
    gram = h.conj().T @ h + s2 * np.eye(k)
    cond = np.linalg.cond(gram)
    inverse = np.linalg.inv(gram)
    dropped = np.array([(item["dropped"] >> layer) & 1 for layer in range(k)], dtype=bool)
    scale = 2.0 ** item["shift"]
    if item["mode"] == 0:
        diag = np.real(np.diag(inverse))
        mu = 1.0 - s2 * diag
        with np.errstate(divide="ignore"):
            values = 1.0 / (s2 * diag) - 1.0
        weights = (inverse @ h.conj().T) / mu[:, None]
        weights[dropped, :] = 0.0
        outputs = []
        for y in item["inputs"]:
            x = np.zeros(16, dtype=complex)
            x[:k] = (weights @ y) * 32768.0 * scale
            outputs.append(x)
        used = np.zeros(16, dtype=bool)
        used[:k] = ~dropped
    else:
        columns = h @ inverse
        norms = np.linalg.norm(columns, axis=0)
        values = 1.0 / norms
        precoder = columns / norms[None, :]
        precoder[:, dropped] = 0.0
        outputs = [(precoder @ s[:k]) * scale for s in item["inputs"]]
        used = np.ones(64, dtype=bool)
    return np.array(outputs).reshape(len(item["inputs"]), -1), values, dropped, used, cond


def set_errors(item):
    ref_out, ref_values, dropped, used, cond = reference(item)
    output_error = None
    if item["res"] > 0:
        out = np.array(item["outputs"])
        limit = (out.real == 32767) | (out.real == -32768) | (out.imag == 32767) | (out.imag == -32768)
        beyond = (np.abs(ref_out.real) > 32767.5) | (np.abs(ref_out.imag) > 32767.5)
        keep = used[None, :] & ~limit & ~beyond
        if np.any(keep):
            norm = np.linalg.norm(ref_out[keep])
            diff = np.linalg.norm(out[keep] - ref_out[keep])
            output_error = diff / norm if norm > 0 else (0.0 if diff == 0 else np.inf)
    value_error = 0.0
    for layer in range(item["k"]):
        if dropped[layer]:
            continue
        got, want = item["values"][layer], ref_values[layer]
        if np.isinf(want) or np.isinf(got):
            error = 0.0 if got == want else np.inf
        else:
            error = abs(got - want) / abs(want)
        value_error = max(value_error, error)
    return output_error, value_error, cond


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--cond", type=float, default=COND_LIMIT)
    parser.add_argument("--limit", type=float, default=ERROR_LIMIT)
    args = parser.parse_args()

    try:
        sets = read_sets(args.dump)
    except (OSError, ValueError) as error:
        print("mmse_accuracy: cannot read %s: %s" % (args.dump, error))
        return 1

    judged = 0
    worst_output = (0.0, None)
    worst_value = (0.0, None)
    worst_beyond = 0.0
    failures = 0
    for item in sets:
        if item["status"] & (DESC_ILLEGAL | INV_FAILED) or not 1 <= item["k"] <= 16:
            continue
        output_error, value_error, cond = set_errors(item)
        if cond > args.cond:
            worst_beyond = max(worst_beyond, output_error or 0.0, value_error)
            continue
        judged += 1
        if output_error is not None and output_error > worst_output[0]:
            worst_output = (output_error, item)
        if value_error > worst_value[0]:
            worst_value = (value_error, item)
        if (output_error or 0.0) > args.limit or value_error > args.limit:
            failures += 1
            if failures <= 10:
                print("FAIL set %04x mode %d K %d cond %.1f: output error %s, value error %.3g"
                      % (item["seq"], item["mode"], item["k"], cond,
                         "none" if output_error is None else "%.3g" % output_error, value_error))

    for name, (error, item) in (("output", worst_output), ("value", worst_value)):
        where = "" if item is None else " (set %04x mode %d K %d)" % (item["seq"], item["mode"], item["k"])
        print("worst %s error %.3g%s" % (name, error, where))
    print("worst error above condition %.0f: %.3g" % (args.cond, worst_beyond))
    if judged == 0:
        print("mmse_accuracy: no set to judge")
        return 1
    print("mmse_accuracy: %d sets judged, %d above %g" % (judged, failures, args.limit))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
