#!/usr/bin/env python3
# =============================================================================
# check_coverage.py : Line, branch and cover point figures of merged data
# =============================================================================

import argparse
import re
import sys

TARGET = "coverage"
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail_line(text):
    print(f"{TARGET}: FAIL {text}")


def set_target(name):
    global TARGET
    TARGET = name


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------

def parse_data(path, errors):
    points = []
    try:
        with open(path, encoding="latin-1") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return points
    if not lines or lines[0] != HEADER:
        errors.append(f"{path}: no coverage header")
        return points
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    if not points:
        errors.append(f"{path}: no coverage points")
    return points


def expand_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusion and known-point list
# -----------------------------------------------------------------------------

def parse_list(path, errors):
    code, cover = [], []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 3)
            if words[0] == "code" and len(words) == 4:
                code.append((words[1], words[2], words[3]))
            elif words[0] == "cover" and len(words) >= 3:
                cover.append((words[1], line.split(None, 2)[2]))
            else:
                errors.append(f"{path}:{number}: entry without kind, pattern or reason")
    return code, cover


# Only * is a wildcard, since bin names carry brackets.
def matches(pattern, name):
    return re.fullmatch(re.escape(pattern).replace(r"\*", ".*"), name) is not None


def excluded(code_list, path, line):
    for pattern, lines, _ in code_list:
        if matches(pattern, path) and (lines == "all" or line in expand_lines(lines)):
            return True
    return False


def plan_groups(path, errors):
    try:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError:
        errors.append(f"{path}: test plan not found")
        return []
    groups = sorted(set(re.findall(r"``(cg_[a-z0-9_]+)``", text)))
    if not groups:
        errors.append(f"{path}: test plan names no covergroup")
    return groups


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", default=TARGET)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--inputs", nargs="*", default=[])
    parser.add_argument("--list", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--missing", type=int, default=0)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()
    set_target(args.name)

    errors = []
    for path in args.inputs:
        parse_data(path, errors)
    points = parse_data(args.merged, errors)
    code_list, known_list = parse_list(args.list, errors)
    groups = plan_groups(args.plan, errors)

    # code points of the design, summed over instances and builds
    line_hits = {}
    branch_hits = {}
    bins = {}
    for fields, count in points:
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind in ("line", "branch") and path.startswith("rtl/"):
            line = int(fields["l"])
            if excluded(code_list, path, line):
                continue
            if kind == "branch":
                key = (path, line, fields.get("n"), fields.get("o"))
                branch_hits[key] = branch_hits.get(key, 0) + count
            for source_line in expand_lines(fields.get("S", "")) or {line}:
                if excluded(code_list, path, source_line):
                    continue
                key = (path, source_line)
                line_hits[key] = line_hits.get(key, 0) + count
        elif kind == "covergroup":
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count

    report = []
    line_total = len(line_hits)
    line_hit = sum(1 for count in line_hits.values() if count)
    branch_total = len(branch_hits)
    branch_hit = sum(1 for count in branch_hits.values() if count)
    # per file, ahead of the unhit items
    files = sorted({path for path, _ in line_hits} | {key[0] for key in branch_hits})
    for name in files:
        lines = [count for (path, _), count in line_hits.items() if path == name]
        arms = [count for key, count in branch_hits.items() if key[0] == name]
        report.append(f"file {name} lines {sum(1 for c in lines if c)} of {len(lines)}, "
                      f"branches {sum(1 for c in arms if c)} of {len(arms)}")
    for (path, line), count in sorted(line_hits.items()):
        if not count:
            report.append(f"line {path}:{line}")
    for (path, line, column, arm), count in sorted(branch_hits.items()):
        if not count:
            report.append(f"branch {path}:{line}:{column} {arm}")

    # cover points named by the test plan
    unhit = []
    known_unhit = []
    for group in groups:
        names = [name for name in bins if name.startswith(group + ".")]
        if not names:
            errors.append(f"covergroup {group} of the test plan has no bins in the data")
        for name in sorted(names):
            if bins[name]:
                continue
            reasons = [reason for pattern, reason in known_list if matches(pattern, name)]
            if reasons:
                known_unhit.append(name)
                report.append(f"cover {name} known: {reasons[0]}")
            else:
                unhit.append(name)
                report.append(f"cover {name} not hit")
    bin_total = sum(1 for name in bins if name.split(".")[0] in groups)

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")

    # results
    status = 0
    line_pct = 100.0 * line_hit / line_total if line_total else 0.0
    branch_pct = 100.0 * branch_hit / branch_total if branch_total else 0.0
    line_ok = line_total > 0 and line_pct >= args.line_min
    branch_ok = branch_total > 0 and branch_pct >= args.branch_min
    print(f"{TARGET}: lines    {line_pct:6.2f}% {line_hit:6d} of {line_total:6d}, "
          f"minimum {args.line_min:.0f}% {'PASS' if line_ok else 'FAIL'}")
    print(f"{TARGET}: branches {branch_pct:6.2f}% {branch_hit:6d} of {branch_total:6d}, "
          f"minimum {args.branch_min:.0f}% {'PASS' if branch_ok else 'FAIL'}")
    print(f"{TARGET}: cover    {bin_total - len(unhit) - len(known_unhit):6d} of {bin_total:6d} bins hit, "
          f"{len(known_unhit)} known, {len(unhit)} not hit {'PASS' if not unhit and bin_total else 'FAIL'}")
    for name in unhit[:40]:
        print(f"{TARGET}: not hit {name}")
    if len(unhit) > 40:
        print(f"{TARGET}: {len(unhit) - 40} more not hit, see {args.report}")
    if args.missing:
        fail_line(f"{args.missing} expected data files missing or not merged")
    for error in errors:
        fail_line(error)
    if not (line_ok and branch_ok) or unhit or not bin_total or args.missing or errors:
        status = 1
    print(f"{TARGET}: {'PASS' if status == 0 else 'FAIL'}, unhit code and bins in {args.report}")
    return status


if __name__ == "__main__":
    sys.exit(main())
