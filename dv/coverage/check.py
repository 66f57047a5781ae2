#!/usr/bin/env python3
import argparse
import glob
import os
import re
import sys

THRESHOLD = 90.0
TOP_GROUP = "zam_top"
TOP_PATTERNS = ["rtl/zam_top.sv", "rtl/zam_pkg.sv", "rtl/zam_*_if.sv"]


def read_units(draw_script):
    text = open(draw_script).read()
    block = re.search(r"^UNITS=\((.*?)^\)", text, re.S | re.M)
    if not block:
        sys.exit(f"no UNITS list in {draw_script}")
    units = []
    for name, _, patterns in re.findall(r'"([\w]+)\|([^|"]*)\|([^"]*)"', block.group(1)):
        units.append((name, patterns.split()))
    if not units:
        sys.exit(f"empty UNITS list in {draw_script}")
    return units


def read_file_list(path):
    files = []
    for line in open(path):
        line = line.split("#")[0].strip()
        if line:
            files.append(line)
    return files


def group_files(root, units, shipped):
    owner = {}
    problems = []
    for name, patterns in units + [(TOP_GROUP, TOP_PATTERNS)]:
        for pattern in patterns:
            for path in sorted(glob.glob(os.path.join(root, pattern))):
                relative = os.path.relpath(path, root)
                if relative not in shipped:
                    continue
                if relative in owner and owner[relative] != name:
                    problems.append(f"{relative} is in both {owner[relative]} and {name}")
                owner.setdefault(relative, name)
    for path in shipped:
        if path not in owner:
            problems.append(f"{path} belongs to no unit")
    return owner, problems


def normalise(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(os.path.realpath(path), root)
    return os.path.normpath(path)


def read_info(path, root):
    lines = {}
    branches = {}
    current = None
    seen = {}
    for raw in open(path):
        raw = raw.strip()
        if raw.startswith("SF:"):
            current = normalise(raw[3:], root)
            lines.setdefault(current, {})
            branches.setdefault(current, {})
            seen = {}
        elif raw.startswith("DA:"):
            number, count = raw[3:].split(",")[:2]
            table = lines[current]
            table[int(number)] = table.get(int(number), 0) + int(count)
        elif raw.startswith("BRDA:"):
            number, block, branch, count = raw[5:].split(",")
            base = (int(number), block, branch)
            order = seen.get(base, 0)
            seen[base] = order + 1
            key = base + (order,)
            table = branches[current]
            hits = 0 if count == "-" else int(count)
            table[key] = table.get(key, 0) + hits
        elif raw.startswith(("TN:", "LF:", "LH:", "BRF:", "BRH:", "FNF:", "FNH:")) or raw in ("", "end_of_record"):
            continue
        else:
            sys.exit(f"{path}: unparsed line {raw!r}")
    return lines, branches


def read_bins(path):
    bins = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in open(path, encoding="latin-1"):
        raw = raw.rstrip("\n")
        if raw.startswith("#") or not raw:
            continue
        match = pattern.match(raw)
        if not match:
            sys.exit(f"{path}: unparsed line {raw[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h")
        if not name:
            sys.exit(f"{path}: covergroup bin without a name")
        bins[name] = bins.get(name, 0) + int(match.group(2))
    return bins


def read_exclusions(path):
    entries = []
    problems = []
    for number, raw in enumerate(open(path), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or parts[0] not in ("line", "branch", "cover"):
            problems.append(f"{path}:{number}: needs kind, location and reason")
            continue
        entries.append({"kind": parts[0], "where": parts[1], "reason": parts[2], "used": False,
                        "at": f"{path}:{number}"})
    return entries, problems


def excluded(entries, kind, where):
    for entry in entries:
        if entry["kind"] == kind and entry["where"] == where:
            entry["used"] = True
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Instances and parameter sets of one module share each source point, and the
# unit and top-level builds name the same file by different paths. Both are folded away so that a
# point counts as hit when any testbench reaches it.
def fold(source, target, root):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(source, encoding="latin-1") as reader, open(target, "w", encoding="latin-1") as writer:
        for raw in reader:
            raw = raw.rstrip("\n")
            match = pattern.match(raw)
            if not match:
                writer.write(raw + "\n")
                continue
            items = []
            for item in match.group(1).split("\x01"):
                if item.startswith("f\x02"):
                    item = "f\x02" + normalise(item[2:], root)
                elif item.startswith("h\x02") and "covergroup" not in match.group(1):
                    item = "h\x02"
                elif item.startswith("page\x02"):
                    item = re.sub(r"__\w*$", "", item)
                items.append(item)
            writer.write("C '" + "\x01".join(items) + "' " + match.group(2) + "\n")


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "fold":
        fold(sys.argv[2], sys.argv[3], os.path.realpath(sys.argv[4]))
        return 0
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--missed", required=True)
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    shipped = [os.path.normpath(path) for path in read_file_list(args.files)]
    units = read_units(args.units)
    owner, problems = group_files(root, units, set(shipped))
    lines, branches = read_info(args.info, root)
    bins = read_bins(args.data)
    exclusions, bad = read_exclusions(args.exclusions)
    problems += bad

    # LINES AND BRANCHES PER UNIT
    names = [name for name, _ in units] + [TOP_GROUP]
    figures = {name: [0, 0, 0, 0] for name in names}
    missed = []
    for path in shipped:
        group = owner.get(path)
        if group is None:
            continue
        for number, count in sorted(lines.get(path, {}).items()):
            if excluded(exclusions, "line", f"{path}:{number}"):
                continue
            figures[group][1] += 1
            if count > 0:
                figures[group][0] += 1
            else:
                missed.append(f"line   {path}:{number}")
        for key, count in sorted(branches.get(path, {}).items()):
            number, block, branch, order = key
            where = f"{path}:{number}:{branch}" + (f":{order}" if order else "")
            if excluded(exclusions, "branch", where):
                continue
            figures[group][3] += 1
            if count > 0:
                figures[group][2] += 1
            else:
                missed.append(f"branch {where}")

    failures = []
    print(f"{'unit':<14}{'lines':>16}{'':>9}{'branches':>16}")
    totals = [0, 0, 0, 0]
    for name in names:
        line_hit, line_total, branch_hit, branch_total = figures[name]
        totals = [a + b for a, b in zip(totals, figures[name])]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        print(f"{name:<14}{line_hit:>7}/{line_total:<7}{line_pct:6.1f} %"
              f"{branch_hit:>8}/{branch_total:<7}{branch_pct:6.1f} %")
        if line_total == 0 or branch_total == 0:
            failures.append(f"{name}: no line or branch points in the coverage data")
        elif line_pct < THRESHOLD or branch_pct < THRESHOLD:
            failures.append(f"{name}: under {THRESHOLD:.0f} %")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':<14}{totals[0]:>7}/{totals[1]:<7}{line_pct:6.1f} %"
          f"{totals[2]:>8}/{totals[3]:<7}{branch_pct:6.1f} %")
    if line_pct < THRESHOLD or branch_pct < THRESHOLD:
        failures.append(f"total: under {THRESHOLD:.0f} %")

    # COVER POINTS
    if not bins:
        failures.append("no covergroup bins in the coverage data")
    open_bins = []
    for name, count in sorted(bins.items()):
        if count > 0 or excluded(exclusions, "cover", name):
            continue
        open_bins.append(name)
    hit = sum(1 for count in bins.values() if count > 0)
    print(f"cover points: {hit} of {len(bins)} bins hit, {len(open_bins)} open")
    for name in open_bins:
        print(f"  not hit: {name}")
    if open_bins:
        failures.append(f"{len(open_bins)} cover points not hit")

    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"{entry['at']}: {entry['kind']} {entry['where']} matches nothing")

    with open(args.missed, "w") as handle:
        handle.write("\n".join(missed + [f"cover  {name}" for name in open_bins]) + "\n")

    for problem in problems:
        print(f"ERROR {problem}")
    for failure in failures:
        print(f"FAIL {failure}")
    passed = not problems and not failures
    print(f"{int(passed)} passed, {int(not passed)} failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
