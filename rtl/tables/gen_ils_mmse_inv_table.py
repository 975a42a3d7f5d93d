#!/usr/bin/env python3
# =============================================================================
# gen_ils_mmse_inv_table.py : Writes the inversion micro-op schedule
# =============================================================================

import argparse
import sys

# =============================================================================
# Machine
# =============================================================================

N = 16
LANES = 8
STEP_W = 10

# issue to the cycle in which the result is written, and to the first step
# whose registered bank read sees it
LANE_WRITE = 8
SFU_WRITE = 11
LANE_LATENCY = LANE_WRITE + 1
SFU_LATENCY = SFU_WRITE + 1
# accumulator forwarded from the own lane result register
FORWARD_DISTANCE = 4
# layer scale register behind the scalar entries
SCALE_EXTRA = 1


def tri(i, j):
    return i * (i + 1) // 2 + j


def strict(i, j):
    return i * (i - 1) // 2 + j


# =============================================================================
# Entry names
# =============================================================================

# Entries are named by a logical address here. The table holds bank
# addresses only.

BASE_C = 0
BASE_L = 136
BASE_M = 256
BASE_N = 376
BASE_X = 496
BASE_R = 632
SCALARS = ("T", "MU", "RT", "VD", "SD", "Q0", "Q1", "Q2", "Q3", "QA", "QB", "QS", "NK", "TH",
           "SP")
BASE_SCALAR = 648
STORED = BASE_SCALAR + 16 * len(SCALARS)
CONST = {"ZERO": 888, "NZERO": 889, "ONE": 890, "NEG1": 891, "S2": 892, "NS2": 893, "WEAK": 894}
BASE_SCALE = 896


def c_addr(i, k):
    assert i >= k
    return BASE_C + tri(i, k)


def l_addr(i, j):
    assert i > j
    return BASE_L + strict(i, j)


def m_addr(i, j):
    assert i > j
    return BASE_M + strict(i, j)


def n_addr(i, j):
    assert i > j
    return BASE_N + strict(i, j)


def x_addr(i, k):
    assert i <= k
    return BASE_X + tri(k, i)


def r_addr(l):
    return BASE_R + l


def s_addr(name, k):
    return BASE_SCALAR + 16 * SCALARS.index(name) + k


def scale_addr(k):
    return BASE_SCALE + k


# =============================================================================
# Ownership: lane p holds rows p and 15 - p of C, L, M and N, columns p and
# 15 - p of X and the per-layer entries of layers p and 15 - p
# =============================================================================


def row_lane(row):
    return row if row < LANES else N - 1 - row


def entry_home(addr):
    if addr < BASE_L:
        return next(i for i in range(N) if tri(i, 0) <= addr < tri(i + 1, 0))
    for base in (BASE_L, BASE_M, BASE_N):
        if base <= addr < base + 120:
            return next(i for i in range(1, N) if strict(i, 0) <= addr - base < strict(i + 1, 0))
    if BASE_X <= addr < BASE_R:
        index = addr - BASE_X
        k = next(k for k in range(N) if tri(k, 0) <= index < tri(k + 1, 0))
        return k
    if BASE_SCALAR <= addr < STORED:
        return (addr - BASE_SCALAR) % N
    return None


def entry_lane(addr):
    row = entry_home(addr)
    return None if row is None else row_lane(row)


# =============================================================================
# Program in specification order
# =============================================================================


class Op:

    def __init__(self, kind, dst, a=None, c=None, acc=None, **flags):
        self.kind = kind  # cmac, fma, rcp, rsq
        self.dst = dst
        self.a = a  # (addr, neg, conj)
        self.c = c  # (addr, conj)
        self.acc = acc  # (addr, neg)
        self.src = flags.pop("src", None)
        self.flags = flags
        self.deps = []  # (op, role)
        self.time = None
        self.lane = None
        self.forward = False
        self.priority = 0
        self.succs = []


def build_program():
    ops = []
    writer = {}

    def emit(op):
        reads = []
        if op.a is not None:
            reads.append((op.a[0], "a"))
        if op.c is not None:
            reads.append((op.c[0], "c"))
        if op.acc is not None:
            reads.append((op.acc[0], "acc"))
        if op.src is not None:
            reads.append((op.src, "src"))
        for addr, role in reads:
            if addr >= BASE_SCALE and addr < BASE_SCALE + N:
                k = addr - BASE_SCALE
                for name in ("MU", "SD", "NK", "TH", "SP"):
                    op.deps.append((writer[s_addr(name, k)], "scale"))
            elif addr < STORED and addr in writer:
                op.deps.append((writer[addr], role))
            elif addr < STORED:
                assert BASE_C <= addr < BASE_L, f"read of unwritten entry {addr}"
        if op.dst is not None and op.dst < STORED:
            writer[op.dst] = op
        ops.append(op)
        return op

    zero = (CONST["ZERO"], False)
    nzero = (CONST["NZERO"], False)
    one_c = (CONST["ONE"], False)

    # LDL^H factorization
    for l in range(N):
        emit(Op("rcp", r_addr(l), src=c_addr(l, l), pivot=True))
        for i in range(l + 1, N):
            emit(Op("fma", l_addr(i, l), a=(c_addr(i, l), False, False), c=(r_addr(l), False),
                    acc=nzero))
        for k in range(l + 1, N):
            for i in range(k, N):
                emit(Op("cmac", c_addr(i, k), a=(c_addr(i, l), True, False),
                        c=(l_addr(k, l), True), acc=(c_addr(i, k), False)))

    # M = L^-1
    for i in range(1, N):
        for j in range(i):
            if i == j + 1:
                emit(Op("fma", m_addr(i, j), a=(CONST["NZERO"], False, False), c=one_c,
                        acc=(l_addr(i, j), True)))
            for l in range(j + 1, i):
                acc = (l_addr(i, j), True) if l == j + 1 else (m_addr(i, j), False)
                emit(Op("cmac", m_addr(i, j), a=(l_addr(i, l), True, False), c=(m_addr(l, j), False),
                        acc=acc))

    # scaled columns
    for l in range(1, N):
        for k in range(l):
            emit(Op("fma", n_addr(l, k), a=(m_addr(l, k), False, False), c=(r_addr(l), False),
                    acc=nzero))

    # X = M^H N, upper triangle
    for k in range(N):
        for i in range(k + 1):
            for l in range(k, N):
                last = l == N - 1
                if l == k:
                    a = (CONST["ONE"], False, False) if i == k else (m_addr(k, i), False, True)
                    emit(Op("cmac", x_addr(i, k), a=a, c=(r_addr(k), False), acc=zero, diag=last
                            and i == k, check=last))
                else:
                    emit(Op("cmac", x_addr(i, k), a=(m_addr(l, i), False, True),
                            c=(n_addr(l, k), False), acc=(x_addr(i, k), False), diag=last
                            and i == k, check=last))

    # detection values
    for k in range(N):
        xkk = (x_addr(k, k), False, False)
        emit(Op("fma", s_addr("T", k), a=xkk, c=(CONST["S2"], False), acc=nzero))
        emit(Op("fma", s_addr("MU", k), a=xkk, c=(CONST["NS2"], False), acc=one_c))
        emit(Op("rcp", s_addr("RT", k), src=s_addr("T", k)))
        emit(Op("rcp", s_addr("SD", k), src=s_addr("MU", k)))
        emit(Op("fma", s_addr("VD", k), a=(s_addr("RT", k), False, False), c=one_c,
                acc=(CONST["NEG1"], False)))

    # precoding norms
    for k in range(N):
        for p in range(4):
            name = f"Q{p}"
            for step, j in enumerate(range(p, N, 4)):
                x = x_addr(k, j) if j >= k else x_addr(j, k)
                acc = zero if step == 0 else (s_addr(name, k), False)
                emit(Op("cmac", s_addr(name, k), a=(x, False, False), c=(x, True), acc=acc,
                        c_from_a=True))
        emit(Op("fma", s_addr("QA", k), a=(s_addr("Q0", k), False, False), c=one_c,
                acc=(s_addr("Q1", k), False)))
        emit(Op("fma", s_addr("QB", k), a=(s_addr("Q2", k), False, False), c=one_c,
                acc=(s_addr("Q3", k), False)))
        emit(Op("fma", s_addr("QS", k), a=(s_addr("QA", k), False, False), c=one_c,
                acc=(s_addr("QB", k), False)))
        emit(Op("fma", s_addr("NK", k), a=(s_addr("QS", k), False, False), c=(CONST["NS2"], False),
                acc=(x_addr(k, k), False)))
        emit(Op("fma", s_addr("TH", k), a=(x_addr(k, k), False, False), c=(CONST["WEAK"], False),
                acc=nzero))
        emit(Op("rsq", s_addr("SP", k), src=s_addr("NK", k)))

    # B = S X
    for k in range(N):
        for j in range(N):
            a = (x_addr(k, j), False, False) if j >= k else (x_addr(j, k), False, True)
            emit(Op("fma", None, a=a, c=(scale_addr(k), False), acc=nzero, b_entry=16 * k + j,
                    check=True))
    return ops


# =============================================================================
# Banks
# =============================================================================

# Lane p has an entry bank ("cb": C in two halves and the per-layer entries),
# an L and X bank ("lx") and an M and N bank ("mn"), each with two read
# ports. No operation reads three words of one bank, which one column bank
# per lane would need when rows i and 15 - i meet. r has its own bank, and B
# is banked by column, j mod 8.
READ_PORTS = {"cb": 2, "lx": 2, "mn": 2, "r": 2}
CB_SCALAR = 17
LX_X = 0
LX_L = 17
MN_M = 0
MN_N = 16
HIGH = 32

# operand selects of the lane read network
SEL_LX = 0
SEL_MN = 16
SEL_CB = 32
SEL_R = 34
SEL_SCALE_LOW = 36
SEL_SCALE_HIGH = 37
SEL_CONST = {"ZERO": 40, "NZERO": 41, "ONE": 42, "NEG1": 43, "S2": 44, "NS2": 45, "WEAK": 46}
SEL_BASE = {"lx": SEL_LX, "mn": SEL_MN}

DST_NONE = 0
DST_CB = 1
DST_LX = 2
DST_MN = 3
DST_B = 4


def row_offset(i, j):
    """Word of entry j of lower-triangle row i (j <= i) among its lane's 17."""
    return j if i < LANES else (N - i) + j


def strict_offset(i, j):
    """Word of entry j of strict row i (j < i) among its lane's 15."""
    return j if i < LANES else (N - 1 - i) + j


def split(addr, base, size):
    index = addr - base
    for i in range(N):
        if size(i) <= index < size(i + 1):
            return i, index - size(i)
    raise AssertionError(addr)


def bank_of(addr):
    """(bank, word) of a stored entry, or None for constants and scales."""
    if BASE_C <= addr < BASE_L:
        i, j = split(addr, BASE_C, lambda i: tri(i, 0))
        return ("cb", row_lane(i)), row_offset(i, j)
    for base, bank, region in ((BASE_L, "lx", LX_L), (BASE_M, "mn", MN_M),
                               (BASE_N, "mn", MN_N)):
        if base <= addr < base + 120:
            i, j = split(addr, base, lambda i: strict(i, 0))
            return (bank, row_lane(i)), region + strict_offset(i, j)
    if BASE_X <= addr < BASE_R:
        k, i = split(addr, BASE_X, lambda k: tri(k, 0))
        return ("lx", row_lane(k)), LX_X + row_offset(k, i)
    if BASE_R <= addr < BASE_SCALAR:
        return ("r", 0), addr - BASE_R
    if BASE_SCALAR <= addr < STORED:
        name, k = divmod(addr - BASE_SCALAR, N)
        return ("cb", row_lane(k)), (HIGH if k >= LANES else 0) + CB_SCALAR + name
    return None


def b_bank(entry):
    k, j = divmod(entry, N)
    return ("b", j % LANES), 2 * k + j // LANES


def const_name(addr):
    return next(name for name, value in CONST.items() if value == addr)


# =============================================================================
# List scheduler with bank ports
# =============================================================================


def is_sfu(op):
    return op.kind in ("rcp", "rsq")


def home_lane(op):
    if "b_entry" in op.flags:
        return row_lane(op.flags["b_entry"] // N)
    return entry_lane(op.dst)


def latency(producer, role):
    base = SFU_LATENCY if is_sfu(producer) else LANE_LATENCY
    return base + (SCALE_EXTRA if role == "scale" else 0)


def op_reads(op, forward):
    """Bank reads of an operation as (role, bank, word)."""
    reads = []
    if is_sfu(op):
        bank, word = bank_of(op.src)
        return [("src", bank, word)]
    roles = [("a", op.a[0]), ("acc", op.acc[0])]
    if not op.flags.get("c_from_a"):
        roles.append(("c", op.c[0]))
    for role, addr in roles:
        if role == "acc" and forward:
            continue
        place = bank_of(addr) if addr < STORED else None
        if place is not None:
            reads.append((role, place[0], place[1]))
    return reads


def op_write(op, t):
    """(bank, word, cycle) of the result write, or None."""
    if "b_entry" in op.flags:
        bank, word = b_bank(op.flags["b_entry"])
    else:
        bank, word = bank_of(op.dst)
    return bank, word, t + (SFU_WRITE if is_sfu(op) else LANE_WRITE)


class Ports:
    """Bank use of the schedule: reads by step, writes by cycle."""

    def __init__(self):
        self.read = {}  # (step, bank) -> [word by port]
        self.write = {}  # (cycle, bank) -> word

    def fits(self, op, t, forward):
        extra = {}
        for _, bank, word in op_reads(op, forward):
            used = self.read.get((t, bank), [])
            if word in used or word in extra.get(bank, []):
                continue
            extra.setdefault(bank, []).append(word)
            if len(used) + len(extra[bank]) > READ_PORTS[bank[0]]:
                return False
            if self.write.get((t, bank)) == word:
                return False
        bank, word, cycle = op_write(op, t)
        if (cycle, bank) in self.write:
            return False
        return word not in self.read.get((cycle, bank), [])

    def take(self, op, t, forward):
        op.ports = {}
        for role, bank, word in op_reads(op, forward):
            used = self.read.setdefault((t, bank), [])
            if word not in used:
                used.append(word)
            op.ports[role] = (bank, word, used.index(word))
        bank, word, cycle = op_write(op, t)
        self.write[(cycle, bank)] = word


def schedule(ops, ports):
    for op in ops:
        for dep, _ in op.deps:
            dep.succs.append(op)
    for op in reversed(ops):
        own = SFU_LATENCY if is_sfu(op) else LANE_LATENCY
        op.priority = own + max([s.priority for s in op.succs], default=0)

    pending = {id(op): len(op.deps) for op in ops}
    candidates = [op for op in ops if not op.deps]
    remaining = len(ops)
    lane_at = {}
    t = 0
    while remaining:
        candidates.sort(key=lambda o: -o.priority)
        chosen = []

        def file_ready(op):
            return all(d.time is not None and t >= d.time + latency(d, r) for d, r in op.deps)

        sfu_done = False
        free = set(range(LANES))
        # chained accumulations that can take the forwarded result
        for op in candidates:
            if op.kind != "cmac" or op.acc is None:
                continue
            acc_dep = [d for d, r in op.deps if r == "acc"]
            if not acc_dep or acc_dep[0].time != t - FORWARD_DISTANCE or is_sfu(acc_dep[0]):
                continue
            lane = acc_dep[0].lane
            if lane != home_lane(op):
                continue
            others = all(t >= d.time + latency(d, r) for d, r in op.deps if r != "acc")
            if others and lane in free and not file_ready(op) and ports.fits(op, t, True):
                free.discard(lane)
                op.lane = lane
                op.forward = True
                ports.take(op, t, True)
                chosen.append(op)
        for op in candidates:
            if op in chosen:
                continue
            if is_sfu(op):
                if not sfu_done and file_ready(op) and ports.fits(op, t, False):
                    sfu_done = True
                    ports.take(op, t, False)
                    chosen.append(op)
            elif home_lane(op) in free and file_ready(op) and ports.fits(op, t, False):
                op.lane = home_lane(op)
                free.discard(op.lane)
                ports.take(op, t, False)
                chosen.append(op)
        for op in chosen:
            op.time = t
            candidates.remove(op)
            remaining -= 1
            if not is_sfu(op):
                lane_at[(t, op.lane)] = op
            for s in op.succs:
                pending[id(s)] -= 1
                if pending[id(s)] == 0:
                    candidates.append(s)
        t += 1
        if t >= 1 << STEP_W:
            sys.exit("no schedule within the step counter")
    return lane_at


def finish_time(ops):
    end = 0
    for op in ops:
        extra = SCALE_EXTRA if op.dst is not None and op.dst >= BASE_SCALAR else 0
        end = max(end, op.time + latency(op, "") + extra)
    return end


# =============================================================================
# Read network reach
# =============================================================================


# The a select reaches every column bank and the own entry bank, the acc
# select the own banks, and the c select every column bank, r and the own
# row scales. The special-function operand comes from any entry bank. A
# lane writes its own entry and column banks and any B bank.
def select(op, role):
    """Operand select code and flags for a lane read."""
    addr = {"a": op.a, "c": op.c, "acc": op.acc}[role][0]
    if addr in CONST.values():
        return SEL_CONST[const_name(addr)]
    if BASE_SCALE <= addr < BASE_SCALE + N:
        k = addr - BASE_SCALE
        assert row_lane(k) == op.lane, "row scale of another lane"
        return SEL_SCALE_HIGH if k >= LANES else SEL_SCALE_LOW
    bank, word, port = op.ports[role]
    assert bank_of(addr) == (bank, word)
    if bank[0] in SEL_BASE:
        assert role != "acc" or bank[1] == op.lane, "acc from another lane's column bank"
        return SEL_BASE[bank[0]] + 2 * bank[1] + port
    if bank[0] == "cb":
        assert role != "c" and bank[1] == op.lane, "entry bank of another lane"
        return SEL_CB + port
    assert role == "c", "r outside the c select"
    return SEL_R + port


# =============================================================================
# Schedule check: bank ports, write-to-read timing, and every read sees the
# value its program-order producer wrote
# =============================================================================


def check(ops, lane_at, words):
    writes = {}
    for op in ops:
        if op.dst is None:
            continue
        visible = op.time + latency(op, "")
        writes.setdefault(op.dst, []).append((visible, op))
    for addr in writes:
        writes[addr].sort(key=lambda w: w[0])
        times = [w[0] for w in writes[addr]]
        if len(set(times)) != len(times):
            sys.exit(f"two writes to entry {addr} in one cycle")
    for op in ops:
        for dep, role in op.deps:
            if role == "scale":
                if op.time < dep.time + latency(dep, role):
                    sys.exit("layer scale read before its inputs settle")
                continue
            addr = {"a": op.a, "c": op.c, "acc": op.acc, "src": (op.src,)}[role][0]
            if role == "acc" and op.forward:
                if lane_at.get((op.time - FORWARD_DISTANCE, op.lane)) is not dep:
                    sys.exit("forwarded accumulator from the wrong operation")
                continue
            seen = None
            for visible, writer in writes[addr]:
                if visible <= op.time:
                    seen = writer
            if seen is not dep:
                sys.exit(f"entry {addr} read at {op.time} does not hold its producer")
    entries = sorted(op.flags["b_entry"] for op in ops if "b_entry" in op.flags)
    if entries != list(range(N * N)):
        sys.exit("B is not written exactly once per entry")
    replay_ports(ops, words)


def replay_ports(ops, words):
    """Reads every operand through the emitted port addresses and selects."""
    bank_writes = {}
    for op in ops:
        bank, word, cycle = op_write(op, op.time)
        if (cycle, bank) in bank_writes:
            sys.exit(f"two writes to bank {bank} in cycle {cycle}")
        bank_writes[(cycle, bank)] = word
        if bank[0] == "cb" and bank[1] != op.lane and not is_sfu(op):
            sys.exit("write to another lane's entry bank")
        if bank[0] in SEL_BASE and bank[1] != op.lane:
            sys.exit("write to another lane's column bank")
    for op in ops:
        word = words[op.time]
        if is_sfu(op):
            lane = word["sfu_src_lane"]
            port = word["sfu_src_port"]
            want = bank_of(op.src)
            got = (("cb", lane), word["cb"][lane][port])
        else:
            lane_word = word["lane"][op.lane]
            for role in ("a", "c", "acc"):
                if role == "c" and op.flags.get("c_from_a"):
                    continue
                if role == "acc" and op.forward:
                    continue
                addr = {"a": op.a, "c": op.c, "acc": op.acc}[role][0]
                code = lane_word[role]
                if addr >= STORED:
                    continue
                if code < SEL_MN:
                    got = (("lx", code // 2), word["lx"][code // 2][code % 2])
                elif code < SEL_CB:
                    got = (("mn", (code - SEL_MN) // 2), word["mn"][(code - SEL_MN) // 2][code % 2])
                elif code < SEL_R:
                    got = (("cb", op.lane), word["cb"][op.lane][code - SEL_CB])
                elif code < SEL_SCALE_LOW:
                    got = (("r", 0), word["r"][code - SEL_R])
                else:
                    sys.exit("stored operand with a constant select")
                if got != bank_of(addr):
                    sys.exit(f"step {op.time} lane {op.lane} {role} reads {got}, "
                             f"not {bank_of(addr)}")
                if bank_writes.get((op.time, got[0])) == got[1]:
                    sys.exit(f"step {op.time} reads a word written in the same cycle")
            continue
        if got != want:
            sys.exit(f"step {op.time} special-function operand reads {got}, not {want}")
        if bank_writes.get((op.time, got[0])) == got[1]:
            sys.exit(f"step {op.time} reads a word written in the same cycle")
    for op in ops:
        assert op.dst is None or entry_lane(op.dst) in (None, op.lane) or is_sfu(op)


# =============================================================================
# SystemVerilog output
# =============================================================================

BANK_W = 6
HALF_W = 5
R_W = 4
LANE_SEL_W = 6
LANE_W = 1 + 1 + 3 * LANE_SEL_W + 2 + 2 + 2 + 3 + BANK_W + 3 + 2
SFU_W = 3 + 3 + 1 + 1 + 3 + BANK_W
PORTS_W = LANES * 2 * (BANK_W + 2 * HALF_W) + 2 * R_W + (3 * LANES + 1) * 2


def pack(fields):
    word = 0
    for width, value in fields:
        assert 0 <= value < (1 << width), (width, value)
        word = (word << width) | value
    return word


def build_words(ops, lane_at, steps):
    """Field values of every step, before packing."""
    words = []
    for t in range(steps + 1):
        words.append({
            "cb": [[0, 0] for _ in range(LANES)],
            "lx": [[0, 0] for _ in range(LANES)],
            "mn": [[0, 0] for _ in range(LANES)],
            "r": [0, 0],
            "re": {},
            "lane": [None] * LANES,
            "sfu": None,
            "sfu_src_lane": 0,
            "sfu_src_port": 0,
        })
    for op in ops:
        word = words[op.time]
        for role, (bank, offset, port) in op.ports.items():
            kind = bank[0]
            word["re"][(kind, bank[1], port)] = 1
            if kind == "r":
                word["r"][port] = offset
            else:
                word[kind][bank[1]][port] = offset
        if is_sfu(op):
            bank, _, port = op.ports["src"]
            word["sfu"] = op
            word["sfu_src_lane"] = bank[1]
            word["sfu_src_port"] = port
        else:
            fields = {"op": op}
            for role in ("a", "c", "acc"):
                if role == "c" and op.flags.get("c_from_a"):
                    fields[role] = 0
                elif role == "acc" and op.forward:
                    fields[role] = SEL_CONST["ZERO"]
                else:
                    fields[role] = select(op, role)
            word["lane"][op.lane] = fields
    return words


def lane_bits(fields):
    if fields is None:
        return 0
    op = fields["op"]
    if "b_entry" in op.flags:
        bank, offset = b_bank(op.flags["b_entry"])
        dst, b_index = DST_B, bank[1]
    else:
        bank, offset = bank_of(op.dst)
        dst, b_index = {"cb": DST_CB, "lx": DST_LX, "mn": DST_MN}[bank[0]], 0
    return pack([(1, 1),
                 (LANE_SEL_W, fields["a"]), (LANE_SEL_W, fields["c"]), (LANE_SEL_W, fields["acc"]),
                 (1, 1 if op.kind == "fma" else 0), (1, int(op.a[1])), (1, int(op.a[2])),
                 (1, int(op.c[1])), (1, int(op.flags.get("c_from_a", False))),
                 (1, int(op.acc[1])), (1, int(op.forward)),
                 (3, dst), (BANK_W, offset), (3, b_index),
                 (1, int(op.flags.get("diag", False))), (1, int(op.flags.get("check", False)))])


def sfu_bits(word):
    op = word["sfu"]
    if op is None:
        return 0
    bank, offset = bank_of(op.dst)
    to_r = bank[0] == "r"
    return pack([(1, 1), (1, int(op.kind == "rsq")), (1, int(op.flags.get("pivot", False))),
                 (3, word["sfu_src_lane"]), (1, word["sfu_src_port"]), (1, int(to_r)),
                 (3, 0 if to_r else bank[1]), (BANK_W, offset)])


def issue_bits(word, last):
    fields = [(1, int(last)), (SFU_W, sfu_bits(word))]
    for lane in reversed(range(LANES)):
        fields.append((LANE_W, lane_bits(word["lane"][lane])))
    return pack(fields)


def read_bits(word):
    fields = []
    for port in reversed(range(2)):
        fields.append((1, word["re"].get(("r", 0, port), 0)))
    for kind in ("mn", "lx", "cb"):
        for lane in reversed(range(LANES)):
            for port in reversed(range(2)):
                fields.append((1, word["re"].get((kind, lane, port), 0)))
    for port in reversed(range(2)):
        fields.append((R_W, word["r"][port]))
    for kind, width in (("mn", HALF_W), ("lx", HALF_W), ("cb", BANK_W)):
        for lane in reversed(range(LANES)):
            for port in reversed(range(2)):
                fields.append((width, word[kind][lane][port]))
    return pack(fields)


ISSUE_BITS = 1 + SFU_W + LANES * LANE_W
READ_BITS = PORTS_W


def emit_case(lines, words, steps, target, width, bits):
    digits = (width + 3) // 4
    lines.append("  always_comb begin")
    lines.append(f"    case (seq_table_step)")
    for t in range(steps + 1):
        word = bits(words[t], t)
        if word:
            lines.append(f"      10'd{t}: {target} = {width}'h{word:0{digits}x};")
    lines.append(f"      default: {target} = '0;")
    lines.append("    endcase")
    lines.append("  end")


def emit_sv(words, steps, out):
    lines = []
    lines.append("// " + "=" * 77)
    lines.append("// ils_mmse_inv_table.sv : Inversion micro-op schedule")
    lines.append("// " + "=" * 77)
    lines.append("// Generated by rtl/tables/gen_ils_mmse_inv_table.py, do not edit.")
    lines.append("")
    lines.append("module ils_mmse_inv_table")
    lines.append("  import ils_mmse_inv_pkg::*;")
    lines.append("(")
    lines.append("  input  logic              clk,")
    lines.append("  input  logic              seq_table_en,")
    lines.append("  input  logic [STEP_W-1:0] seq_table_step,")
    lines.append("  output step_t             table_seq_uop_q")
    lines.append(");")
    lines.append("")
    lines.append("  step_t uop;")
    lines.append("")
    # Issue fields and bank read words are two tables, each under the flow's
    # limit for one memory.
    lines.append("  // operations, the last step seeing every result written")
    emit_case(lines, words, steps, "{uop.last, uop.sfu, uop.lane}", ISSUE_BITS,
              lambda word, t: issue_bits(word, t == steps))
    lines.append("")
    lines.append("  // bank reads")
    emit_case(lines, words, steps, "uop.read", READ_BITS, lambda word, t: read_bits(word))
    lines.append("")
    lines.append("  always_ff @(posedge clk) begin")
    lines.append("    if (seq_table_en) begin")
    lines.append("      table_seq_uop_q <= uop;")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/ils_mmse_inv_table.sv")
    parser.add_argument("--report", action="store_true")
    args = parser.parse_args()

    ops = build_program()
    ports = Ports()
    lane_at = schedule(ops, ports)
    steps = finish_time(ops)
    if steps >= 1 << STEP_W:
        sys.exit("schedule longer than the step counter")
    words = build_words(ops, lane_at, steps)
    check(ops, lane_at, words)
    emit_sv(words, steps, args.out)
    if args.report:
        lane_ops = sum(1 for op in ops if not is_sfu(op))
        forwarded = sum(1 for op in ops if op.forward)
        pivots = [op.time for op in ops if op.flags.get("pivot")]
        print(f"steps {steps}, lane operations {lane_ops}, forwarded {forwarded}, "
              f"lane use {lane_ops / (LANES * steps):.2f}, pivots {pivots}")
        last_x = max(op.time for op in ops if op.dst is not None and BASE_X <= op.dst < BASE_R)
        last_m = max(op.time for op in ops if op.dst is not None and BASE_M <= op.dst < BASE_N)
        print(f"last M issue {last_m}, last X issue {last_x}, "
              f"step bits {ISSUE_BITS} + {READ_BITS}")


if __name__ == "__main__":
    main()
