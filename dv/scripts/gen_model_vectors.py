#!/usr/bin/env python3
# =============================================================================
# gen_model_vectors.py : Floating-point reference vectors for the model check
# =============================================================================
"""Write reference vectors for the instruction-level model.

Each line is ``kind a b c result flags`` in hexadecimal, flags ordered NV DZ
OF UF NX from bit 4 down. FMA, addition and the conversions come from Berkeley
SoftFloat. The reciprocal and reciprocal square root come from an integer
rendering of the special-function algorithm, which is checked here against
exact arithmetic first.
"""

import argparse
import math
import random
import sys
from fractions import Fraction

import softfloatpy as sf

# -----------------------------------------------------------------------------
# Vector kinds (must match check_model_fp.sv)
# -----------------------------------------------------------------------------

KIND_F32_FMA = 0
KIND_F16_FMA = 1
KIND_F32_ADD = 2
KIND_F16_ADD = 3
KIND_Q2F32 = 4
KIND_Q2F16 = 5
KIND_F32_TO_Q = 6
KIND_F16_TO_Q = 7
KIND_F32_RCP = 8
KIND_F16_RCP = 9
KIND_F32_RSQ = 10
KIND_F16_RSQ = 11

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00

FLAG_NV = 0x10
FLAG_DZ = 0x08
FLAG_OF = 0x04
FLAG_UF = 0x02
FLAG_NX = 0x01


class Format:
    def __init__(self, exp_bits, frac_bits):
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.width = 1 + exp_bits + frac_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.exp_max_field = (1 << exp_bits) - 1
        self.precision = frac_bits + 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.qnan = F32_QNAN if exp_bits == 8 else F16_QNAN
        self.one = self.bias << frac_bits

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_bits) | frac

    def fields(self, x):
        sign = x >> (self.width - 1)
        exp = (x >> self.frac_bits) & self.exp_max_field
        frac = x & ((1 << self.frac_bits) - 1)
        return sign, exp, frac

    def is_nan(self, x):
        _, exp, frac = self.fields(x)
        return exp == self.exp_max_field and frac != 0

    def value(self, x):
        """Exact value of a finite encoding as a Fraction."""
        sign, exp, frac = self.fields(x)
        if exp == 0:
            mag = Fraction(frac) * Fraction(2) ** (self.emin - self.frac_bits)
        else:
            mag = Fraction((1 << self.frac_bits) | frac) * Fraction(2) ** (exp - self.bias - self.frac_bits)
        return -mag if sign else mag


F32 = Format(8, 23)
F16 = Format(5, 10)

# -----------------------------------------------------------------------------
# SoftFloat access
# -----------------------------------------------------------------------------


def sf_f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def sf_f16(x):
    return sf.Float16.from_bytes(x.to_bytes(2, "big"))


def sf_bits(v):
    return int.from_bytes(v.to_bytes(), "big")


def sf_flags():
    return int(sf.get_exception_flags()) & 0x1F


def canonical(fmt, x):
    return fmt.qnan if fmt.is_nan(x) else x


def ref_fma(fmt, a, b, c):
    sf.set_exception_flags(0)
    if fmt is F32:
        r = sf.f32_mul_add(sf_f32(a), sf_f32(b), sf_f32(c))
    else:
        r = sf.f16_mul_add(sf_f16(a), sf_f16(b), sf_f16(c))
    return canonical(fmt, sf_bits(r)), sf_flags()


def ref_add(fmt, a, b):
    sf.set_exception_flags(0)
    if fmt is F32:
        r = sf.f32_add(sf_f32(a), sf_f32(b))
    else:
        r = sf.f16_add(sf_f16(a), sf_f16(b))
    return canonical(fmt, sf_bits(r)), sf_flags()


def ref_q_to_float(fmt, q):
    """Q15 to float as an integer conversion followed by an exact scaling."""
    k = q - 0x10000 if q & 0x8000 else q
    sf.set_exception_flags(0)
    if fmt is F32:
        r = sf.i32_to_f32(sf.Int32.from_int(k))
        flags = sf_flags()
        r = sf.f32_mul(r, sf_f32(0x38000000))
    else:
        r = sf.i32_to_f16(sf.Int32.from_int(k))
        flags = sf_flags()
        r = sf.f16_mul(r, sf_f16(0x0200))
    if sf_flags() & ~FLAG_NX & 0x1F:
        raise RuntimeError("Q15 scaling was not exact")
    return sf_bits(r), flags


def ref_float_to_q(fmt, x):
    """round(x * 2^15) to nearest even, saturated, through binary64."""
    if fmt.is_nan(x):
        return 0, FLAG_NV
    sf.set_exception_flags(0)
    wide = sf_f32(x).to_f64() if fmt is F32 else sf_f16(x).to_f64()
    scaled = sf.f64_mul(wide, sf.Float64.from_bytes((0x40E0000000000000).to_bytes(8, "big")))
    if sf_flags():
        raise RuntimeError("binary64 scaling was not exact")
    n = sf.f64_to_i32(scaled, sf.RoundingMode.NEAR_EVEN, True).to_int()
    flags = sf_flags()
    if flags & FLAG_NV:
        return (0x8000 if x >> (fmt.width - 1) else 0x7FFF), FLAG_NV
    if n > 32767:
        return 0x7FFF, FLAG_NV
    if n < -32768:
        return 0x8000, FLAG_NV
    return n & 0xFFFF, flags & FLAG_NX

# -----------------------------------------------------------------------------
# Special-function algorithm, integer rendering
# -----------------------------------------------------------------------------


def seed_tables():
    tables = []
    for table in range(3):
        entries = []
        for j in range(128):
            if table == 2:
                a = 2.0 + j / 64.0
                h = 1.0 / 64.0
            else:
                a = 1.0 + j / 128.0
                h = 1.0 / 128.0
            b = a + h
            if table == 0:
                g = lambda u: 1.0 / u
            else:
                g = lambda u: 1.0 / math.sqrt(u)
            c1 = g(a) - g(b)
            if table == 0:
                t = math.sqrt(a * b)
            else:
                t = (2.0 * c1 / h) ** (-2.0 / 3.0)
            delta = g(a) - c1 * (t - a) / h - g(t)
            c0 = g(a) - delta / 2.0
            entries.append((math.floor(c0 * 2.0 ** 20 + 0.5), math.floor(c1 * 2.0 ** 22 + 0.5)))
        tables.append(entries)
    return tables


SEEDS = seed_tables()


def check_seed_tables():
    sum_c0 = sum(e[0] for t in SEEDS for e in t)
    sum_c1 = sum(e[1] for t in SEEDS for e in t)
    ends = [(t[0][0], t[0][1], t[127][0], t[127][1]) for t in SEEDS]
    expected_ends = [
        (1048568, 32514, 526343, 8224),
        (1048573, 16289, 742907, 5810),
        (741453, 11518, 525315, 4108),
    ]
    if sum_c0 != 283369683 or sum_c1 != 4194303 or ends != expected_ends:
        raise RuntimeError("seed tables do not match the published checks")


def round_field(fmt, sign, value_int, lsb_exp):
    """Round value_int * 2^lsb_exp to fmt, returning bits, of, tiny, changed."""
    msb = value_int.bit_length() - 1
    e = msb + lsb_exp
    shift = max(msb - fmt.frac_bits, fmt.emin - fmt.frac_bits - lsb_exp)

    def rne(v, s):
        if s <= 0:
            return v << -s, False
        n = v >> s
        r = v & ((1 << s) - 1)
        half = 1 << (s - 1)
        if r > half or (r == half and n & 1):
            n += 1
        return n, r != 0

    n, changed = rne(value_int, shift)
    tiny = False
    if e < fmt.emin:
        tiny = True
        if e == fmt.emin - 1:
            nu, _ = rne(value_int, msb - fmt.frac_bits)
            if nu >= 1 << fmt.precision:
                tiny = False
    if shift == msb - fmt.frac_bits:
        biased = e + fmt.bias
        if n >= 1 << fmt.precision:
            n >>= 1
            biased += 1
    else:
        biased = 1 if n >= 1 << fmt.frac_bits else 0
    if biased >= fmt.exp_max_field:
        return fmt.pack(sign, fmt.exp_max_field, 0), True, tiny, True
    return fmt.pack(sign, biased, n & ((1 << fmt.frac_bits) - 1)), False, tiny, changed


def ref_sfu(fmt, rsq, x):
    sign, exp, frac = fmt.fields(x)
    inf = fmt.pack(0, fmt.exp_max_field, 0)
    if exp == fmt.exp_max_field:
        if frac:
            return fmt.qnan, (FLAG_NV if not (frac >> (fmt.frac_bits - 1)) else 0)
        if sign and rsq:
            return fmt.qnan, FLAG_NV
        return (fmt.pack(sign, 0, 0) if not rsq else 0), 0
    if exp == 0 and frac == 0:
        return inf | (sign << (fmt.width - 1)), FLAG_DZ
    if rsq and sign:
        return fmt.qnan, FLAG_NV

    # Decomposition
    if fmt is F32:
        if exp:
            m, e = (1 << 23) + frac, exp - 127
        else:
            n = 23 - frac.bit_length()
            m, e = frac << (n + 1), -127 - n
    else:
        if exp:
            m, e = ((1 << 10) + frac) << 13, exp - 15
        else:
            n = 10 - frac.bit_length()
            m, e = frac << (n + 14), -15 - n
    j = (m >> 16) & 127
    d = m & 0xFFFF
    table = 0 if not rsq else (1 if e % 2 == 0 else 2)
    c0, c1 = SEEDS[table][j]

    # Seed and Newton-Raphson step
    y0 = (c0 * 2 ** 18 - c1 * d) >> 20
    s = y0 << 18 if table == 0 else y0 * y0
    t = m * s if table < 2 else 2 * m * s
    h = (2 ** 59 - 1 - t) >> 24
    p = y0 * h
    y1 = (y0 << 14) + (p >> (21 if table == 0 else 22))
    for name, value, low, high in (("Y0", y0, 2 ** 16, 2 ** 18), ("S", s, 0, 2 ** 36),
                                   ("T", t, 0, 2 ** 61), ("H", h, -2 ** 20, 2 ** 20),
                                   ("P", p, -2 ** 38, 2 ** 38), ("Y1", y1, 2 ** 31, 2 ** 32)):
        if not low <= value < high:
            raise RuntimeError(f"{name} out of range for input {x:#x}")

    r = -e - 1 if not rsq else -(e >> 1) - 1
    bits, overflow, tiny, _ = round_field(fmt, sign if not rsq else 0, y1, r - 31)
    exact_case = m == 1 << 23 and (not rsq or e % 2 == 0)
    inexact = overflow or not exact_case
    flags = 0
    if overflow:
        flags |= FLAG_OF
    if inexact:
        flags |= FLAG_NX
    if tiny and inexact:
        flags |= FLAG_UF
    return bits, flags


def check_sfu_accuracy(fmt, rsq, x, bits):
    """The result must lie within one ulp of the exact value."""
    sign, exp, frac = fmt.fields(x)
    _, result_exp, _ = fmt.fields(bits)
    if exp == fmt.exp_max_field or (exp == 0 and frac == 0) or (rsq and sign):
        return
    if result_exp == fmt.exp_max_field:
        return
    xv = fmt.value(x)
    rv = fmt.value(bits)
    ulp = Fraction(2) ** (max(result_exp, 1) - fmt.bias - fmt.frac_bits)
    if not rsq:
        if abs(rv - 1 / xv) >= ulp:
            raise RuntimeError(f"reciprocal of {x:#x} is off by an ulp or more")
    elif not (rv - ulp) ** 2 * xv < 1 < (rv + ulp) ** 2 * xv:
        raise RuntimeError(f"reciprocal square root of {x:#x} is off by an ulp or more")


# -----------------------------------------------------------------------------
# Operand generation
# -----------------------------------------------------------------------------


def special_values(fmt):
    top = fmt.exp_max_field
    fb = fmt.frac_bits
    values = [
        0, fmt.pack(0, top, 0), fmt.qnan, fmt.pack(0, top, 1), fmt.pack(0, top, (1 << fb) - 1),
        fmt.pack(0, top, 1 << (fb - 1) | 1), 1, (1 << fb) - 1, 1 << fb, fmt.pack(0, 1, 1),
        fmt.pack(0, top - 1, (1 << fb) - 1), fmt.pack(0, top - 1, 0), fmt.one,
        fmt.one - 1, fmt.one + 1, fmt.pack(0, fmt.bias - 1, 0), 1 << (fb - 1),
    ]
    return values + [v | 1 << (fmt.width - 1) for v in values]


class Operands:
    def __init__(self, fmt, rng):
        self.fmt = fmt
        self.rng = rng
        self.specials = special_values(fmt)

    def exponent_near(self, centre, spread):
        e = centre + self.rng.randint(-spread, spread)
        return min(max(e, 0), self.fmt.exp_max_field)

    def any(self):
        fmt = self.fmt
        pick = self.rng.random()
        if pick < 0.15:
            return self.rng.choice(self.specials)
        if pick < 0.30:
            return self.rng.getrandbits(fmt.width)
        if pick < 0.40:
            return self.rng.getrandbits(1) << (fmt.width - 1) | self.rng.getrandbits(fmt.frac_bits)
        if pick < 0.50:
            exp = self.exponent_near(fmt.exp_max_field - 1, 3)
        elif pick < 0.60:
            exp = self.exponent_near(1, 3)
        else:
            exp = self.exponent_near(fmt.bias, 4)
        exp = min(exp, fmt.exp_max_field - 1)
        return fmt.pack(self.rng.getrandbits(1), exp, self.frac())

    def frac(self):
        fb = self.fmt.frac_bits
        pick = self.rng.random()
        if pick < 0.2:
            return (1 << fb) - 1 - self.rng.getrandbits(2)
        if pick < 0.4:
            return self.rng.getrandbits(3)
        return self.rng.getrandbits(fb)

    def finite_near(self, exponent):
        fmt = self.fmt
        exp = min(max(exponent + fmt.bias, 0), fmt.exp_max_field - 1)
        return fmt.pack(self.rng.getrandbits(1), exp, self.frac())

    def fma_triple(self):
        """Operands that stress one rounding of a*b+c."""
        fmt = self.fmt
        pick = self.rng.random()
        if pick < 0.35:
            return self.any(), self.any(), self.any()
        if pick < 0.55:
            # Cancellation against the rounded product
            a, b = self.any(), self.any()
            prod, _ = ref_fma(fmt, a, b, 0)
            c = prod ^ (1 << (fmt.width - 1))
            c = (c + self.rng.randint(-3, 3)) & ((1 << fmt.width) - 1)
            return a, b, c
        if pick < 0.65:
            # Products just below the smallest normal that may round up to it
            low = int(2 ** ((fmt.frac_bits - 1) / 2))
            high = int(2 ** (fmt.frac_bits / 2))
            i = self.rng.randint(low - 2, high + 2)
            j = i + self.rng.randint(-2, 2)
            a = fmt.one + i
            b = fmt.pack(0, 0, (1 << fmt.frac_bits) - j)
            sign = self.rng.getrandbits(1) << (fmt.width - 1)
            c = self.rng.choice([0, sign, sign | self.rng.getrandbits(2)])
            return a | sign, b, c
        if pick < 0.75:
            # Results near the smallest normal
            a = fmt.one - self.rng.getrandbits(2) + self.rng.getrandbits(2)
            a |= self.rng.getrandbits(1) << (fmt.width - 1)
            b = fmt.pack(self.rng.getrandbits(1), self.rng.randint(0, 2), self.frac())
            c = self.rng.choice([0, 1 << (fmt.width - 1), self.rng.getrandbits(4),
                                 self.rng.getrandbits(4) | 1 << (fmt.width - 1)])
            return a, b, c
        if pick < 0.85:
            # Products near overflow
            ea = self.rng.randint(0, fmt.emax)
            a = self.finite_near(ea)
            b = self.finite_near(fmt.emax - ea + self.rng.randint(-1, 1))
            return a, b, self.any()
        # Widely separated magnitudes
        ea = self.rng.randint(fmt.emin - fmt.frac_bits, fmt.emax)
        a = self.finite_near(ea)
        b = self.finite_near(self.rng.randint(fmt.emin, fmt.emax) - ea)
        c = self.finite_near(self.rng.randint(fmt.emin - fmt.frac_bits, fmt.emax))
        return a, b, c

# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--count", type=int, default=30000, help="random vectors per kind")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    check_seed_tables()
    rng = random.Random(args.seed)
    lines = []

    def emit(kind, a, b, c, result, flags):
        lines.append(f"{kind:x} {a:08x} {b:08x} {c:08x} {result:08x} {flags:02x}\n")

    # FMA and addition
    for fmt, kind_fma, kind_add in ((F32, KIND_F32_FMA, KIND_F32_ADD), (F16, KIND_F16_FMA, KIND_F16_ADD)):
        ops = Operands(fmt, rng)
        specials = ops.specials
        for a in specials:
            for b in specials:
                c = rng.choice(specials)
                emit(kind_fma, a, b, c, *ref_fma(fmt, a, b, c))
                emit(kind_add, a, b, 0, *ref_add(fmt, a, b))
        for a in (0, fmt.pack(0, fmt.exp_max_field, 0)):
            for b in (0, fmt.pack(0, fmt.exp_max_field, 0)):
                if a != b:
                    emit(kind_fma, a, b, fmt.qnan, *ref_fma(fmt, a, b, fmt.qnan))
        for _ in range(args.count):
            a, b, c = ops.fma_triple()
            emit(kind_fma, a, b, c, *ref_fma(fmt, a, b, c))
        for _ in range(args.count):
            a, b, _ = ops.fma_triple()
            if rng.random() < 0.3:
                b = (a ^ (1 << (fmt.width - 1))) + rng.randint(-2, 2)
                b &= (1 << fmt.width) - 1
            emit(kind_add, a, b, 0, *ref_add(fmt, a, b))

    # Q15 conversions, exhaustive over the input
    for q in range(1 << 16):
        emit(KIND_Q2F32, q, 0, 0, *ref_q_to_float(F32, q))
        emit(KIND_Q2F16, q, 0, 0, *ref_q_to_float(F16, q))
        emit(KIND_F16_TO_Q, q, 0, 0, *ref_float_to_q(F16, q))
    ops32 = Operands(F32, rng)
    for x in ops32.specials:
        emit(KIND_F32_TO_Q, x, 0, 0, *ref_float_to_q(F32, x))
    for _ in range(args.count):
        pick = rng.random()
        if pick < 0.6:
            x = F32.pack(rng.getrandbits(1), rng.randint(100, 143), rng.getrandbits(23))
        elif pick < 0.8:
            k = rng.randint(-33000, 33000)
            x = sf_bits(sf.f32_mul(sf.i32_to_f32(sf.Int32.from_int(k)), sf_f32(0x38000000)))
            x = (x + rng.randint(-2, 2)) & 0xFFFFFFFF
        else:
            x = ops32.any()
        emit(KIND_F32_TO_Q, x, 0, 0, *ref_float_to_q(F32, x))

    # Reciprocal and reciprocal square root
    for rsq, kind in ((False, KIND_F16_RCP), (True, KIND_F16_RSQ)):
        for x in range(1 << 16):
            bits, flags = ref_sfu(F16, rsq, x)
            check_sfu_accuracy(F16, rsq, x, bits)
            emit(kind, x, 0, 0, bits, flags)
    for rsq, kind in ((False, KIND_F32_RCP), (True, KIND_F32_RSQ)):
        inputs = list(ops32.specials)
        inputs += [F32.pack(s, e, 0) for s in (0, 1) for e in range(0, 255)]
        inputs += [1 << k for k in range(23)]
        inputs += [F32.pack(0, e, f) for e in range(250, 255) for f in (0, 1, 0x7FFFFF, 0x400000)]
        for _ in range(args.count):
            inputs.append(ops32.any() if rng.random() < 0.3 else rng.getrandbits(32))
        for x in inputs:
            bits, flags = ref_sfu(F32, rsq, x)
            check_sfu_accuracy(F32, rsq, x, bits)
            emit(kind, x, 0, 0, bits, flags)

    with open(args.out, "w") as handle:
        handle.writelines(lines)
    print(f"{len(lines)} vectors written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
