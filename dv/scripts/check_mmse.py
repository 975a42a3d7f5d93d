#!/usr/bin/env python3
# =============================================================================
# check_mmse.py : Inversion kernel accuracy against NumPy
# =============================================================================
"""Compare the inversion kernel results with float64 NumPy inverses.

The case file holds one Q15 matrix per line as ten upper-triangle words. The
output file holds one result per line, in the same order, as ten 64-bit hex
values with the binary32 real part in bits [31:0] and the imaginary part in
bits [63:32]. The error of a matrix is the Frobenius norm of the difference
from the NumPy inverse over the norm of that inverse, with both matrices
rebuilt as full Hermitian matrices from the upper triangle.
"""

import argparse
import sys

import numpy as np

UPPER = [(0, 0), (0, 1), (0, 2), (0, 3), (1, 1), (1, 2), (1, 3), (2, 2), (2, 3), (3, 3)]
Q15_ONE = 32768.0
DEFAULT_LIMIT = 1e-4
REPORT_LIMIT = 20


def parse_words(line, digits):
    tokens = line.split()
    if len(tokens) != len(UPPER) or any(len(token) != digits for token in tokens):
        raise ValueError("expected %d words of %d hex digits" % (len(UPPER), digits))
    return [int(token, 16) for token in tokens]


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def binary32(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def hermitian(entries):
    matrix = np.zeros((4, 4), dtype=complex)
    for (row, col), value in zip(UPPER, entries):
        matrix[row, col] = value
        if row != col:
            matrix[col, row] = np.conj(value)
    return matrix


def read_cases(path):
    cases = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            try:
                words = parse_words(line, 8)
            except ValueError as error:
                raise ValueError("%s line %d: %s" % (path, number, error)) from None
            entries = [complex(signed16(w & 0xFFFF), signed16(w >> 16)) / Q15_ONE for w in words]
            cases.append(hermitian(entries))
    return cases


# Returns the parsed results and the number of lines that did not parse
def read_outputs(path):
    results = []
    unparsed = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            try:
                words = parse_words(line, 16)
            except ValueError as error:
                unparsed += 1
                if unparsed <= REPORT_LIMIT:
                    print("FAIL %s line %d: %s" % (path, number, error))
                results.append(None)
                continue
            entries = [complex(binary32(w & 0xFFFFFFFF), binary32(w >> 32)) for w in words]
            results.append(hermitian(entries))
    return results, unparsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--outputs", required=True)
    parser.add_argument("--limit", type=float, default=DEFAULT_LIMIT)
    args = parser.parse_args()

    try:
        cases = read_cases(args.cases)
        results, unparsed = read_outputs(args.outputs)
    except (OSError, ValueError) as error:
        print("FAIL %s" % error)
        print("0 passed, 1 failed")
        return 1
    if not cases:
        print("FAIL %s: no matrices" % args.cases)
        print("0 passed, 1 failed")
        return 1

    passed = 0
    failed = 0
    errors = []
    for index, matrix in enumerate(cases):
        result = results[index] if index < len(results) else None
        if result is None:
            failed += 1
            continue
        reference = np.linalg.inv(matrix)
        with np.errstate(invalid="ignore", over="ignore"):
            error = np.linalg.norm(result - reference) / np.linalg.norm(reference)
        # NaN fails too, because the comparison is false
        if error <= args.limit:
            passed += 1
        else:
            failed += 1
            if failed <= REPORT_LIMIT:
                print("FAIL matrix %d: relative error %.3e" % (index, error))
        errors.append((error, index))

    # Missing and surplus lines
    if len(results) != len(cases):
        print("FAIL %s: %d results for %d matrices" % (args.outputs, len(results), len(cases)))
        failed += max(len(results) - len(cases), 0)

    finite = [error for error, _ in errors if np.isfinite(error)]
    if finite:
        worst, worst_index = max((e, i) for e, i in errors if np.isfinite(e))
        print("worst relative error %.3e (matrix %d), mean %.3e over %d matrices"
              % (worst, worst_index, np.mean(finite), len(finite)))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 and unparsed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
