#!/usr/bin/env python3
# =============================================================================
# gen_fma_vectors.py : Complex MAC test vectors from Berkeley SoftFloat
# =============================================================================
#
# Vector format (cmac_vectors.hex)
#
#   One operation per line, ten hexadecimal fields separated by one space:
#
#     func fmt conj_a conj_c neg a c acc expected flags
#
#   func      cmac_func_e code (0 MUL, 1 MAC, 2 ADD, 3 SUB, 4 MOV)
#   fmt       0 binary32, 1 packed binary16
#   conj_a    operand modifiers, one bit each
#   conj_c
#   neg
#   a         64-bit operands, 16 digits each. Binary32 holds the real part
#   c         in bits 31:0 and the imaginary part in bits 63:32. Packed
#   acc       binary16 holds element e in bits 32e+31:32e, real part low.
#   expected  64-bit result, 16 digits
#   flags     5 bits, 2 digits: nv dz of uf nx from bit 4 down to bit 0
#
#   Every NaN result is written as the canonical quiet NaN (7FC00000 or 7E00).
#   The file holds no comments or blank lines.
"""Write complex multiply-accumulate test vectors for ils_cmac.

Expected results come from softfloatpy (Berkeley SoftFloat) with round to
nearest even and tininess after rounding. The vectors mix random operands,
special values, cancellation, overflow and underflow thresholds, accumulation
chains and directed add and move cases in both formats.
"""

import argparse
import multiprocessing
import os
import random
import sys

import softfloatpy as sf

MUL, MAC, ADD, SUB, MOV = range(5)
F32, F16 = 0, 1

# ============================================================================
# Formats
# ============================================================================


class Fmt:
    def __init__(self, code, exp_w, frac_w, cls, fma, add, sub):
        self.code = code
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = 1 + exp_w + frac_w
        self.bias = (1 << (exp_w - 1)) - 1
        self.exp_max = (1 << exp_w) - 1
        self.sign = 1 << (self.width - 1)
        self.mask = (1 << self.width) - 1
        self.qnan = (self.exp_max << frac_w) | (1 << (frac_w - 1))
        self.inf = self.exp_max << frac_w
        self.one = self.bias << frac_w
        self.min_normal = 1 << frac_w
        self.max_normal = ((self.exp_max - 1) << frac_w) | ((1 << frac_w) - 1)
        self.nbytes = self.width // 8
        self.cls = cls
        self.fma_op = fma
        self.add_op = add
        self.sub_op = sub

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def is_nan(self, x):
        exp = (x >> self.frac_w) & self.exp_max
        return exp == self.exp_max and x & ((1 << self.frac_w) - 1) != 0

    def scaled(self, rng, low, high):
        """Random sign and fraction, exponent bias + [low, high]."""
        sign = rng.getrandbits(1)
        exp = self.bias + rng.randint(low, high)
        return self.pack(sign, exp, rng.getrandbits(self.frac_w))

    def value(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.nbytes, "big"))


FMTS = {
    F32: Fmt(F32, 8, 23, sf.Float32, sf.f32_mul_add, sf.f32_add, sf.f32_sub),
    F16: Fmt(F16, 5, 10, sf.Float16, sf.f16_mul_add, sf.f16_add, sf.f16_sub),
}

# ============================================================================
# Reference model
# ============================================================================

SOFTFLOAT_FLAGS = (
    (sf.ExceptionFlag.INVALID, 0x10),
    (sf.ExceptionFlag.INFINITE, 0x08),
    (sf.ExceptionFlag.OVERFLOW, 0x04),
    (sf.ExceptionFlag.UNDERFLOW, 0x02),
    (sf.ExceptionFlag.INEXACT, 0x01),
)


def setup_softfloat():
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)


def run_op(fmt, op, *operands):
    sf.set_exception_flags(0)
    result = op(*(fmt.value(x) for x in operands))
    raised = int(sf.get_exception_flags())
    bits = int.from_bytes(result.to_bytes(), "big")
    if fmt.is_nan(bits):
        bits = fmt.qnan
    flags = 0
    for flag, code in SOFTFLOAT_FLAGS:
        if raised & int(flag):
            flags |= code
    return bits, flags


def ref_element(fmt, func, conj_a, conj_c, neg, a, c, acc):
    """One complex element. a, c and acc are (re, im) bit patterns."""
    a_re, a_im = a
    c_re, c_im = c
    if neg:
        a_re ^= fmt.sign
        a_im ^= fmt.sign
    if conj_a:
        a_im ^= fmt.sign
    if conj_c:
        c_im ^= fmt.sign

    if func in (MUL, MAC):
        z_re, z_im = acc if func == MAC else (fmt.sign, fmt.sign)
        t_re, f0 = run_op(fmt, fmt.fma_op, a_im ^ fmt.sign, c_im, z_re)
        r_re, f1 = run_op(fmt, fmt.fma_op, a_re, c_re, t_re)
        t_im, f2 = run_op(fmt, fmt.fma_op, a_im, c_re, z_im)
        r_im, f3 = run_op(fmt, fmt.fma_op, a_re, c_im, t_im)
        return (r_re, r_im), f0 | f1 | f2 | f3

    op = fmt.add_op if func == ADD else fmt.sub_op
    r_re, f0 = run_op(fmt, op, a_re, c_re)
    r_im, f1 = run_op(fmt, op, a_im, c_im)
    return (r_re, r_im), f0 | f1


def split(fmt_code, word):
    """64-bit word to a list of (re, im) elements."""
    if fmt_code == F32:
        return [(word & 0xFFFFFFFF, word >> 32)]
    elems = []
    for e in range(2):
        half = (word >> (32 * e)) & 0xFFFFFFFF
        elems.append((half & 0xFFFF, half >> 16))
    return elems


def join(fmt_code, elems):
    if fmt_code == F32:
        re, im = elems[0]
        return re | (im << 32)
    word = 0
    for e, (re, im) in enumerate(elems):
        word |= (re | (im << 16)) << (32 * e)
    return word


def ref_cmac(func, fmt_code, conj_a, conj_c, neg, a, c, acc):
    if func == MOV:
        return a, 0
    fmt = FMTS[fmt_code]
    results = []
    flags = 0
    for ea, ec, eacc in zip(split(fmt_code, a), split(fmt_code, c), split(fmt_code, acc)):
        r, f = ref_element(fmt, func, conj_a, conj_c, neg, ea, ec, eacc)
        results.append(r)
        flags |= f
    return join(fmt_code, results), flags


def mods_line(func, fmt_code, mods, a, c, acc):
    """Vector with the modifiers given as one code (conj_a conj_c neg)."""
    return vector_line(func, fmt_code, mods >> 2, (mods >> 1) & 1, mods & 1, a, c, acc)


def vector_line(func, fmt_code, conj_a, conj_c, neg, a, c, acc):
    expected, flags = ref_cmac(func, fmt_code, conj_a, conj_c, neg, a, c, acc)
    return "%x %x %x %x %x %016x %016x %016x %016x %02x" % (
        func, fmt_code, conj_a, conj_c, neg, a, c, acc, expected, flags)

# ============================================================================
# Operand sources
# ============================================================================


def specials(fmt):
    f = fmt.frac_w
    top = 1 << (f - 1)
    values = [
        0, fmt.inf, fmt.qnan, fmt.qnan | 0x5, fmt.inf | 1, fmt.inf | (top - 1),
        fmt.inf | 0x2A, 1, top, (1 << f) - 1, fmt.min_normal, fmt.min_normal + 1,
        fmt.max_normal, fmt.max_normal - 1, fmt.one, fmt.one + 1, fmt.one - 1,
        fmt.one + (1 << fmt.frac_w), fmt.one - (1 << fmt.frac_w),
    ]
    return values + [v | fmt.sign for v in values]


def random_value(fmt, rng):
    kind = rng.random()
    sign = rng.getrandbits(1)
    f = fmt.frac_w
    if kind < 0.25:
        return rng.getrandbits(fmt.width)
    if kind < 0.55:
        exp = fmt.bias + rng.randint(-6, 6)
        frac = rng.choice([rng.getrandbits(f), rng.getrandbits(f), rng.getrandbits(4) << (f - 4),
                           rng.getrandbits(3), (1 << f) - 1 - rng.getrandbits(3)])
        return fmt.pack(sign, exp, frac)
    if kind < 0.70:
        return rng.choice(specials(fmt))
    if kind < 0.85:
        exp = rng.choice([rng.randint(1, 4), rng.randint(fmt.exp_max - 4, fmt.exp_max - 1)])
        return fmt.pack(sign, exp, rng.getrandbits(f))
    return fmt.pack(sign, 0, rng.getrandbits(f))


def random_word(fmt_code, rng, source):
    fmt = FMTS[fmt_code]
    return join(fmt_code, [(source(fmt, rng), source(fmt, rng)) for _ in split(fmt_code, 0)])


def uniform_value(fmt, rng):
    return rng.getrandbits(fmt.width)


def random_ctrl(rng, funcs=(MUL, MAC, ADD, SUB, MOV), weights=(2, 5, 2, 2, 1)):
    func = rng.choices(funcs, weights)[0]
    return func, rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)

# ============================================================================
# Vector sets
# ============================================================================


def set_uniform(fmt_code, rng, count):
    lines = []
    for _ in range(count):
        func, conj_a, conj_c, neg = random_ctrl(rng)
        a, c, acc = (random_word(fmt_code, rng, uniform_value) for _ in range(3))
        lines.append(vector_line(func, fmt_code, conj_a, conj_c, neg, a, c, acc))
    return lines


def set_mixed(fmt_code, rng, count):
    lines = []
    for _ in range(count):
        func, conj_a, conj_c, neg = random_ctrl(rng)
        a, c, acc = (random_word(fmt_code, rng, random_value) for _ in range(3))
        lines.append(vector_line(func, fmt_code, conj_a, conj_c, neg, a, c, acc))
    return lines


def set_modifiers(fmt_code, rng, count):
    """Every func and modifier combination, operands of moderate size."""
    lines = []
    for func in (MUL, MAC, ADD, SUB, MOV):
        for mods in range(8):
            for _ in range(count):
                a, c, acc = (random_word(fmt_code, rng, moderate_value) for _ in range(3))
                lines.append(mods_line(func, fmt_code, mods, a, c, acc))
    return lines


def set_specials(fmt_code, rng, count):
    fmt = FMTS[fmt_code]
    table = specials(fmt)

    def special_value(fmt, rng):
        return rng.choice(table) if rng.random() < 0.8 else random_value(fmt, rng)

    lines = []
    for _ in range(count):
        func, conj_a, conj_c, neg = random_ctrl(rng, weights=(2, 4, 2, 2, 1))
        a, c, acc = (random_word(fmt_code, rng, special_value) for _ in range(3))
        lines.append(vector_line(func, fmt_code, conj_a, conj_c, neg, a, c, acc))
    return lines


def nudge(fmt, bits, rng):
    """Move a finite value by a few units in the last place."""
    if fmt.is_nan(bits) or bits & ~fmt.sign == fmt.inf:
        return bits
    step = rng.choice([0, 0, 1, -1, 2, -2, 3, -3])
    magnitude = min(max((bits & ~fmt.sign) + step, 0), fmt.max_normal)
    return (bits & fmt.sign) | magnitude


def set_cancel(fmt_code, rng, count):
    """MAC with the accumulator and the outer product set against the inner result."""
    fmt = FMTS[fmt_code]
    lines = []
    for _ in range(count):
        elems_a, elems_c, elems_acc = [], [], []
        for _ in split(fmt_code, 0):
            a_im = random_value(fmt, rng) if rng.random() < 0.2 else fmt.scaled(rng, -8, 8)
            c_im = fmt.scaled(rng, -8, 8)
            c_re = fmt.pack(0, fmt.bias, rng.choice([0, 1, 2, rng.getrandbits(fmt.frac_w)]))
            if rng.getrandbits(1):
                c_re = fmt.pack(0, fmt.bias - 1, (1 << fmt.frac_w) - 1 - rng.getrandbits(2))
            product, _ = run_op(fmt, fmt.fma_op, a_im, c_im, fmt.sign)
            acc_re = nudge(fmt, product, rng)
            inner_re, _ = run_op(fmt, fmt.fma_op, a_im ^ fmt.sign, c_im, acc_re)
            a_re = nudge(fmt, inner_re ^ fmt.sign, rng)
            if rng.random() < 0.3:
                a_re = random_value(fmt, rng)
            cross, _ = run_op(fmt, fmt.fma_op, a_im, c_re, fmt.sign)
            acc_im = nudge(fmt, cross ^ fmt.sign, rng)
            elems_a.append((a_re, a_im))
            elems_c.append((c_re, c_im))
            elems_acc.append((acc_re, acc_im))
        a = join(fmt_code, elems_a)
        c = join(fmt_code, elems_c)
        acc = join(fmt_code, elems_acc)
        lines.append(vector_line(MAC, fmt_code, 0, 0, 0, a, c, acc))
    return lines


def moderate_value(fmt, rng):
    return fmt.scaled(rng, -3, 3)


def embed(fmt_code, rng, x, y, z):
    """Place a single fma(x, y, z) into one FMA of a complex operation."""
    fmt = FMTS[fmt_code]
    zero = fmt.sign if rng.getrandbits(1) else 0
    elems_a, elems_c, elems_acc = [], [], []
    for _ in split(fmt_code, 0):
        where = rng.randrange(3)
        if where == 0:
            # outer real product, inner real product zero
            a, c, acc = (x, zero), (y, moderate_value(fmt, rng)), (z, moderate_value(fmt, rng))
        elif where == 1:
            # inner real product, outer product zero
            a, c, acc = (zero, x ^ fmt.sign), (fmt.one, y), (z, moderate_value(fmt, rng))
        else:
            # inner imaginary product, outer product zero
            a, c, acc = (zero, x), (y, zero), (moderate_value(fmt, rng), z)
        elems_a.append(a)
        elems_c.append(c)
        elems_acc.append(acc)
    return vector_line(MAC, fmt_code, 0, 0, 0, join(fmt_code, elems_a),
                       join(fmt_code, elems_c), join(fmt_code, elems_acc))


def threshold_triples(fmt, rng):
    """Products and sums near the overflow and underflow thresholds."""
    f = fmt.frac_w
    p = f + 1
    target = rng.choice(["over", "under", "under"])
    if target == "over":
        exp_z = rng.randint(fmt.exp_max - 3, fmt.exp_max - 1)
        exp_prod = fmt.exp_max - 1 + rng.randint(-1, 1)
    else:
        exp_z = rng.randint(1, 3)
        exp_prod = 1 - rng.randint(-1, p + 3)
    exp_x = rng.randint(max(1, exp_prod - fmt.exp_max + 2 + fmt.bias),
                        min(fmt.exp_max - 1, exp_prod + fmt.bias - 1))
    exp_y = exp_prod - exp_x + fmt.bias
    frac_x = rng.choice([rng.getrandbits(f), (1 << f) - 1 - rng.getrandbits(2), rng.getrandbits(2)])
    frac_y = rng.choice([rng.getrandbits(f), (1 << f) - 1 - rng.getrandbits(2), rng.getrandbits(2)])
    x = fmt.pack(rng.getrandbits(1), exp_x, frac_x)
    if exp_y >= 1:
        y = fmt.pack(rng.getrandbits(1), min(exp_y, fmt.exp_max - 1), frac_y)
    else:
        y = fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(f))
    choice = rng.random()
    if choice < 0.35:
        z = fmt.sign if rng.getrandbits(1) else 0
    elif choice < 0.7:
        z = fmt.pack(rng.getrandbits(1), exp_z, rng.getrandbits(f))
    else:
        z = fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(f))
    return x, y, z


def directed_triples(fmt):
    """Rounding at max normal and at the tininess boundary."""
    f = fmt.frac_w
    p = f + 1
    half_max_ulp = fmt.pack(0, fmt.exp_max - 1 - p, 0)
    below_one = fmt.pack(0, fmt.bias - 1, (1 << f) - 1)           # 1 - 2^-p
    below_one_2 = fmt.pack(0, fmt.bias - 1, (1 << f) - 2)         # 1 - 2^(1-p)
    min_normal_up = fmt.min_normal + 1
    triples = [
        (fmt.max_normal, fmt.one, 0),
        (fmt.max_normal, fmt.one, half_max_ulp),
        (fmt.max_normal, fmt.one, half_max_ulp - 1),
        (fmt.max_normal, fmt.one + 1, 0),
        (fmt.max_normal, fmt.one + 1, fmt.sign | fmt.max_normal),
        (fmt.max_normal, fmt.pack(0, fmt.bias + 1, 0), fmt.sign | fmt.max_normal),
        (fmt.max_normal, fmt.pack(0, fmt.bias + 1, 0), fmt.sign | fmt.inf),
        (below_one, fmt.min_normal, 0),
        (below_one, fmt.min_normal, fmt.sign),
        (below_one_2, min_normal_up, 0),
        (below_one, fmt.min_normal + 2, 0),
        (fmt.min_normal, fmt.pack(0, fmt.bias - 1, 0), 0),
        (fmt.min_normal, fmt.pack(0, fmt.bias - p, 0), 0),
        (fmt.min_normal, fmt.pack(0, fmt.bias - p - 1, 0), 0),
        (fmt.min_normal, fmt.pack(0, fmt.bias - p - 1, 1), 0),
        (fmt.min_normal, fmt.pack(0, fmt.bias - p - 2, 0), 0),
        (1, 1, 0),
        (1, 1, 1),
        (1, fmt.one, 1),
        (1, fmt.one, fmt.sign | 1),
        (fmt.min_normal, fmt.one, fmt.sign | (fmt.min_normal - 1)),
        (fmt.one, fmt.one, fmt.sign | fmt.one),
        (fmt.inf, 0, fmt.qnan),
        (0, fmt.inf, fmt.qnan),
        (fmt.inf, fmt.one, fmt.sign | fmt.inf),
        (fmt.inf, fmt.one, fmt.inf | 1),
        (fmt.one, fmt.one, fmt.inf | 1),
        (fmt.qnan, 0, fmt.inf),
    ]
    return triples


def set_thresholds(fmt_code, rng, count):
    fmt = FMTS[fmt_code]
    lines = []
    for x, y, z in directed_triples(fmt):
        for sign in range(8):
            sx = x ^ (fmt.sign if sign & 4 else 0)
            sy = y ^ (fmt.sign if sign & 2 else 0)
            sz = z ^ (fmt.sign if sign & 1 else 0)
            for _ in range(3):
                lines.append(embed(fmt_code, rng, sx, sy, sz))
    for _ in range(count):
        lines.append(embed(fmt_code, rng, *threshold_triples(fmt, rng)))
    return lines


def set_chain(fmt_code, rng, count):
    """Accumulation chains that overflow, then add and move of the results."""
    fmt = FMTS[fmt_code]
    lines = []
    for _ in range(count):
        a = random_word(fmt_code, rng, lambda fmt, rng: fmt.scaled(rng, fmt.bias - 5, fmt.bias - 3))
        c = random_word(fmt_code, rng, lambda fmt, rng: fmt.scaled(rng, 1, 3))
        conj_a, conj_c, neg = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)
        acc = 0
        for _ in range(12):
            lines.append(vector_line(MAC, fmt_code, conj_a, conj_c, neg, a, c, acc))
            acc, _ = ref_cmac(MAC, fmt_code, conj_a, conj_c, neg, a, c, acc)
        other = random_word(fmt_code, rng, random_value)
        for func in (ADD, SUB, MOV):
            lines.append(mods_line(func, fmt_code, rng.randrange(8), acc, other, acc))
            lines.append(vector_line(func, fmt_code, 0, 0, 0, other, acc, acc))
            lines.append(vector_line(func, fmt_code, 0, 0, 0, acc, acc, acc))
    return lines


def set_add_move(fmt_code, rng, count):
    """Directed add, subtract and move with infinities, signed zeros and NaNs."""
    fmt = FMTS[fmt_code]

    def encode(number):
        table = {1.0: fmt.one, 2.0: fmt.pack(0, fmt.bias + 1, 0),
                 3.0: fmt.pack(0, fmt.bias + 1, 1 << (fmt.frac_w - 1))}
        return table[number]

    inf, snan, nan = fmt.inf, fmt.inf | 1, fmt.qnan | 0x15
    neg_zero = fmt.sign
    cases = [
        ((encode(1.0), inf), (encode(2.0), encode(3.0))),
        ((inf, encode(1.0)), (encode(3.0), encode(2.0))),
        ((inf, inf), (inf, inf)),
        ((inf, fmt.sign | inf), (fmt.sign | inf, inf)),
        ((neg_zero, neg_zero), (neg_zero, neg_zero)),
        ((neg_zero, 0), (0, neg_zero)),
        ((0, 0), (0, 0)),
        ((nan, snan), (encode(1.0), encode(2.0))),
        ((encode(1.0), encode(2.0)), (fmt.sign | nan, fmt.sign | snan)),
        ((fmt.max_normal, fmt.max_normal), (fmt.max_normal, fmt.sign | fmt.max_normal)),
        ((1, fmt.sign | 1), (fmt.sign | 1, 1)),
    ]
    lines = []
    for (a_el, c_el) in cases:
        a = join(fmt_code, [a_el] * len(split(fmt_code, 0)))
        c = join(fmt_code, [c_el] * len(split(fmt_code, 0)))
        for func in (ADD, SUB, MOV):
            for mods in range(8):
                lines.append(mods_line(func, fmt_code, mods, a, c, 0))
                lines.append(mods_line(func, fmt_code, mods, c, a, a))
    move_values = specials(fmt) + [neg_zero, snan, fmt.sign | snan, nan, fmt.sign | nan]
    for _ in range(count):
        a = random_word(fmt_code, rng, lambda fmt, rng: rng.choice(move_values))
        c = random_word(fmt_code, rng, random_value)
        acc = random_word(fmt_code, rng, random_value)
        func = rng.choice([ADD, SUB, MOV])
        lines.append(mods_line(func, fmt_code, rng.randrange(8), a, c, acc))
    return lines

def set_zero_signs(fmt_code, rng, count):
    """Signed zero components in every func and modifier combination."""
    fmt = FMTS[fmt_code]
    value = fmt.pack(0, fmt.bias, 1 << (fmt.frac_w - 1))
    choices = (0, fmt.sign, value, value | fmt.sign)
    lines = []
    for func in (MUL, MAC, ADD, SUB):
        for combo in range(256):
            parts = [choices[(combo >> (2 * k)) & 3] for k in range(4)]
            elems_a = [(parts[0], parts[1])] * len(split(fmt_code, 0))
            elems_c = [(parts[2], parts[3])] * len(split(fmt_code, 0))
            a = join(fmt_code, elems_a)
            c = join(fmt_code, elems_c)
            for _ in range(count):
                acc = random_word(fmt_code, rng, lambda fmt, rng: rng.choice((0, fmt.sign)))
                mods = rng.randrange(8)
                lines.append(mods_line(func, fmt_code, mods, a, c, acc))
    return lines

# ============================================================================
# Main
# ============================================================================


SETS = {
    "uniform": (set_uniform, 30000),
    "mixed": (set_mixed, 40000),
    "modifiers": (set_modifiers, 100),
    "specials": (set_specials, 20000),
    "cancel": (set_cancel, 20000),
    "thresholds": (set_thresholds, 15000),
    "chain": (set_chain, 200),
    "add_move": (set_add_move, 3000),
    "zero_signs": (set_zero_signs, 4),
}

CHUNK = 5000


def run_job(job):
    name, fmt_code, count, seed = job
    setup_softfloat()
    rng = random.Random(seed)
    function = SETS[name][0]
    return function(fmt_code, rng, count)


def build_jobs(seed, scale):
    jobs = []
    for fmt_code in (F32, F16):
        for index, (name, (_, count)) in enumerate(SETS.items()):
            count = max(1, int(count * scale))
            chunks = [CHUNK] * (count // CHUNK) + ([count % CHUNK] if count % CHUNK else [])
            if name in ("modifiers", "chain", "zero_signs"):
                chunks = [count]
            for number, chunk in enumerate(chunks):
                job_seed = (seed * 1000003 + fmt_code * 1009 + index * 101 + number) & 0xFFFFFFFF
                jobs.append((name, fmt_code, chunk, job_seed))
    return jobs


def self_check():
    """Spot checks of the reference against known IEEE results."""
    setup_softfloat()
    f32 = FMTS[F32]
    f16 = FMTS[F16]
    checks = [
        # (1 + inf i) + (2 + 3i) = 3 + inf i, no flags
        (ref_cmac(ADD, F32, 0, 0, 0, 0x7F800000_3F800000, 0x40400000_40000000, 0),
         (0x7F800000_40400000, 0)),
        # inf * 0 with a quiet NaN addend is invalid
        (run_op(f32, f32.fma_op, f32.inf, 0, f32.qnan), (f32.qnan, 0x10)),
        # signaling NaN in a move is kept
        (ref_cmac(MOV, F16, 1, 1, 1, 0x7C01_8000_FE55_0000, 0, 0), (0x7C01_8000_FE55_0000, 0)),
        # binary16 max normal * 2 overflows
        (run_op(f16, f16.fma_op, f16.max_normal, 0x4000, 0), (f16.inf, 0x05)),
        # product just under the smallest normal rounds up but is tiny
        (run_op(f32, f32.fma_op, 0x3F7FFFFF, 0x00800000, 0), (0x00800000, 0x03)),
        # exact cancellation gives +0
        (run_op(f32, f32.fma_op, f32.one, f32.one, f32.sign | f32.one), (0, 0)),
    ]
    for got, want in checks:
        if got != want:
            raise SystemExit("reference self-check failed: got %r, want %r" % (got, want))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("outdir", help="folder for cmac_vectors.hex")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=1.0,
                        help="multiplier on the random set sizes")
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    args = parser.parse_args()

    self_check()
    os.makedirs(args.outdir, exist_ok=True)
    jobs = build_jobs(args.seed, args.scale)
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(run_job, jobs)
    else:
        results = [run_job(job) for job in jobs]

    path = os.path.join(args.outdir, "cmac_vectors.hex")
    total = 0
    with open(path, "w") as handle:
        for lines in results:
            handle.write("\n".join(lines))
            handle.write("\n")
            total += len(lines)
    print("wrote %d vectors to %s" % (total, path))
    return 0


if __name__ == "__main__":
    sys.exit(main())
