#!/usr/bin/env python3
# =============================================================================
# sfu_ref.py : Special-function unit reference model and checks
# =============================================================================
"""Bit-exact model of the special-function unit arithmetic.

The model follows the special-function algorithm, section 14 of the
Ilsan-VDSP Interface Specification. Commands write the testbench vectors, run the
accuracy checks against float64, and combine the logs into one verdict.
"""

import argparse
import math
import os
import re
import sys

import numpy as np

# =============================================================================
# Encodings
# =============================================================================

RCP, RSQ, Q2F32, Q2F16, F2Q = range(5)
FUNC_NAMES = ("rcp", "rsq", "q2f32", "q2f16", "f2q")

NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00

# format parameters: precision, emin, emax, bias, exponent field width
FORMATS = {
    False: dict(p=24, emin=-126, emax=127, bias=127, ew=8, fw=23),
    True: dict(p=11, emin=-14, emax=15, bias=15, ew=5, fw=10),
}

I64 = np.int64

def _decode(bits, half):
    bits = np.asarray(bits, dtype=I64)
    with np.errstate(invalid="ignore"):
        if half:
            return (bits & 0xFFFF).astype(np.uint16).view(np.float16).astype(np.float64)
        return (bits & 0xFFFFFFFF).astype(np.uint32).view(np.float32).astype(np.float64)


# =============================================================================
# Seed table (section 14.2)
# =============================================================================

SEGMENTS = 128


def _segment(table, index):
    if table == 0:
        start, width = 1.0 + index / 128.0, 1.0 / 128.0
    elif table == 1:
        start, width = 1.0 + index / 128.0, 1.0 / 128.0
    else:
        start, width = 2.0 + index / 64.0, 1.0 / 64.0
    return start, width


def seed_table():
    """Return int64 arrays base[3, 128] and slope[3, 128]."""
    base = np.zeros((3, SEGMENTS), dtype=I64)
    slope = np.zeros((3, SEGMENTS), dtype=I64)
    for table in range(3):
        if table == 0:
            func = lambda u: 1.0 / u
        else:
            func = lambda u: 1.0 / math.sqrt(u)
        for index in range(SEGMENTS):
            a, h = _segment(table, index)
            b = a + h
            c1 = func(a) - func(b)
            if table == 0:
                t = math.sqrt(a * b)
            else:
                t = (2.0 * c1 / h) ** (-2.0 / 3.0)
            delta = func(a) - c1 * (t - a) / h - func(t)
            c0 = func(a) - delta / 2.0
            base[table, index] = math.floor(c0 * 2.0**20 + 0.5)
            slope[table, index] = math.floor(c1 * 2.0**22 + 0.5)
    return base, slope


BASE, SLOPE = seed_table()

# =============================================================================
# Operand decomposition (section 14.1)
# =============================================================================


def _bit_length(values):
    """Bit length of non-negative int64 values below 2^52."""
    _, exponent = np.frexp(values.astype(np.float64))
    return np.where(values == 0, 0, exponent).astype(I64)


def decompose(bits, half):
    """Split float bit patterns into sign, class masks, M and E."""
    fmt = FORMATS[half]
    bits = bits.astype(I64)
    fw, ew, bias = fmt["fw"], fmt["ew"], fmt["bias"]
    sign = (bits >> (fw + ew)) & 1
    field = (bits >> fw) & ((1 << ew) - 1)
    frac = bits & ((1 << fw) - 1)
    ones = field == (1 << ew) - 1
    zero_field = field == 0
    cls = dict(
        zero=zero_field & (frac == 0),
        inf=ones & (frac == 0),
        nan=ones & (frac != 0),
        snan=ones & (frac != 0) & (((frac >> (fw - 1)) & 1) == 0),
    )
    cls["finite"] = ~(cls["zero"] | cls["inf"] | cls["nan"])
    # n = leading zeros of the fraction within its field
    lead = fw - _bit_length(frac)
    sig_normal = ((1 << fw) + frac) << (23 - fw)
    sig_sub = np.where(frac == 0, 0, frac << np.clip(lead + 1 + 23 - fw, 0, 63))
    if half:
        exp_sub = -15 - lead
    else:
        exp_sub = -127 - lead
    sig = np.where(zero_field, sig_sub, sig_normal)
    exp = np.where(zero_field, exp_sub, field - bias)
    return sign, cls, sig, exp


# =============================================================================
# Newton-Raphson step (section 14.3)
# =============================================================================


def newton(sig, exp, rsqrt):
    """Return Y1 and the table number for each M and E."""
    if rsqrt:
        table = np.where((exp & 1) == 1, 2, 1)
    else:
        table = np.zeros_like(sig)
    index = (sig >> 16) & 127
    offset = sig & 0xFFFF
    y0 = (BASE[table, index] * (1 << 18) - SLOPE[table, index] * offset) >> 20
    square = np.where(table == 0, y0 << 18, y0 * y0)
    term = sig * square
    term = np.where(table == 2, 2 * term, term)
    resid = ((1 << 59) - 1 - term) >> 24
    corr = y0 * resid
    y1 = (y0 << 14) + np.where(table == 0, corr >> 21, corr >> 22)
    return y1, table, dict(y0=y0, term=term, resid=resid, corr=corr)


# =============================================================================
# Rounding (section 14.4)
# =============================================================================


def round_result(y1, res_exp, half, sign, exact):
    """Round Y1 * 2^(R-31) to the format. Returns bits and flags."""
    fmt = FORMATS[half]
    p, emin, bias, fw = fmt["p"], fmt["emin"], fmt["bias"], fmt["fw"]
    below = np.maximum(0, emin - res_exp)
    k = 32 - p + below
    whole = y1 >> k
    rem = y1 - (whole << k)
    half_ulp = I64(1) << (k - 1)
    up = (rem > half_ulp) | ((rem == half_ulp) & ((whole & 1) == 1))
    whole = whole + up
    # encode, the carry into the hidden bit moves into the exponent field
    normal = res_exp >= emin
    field_bits = np.where(normal, ((res_exp + bias - 1) << fw) + whole, whole)
    inf_bits = ((1 << fmt["ew"]) - 1) << fw
    overflow = field_bits >= inf_bits
    field_bits = np.where(overflow, inf_bits, field_bits)
    out = (sign << (fw + fmt["ew"])) | field_bits
    # tininess with an unbounded exponent range
    k0 = 32 - p
    whole0 = y1 >> k0
    rem0 = y1 - (whole0 << k0)
    half0 = I64(1) << (k0 - 1)
    up0 = (rem0 > half0) | ((rem0 == half0) & ((whole0 & 1) == 1))
    carry0 = (whole0 + up0) >= (1 << p)
    tiny = (res_exp < emin - 1) | ((res_exp == emin - 1) & ~carry0)
    nx = ~exact | overflow
    flags = np.where(overflow, OF, 0) | np.where(tiny & nx, UF, 0) | np.where(nx, NX, 0)
    return out, flags


# =============================================================================
# Reciprocal and reciprocal square root (sections 14.4 and 14.5)
# =============================================================================


def rcp_rsq(bits, half, rsqrt):
    """Vectorized reciprocal or reciprocal square root of raw bit patterns."""
    fmt = FORMATS[half]
    fw, ew = fmt["fw"], fmt["ew"]
    bits = np.asarray(bits, dtype=I64)
    sign, cls, sig, exp = decompose(bits, half)
    work_sig = np.where(cls["finite"], sig, 1 << 23)
    work_exp = np.where(cls["finite"], exp, 0)
    y1, _, _ = newton(work_sig, work_exp, rsqrt)
    if rsqrt:
        res_exp = -(work_exp >> 1) - 1
        exact = (work_sig == (1 << 23)) & ((work_exp & 1) == 0)
        res_sign = np.zeros_like(sign)
    else:
        res_exp = -work_exp - 1
        exact = work_sig == (1 << 23)
        res_sign = sign
    out, flags = round_result(y1, res_exp, half, res_sign, exact)

    qnan = F16_QNAN if half else F32_QNAN
    inf_bits = ((1 << ew) - 1) << fw
    sign_bit = sign << (fw + ew)
    negative = (sign == 1) & ~cls["nan"] & ~cls["zero"]
    special_nan = cls["nan"] | (negative if rsqrt else np.zeros_like(negative))
    out = np.where(cls["inf"], sign_bit, out)
    out = np.where(cls["zero"], sign_bit | inf_bits, out)
    out = np.where(special_nan, qnan, out)
    flags = np.where(cls["inf"] | cls["zero"] | special_nan, 0, flags)
    flags = flags | np.where(cls["zero"], DZ, 0)
    flags = flags | np.where(cls["snan"], NV, 0)
    if rsqrt:
        flags = flags | np.where(negative, NV, 0)
    return out, flags


# =============================================================================
# Q15 conversions (section 14.6)
# =============================================================================


def q15_value(q):
    q = np.asarray(q, dtype=I64) & 0xFFFF
    return np.where(q >= 0x8000, q - 0x10000, q).astype(np.float64) / 32768.0


def q2f32(q):
    return q15_value(q).astype(np.float32).view(np.uint32).astype(I64)


def q2f16(q):
    value = q15_value(q)
    rounded = value.astype(np.float16)
    flags = np.where(rounded.astype(np.float64) != value, NX, 0)
    return rounded.view(np.uint16).astype(I64), flags


def f2q(bits, half):
    value = _decode(bits, half)
    with np.errstate(invalid="ignore", over="ignore"):
        scaled = value * 32768.0
        nearest = np.rint(scaled)
    nan = np.isnan(value)
    high = ~nan & (nearest > 32767)
    low = ~nan & (nearest < -32768)
    inexact = ~nan & ~high & ~low & (nearest != scaled)
    safe = np.where(nan | high | low, 0, nearest).astype(I64)
    out = np.where(high, 0x7FFF, np.where(low, 0x8000, safe & 0xFFFF))
    flags = np.where(nan | high | low, NV, 0) | np.where(inexact, NX, 0)
    return out.astype(I64), flags


# =============================================================================
# Whole operations
# =============================================================================


def _field(a, lsb, width):
    return (a >> np.uint64(lsb)) & np.uint64((1 << width) - 1)


def sfu_op(func, fmt, elem, a):
    """Model of one function over arrays. a is uint64, fmt and elem int arrays."""
    a = np.asarray(a, dtype=np.uint64)
    fmt = np.asarray(fmt, dtype=I64)
    elem = np.asarray(elem, dtype=I64)
    count = a.shape[0]
    result = np.zeros(count, dtype=np.uint64)
    flags = np.zeros(count, dtype=I64)

    def put(mask, value, lsb):
        nonlocal result
        value = np.asarray(value, dtype=I64).astype(np.uint64)
        result = np.where(mask, result | (value << np.uint64(lsb)), result)

    parts = [_field(a, 16 * part, 16).astype(I64) for part in range(4)]
    single = fmt == 0
    double = ~single

    if func in (RCP, RSQ):
        rsqrt = func == RSQ
        out32, fl32 = rcp_rsq(_field(a, 0, 32).astype(I64), False, rsqrt)
        out_e0, fl_e0 = rcp_rsq(parts[0], True, rsqrt)
        out_e1, fl_e1 = rcp_rsq(parts[2], True, rsqrt)
        put(single, out32, 0)
        put(double, out_e0, 0)
        put(double, out_e1, 32)
        flags = np.where(single, fl32, fl_e0 | fl_e1)
    elif func == Q2F32:
        real = np.where(elem == 1, parts[2], parts[0])
        imag = np.where(elem == 1, parts[3], parts[1])
        put(np.ones(count, bool), q2f32(real), 0)
        put(np.ones(count, bool), q2f32(imag), 32)
    elif func == Q2F16:
        for part in range(4):
            out, fl = q2f16(parts[part])
            put(np.ones(count, bool), out, 16 * part)
            flags = flags | fl
    elif func == F2Q:
        real32, fl_r = f2q(_field(a, 0, 32).astype(I64), False)
        imag32, fl_i = f2q(_field(a, 32, 32).astype(I64), False)
        put(single, real32, 0)
        put(single, imag32, 16)
        flags = np.where(single, fl_r | fl_i, flags)
        for part in range(4):
            out, fl = f2q(parts[part], True)
            put(double, out, 16 * part)
            flags = np.where(double, flags | fl, flags)
    else:
        raise ValueError(func)
    return result, flags


# =============================================================================
# Test vectors
# =============================================================================


def _pack_parts(p0, p1, p2, p3):
    return (
        p0.astype(np.uint64)
        | (p1.astype(np.uint64) << np.uint64(16))
        | (p2.astype(np.uint64) << np.uint64(32))
        | (p3.astype(np.uint64) << np.uint64(48))
    )


def _random64(rng, count):
    return rng.integers(0, 2**64, size=count, dtype=np.uint64)


def _special32():
    values = [
        0x00000000, 0x80000000, 0x7F800000, 0xFF800000,
        0x7FC00000, 0xFFC00000, 0x7FC00001, 0x7FFFFFFF,
        0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FA00000,
        0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
        0x00400000, 0x00200000, 0x00000002, 0x00000003,
        0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF,
        0x3F800000, 0xBF800000, 0x40000000, 0x3F800001,
        0x3F7FFFFF, 0x40400000, 0x3EAAAAAB, 0x7F000000,
        0x7E800000, 0x7EFFFFFF, 0x7F000001, 0x00400001,
    ]
    # every power of two, normal and subnormal, of both signs
    for exp in range(-149, 128):
        if exp >= -126:
            bits = (exp + 127) << 23
        else:
            bits = 1 << (exp + 149)
        values += [bits, bits | 0x80000000]
    return np.array(values, dtype=I64)


def _directed32(rng):
    parts = [_special32()]
    # largest and smallest exponents, where rcp results round to subnormal or overflow
    for field in (0, 1, 2, 3, 250, 251, 252, 253, 254):
        frac = rng.integers(0, 1 << 23, size=2000, dtype=I64)
        parts.append((field << 23) | frac)
        parts.append((field << 23) | (0x7FFFFF - (frac & 0xFF)))
        parts.append((field << 23) | (frac & 0xFF))
    # near one and near every table segment edge
    near = np.arange(-64, 64, dtype=I64)
    for base in (0x3F800000, 0x40000000, 0x3F000000):
        parts.append(base + near)
    segments = (np.arange(128, dtype=I64) << 16) | (127 << 23)
    parts.append(segments)
    parts.append(segments + 1)
    parts.append(segments - 1 + (1 << 23))
    values = np.concatenate(parts) & 0xFFFFFFFF
    signs = rng.integers(0, 2, size=values.shape[0], dtype=I64) << 31
    return np.concatenate([values, values ^ signs])


def _directed_f2q32(rng):
    parts = [_special32()]
    # exact ties and neighbours around every rounding boundary
    ties = (rng.integers(-32770, 32770, size=4000).astype(np.float64) + 0.5) / 32768.0
    parts.append(ties.astype(np.float32).view(np.uint32).astype(I64))
    edges = np.array([32767.5, -32768.5, -32767.5, 32766.5, 0.5, -0.5, 1.5, -1.5,
                      32767.4999, 32767.50001, -32768.4999, -32768.50001, 1.0, -1.0,
                      0.99999, -0.99999, 65535.9, -65536.1], dtype=np.float64) / 32768.0
    parts.append(edges.astype(np.float32).view(np.uint32).astype(I64))
    # magnitudes from 2^-20 to 4, uniform in the exponent
    magnitude = np.exp2(rng.uniform(-20.0, 2.0, size=40000))
    signs = np.where(rng.integers(0, 2, size=40000) == 1, -1.0, 1.0)
    parts.append((magnitude * signs).astype(np.float32).view(np.uint32).astype(I64))
    for field in range(100, 130):
        parts.append((field << 23) | rng.integers(0, 1 << 23, size=300, dtype=I64))
    values = np.concatenate(parts) & 0xFFFFFFFF
    return np.concatenate([values, values ^ 0x80000000])


def build_vectors(seed, count32):
    """Return a list of (name, func, fmt, elem, a) groups."""
    rng = np.random.default_rng(seed)
    groups = []
    all16 = np.arange(65536, dtype=I64)
    reverse16 = all16[::-1].copy()
    ops16 = all16.shape[0]

    def rand16(size):
        return rng.integers(0, 65536, size=size, dtype=I64)

    def rand_bits(size):
        return rng.integers(0, 2, size=size, dtype=I64)

    # reciprocal and reciprocal square root, all binary16 inputs in both elements
    for func in (RCP, RSQ):
        a = _pack_parts(all16, rand16(ops16), reverse16, rand16(ops16))
        groups.append((f"{FUNC_NAMES[func]} binary16 exhaustive", func,
                       np.ones(ops16, I64), rand_bits(ops16), a))

    # binary32, uniform bit patterns and directed values
    for func in (RCP, RSQ):
        a = _random64(rng, count32)
        groups.append((f"{FUNC_NAMES[func]} binary32 random", func,
                       np.zeros(count32, I64), rand_bits(count32), a))
        low = _directed32(rng)
        a = (low.astype(np.uint64)) | (_random64(rng, low.shape[0]) & np.uint64(0xFFFFFFFF00000000))
        groups.append((f"{FUNC_NAMES[func]} binary32 special and directed", func,
                       np.zeros(low.shape[0], I64), rand_bits(low.shape[0]), a))

    # Q15 to binary32, every value as real and imaginary part of either element
    junk = rand16(ops16)
    for elem in (0, 1):
        real = all16
        imag = (all16 * 7919 + 13) & 0xFFFF
        if elem == 0:
            a = _pack_parts(real, imag, junk, rand16(ops16))
        else:
            a = _pack_parts(junk, rand16(ops16), real, imag)
        groups.append((f"q2f32 exhaustive element {elem}", Q2F32,
                       rand_bits(ops16), np.full(ops16, elem, I64), a))

    # Q15 to binary16 and binary16 to Q15, every value in every position
    rotations = [np.roll(all16, shift) for shift in (0, 16384, 32768, 49152)]
    for func in (Q2F16, F2Q):
        a = _pack_parts(*[rotation for rotation in rotations])
        a = np.concatenate([a, _pack_parts(*[rotation[::-1].copy() for rotation in rotations])])
        size = a.shape[0]
        fmt = rand_bits(size) if func == Q2F16 else np.ones(size, I64)
        name = "q2f16 exhaustive" if func == Q2F16 else "f2q binary16 exhaustive"
        groups.append((name, func, fmt, rand_bits(size), a))

    # binary32 to Q15
    size = max(count32 // 5, 1000)
    a = _random64(rng, size)
    groups.append(("f2q binary32 random", F2Q, np.zeros(size, I64), rand_bits(size), a))
    real = _directed_f2q32(rng)
    imag = rng.permutation(real)
    a = real.astype(np.uint64) | (imag.astype(np.uint64) << np.uint64(32))
    groups.append(("f2q binary32 special and directed", F2Q,
                   np.zeros(real.shape[0], I64), rand_bits(real.shape[0]), a))
    return groups


VECTOR_RECORD = np.dtype([
    ("a", ">u8"),
    ("result", ">u8"),
    ("func", "u1"),
    ("fmt", "u1"),
    ("elem", "u1"),
    ("flags", "u1"),
    ("pad", ">u4"),
])


def write_records(path, func, fmt, elem, a, result, flags):
    """Write big-endian 24-byte records that the testbench reads with $fread."""
    records = np.zeros(a.shape[0], dtype=VECTOR_RECORD)
    records["a"] = a
    records["result"] = result
    records["func"] = func
    records["fmt"] = fmt
    records["elem"] = elem
    records["flags"] = flags
    records.tofile(path)


def cmd_vectors(args):
    os.makedirs(args.out, exist_ok=True)
    groups = build_vectors(args.seed, args.count)
    listing = []
    for number, (name, func, fmt, elem, a) in enumerate(groups):
        result = np.zeros(a.shape[0], dtype=np.uint64)
        flags = np.zeros(a.shape[0], dtype=I64)
        for fmt_value in (0, 1):
            mask = fmt == fmt_value
            if mask.any():
                part_result, part_flags = sfu_op(func, fmt[mask], elem[mask], a[mask])
                result[mask] = part_result
                flags[mask] = part_flags
        path = os.path.join(args.out, f"group{number:02d}.bin")
        write_records(path, func, fmt, elem, a, result, flags)
        listing.append(f"{path} {a.shape[0]} {name}")
    with open(os.path.join(args.out, "vectors.lst"), "w", encoding="ascii") as handle:
        handle.write("\n".join(listing) + "\n")
    print(f"vectors: {len(groups)} groups, {sum(g[4].shape[0] for g in groups)} operations")


# =============================================================================
# Accuracy against float64
# =============================================================================


def ulp_error(result, exact, half):
    """Error of result in ulps of the format at the exact value."""
    fmt = FORMATS[half]
    magnitude = np.abs(exact)
    _, exponent = np.frexp(magnitude)
    binade = np.maximum(exponent - 1, fmt["emin"])
    ulp = np.ldexp(1.0, binade - (fmt["p"] - 1))
    return np.abs(result - exact) / ulp


def accuracy_case(name, bits, half, rsqrt, target):
    """Check one set of inputs. Returns a list of (ok, message) lines."""
    fmt = FORMATS[half]
    out, flags = rcp_rsq(bits, half, rsqrt)
    x = _decode(bits, half)
    with np.errstate(divide="ignore", invalid="ignore"):
        exact = 1.0 / np.sqrt(x) if rsqrt else 1.0 / x
    measured = np.isfinite(x) & (x != 0) & ~(rsqrt & (x < 0))
    result = _decode(out, half)
    max_finite = (2.0 - 2.0 ** (1 - fmt["p"])) * 2.0 ** fmt["emax"]
    overflow = measured & np.isinf(result)
    finite = measured & ~np.isinf(result)
    error = ulp_error(result[finite], exact[finite], half)
    worst = float(error.max()) if error.size else float("nan")
    problems = []
    if not error.size:
        problems.append("no finite result to measure")
    if error.size and not worst < 1.0:
        problems.append(f"error {worst:.4f} ulp")
    if np.any(np.abs(exact[overflow]) < max_finite):
        problems.append("infinity for a representable result")
    exact_flag = (flags & NX) == 0
    exact_result = measured & (result == exact)
    if np.any(measured & (exact_flag != exact_result)):
        bad = int(np.sum(measured & (exact_flag != exact_result)))
        problems.append(f"inexact flag disagrees with float64 on {bad} inputs")
    line = (f"{target}: {name} worst error {worst:.4f} ulp over {int(measured.sum())} inputs, "
            f"{int(overflow.sum())} overflows, {int(np.sum(measured & exact_result))} exact")
    return [(not problems, line + ("" if not problems else " (" + "; ".join(problems) + ")"))]


def range_checks():
    """Check the ranges of section 14.3 over all M for each table."""
    lines = []
    sig = np.arange(1 << 23, 1 << 24, dtype=I64)
    limits = dict(y0=(1 << 16, 1 << 18), term=(0, 1 << 61), resid=(-(1 << 20), 1 << 20),
                  corr=(-(1 << 38), 1 << 38))
    for table, (rsqrt, exp) in enumerate(((False, 0), (True, 0), (True, 1))):
        y1, _, parts = newton(sig, np.full(sig.shape, exp, I64), rsqrt)
        problems = []
        for key, (low, high) in limits.items():
            if parts[key].min() < low or parts[key].max() >= high:
                problems.append(key)
        if y1.min() < (1 << 31) or y1.max() >= (1 << 32):
            problems.append("y1")
        # resid equals the complement of bits 44:24 of T
        bits = (~parts["term"] >> 24) & ((1 << 21) - 1)
        complement = np.where(bits >= 1 << 20, bits - (1 << 21), bits)
        if np.any(complement != parts["resid"]):
            problems.append("resid bits")
        u = sig.astype(np.float64) / 2.0**23 * (2.0 if table == 2 else 1.0)
        exact = 1.0 / np.sqrt(u) if rsqrt else 1.0 / u
        below = (exact - y1 / 2.0**32) * 2.0**32
        if below.min() <= 0 or below.max() >= 1.6:
            problems.append(f"y1 error {below.min():.4f}..{below.max():.4f}")
        lines.append((not problems, f"table T{table} ranges over all M"
                      + ("" if not problems else " (" + ", ".join(problems) + ")")))
    return lines


SPECIAL_CASES = (
    # function, binary16, input, result, flags
    (RCP, False, 0x00000000, 0x7F800000, DZ),
    (RCP, False, 0x80000000, 0xFF800000, DZ),
    (RCP, False, 0x7F800000, 0x00000000, 0),
    (RCP, False, 0xFF800000, 0x80000000, 0),
    (RCP, False, 0x7FC00000, 0x7FC00000, 0),
    (RCP, False, 0xFFC12345, 0x7FC00000, 0),
    (RCP, False, 0x7F800001, 0x7FC00000, NV),
    (RCP, False, 0xFFA00000, 0x7FC00000, NV),
    (RCP, False, 0x3F800000, 0x3F800000, 0),
    (RCP, False, 0xC0000000, 0xBF000000, 0),
    (RCP, False, 0x7F000000, 0x00400000, 0),
    (RCP, False, 0x00200000, 0x7F800000, OF | NX),
    (RCP, False, 0x00000001, 0x7F800000, OF | NX),
    (RCP, False, 0x80400000, 0xFF000000, 0),
    (RCP, False, 0x7F7FFFFF, 0x00200000, UF | NX),
    (RCP, False, 0x40400000, 0x3EAAAAAB, NX),
    (RSQ, False, 0x00000000, 0x7F800000, DZ),
    (RSQ, False, 0x80000000, 0xFF800000, DZ),
    (RSQ, False, 0x7F800000, 0x00000000, 0),
    (RSQ, False, 0xFF800000, 0x7FC00000, NV),
    (RSQ, False, 0xBF800000, 0x7FC00000, NV),
    (RSQ, False, 0x80000001, 0x7FC00000, NV),
    (RSQ, False, 0xFFC00000, 0x7FC00000, 0),
    (RSQ, False, 0x7F800001, 0x7FC00000, NV),
    (RSQ, False, 0x40800000, 0x3F000000, 0),
    (RSQ, False, 0x00000002, 0x64800000, 0),
    (RSQ, False, 0x00000001, 0x64B504F3, NX),
    (RSQ, False, 0x40000000, 0x3F3504F3, NX),
    (RCP, True, 0x0000, 0x7C00, DZ),
    (RCP, True, 0x8000, 0xFC00, DZ),
    (RCP, True, 0x7C00, 0x0000, 0),
    (RCP, True, 0xFC00, 0x8000, 0),
    (RCP, True, 0x7E00, 0x7E00, 0),
    (RCP, True, 0x7C01, 0x7E00, NV),
    (RCP, True, 0x0001, 0x7C00, OF | NX),
    (RCP, True, 0x7800, 0x0200, 0),
    (RCP, True, 0x7BFF, 0x0100, UF | NX),
    (RCP, True, 0x4200, 0x3555, NX),
    (RSQ, True, 0x8000, 0xFC00, DZ),
    (RSQ, True, 0xBC00, 0x7E00, NV),
    (RSQ, True, 0xFC00, 0x7E00, NV),
    (RSQ, True, 0x0001, 0x6C00, 0),
    (RSQ, True, 0x4400, 0x3800, 0),
)


def special_checks():
    """Model results for special inputs against a table of IEEE results."""
    lines = []
    for func, half, value, result, flags in SPECIAL_CASES:
        out, got = rcp_rsq(np.array([value], dtype=I64), half, func == RSQ)
        fmt = "binary16" if half else "binary32"
        ok = int(out[0]) == result and int(got[0]) == flags
        lines.append((ok, f"{FUNC_NAMES[func]} {fmt} special input {value:#x}: "
                          f"{int(out[0]):#x} flags {int(got[0]):#04x}"
                          + ("" if ok else f", expected {result:#x} flags {flags:#04x}")))
    return lines


def cmd_table(args):
    """Compare the seed table in the RTL with the formula of section 14.2."""
    pattern = re.compile(r"7'h([0-9a-f]{2}):\s*(base|slope)_(rcp|rsq_even|rsq_odd)_s1\s*=\s*"
                         r"(\d+)'h([0-9a-f]+);")
    tables = {"rcp": 0, "rsq_even": 1, "rsq_odd": 2}
    found = {}
    try:
        with open(args.rtl, encoding="ascii") as handle:
            for line in handle:
                match = pattern.search(line)
                if match:
                    key = (tables[match.group(3)], int(match.group(1), 16), match.group(2))
                    found[key] = int(match.group(5), 16)
    except OSError as error:
        print(f"FAIL seed table in the RTL: {error}")
        print("table done")
        return
    wrong = []
    for table in range(3):
        for index in range(SEGMENTS):
            if (found.get((table, index, "base")) != int(BASE[table, index])
                    or found.get((table, index, "slope")) != int(SLOPE[table, index])):
                wrong.append((table, index))
    if len(found) != 6 * SEGMENTS or wrong:
        print(f"FAIL seed table in the RTL: {len(found)} values, {len(wrong)} entries differ "
              f"from the formula {wrong[:8]}")
    else:
        print(f"PASS seed table in the RTL matches the formula ({len(found)} values)")
    print("table done")


def cmd_accuracy(args):
    rng = np.random.default_rng(args.seed)
    results = []
    all16 = np.arange(65536, dtype=I64)
    random32 = rng.integers(0, 1 << 32, size=args.count, dtype=I64)
    finite = ((random32 >> 23) & 0xFF) != 0xFF
    random32 = random32[finite]
    while random32.shape[0] < args.count:
        extra = rng.integers(0, 1 << 32, size=args.count, dtype=I64)
        random32 = np.concatenate([random32, extra[((extra >> 23) & 0xFF) != 0xFF]])
    random32 = random32[:args.count]
    positive32 = random32 & 0x7FFFFFFF
    results += accuracy_case("rcp binary16", all16, True, False, args.target)
    results += accuracy_case("rsq binary16", all16, True, True, args.target)
    results += accuracy_case("rcp binary32", random32, False, False, args.target)
    results += accuracy_case("rsq binary32", positive32, False, True, args.target)
    powers = np.array([(e + 127) << 23 if e >= -126 else 1 << (e + 149)
                       for e in range(-149, 128)], dtype=I64)
    results += accuracy_case("rcp binary32 powers of two", powers, False, False, args.target)
    results += accuracy_case("rsq binary32 powers of two", powers, False, True, args.target)
    large = ((np.int64(253) + rng.integers(0, 2, size=20000)) << 23) | rng.integers(
        0, 1 << 23, size=20000, dtype=I64)
    results += accuracy_case("rcp binary32 subnormal results", large, False, False, args.target)
    results += special_checks()
    results += range_checks()
    for ok, line in results:
        print(("PASS " if ok else "FAIL ") + line)
    print("accuracy done")


# =============================================================================
# Summary
# =============================================================================


def cmd_summary(args):
    passed = failed = 0
    for path in args.logs:
        tag = os.path.basename(path)
        if not os.path.exists(path):
            print(f"FAIL {tag}: log missing")
            failed += 1
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read().splitlines()
        done = False
        for line in text:
            if re.match(r"^(PASS|FAIL) ", line):
                if line.startswith("PASS"):
                    passed += 1
                else:
                    failed += 1
            elif re.match(r"^(accuracy done|testbench done|lint done|table done)$", line):
                done = True
        if not done:
            print(f"FAIL {tag}: run did not finish")
            failed += 1
    if passed == 0:
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    vectors = sub.add_parser("vectors", help="write testbench vectors")
    vectors.add_argument("--out", required=True)
    vectors.add_argument("--seed", type=int, default=1)
    vectors.add_argument("--count", type=int, default=1000000)
    accuracy = sub.add_parser("accuracy", help="accuracy against float64")
    accuracy.add_argument("--seed", type=int, default=2)
    accuracy.add_argument("--count", type=int, default=1000000)
    accuracy.add_argument("--target", default="test-sfu")
    table = sub.add_parser("table", help="compare the RTL seed table with the formula")
    table.add_argument("--rtl", required=True)
    summary = sub.add_parser("summary", help="combine logs")
    summary.add_argument("logs", nargs="+")
    args = parser.parse_args()
    if args.command == "vectors":
        cmd_vectors(args)
        return 0
    if args.command == "accuracy":
        cmd_accuracy(args)
        return 0
    if args.command == "table":
        cmd_table(args)
        return 0
    return cmd_summary(args)


if __name__ == "__main__":
    sys.exit(main())
