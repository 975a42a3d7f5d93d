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
ADDR_W = 10

# issue to first cycle in which a dependent read sees the result
LANE_LATENCY = 8
SFU_LATENCY = 11
# accumulator forwarded from the own lane result register
FORWARD_DISTANCE = 4
# layer scale register behind the scalar entries
SCALE_EXTRA = 1


def tri(i, j):
    return i * (i + 1) // 2 + j


def strict(i, j):
    return i * (i - 1) // 2 + j


# =============================================================================
# Address map
# =============================================================================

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
# List scheduler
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


def schedule(ops):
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
            if others and lane in free and not file_ready(op):
                free.discard(lane)
                op.lane = lane
                op.forward = True
                chosen.append(op)
        for op in candidates:
            if op in chosen:
                continue
            if is_sfu(op):
                if not sfu_done and file_ready(op):
                    sfu_done = True
                    chosen.append(op)
            elif home_lane(op) in free and file_ready(op):
                op.lane = home_lane(op)
                free.discard(op.lane)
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
    return lane_at


def finish_time(ops):
    end = 0
    for op in ops:
        extra = SCALE_EXTRA if op.dst is not None and op.dst >= BASE_SCALAR else 0
        end = max(end, op.time + latency(op, "") + extra)
    return end


# Each read port multiplexes only the entries its operations use. The a port
# of lane p reaches its own C, L and per-layer entries, all of M and X and
# the constants. The acc port reaches its own C, L, M, X and per-layer
# entries and the constants. The c port reaches L, M, N, r,
# the constants and the row scales, and the special-function operand C and
# the per-layer entries. A lane writes only its own entries.
def reachable(addr, port, lane=None):
    constant = STORED <= addr < BASE_SCALE
    scale = BASE_SCALE <= addr < BASE_SCALE + N
    scalar = BASE_SCALAR <= addr < STORED
    own = entry_lane(addr) == lane
    if port == "a":
        return (own and (addr < BASE_M or scalar)) or BASE_M <= addr < BASE_N \
            or BASE_X <= addr < BASE_R or constant
    if port == "acc":
        return (own and (addr < BASE_N or BASE_X <= addr < BASE_R or scalar)) or constant
    if port == "column":
        return BASE_L <= addr < BASE_X or BASE_R <= addr < BASE_SCALAR or constant or scale
    if port == "write":
        return own and (addr < BASE_R or scalar)
    return addr < BASE_L or scalar


# =============================================================================
# Schedule check: every read sees the value its program-order producer wrote
# =============================================================================


def check(ops, lane_at):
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
    for op in ops:
        if is_sfu(op):
            assert reachable(op.src, "pivot"), "special-function operand out of its port"
            continue
        assert reachable(op.a[0], "a", op.lane), "a out of its port"
        assert reachable(op.acc[0], "acc", op.lane), "acc out of its port"
        assert op.flags.get("c_from_a") or reachable(op.c[0], "column"), "c out of its port"
        assert op.dst is None or reachable(op.dst, "write", op.lane), "write out of its lane"
    entries = sorted(op.flags["b_entry"] for op in ops if "b_entry" in op.flags)
    if entries != list(range(N * N)):
        sys.exit("B is not written exactly once per entry")


# =============================================================================
# SystemVerilog output
# =============================================================================


def lane_word(op):
    if op is None:
        return 0
    fields = []
    fields.append((1, 1))
    fields.append((1, 1 if op.kind == "fma" else 0))
    fields.append((ADDR_W, op.a[0]))
    fields.append((1, int(op.a[1])))
    fields.append((1, int(op.a[2])))
    fields.append((ADDR_W, op.c[0]))
    fields.append((1, int(op.c[1])))
    fields.append((1, int(op.flags.get("c_from_a", False))))
    fields.append((ADDR_W, op.acc[0]))
    fields.append((1, int(op.acc[1])))
    fields.append((1, int(op.forward)))
    b_entry = op.flags.get("b_entry")
    fields.append((1, int(b_entry is not None)))
    fields.append((ADDR_W, b_entry if b_entry is not None else op.dst))
    fields.append((1, int(op.flags.get("diag", False))))
    fields.append((1, int(op.flags.get("check", False))))
    return pack(fields)


def sfu_word(op):
    if op is None:
        return 0
    return pack([(1, 1), (1, int(op.kind == "rsq")), (1, int(op.flags.get("pivot", False))),
                 (ADDR_W, op.src), (ADDR_W, op.dst)])


LANE_W = 1 + 1 + ADDR_W + 2 + ADDR_W + 2 + ADDR_W + 2 + 1 + ADDR_W + 2
SFU_W = 3 + 2 * ADDR_W
STEP_W = 1 + SFU_W + LANES * LANE_W


def pack(fields):
    word = 0
    for width, value in fields:
        assert 0 <= value < (1 << width)
        word = (word << width) | value
    return word


def emit_sv(ops, lane_at, steps, out):
    sfu_at = {op.time: op for op in ops if is_sfu(op)}
    digits = (STEP_W + 3) // 4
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
    lines.append("  always_comb begin")
    lines.append("    case (seq_table_step)")
    # the last step sees every result written
    for t in range(steps + 1):
        word = 0
        for lane in reversed(range(LANES)):
            word = (word << LANE_W) | lane_word(lane_at.get((t, lane)))
        word = word | (sfu_word(sfu_at.get(t)) << (LANES * LANE_W))
        word = word | (int(t == steps) << (LANES * LANE_W + SFU_W))
        if word:
            lines.append(f"      10'd{t}: uop = {STEP_W}'h{word:0{digits}x};")
    lines.append("      default: uop = '0;")
    lines.append("    endcase")
    lines.append("  end")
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
    lane_at = schedule(ops)
    check(ops, lane_at)
    steps = finish_time(ops)
    if steps >= 1 << ADDR_W:
        sys.exit("schedule longer than the step counter")
    emit_sv(ops, lane_at, steps, args.out)
    if args.report:
        lane_ops = sum(1 for op in ops if not is_sfu(op))
        forwarded = sum(1 for op in ops if op.forward)
        pivots = [op.time for op in ops if op.flags.get("pivot")]
        print(f"steps {steps}, lane operations {lane_ops}, forwarded {forwarded}, "
              f"lane use {lane_ops / (LANES * steps):.2f}, pivots {pivots}")
        last_x = max(op.time for op in ops if op.dst is not None and BASE_X <= op.dst < BASE_R)
        last_m = max(op.time for op in ops if op.dst is not None and BASE_M <= op.dst < BASE_N)
        print(f"last M issue {last_m}, last X issue {last_x}")


if __name__ == "__main__":
    main()
