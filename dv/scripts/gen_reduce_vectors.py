#!/usr/bin/env python3
# =============================================================================
# gen_reduce_vectors.py : Permute unit test vectors from SoftFloat
# =============================================================================

import argparse
import random

import softfloatpy as sf

# distribution bus function codes
CF_MUL = 0
CF_MAC = 1
CF_ADD = 2
CF_RCP = 5
CF_BCAST = 10
CF_BFLY = 11
CF_RED = 12

LAT_PERM_XCHG = 4
LAT_PERM_RED = 14

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00

# flags_t bit order matches SoftFloat's exception flags
FLAG_MASK = 0x1F


class Format:
    def __init__(self, name, width, exp_w, man_w, add, ftype):
        self.name = name
        self.width = width
        self.exp_w = exp_w
        self.man_w = man_w
        self.add = add
        self.ftype = ftype
        self.exp_max = (1 << exp_w) - 1
        self.bias = (1 << (exp_w - 1)) - 1
        self.qnan = F32_QNAN if width == 32 else F16_QNAN

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_w) | man

    def is_nan(self, bits):
        exponent = (bits >> self.man_w) & self.exp_max
        fraction = bits & ((1 << self.man_w) - 1)
        return exponent == self.exp_max and fraction != 0

    def adder(self, a, b):
        nbytes = self.width // 8
        sf.set_exception_flags(0)
        result = self.add(self.ftype.from_bytes(a.to_bytes(nbytes, "big")),
                          self.ftype.from_bytes(b.to_bytes(nbytes, "big")))
        flags = int(sf.get_exception_flags()) & FLAG_MASK
        bits = int.from_bytes(result.to_bytes(), "big")
        if self.is_nan(bits):
            bits = self.qnan
        return bits, flags


F32 = Format("f32", 32, 8, 23, sf.f32_add, sf.Float32)
F16 = Format("f16", 16, 5, 10, sf.f16_add, sf.Float16)


# =============================================================================
# Values
# =============================================================================

class Values:
    def __init__(self, fmt, rng):
        self.fmt = fmt
        self.rng = rng

    def man(self):
        return self.rng.getrandbits(self.fmt.man_w)

    def sign(self):
        return self.rng.getrandbits(1)

    def zero(self, sign=0):
        return self.fmt.pack(sign, 0, 0)

    def inf(self, sign=0):
        return self.fmt.pack(sign, self.fmt.exp_max, 0)

    def qnan(self):
        payload = self.rng.getrandbits(self.fmt.man_w - 1)
        return self.fmt.pack(self.sign(), self.fmt.exp_max, (1 << (self.fmt.man_w - 1)) | payload)

    def snan(self):
        payload = self.rng.getrandbits(self.fmt.man_w - 1) | 1
        return self.fmt.pack(self.sign(), self.fmt.exp_max, payload)

    def max_finite(self, sign=0):
        return self.fmt.pack(sign, self.fmt.exp_max - 1, (1 << self.fmt.man_w) - 1)

    def subnormal(self, sign=None, limit=None):
        top = (1 << self.fmt.man_w) - 1 if limit is None else limit
        sign = self.sign() if sign is None else sign
        return self.fmt.pack(sign, 0, self.rng.randint(1, top))

    def normal(self, low=1, high=None, sign=None):
        high = self.fmt.exp_max - 1 if high is None else high
        sign = self.sign() if sign is None else sign
        return self.fmt.pack(sign, self.rng.randint(low, high), self.man())

    def near(self, centre, spread):
        low = max(1, centre - spread)
        high = min(self.fmt.exp_max - 1, centre + spread)
        return self.normal(low, high)

    def any_bits(self):
        return self.rng.getrandbits(self.fmt.width)

    def negate(self, bits):
        return bits ^ (1 << (self.fmt.width - 1))


def component_cases(values, lanes):
    """Directed lists of one component across the lanes."""
    fmt = values.fmt
    rng = values.rng
    one = fmt.pack(0, fmt.bias, 0)
    cases = []

    def finite():
        return values.near(fmt.bias, 4)

    def with_lanes(base, picks):
        column = list(base)
        for lane, value in picks:
            column[lane % lanes] = value
        return column

    def finites():
        return [finite() for _ in range(lanes)]

    # infinities
    cases.append(with_lanes(finites(), [(rng.randrange(lanes), values.inf(0))]))
    cases.append(with_lanes(finites(), [(rng.randrange(lanes), values.inf(1))]))
    cases.append(with_lanes(finites(), [(0, values.inf(0)), (lanes - 1, values.inf(1))]))
    cases.append(with_lanes(finites(), [(0, values.inf(0)), (1, values.inf(1))]))
    cases.append([values.inf(1)] * lanes)
    cases.append(with_lanes(finites(), [(0, values.inf(0)), (lanes - 1, values.qnan())]))

    # quiet and signaling NaNs
    cases.append(with_lanes(finites(), [(rng.randrange(lanes), values.qnan())]))
    cases.append(with_lanes(finites(), [(rng.randrange(lanes), values.snan())]))
    cases.append(with_lanes(finites(), [(0, values.qnan()), (lanes - 1, values.snan())]))
    cases.append(with_lanes(finites(), [(1, values.snan()), (lanes - 1, values.inf(0))]))
    cases.append([values.snan() for _ in range(lanes)])

    # cancellation and signed zeros
    pairs = []
    for _ in range(lanes // 2):
        value = finite()
        pairs += [value, values.negate(value)]
    cases.append(pairs)
    halves = [finite() for _ in range(lanes // 2)]
    cases.append(halves + [values.negate(value) for value in halves])
    cases.append([values.zero(1)] * lanes)
    cases.append([values.zero(0)] * lanes)
    cases.append([values.zero(rng.getrandbits(1)) for _ in range(lanes)])
    cases.append(with_lanes([values.zero(1)] * lanes, [(lanes - 1, values.zero(0))]))
    cases.append([one, values.negate(one)] + [values.zero(1)] * (lanes - 2))

    # subnormals
    cases.append([values.subnormal(limit=(1 << (fmt.man_w - 4))) for _ in range(lanes)])
    cases.append([values.subnormal(sign=0) for _ in range(lanes)])
    cases.append([values.subnormal() for _ in range(lanes)])
    low_normal = [values.normal(1, 2) for _ in range(lanes)]
    cases.append([value if lane % 2 == 0 else values.negate(value) ^ rng.getrandbits(3)
                  for lane, value in enumerate(low_normal)])
    cases.append([fmt.pack(0, 1, 0), values.negate(values.subnormal(sign=0))] +
                 [values.zero(0)] * (lanes - 2))

    # overflow
    cases.append([values.max_finite(0)] * lanes)
    cases.append([values.max_finite(1)] * lanes)
    cases.append([values.max_finite(0), values.max_finite(0)] +
                 [values.max_finite(1)] * (lanes - 2))
    cases.append([values.normal(fmt.exp_max - 2, fmt.exp_max - 1, sign=0) for _ in range(lanes)])

    # rounding: ties, sticky and wide exponent gaps
    half_ulp = fmt.pack(0, fmt.bias - fmt.man_w - 1, 0)
    cases.append([one, half_ulp] + [values.zero(0)] * (lanes - 2))
    cases.append([fmt.pack(0, fmt.bias, 1), half_ulp] + [values.zero(0)] * (lanes - 2))
    cases.append([values.normal(fmt.bias + 8, fmt.bias + 8) if lane % 2 == 0 else
                  values.normal(1, fmt.bias - 8) for lane in range(lanes)])
    cases.append([values.near(fmt.bias, 1) for _ in range(lanes)])
    return cases


def random_column(values, lanes):
    choice = values.rng.randrange(6)
    if choice == 0:
        return [values.any_bits() for _ in range(lanes)]
    if choice == 1:
        centre = values.rng.randint(1, values.fmt.exp_max - 1)
        return [values.near(centre, 2) for _ in range(lanes)]
    if choice == 2:
        base = [values.near(values.fmt.bias, 3) for _ in range(lanes // 2)]
        column = []
        for value in base:
            column += [value, values.negate(value) ^ values.rng.getrandbits(2)]
        return column
    if choice == 3:
        return [values.subnormal() if values.rng.getrandbits(1) else values.normal(1, 3)
                for _ in range(lanes)]
    if choice == 4:
        return [values.normal() for _ in range(lanes)]
    return [values.near(values.fmt.exp_max - 2, 1) for _ in range(lanes)]


# =============================================================================
# Reference operations
# =============================================================================

def reduce_column(fmt, column):
    level = list(column)
    flags = 0
    while len(level) > 1:
        sums = []
        for index in range(0, len(level), 2):
            value, node_flags = fmt.adder(level[index], level[index + 1])
            sums.append(value)
            flags |= node_flags
        level = sums
    return level[0], flags


def split(word, fmt):
    count = 64 // fmt.width
    mask = (1 << fmt.width) - 1
    return [(word >> (fmt.width * element)) & mask for element in range(count)]


def join(elements, fmt):
    word = 0
    for element, value in enumerate(elements):
        word |= value << (fmt.width * element)
    return word


def reduce_words(fmt_bit, words):
    fmt = F16 if fmt_bit else F32
    columns = list(zip(*[split(word, fmt) for word in words]))
    sums = []
    flags = 0
    for column in columns:
        value, column_flags = reduce_column(fmt, column)
        sums.append(value)
        flags |= column_flags
    return join(sums, fmt), flags


class Schedule:
    """Issue cycles, with gaps added so that no exchange and reduction
    results meet in one cycle."""

    def __init__(self):
        self.cycle = -1
        self.xchg_results = set()
        self.red_results = set()

    def place(self, func, valid, gap):
        while True:
            cycle = self.cycle + 1 + gap
            if valid and func in (CF_BCAST, CF_BFLY) and cycle + LAT_PERM_XCHG in self.red_results:
                gap += 1
            elif valid and func == CF_RED and cycle + LAT_PERM_RED in self.xchg_results:
                gap += 1
            else:
                break
        self.cycle = cycle
        if valid and func in (CF_BCAST, CF_BFLY):
            self.xchg_results.add(cycle + LAT_PERM_XCHG)
        if valid and func == CF_RED:
            self.red_results.add(cycle + LAT_PERM_RED)
        return gap

    def drain(self, cycles):
        self.cycle += cycles
        self.xchg_results.clear()
        self.red_results.clear()


class Writer:
    def __init__(self, lanes, handle):
        self.lanes = lanes
        self.handle = handle
        self.schedule = Schedule()

    def op(self, func, fmt_bit, sel, operands, gap=0, valid=1, force_gap=False):
        if force_gap:
            self.schedule.cycle += 1 + gap
            gap_used = gap
        else:
            gap_used = self.schedule.place(func, valid, gap)
        result = 0
        flags = 0
        expected = [0] * self.lanes
        if valid and func == CF_BCAST:
            result = 1
            expected = [operands[sel % self.lanes]] * self.lanes
        elif valid and func == CF_BFLY:
            result = 1
            expected = [operands[lane ^ (1 << sel)] for lane in range(self.lanes)]
        elif valid and func == CF_RED:
            result = 1
            value, flags = reduce_words(fmt_bit, operands)
            expected = [value] * self.lanes
        fields = ["op", str(gap_used), str(valid), str(func), str(fmt_bit), str(sel),
                  str(result), "%02x" % flags]
        fields += ["%016x" % word for word in operands]
        fields += ["%016x" % word for word in expected]
        self.handle.write(" ".join(fields) + "\n")

    def reset(self, gap, cycles, dropped):
        self.schedule.drain(gap + cycles + 1)
        self.handle.write("reset %d %d %d\n" % (gap, cycles, dropped))


# =============================================================================
# Test sequences
# =============================================================================

def random_words(rng, lanes):
    return [rng.getrandbits(64) for _ in range(lanes)]


def columns_to_words(columns, fmt, lanes):
    return [join([column[lane] for column in columns], fmt) for lane in range(lanes)]


def directed(writer, rng, lanes, levels):
    for sel in range(16):
        writer.op(CF_BCAST, 0, sel, random_words(rng, lanes), gap=1)
    for step in range(levels):
        writer.op(CF_BFLY, 0, step, random_words(rng, lanes), gap=1)

    for fmt_bit, fmt in ((0, F32), (1, F16)):
        values = Values(fmt, rng)
        cases = component_cases(values, lanes)
        count = 64 // fmt.width
        # each case once in every component position
        for first in range(len(cases)):
            columns = [cases[(first + element * 7) % len(cases)] for element in range(count)]
            writer.op(CF_RED, fmt_bit, rng.getrandbits(4), columns_to_words(columns, fmt, lanes),
                      gap=rng.choice((0, 1, 3)))


def mixed(writer, rng, lanes, levels, count):
    for _ in range(count):
        kind = rng.randrange(10)
        gap = 0 if rng.randrange(4) else rng.randrange(3)
        if kind < 3:
            writer.op(CF_BCAST, 0, rng.getrandbits(4), random_words(rng, lanes), gap=gap)
        elif kind < 5:
            writer.op(CF_BFLY, 0, rng.randrange(levels), random_words(rng, lanes), gap=gap)
        elif kind < 8:
            fmt_bit = rng.getrandbits(1)
            fmt = F16 if fmt_bit else F32
            values = Values(fmt, rng)
            columns = [random_column(values, lanes) for _ in range(64 // fmt.width)]
            writer.op(CF_RED, fmt_bit, rng.getrandbits(4), columns_to_words(columns, fmt, lanes),
                      gap=gap)
        elif kind == 8:
            func = rng.choice((CF_MUL, CF_MAC, CF_ADD, CF_RCP, 13, 15))
            writer.op(func, rng.getrandbits(1), rng.getrandbits(4), random_words(rng, lanes),
                      gap=gap)
        else:
            writer.op(rng.choice((CF_BCAST, CF_BFLY, CF_RED)), rng.getrandbits(1), 0,
                      random_words(rng, lanes), gap=gap, valid=0)


def back_to_back(writer, rng, lanes, levels):
    """Every ordered pair of functions on consecutive cycles."""
    for first in (CF_BCAST, CF_BFLY, CF_RED):
        for second in (CF_BCAST, CF_BFLY, CF_RED):
            for func in (first, second):
                fmt_bit = rng.getrandbits(1) if func == CF_RED else 0
                sel = rng.randrange(levels) if func == CF_BFLY else rng.getrandbits(4)
                writer.op(func, fmt_bit, sel, random_words(rng, lanes), gap=0)


def reset_in_flight(writer, rng, lanes, levels):
    writer.op(CF_RED, 0, 0, random_words(rng, lanes), gap=LAT_PERM_RED + 1)
    writer.op(CF_BFLY, 0, rng.randrange(levels), random_words(rng, lanes), gap=0)
    writer.op(CF_BCAST, 0, 3, random_words(rng, lanes), gap=0)
    # The reset lands with the broadcast in R and drops all three results.
    writer.reset(0, 3, 3)
    writer.op(CF_RED, 1, 0, random_words(rng, lanes), gap=0)
    writer.op(CF_BCAST, 0, 1, random_words(rng, lanes), gap=0)


def collision(writer, rng, lanes):
    writer.op(CF_RED, 0, 0, random_words(rng, lanes), gap=2)
    gap = LAT_PERM_RED - LAT_PERM_XCHG - 1
    writer.op(CF_BCAST, 0, 0, random_words(rng, lanes), gap=gap, force_gap=True)


def main():
    parser = argparse.ArgumentParser(description="Write permute unit test vectors.")
    parser.add_argument("--lanes", type=int, required=True, choices=(2, 4, 8, 16))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mixed", type=int, default=3000)
    parser.add_argument("--collision", action="store_true",
                        help="issue an exchange whose result meets a reduction result")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)

    rng = random.Random(args.seed * 1000 + args.lanes)
    levels = args.lanes.bit_length() - 1
    with open(args.out, "w") as handle:
        handle.write("# lanes %d seed %d\n" % (args.lanes, args.seed))
        writer = Writer(args.lanes, handle)
        if args.collision:
            collision(writer, rng, args.lanes)
        else:
            directed(writer, rng, args.lanes, levels)
            back_to_back(writer, rng, args.lanes, levels)
            reset_in_flight(writer, rng, args.lanes, levels)
            mixed(writer, rng, args.lanes, levels, args.mixed)
        handle.write("end\n")


if __name__ == "__main__":
    main()
