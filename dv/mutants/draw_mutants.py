#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : Draws planted RTL faults for the mutant table
# =============================================================================
"""Draw one-line RTL faults and append them to the mutant table.

Operators, applied to a right-hand side or an if condition but never inside
brackets, replication counts or literal sizes:

  eq       == to !=, != to ==
  rel      < to <=, > to >=, <= to <, >= to >
  logic    && to ||, || to &&
  bitwise  & to |, | to & (binary or reduction), ^ to |
  arith    binary + to -, - to +
  shift    << to >>, >> to <<
  not      a ! or ~ removed, or ! put around an if condition
  const    a literal changed by one (lowest bit flipped), '0 to '1, '1 to '0
  reset    the value stored in a flop replaced by its reset value
  case     a case item given the action of its neighbouring item
  cond     the two arms of a conditional operator swapped
  tie      an instance input of logic type tied to '0 or '1

A line is a candidate only when an operator applies to it. Declarations,
comments, begin/end lines, port lists, parameter connections, instance
outputs, loop headers, reset tests and synthesis-only branches never are.
cond and tie joined the list with the second draw, which brought in the
structural top and the accumulator file.

With --module the draw takes the named modules only, each under its unit and
target, and the quotas and the minimum count per module rather than per unit.
The minimum rows then alternate between the kinds from one module to the
next, starting with control, so that a short draw over many modules can
still keep the table at half control rows.
"""

import argparse
import collections
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

# =============================================================================
# Units, their files and their test targets
# =============================================================================

# The load-store unit runs in the host access bench. The units without a bench
# of their own run against the short top-level list of the mutant target. The
# generated schedule table of the inversion is a unit of its own, so that its
# hundreds of table lines do not crowd the inversion logic out of a draw.
UNITS = {
    "cmac": ("test-cmac", ["ils_cmac", "ils_cmac_elem", "ils_fma", "ils_fma_lza"]),
    "sfu": ("test-sfu", ["ils_sfu", "ils_sfu_unpack", "ils_sfu_round", "ils_sfu_newton",
                         "ils_sfu_convert"]),
    "permute": ("test-permute", ["ils_permute", "ils_permute_node", "ils_fadd"]),
    "axi": ("test-axi", ["ils_axi_slave", "ils_axi_burst", "ils_axi_decode", "ils_axi_wr_beat",
                         "ils_axi_rd_beat", "ils_bank_arb", "ils_dmem", "ils_ram_sp",
                         "ils_fifo"]),
    "fetch": ("test-fetch", ["ils_fetch", "ils_fetch_queue", "ils_loop_seq", "ils_pmem"]),
    "issue": ("test-issue", ["ils_issue", "ils_decode", "ils_scoreboard", "ils_agu",
                             "ils_scalar"]),
    "lsu": ("test-axi", ["ils_lsu"]),
    "vrf": ("test-top-mutant", ["ils_vrf"]),
    "acc": ("test-top-mutant", ["ils_acc"]),
    "csr": ("test-top-mutant", ["ils_csr", "ils_csr_counter"]),
    "debug": ("test-top-mutant", ["ils_debug"]),
    "lane": ("test-top-mutant", ["ils_lane"]),
    "vdsp": ("test-top-mutant", ["ils_vdsp"]),
    "mmse_chan": ("test-mmse-chan", ["ils_mmse_chan", "ils_mmse_hbuf"]),
    "mmse_gram": ("test-mmse-gram", ["ils_mmse_gram", "ils_mmse_gram_convert"]),
    "mmse_inv": ("test-mmse-inv", ["ils_mmse_inv", "ils_mmse_inv_file", "ils_mmse_inv_lane",
                                   "ils_mmse_inv_layer", "ils_mmse_inv_bbuf", "ils_ram_rf"]),
    "mmse_inv_table": ("test-mmse-inv", ["ils_mmse_inv_table"]),
    "mmse_weight": ("test-mmse-weight", ["ils_mmse_weight", "ils_mmse_weight_convert",
                                         "ils_mmse_weight_product", "ils_mmse_weight_write"]),
    "mmse_apply": ("test-mmse-apply", ["ils_mmse_apply", "ils_mmse_apply_bank",
                                       "ils_mmse_apply_row", "ils_mmse_apply_issue",
                                       "ils_mmse_apply_info", "ils_mmse_skid"]),
    "mmse_csr": ("test-mmse-csr", ["ils_mmse_csr"]),
    "mmse_top": ("test-mmse-top", ["ils_mmse"]),
}

KINDS = ("control", "datapath")

COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "target", "operator", "waiver"]

HEADER = """\
# Deliberate test bugs. Every row below is a fault that is planted on purpose in a
# copy of the RTL under build/mutants/<id>/ to measure whether the tests catch
# it. None of these changes is ever made to the product RTL.
#
# draw: {command}
# random source: {source} (sha256 {source_digest})
# shuf: {shuf}
# drawn from {lines} candidate lines, RTL sha256 {rtl_digest}
#
# kind is control (conditions, valid/ready, enables, counters, pointers and
# addresses) or datapath. waiver holds the reason when a survivor is accepted.
"""

# =============================================================================
# Line classification
# =============================================================================

SKIP_START = re.compile(
    r"^(?:(?:module|endmodule|import|input|output|inout|parameter|localparam|typedef|"
    r"logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|"
    r"always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|"
    r"for|foreach|case|casez|casex|unique|priority|endcase|begin|end|else|"
    r"struct|enum|union|package|endpackage)\b|default\s*:\s*begin\b|[`().#])")

SKIP_ANY = re.compile(r"\$(display|error|fatal|info|warning|finish|stop|urandom|random)|\bassert\b|"
                      r"\bassume\b|\bcover\b|\bproperty\b")

RESET_TEST = re.compile(r"^(end\s+else\s+)?if\s*\(\s*[!~]\s*rst_n\s*\)")

IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")

# words of a destination name that mark control state
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "stall", "hazard", "state", "count", "counter",
    "ptr", "pointer", "addr", "address", "pc", "busy", "flush", "push", "pop", "grant",
    "req", "request", "full", "empty", "done", "start", "halt", "clear", "commit",
    "issue", "fire", "wait", "pending", "last", "ack", "beat", "burst", "len", "sel",
    "select", "run", "tag", "hit", "match", "branch", "loop", "level", "idle", "credit",
    "lock", "pass", "skip", "park", "evaluate", "pops", "index", "head", "tail",
    "cancel", "retire", "illegal", "conflict", "we", "re", "wr", "rd", "row", "sub",
    "bank", "lanes", "chunks", "target", "id", "resp", "step", "flight", "remaining",
    "stop", "fall", "advance", "write", "read", "strb", "halves", "mask", "busy",
    "land", "latency", "slot", "use", "dst", "src", "rs", "rd", "ar", "seta", "lofs",
    "func", "op", "mode", "offset", "cycle", "cycles", "phase", "iteration", "fmt",
}

# words that mark a value flowing through the datapath
DATA_WORDS = {
    "data", "result", "sum", "mant", "mantissa", "exp", "exponent", "sign", "product",
    "prod", "value", "operand", "flags", "frac", "fraction", "shift", "norm", "round",
    "acc", "im", "elem", "magnitude", "addend", "inner", "outer", "seed", "estimate",
    "error", "square", "significand", "sig", "lead", "zeros", "carry", "sticky",
    "guard", "bits", "imm", "quotient", "wdata", "rdata", "entry", "word", "payload",
    "special", "nan", "inf", "infinite", "zero", "denorm", "subnormal", "half",
    "lanes_data", "x", "y", "a", "b", "c",
}

STRONG_CONTROL = {"valid", "ready", "en", "enable", "ptr", "count", "state", "addr", "pc",
                  "stall", "hazard", "grant", "req", "busy", "flush", "push", "pop"}


def words(name):
    return [word for word in re.split(r"[^A-Za-z0-9]+", name.lower()) if word]


def classify(destination, condition):
    """Return control or datapath for a line from its destination name."""
    if condition:
        return "control"
    parts = set(words(destination))
    if parts & STRONG_CONTROL:
        return "control"
    if any(part.endswith(("valid", "ready")) for part in parts):
        return "control"
    if parts & DATA_WORDS:
        return "datapath"
    if parts & CONTROL_WORDS:
        return "control"
    return "datapath"


# =============================================================================
# Masks: text that no operator may touch
# =============================================================================

def protected_mask(code):
    """Mark brackets, replication counts, literal sizes and casts as protected."""
    mask = [False] * len(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth > 0:
            mask[index] = True
        if char == "]" and depth > 0:
            depth -= 1
    for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", code):
        for index in range(match.start(1), match.end(1)):
            mask[index] = True
    # literal sizes and cast widths (the 16 in 16'h0, 32'(x) or (W - 1)'(x))
    for match in re.finditer(r"(\b\w+)\s*'(?=[sS]?[bBdDhHoO(])", code):
        for index in range(match.start(1), match.end(1)):
            mask[index] = True
    for match in re.finditer(r"\)\s*'\(", code):
        depth = 0
        for index in range(match.start(), -1, -1):
            if code[index] == ")":
                depth += 1
            elif code[index] == "(":
                depth -= 1
            mask[index] = True
            if depth == 0:
                break
    return mask


def free(mask, start, end):
    return not any(mask[start:end])


# =============================================================================
# Operators
# =============================================================================

def find_tokens(code, region, mask):
    """Yield (operator, start, end, replacement) for every applicable token."""
    start_region, end_region = region
    text = code
    results = []

    def add(operator, start, end, replacement):
        if start_region <= start and end <= end_region and free(mask, start, end):
            results.append((operator, start, end, replacement))

    for match in re.finditer(r"==|!=", text):
        add("eq", match.start(), match.end(), "!=" if match.group() == "==" else "==")

    for match in re.finditer(r"&&|\|\|", text):
        add("logic", match.start(), match.end(), "||" if match.group() == "&&" else "&&")

    for match in re.finditer(r"<<|>>", text):
        if text[match.start():match.start() + 3] in ("<<<", ">>>"):
            continue
        if match.start() > 0 and text[match.start() - 1] in "<>":
            continue
        add("shift", match.start(), match.end(), ">>" if match.group() == "<<" else "<<")

    for index, char in enumerate(text):
        before = text[index - 1] if index > 0 else " "
        after = text[index + 1] if index + 1 < len(text) else " "
        if char in "<>":
            if before in "<>=-" or after in "<>":
                continue
            if after == "=":
                add("rel", index, index + 2, char)
            else:
                add("rel", index, index + 1, char + "=")
        elif char in "&|":
            if before in "&|" or after in "&|=" or before == "~":
                continue
            add("bitwise", index, index + 1, "|" if char == "&" else "&")
        elif char == "^":
            if before == "~" or after in "~=":
                continue
            add("bitwise", index, index + 1, "|")
        elif char in "+-":
            if after in "+-:=" or before in "+-":
                continue
            previous = text[:index].rstrip()
            if not previous or previous[-1] in "(=?:,&|^~!<>{*/%+-":
                continue
            add("arith", index, index + 1, "-" if char == "+" else "+")
        elif char in "!~":
            if after == "=" or (char == "~" and after in "^&|"):
                continue
            if before == "~":
                continue
            add("not", index, index + 1, "")

    literal = re.compile(r"(?<![\w'])(\d+)?'([sS]?)([bBdDhHoO])([0-9a-fA-F_xXzZ]+)|"
                         r"(?<![\w'])'([01])(?![\w'])|"
                         r"(?<![\w'.])(\d+)(?![\w'.])")
    for match in literal.finditer(text):
        if match.group(4) is not None:
            digits = match.group(4)
            base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(3).lower()]
            clean = digits.replace("_", "")
            if re.search(r"[xXzZ]", clean):
                continue
            last = int(clean[-1], base) ^ 1
            new_last = format(last, "x" if base == 16 else "o" if base == 8 else "d")
            if base == 16 and digits[-1].isupper():
                new_last = new_last.upper()
            add("const", match.start(4) + len(digits) - 1, match.end(4), new_last)
        elif match.group(5) is not None:
            add("const", match.start(5), match.end(5), "1" if match.group(5) == "0" else "0")
        elif match.group(6) is not None:
            value = int(match.group(6)) ^ 1
            add("const", match.start(6), match.end(6), str(value))
    return results


def matching_paren(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


ASSIGN = re.compile(r"^(?P<prefix>(assign\s+)?(?P<label>[\w, ]+:\s+)?)"
                    r"(?P<lhs>[A-Za-z_][\w.\[\]:'+\- ]*?)\s*(?P<op><=|=)(?!=)\s*(?P<rhs>.*)$")


# one conditional operator whose arms hold no slice, nesting or concatenation
CONDITIONAL = re.compile(r"^(?P<test>[^?:{}]+?)\s*\?\s*(?P<first>[^?:{}]+?)\s*:\s*"
                         r"(?P<second>[^?:{}]+)$")


def split_code(line):
    """Return the code part of a line and its indentation."""
    code = line.split("//", 1)[0].rstrip()
    indent = len(code) - len(code.lstrip())
    return code, indent


# =============================================================================
# File scan
# =============================================================================

Candidate = collections.namedtuple(
    "Candidate", "file line unit kind old mutations")


def reset_branches(lines):
    """Return the lines inside reset branches and the reset value of each flop."""
    inside = set()
    values = {}
    depth = 0
    active = False
    for number, raw in enumerate(lines, 1):
        stripped = split_code(raw)[0].strip()
        if RESET_TEST.match(stripped):
            active = True
            depth = sum(1 if token == "begin" else -1
                        for token in re.findall(r"\bbegin\b|\bend\b", stripped))
            active = depth > 0
            continue
        if not active:
            continue
        inside.add(number)
        match = re.match(r"^([\w.\[\]:]+)\s*<=\s*([^;]+);$", stripped)
        if match:
            values[match.group(1)] = match.group(2).strip()
        for token in re.findall(r"\bbegin\b|\bend\b", stripped):
            depth += 1 if token == "begin" else -1
            if depth == 0:
                active = False
                break
    return inside, values


def case_groups(lines):
    """Map each one-line case item to its group of one-line items."""
    items_by_line = {}
    stack = []
    for number, raw in enumerate(lines, 1):
        stripped = split_code(raw)[0].strip()
        if re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", stripped):
            stack.append([])
        elif stripped.startswith("endcase"):
            if stack:
                group = stack.pop()
                for entry in group:
                    items_by_line[entry[0]] = (entry, group)
        elif stack:
            match = re.match(r"^([\w, ]+)\s*:\s+([A-Za-z_][\w.\[\]]*\s*<?=(?!=)\s*.*;)$",
                             stripped)
            if match:
                lhs = re.split(r"\s*<?=", match.group(2), 1)[0].strip()
                stack[-1].append((number, match.group(1), match.group(2), lhs))
    return items_by_line


HEADER_START = re.compile(r"^((end\s+else\s+)?if|(unique\s+|priority\s+)?case[zx]?|for|"
                          r"always\w*|else)\b")


def balanced(code):
    return code.count("(") == code.count(")")


def complete(stripped):
    """True when the statement ends on this line."""
    if re.search(r"(;|\bbegin|\bend|\bendcase|\belse)(\s*:\s*\w+)?$", stripped):
        return True
    return bool(HEADER_START.match(stripped)) and balanced(stripped)


def scan_file(path, unit):
    """Return the candidate lines of one RTL file."""
    lines = path.read_text().splitlines()
    in_reset, reset_values = reset_branches(lines)
    items_by_line = case_groups(lines)
    candidates = []
    in_block_comment = False
    in_header = False
    continuation = False
    skip_statement = False
    statement_lhs = ""
    statement_condition = False
    statement_text = ""

    # Synthesis-only branches never reach the simulator, so they are skipped.
    synthesis_only = []

    for number, raw in enumerate(lines, 1):
        code, indent = split_code(raw)
        directive = re.match(r"^\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                synthesis = name == "SYNTHESIS"
                synthesis_only.append([synthesis, synthesis and word == "ifdef"])
            elif word == "else" and synthesis_only and synthesis_only[-1][0]:
                synthesis_only[-1][1] = not synthesis_only[-1][1]
            elif word == "endif" and synthesis_only:
                synthesis_only.pop()
            continue
        if any(branch[1] for branch in synthesis_only):
            continue
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if code.strip().startswith("/*"):
            in_block_comment = "*/" not in code
            continue
        stripped = code.strip()
        if not stripped:
            continue

        # module header and port list
        if re.match(r"^module\b", stripped):
            in_header = not stripped.endswith(";")
            continue
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue

        starts_statement = not continuation
        if starts_statement:
            statement_text = stripped
        else:
            statement_text += " " + stripped
        continuation = not complete(statement_text if not starts_statement else stripped)
        if not continuation:
            statement_text = ""

        if starts_statement:
            statement_condition = False
            statement_lhs = ""
            skip_statement = bool(
                RESET_TEST.match(stripped) or SKIP_ANY.search(stripped)
                or (SKIP_START.match(stripped) and not re.match(r"^end\s+else\s+if\b", stripped)))
        if skip_statement:
            continue

        offset = indent
        mutations = []

        if not starts_statement:
            if re.match(r"^[.)]", stripped):
                continue
            region = (offset, len(code))
        elif re.match(r"^(end\s+else\s+)?if\s*\(", stripped):
            open_index = code.index("(", offset)
            close_index = matching_paren(code, open_index)
            statement_condition = True
            names = IDENT.findall(code[open_index:close_index if close_index > 0 else None])
            if all(re.match(r"^[A-Z][A-Z0-9_]*$", name) for name in names):
                skip_statement = True
                continue
            if close_index < 0:
                region = (open_index + 1, len(code))
            else:
                region = (open_index + 1, close_index)
                inner = code[open_index + 1:close_index]
                mutations.append(("not", code[:open_index + 1] + "!(" + inner + ")"
                                  + code[close_index:]))
        elif ASSIGN.match(stripped):
            assign = ASSIGN.match(stripped)
            statement_lhs = assign.group("lhs").strip()
            region = (offset + assign.start("rhs"), len(code))
            rhs = assign.group("rhs").rstrip(";").strip()
            base = re.split(r"[\[.]", statement_lhs)[0]
            reset = reset_values.get(statement_lhs)
            if reset is None and reset_values.get(base) in ("'0", "'1"):
                reset = reset_values[base]
            if (assign.group("op") == "<=" and reset is not None and stripped.endswith(";")
                    and rhs != reset and number not in in_reset):
                mutations.append(("reset", code[:offset + assign.start("rhs")] + reset + ";"))
            if number in items_by_line:
                entry, group = items_by_line[number]
                position = group.index(entry)
                if position + 1 < len(group):
                    neighbour = group[position + 1]
                elif position > 0:
                    neighbour = group[position - 1]
                else:
                    neighbour = None
                if neighbour and neighbour[3] == entry[3] and neighbour[2] != entry[2]:
                    label_end = offset + stripped.index(entry[2])
                    mutations.append(("case", code[:label_end] + neighbour[2]))
            arms = CONDITIONAL.match(rhs)
            if arms and stripped.endswith(";"):
                mutations.append(("cond", code[:offset + assign.start("rhs")]
                                  + f"{arms['test']} ? {arms['second']} : {arms['first']};"))
        elif re.match(r"^return\b", stripped):
            statement_lhs = "return"
            region = (offset + len("return"), len(code))
        else:
            skip_statement = True
            continue

        mask = protected_mask(code)
        for operator, start, end, replacement in find_tokens(code, region, mask):
            mutations.append((operator, code[:start] + replacement + code[end:]))

        seen = set()
        unique = []
        for operator, new_code in mutations:
            if new_code != code and new_code.strip() not in seen:
                seen.add(new_code.strip())
                unique.append((operator, new_code.strip()))
        if not unique:
            continue
        kind = classify(statement_lhs, statement_condition)
        candidates.append(Candidate(path.as_posix(), number, unit, kind, stripped, unique))
    return candidates


def logic_inputs(module):
    """Return the input ports of logic type of an RTL module, or an empty set."""
    path = pathlib.Path("rtl") / f"{module}.sv"
    if not path.is_file():
        return set()
    ports = set()
    for raw in path.read_text().splitlines():
        match = re.match(r"^\s*input\s+logic\b[^;()]*?\b(\w+)\s*,?\s*(//.*)?$", raw)
        if match:
            ports.add(match.group(1))
    return ports


def scan_connections(path, unit):
    """Return the tie candidates among the instance connections of one file."""
    candidates = []
    module = None
    inputs = set()
    in_ports = False
    synthesis_only = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code, _ = split_code(raw)
        stripped = code.strip()
        directive = re.match(r"^`(ifdef|ifndef|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                synthesis = name == "SYNTHESIS"
                synthesis_only.append([synthesis, synthesis and word == "ifdef"])
            elif word == "else" and synthesis_only and synthesis_only[-1][0]:
                synthesis_only[-1][1] = not synthesis_only[-1][1]
            elif word == "endif" and synthesis_only:
                synthesis_only.pop()
            continue
        if any(branch[1] for branch in synthesis_only):
            continue

        # instance header, with or without parameters
        header = re.match(r"^(ils_\w+)\s+(#\(|u_\w+\s*\()", stripped)
        if header:
            module = header.group(1)
            inputs = logic_inputs(module)
            in_ports = header.group(2) != "#("
            continue
        if module and re.match(r"^\)\s*u_\w+\s*\($", stripped):
            in_ports = True
            continue
        if module and stripped.startswith(");"):
            module = None
            in_ports = False
            continue
        if not in_ports:
            continue

        connection = re.match(r"^\.(\w+)(\s*)\((\w+)\)(,?)$", stripped)
        if not connection or connection.group(1) not in inputs:
            continue
        port, space, _, comma = connection.groups()
        if port in ("clk", "rst_n"):
            continue
        mutations = [("tie", f".{port}{space}({value}){comma}") for value in ("'0", "'1")]
        candidates.append(Candidate(path.as_posix(), number, unit, classify(port, False),
                                    stripped, mutations))
    return candidates


# =============================================================================
# Allocation
# =============================================================================

def allocate(weights, total):
    """Largest-remainder split of total over the keys of weights."""
    weight_sum = sum(weights.values())
    if weight_sum == 0:
        return {key: 0 for key in weights}
    shares = {key: total * weight / weight_sum for key, weight in weights.items()}
    counts = {key: int(share) for key, share in shares.items()}
    order = sorted(weights, key=lambda key: (-(shares[key] - counts[key]), key))
    for key in order[:total - sum(counts.values())]:
        counts[key] += 1
    return counts


def group_of(item, by_module):
    """The quota group of a candidate, its unit or with --module its module."""
    return pathlib.Path(item.file).stem if by_module else item.unit


def quotas(candidates, count, units, minimum, control, by_module=False):
    """Rows per group and kind: at least minimum per group, control rows in total."""
    sizes = collections.Counter((group_of(item, by_module), item.kind) for item in candidates)
    totals = {"control": control, "datapath": count - control}
    result = {(unit, kind): 0 for unit in units for kind in KINDS}

    # each group's minimum alternates between the kinds it has, and with
    # --module the first kind alternates between the groups as well
    for position, unit in enumerate(units):
        for step in range(minimum):
            flip = step + (position if by_module else 0)
            order = KINDS if flip % 2 == 0 else KINDS[::-1]
            kind = next((kind for kind in order if sizes[(unit, kind)] > result[(unit, kind)]),
                        None)
            if kind is None:
                sys.exit(f"draw_mutants: {unit} has fewer than {minimum} candidate lines")
            result[(unit, kind)] += 1
    for kind in KINDS:
        reserved = sum(result[(unit, kind)] for unit in units)
        if reserved > totals[kind]:
            sys.exit(f"draw_mutants: the minimum needs {reserved} {kind} rows, "
                     f"the draw has {totals[kind]}")
        split = allocate({unit: sizes[(unit, kind)] - result[(unit, kind)] for unit in units},
                         totals[kind] - reserved)
        for unit, value in split.items():
            result[(unit, kind)] += value
    for key, value in result.items():
        if value > sizes[key]:
            sys.exit(f"draw_mutants: {key} needs {value} rows but has {sizes[key]} candidates")
    return result


# =============================================================================
# Table
# =============================================================================

def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for raw in path.read_text().splitlines():
        if not raw or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def shuf(lines, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("".join(line + "\n" for line in lines))
        name = handle.name
    try:
        output = subprocess.run(["shuf", f"--random-source={source}", name], check=True,
                                capture_output=True, text=True).stdout
    finally:
        pathlib.Path(name).unlink()
    return output.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--random-source", default="dv/mutants/random_source.bin")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", action="append", default=[],
                        help="draw from these units only (default every unit)")
    parser.add_argument("--module", action="append", default=[],
                        help="draw from these modules only, minimum and quotas per module")
    parser.add_argument("--minimum", type=int, default=1, help="rows per unit at least")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines and quotas, write nothing")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    if not (root / "rtl").is_dir():
        sys.exit("draw_mutants: run from the repository root")
    source = pathlib.Path(args.random_source)
    if not source.is_file():
        sys.exit(f"draw_mutants: random source {source} is missing")

    candidates = []
    digest = hashlib.sha256()
    units = args.unit or list(UNITS)
    unknown = sorted(set(units) - set(UNITS))
    if unknown:
        sys.exit(f"draw_mutants: unknown unit {', '.join(unknown)}")
    owner = {module: unit for unit, (_, modules) in UNITS.items() for module in modules}
    unknown = sorted(set(args.module) - set(owner))
    if unknown:
        sys.exit(f"draw_mutants: no unit holds module {', '.join(unknown)}")
    if args.module and args.unit:
        sys.exit("draw_mutants: give --unit or --module, not both")
    scanned = ([(owner[module], module) for module in args.module] if args.module else
               [(unit, module) for unit in units for module in UNITS[unit][1]])
    groups = args.module or units
    for unit, module in scanned:
        path = pathlib.Path("rtl") / f"{module}.sv"
        if not path.is_file():
            sys.exit(f"draw_mutants: {path} is missing")
        digest.update(path.read_bytes())
        candidates.extend(scan_file(path, unit))
        candidates.extend(scan_connections(path, unit))

    table = pathlib.Path(args.table)
    existing = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in existing}
    candidates = [item for item in candidates if (item.file, item.line) not in taken]

    # Control rows make up half of the whole table after the draw.
    if (len(existing) + args.count) % 2:
        sys.exit("draw_mutants: the table must hold an even number of rows after the draw")
    control = (len(existing) + args.count) // 2 - sum(
        row["kind"] == "control" for row in existing)
    if not 0 <= control <= args.count:
        sys.exit(f"draw_mutants: {control} control rows needed to keep the table at half")
    by_module = bool(args.module)
    wanted = quotas(candidates, args.count, groups, args.minimum, control, by_module)

    if args.list:
        for item in candidates:
            print(f"{item.file}:{item.line}\t{item.unit}\t{item.kind}\t{item.old}\t"
                  + " | ".join(operator for operator, _ in item.mutations))
        for key, value in sorted(wanted.items()):
            print(f"quota {key[0]} {key[1]} {value}")
        return

    # line draw
    keys = {f"{item.file}:{item.line}": item for item in candidates}
    order = shuf(sorted(keys), source)
    if sorted(order) != sorted(keys):
        sys.exit("draw_mutants: shuf returned a different set of lines")
    chosen = []
    remaining = dict(wanted)
    for key in order:
        item = keys[key]
        group = (group_of(item, by_module), item.kind)
        if remaining[group] > 0:
            remaining[group] -= 1
            chosen.append(item)

    # operator draw, the first pair of each line in a second permutation
    pairs = [f"{index}:{choice}" for index, item in enumerate(chosen)
             for choice in range(len(item.mutations))]
    picked = {}
    for pair in shuf(pairs, source):
        index, choice = (int(field) for field in pair.split(":"))
        picked.setdefault(index, choice)

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    rows = []
    for index, item in enumerate(chosen):
        operator, new = item.mutations[picked[index]]
        target = UNITS[item.unit][0]
        rows.append([f"m{next_id + index:02d}", item.file, str(item.line), item.unit, item.kind,
                     item.old, new, target, operator, ""])
    rows.sort(key=lambda row: int(row[0][1:]))
    for row in rows:
        if any("\t" in field for field in row):
            sys.exit(f"draw_mutants: tab inside row {row[0]}")

    command = "python3 dv/mutants/draw_mutants.py " + " ".join(sys.argv[1:])
    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True,
                                  text=True).stdout.splitlines()[0]
    block = HEADER.format(command=command.strip(), source=source.as_posix(),
                          source_digest=hashlib.sha256(source.read_bytes()).hexdigest()[:16],
                          shuf=shuf_version, lines=len(candidates),
                          rtl_digest=digest.hexdigest()[:16])
    if existing:
        text = table.read_text().rstrip("\n") + "\n" + "".join(
            "# " + line + "\n" if line else "#\n"
            for line in ["later draw"] + [
                line[2:] for line in block.splitlines() if line.startswith("# draw")
                or line.startswith("# random") or line.startswith("# shuf")
                or line.startswith("# drawn")])
    else:
        text = block + "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(row) + "\n" for row in rows)
    table.write_text(text)
    print(f"draw_mutants: {len(rows)} rows written to {table}")


if __name__ == "__main__":
    main()
