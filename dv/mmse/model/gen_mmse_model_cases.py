#!/usr/bin/env python3
# =============================================================================
# gen_mmse_model_cases.py : Random channel and sample cases for the model
# =============================================================================
"""Write random MMSE sets for the reference model check.

Each set is one line "case MODE K S2 SHIFT RES", a line "h" with the 64 x 16
channel coefficients (antenna-major, 32-bit hex, imaginary part in the upper
half) and RES lines "i" with the sample beats of one RE (64 words in
detection, 16 in precoding). The last sets hold 0x80008000 in every
channel coefficient and sample.
"""

import argparse

import numpy as np


def q15_word(value):
    re = int(np.clip(np.rint(value.real), -32768, 32767)) & 0xFFFF
    im = int(np.clip(np.rint(value.imag), -32768, 32767)) & 0xFFFF
    return (im << 16) | re


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def channel(rng, layers, cond, amplitude):
    """64 x layers channel whose Gram matrix has about the given condition."""
    basis, _ = np.linalg.qr(rng.standard_normal((64, layers)) + 1j * rng.standard_normal((64, layers)))
    mixing, _ = np.linalg.qr(rng.standard_normal((layers, layers)) + 1j * rng.standard_normal((layers, layers)))
    singular = np.exp(-0.5 * np.log(cond) * np.linspace(0.0, 1.0, layers))
    rng.shuffle(singular)
    h = basis @ np.diag(singular) @ mixing.conj().T
    h *= amplitude / np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))
    return np.rint(h.real) + 1j * np.rint(h.imag)


def symbols(rng, count, amplitude):
    points = np.array([-3, -1, 1, 3]) / 3.0
    return amplitude * (rng.choice(points, count) + 1j * rng.choice(points, count))


def write_set(out, rng, mode, layers, cond, snr_db, res, shift):
    amplitude = rng.uniform(1500.0, 6000.0) / np.sqrt(layers)
    h = channel(rng, layers, cond, amplitude)
    power = np.sum(np.abs(h) ** 2) / layers
    s2 = np.float32(power / 10.0 ** (snr_db / 10.0))
    full = np.zeros((64, 16), dtype=complex)
    full[:, :layers] = h
    # unused layers carry noise the block must ignore
    full[:, layers:] = rng.integers(-300, 300, (64, 16 - layers)) + 1j * rng.integers(-300, 300, (64, 16 - layers))
    out.write("case %d %d %08x %d %d\n" % (mode, layers, f32_bits(s2), shift, res))
    out.write("h " + " ".join("%08x" % q15_word(full[m, j]) for m in range(64) for j in range(16)) + "\n")
    for _ in range(res):
        if mode == 0:
            x = symbols(rng, layers, 0.35)
            noise = np.sqrt(float(s2) / 2.0) * (rng.standard_normal(64) + 1j * rng.standard_normal(64))
            y = h @ x + noise
            out.write("i " + " ".join("%08x" % q15_word(v) for v in y) + "\n")
        else:
            s = np.zeros(16, dtype=complex)
            s[:layers] = symbols(rng, layers, 12000.0)
            s[layers:] = rng.integers(-32768, 32767, 16 - layers) + 1j * rng.integers(-32768, 32767, 16 - layers)
            out.write("i " + " ".join("%08x" % q15_word(v) for v in s) + "\n")


def write_full_scale(out, mode, layers, res):
    """Every channel coefficient and sample at 0x80008000."""
    word = "80008000"
    out.write("case %d %d %08x %d %d\n" % (mode, layers, f32_bits(2.0 ** 37), -1, res))
    out.write("h " + " ".join([word] * 1024) + "\n")
    for _ in range(res):
        out.write("i " + " ".join([word] * (16 if mode else 64)) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sets", type=int, default=60)
    parser.add_argument("--res", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as out:
        for index in range(args.sets):
            mode = index % 2
            layers = 1 + (index // 2) % 16
            cond_limit = 1e5 if index % 5 == 4 else 1000.0
            cond = float(np.exp(rng.uniform(0.0, np.log(cond_limit))))
            snr_db = rng.uniform(5.0, 30.0)
            shift = int(rng.integers(-1, 1))
            write_set(out, rng, mode, layers, cond, snr_db, args.res, shift)
        for mode in (0, 1):
            for layers in (1, 16):
                write_full_scale(out, mode, layers, 2)


if __name__ == "__main__":
    main()
