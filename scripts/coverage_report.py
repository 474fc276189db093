#!/usr/bin/env python3
"""Merge the coverage of a make test COVERAGE=1 run and check the targets"""

import argparse
import glob
import os
import re
import subprocess
import sys

from run_tests import TableError, discover

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
CANNOT_RUN = 1
TARGET_MISSED = 2
EXCLUSIONS = "dv/coverage/exclusions.tsv"
PLAN = "doc/test_plan.rst"

# missed regions printed per unit
REGIONS = 3

# Verilator comments of the points that are arms of an if, case or ?:
BRANCH_COMMENTS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
LINE_COMMENTS = BRANCH_COMMENTS + ("block",)
EXCLUSION_COLUMNS = ["file", "lines", "text", "reason"]


class CannotRun(Exception):
    pass


def say(text=""):
    print(text, flush=True)


def run_tool(command, cwd):
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    if result.returncode != 0:
        message = (result.stdout + result.stderr).strip().splitlines()
        tail = message[-1] if message else f"exit code {result.returncode}"
        raise CannotRun(f"{command[0]} failed: {tail}")


POINT = re.compile(r"C '(.*)' (\d+)")


def check_points(path):
    """Check that every line of a coverage data file is a point; return their number."""
    count = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            if not POINT.fullmatch(text):
                raise CannotRun(f"{path}:{number}: unparsed line")
            count += 1
    if not count:
        raise CannotRun(f"{path} holds no point")
    return count


def read_points(path):
    """Return (fields, count) for every point of a coverage data file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.fullmatch(text)
            if not match:
                raise CannotRun(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                raise CannotRun(f"{path}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2)), match.group(0)))
    return points


def read_exclusions(path, root):
    exclusions = []
    rel = os.path.relpath(path, root)
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t")]
            where = f"{rel}:{number}"
            if len(fields) != len(EXCLUSION_COLUMNS):
                raise CannotRun(f"{where}: expected {len(EXCLUSION_COLUMNS)} tab-separated columns")
            name, lines, pattern, reason = fields
            if not reason or reason == "-":
                raise CannotRun(f"{where}: exclusion without a reason")
            source = os.path.join(root, name)
            if not name.startswith("rtl/") or not os.path.isfile(source):
                raise CannotRun(f"{where}: no RTL file {name}")
            with open(source, encoding="utf-8") as code:
                body = code.read().splitlines()
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if match:
                first = int(match.group(1))
                last = int(match.group(2) or first)
                if first < 1 or last < first or last > len(body):
                    raise CannotRun(f"{where}: lines {lines} outside {name}")
                if pattern not in body[first - 1]:
                    raise CannotRun(f"{where}: line {first} of {name} does not hold '{pattern}'")
                chosen = set(range(first, last + 1))
            elif lines == "-":
                chosen = {n for n, line in enumerate(body, 1) if re.search(pattern, line)}
                if not chosen:
                    raise CannotRun(f"{where}: pattern '{pattern}' matches no line of {name}")
            else:
                raise CannotRun(f"{where}: bad lines '{lines}'")
            exclusions.append({"where": where, "file": name, "lines": chosen, "hits": 0})
    return exclusions


def read_plan_points(path):
    """Names in the first column of the cover point table of the test plan."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n=+\n(.*?)(?=^\S[^\n]*\n=+\n|\Z)", text, re.M | re.S)
    if not match:
        raise CannotRun(f"{os.path.basename(path)}: no Cover points section")
    names = []
    for row in re.finditer(r"^   \* - (.*(?:\n {7}.*)*)", match.group(1), re.M):
        names += re.findall(r"``(cp_\w+)``", row.group(1))
    if not names:
        raise CannotRun(f"{os.path.basename(path)}: the cover point table lists no cp_ name")
    return names


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def missed_runs(lines):
    """Runs of consecutive missed lines as (length, first, last)."""
    runs = []
    start = previous = None
    for number in sorted(lines):
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            runs.append((previous - start + 1, start, previous))
        start = previous = number
    if start is not None:
        runs.append((previous - start + 1, start, previous))
    return runs


def report(options):
    root = ROOT
    data_dir = os.path.abspath(options.data)
    out = os.path.abspath(options.out)
    os.makedirs(out, exist_ok=True)
    misses_path = os.path.join(out, "misses.txt")
    if os.path.exists(misses_path):
        os.remove(misses_path)

    # take the data of the registered tests only
    try:
        names = {test.name for test in discover(root) if test.sim == "verilator"}
    except (TableError, OSError) as error:
        raise CannotRun(f"test tables: {error}") from None
    files = []
    for path in sorted(glob.glob(os.path.join(data_dir, "*", "coverage.dat"))):
        test = os.path.basename(os.path.dirname(path))
        if test in names:
            files.append(path)
        else:
            say(f"coverage: ignored {os.path.relpath(path, root)}, no such test")
    if not files:
        raise CannotRun(f"no coverage.dat under {os.path.relpath(data_dir, root)}, run make test COVERAGE=1")
    missing = sorted(names - {os.path.basename(os.path.dirname(path)) for path in files})
    if missing:
        raise CannotRun(f"{len(missing)} of {len(names)} Verilator tests gave no data: {', '.join(missing)}")
    # verilator_coverage skips a line it cannot read, so check every file first
    for path in files:
        check_points(path)
    say(f"coverage: merging the data of {len(files)} Verilator tests")

    merged = os.path.join(out, "merged.dat")
    run_tool(["verilator_coverage", "--write", merged] + files, root)
    points = read_points(merged)

    # split the points into code of rtl/ and cover properties
    code, covers = [], {}
    for fields, count, text in points:
        if fields["t"] == "user":
            name = fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
        elif fields["f"].startswith("rtl/"):
            if fields["t"] not in ("line", "branch") or fields.get("o") not in LINE_COMMENTS:
                raise CannotRun(f"point of unknown kind {fields['t']}/{fields.get('o')} in {fields['f']}")
            code.append((fields, count, text))
    if not code:
        raise CannotRun("the data hold no point under rtl/")

    # apply the exclusions, each of which must remove a point
    exclusions = read_exclusions(os.path.join(root, EXCLUSIONS), root)
    kept = []
    excluded = 0
    for fields, count, text in code:
        line = int(fields["l"])
        rule = next((item for item in exclusions if item["file"] == fields["f"] and line in item["lines"]), None)
        if rule:
            rule["hits"] += 1
            excluded += 1
        else:
            kept.append((fields, count, text))
    unused = [item["where"] for item in exclusions if item["hits"] == 0]
    if unused:
        raise CannotRun(f"exclusions that match no point: {', '.join(unused)}")
    say(f"coverage: {len(code)} points under rtl/, {excluded} excluded by {len(exclusions)} exclusions")

    # let verilator_coverage turn the points into lines and annotations
    kept_dat = os.path.join(out, "rtl.dat")
    with open(kept_dat, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for _, _, text in kept:
            handle.write(text + "\n")
    info = os.path.join(out, "rtl.info")
    run_tool(["verilator_coverage", "--write-info", info, kept_dat], root)
    annotate = os.path.join(out, "annotate")
    run_tool(["verilator_coverage", "--annotate", annotate, "--annotate-points", kept_dat], root)

    lines = {}
    source = None
    with open(info, encoding="utf-8") as handle:
        for raw in handle:
            text = raw.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(os.path.join(root, text[3:]), root)
                lines.setdefault(source, {})
            elif text.startswith("DA:"):
                match = re.fullmatch(r"DA:(\d+),(\d+)", text)
                if not match or source is None:
                    raise CannotRun(f"{os.path.relpath(info, root)}: unparsed line '{text}'")
                number, count = int(match.group(1)), int(match.group(2))
                lines[source][number] = max(lines[source].get(number, 0), count)
    if not lines:
        raise CannotRun(f"{os.path.relpath(info, root)} holds no line")

    # count lines and branches per unit
    units = {}
    for name, counts in lines.items():
        unit = units.setdefault(unit_of(name), {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "missed": []})
        unit["lines"] += len(counts)
        unit["lines_hit"] += sum(1 for count in counts.values() if count)
        for length, first, last in missed_runs(n for n, count in counts.items() if not count):
            unit["missed"].append((length, name, first, last))
    # Count a branch once per source position, hit in any instance or test,
    # because each testbench and parameter set gives it a point of its own.
    branches = {}
    for fields, count, _ in kept:
        if fields["o"] in BRANCH_COMMENTS:
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["o"])
            branches[key] = branches.get(key, 0) + count
    for (name, _, _, _), count in branches.items():
        unit = units.setdefault(unit_of(name), {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "missed": []})
        unit["branches"] += 1
        unit["branches_hit"] += 1 if count else 0
    missed_branches = {}
    with open(os.path.join(out, "missed_branches.txt"), "w", encoding="utf-8") as handle:
        for (name, line, column, comment), count in sorted(branches.items()):
            if not count:
                handle.write(f"{unit_of(name)}\t{name}:{line}\t{comment}\n")
                missed_branches.setdefault(unit_of(name), []).append(f"{name}:{line} {comment}")

    misses = []
    rows = []
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
    for name in sorted(units):
        unit = units[name]
        for key in total:
            total[key] += unit[key]
        rows.append((name, unit))
    # a figure over no points would read as 100%
    for kind, label in (("lines", "line"), ("branches", "branch")):
        if not total[kind]:
            raise CannotRun(f"no {label} point under rtl/ is left after the exclusions")
    say()
    say(f"{'unit':<10} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for name, unit in rows + [("total", total)]:
        line_pct = percent(unit["lines_hit"], unit["lines"])
        branch_pct = percent(unit["branches_hit"], unit["branches"])
        flags = []
        if line_pct < TARGET:
            flags.append("lines")
        if branch_pct < TARGET:
            flags.append("branches")
        # the target applies to the totals, unit figures show where the gaps are
        if name == "total":
            mark = f"  MISS {' and '.join(flags)} below {TARGET:g}%" if flags else ""
        else:
            mark = f"  below {TARGET:g}%" if flags else ""
        say(
            f"{name:<10} {unit['lines_hit']:>7}/{unit['lines']:<7} {line_pct:6.1f}% "
            f"{unit['branches_hit']:>7}/{unit['branches']:<7} {branch_pct:6.1f}%{mark}"
        )
        if name == "total":
            if line_pct < TARGET:
                misses.append(("line coverage {:.1f}%".format(line_pct), f"total lines below {TARGET:g}%"))
            if branch_pct < TARGET:
                misses.append(("branch coverage {:.1f}%".format(branch_pct), f"total branches below {TARGET:g}%"))

    # list the largest regions of missed lines
    with open(os.path.join(out, "missed_lines.txt"), "w", encoding="utf-8") as handle:
        for name, unit in rows:
            for length, source, first, last in sorted(unit["missed"], key=lambda item: (-item[0], item[1], item[2])):
                handle.write(f"{name}\t{source}:{first}-{last}\t{length}\n")
    say()
    say(f"largest runs of missed lines per unit (all in {os.path.relpath(out, root)}/missed_lines.txt):")
    if not any(unit["missed"] for _, unit in rows):
        say("  none")
    for name, unit in rows:
        largest = sorted(unit["missed"], key=lambda item: (-item[0], item[1], item[2]))[: REGIONS]
        if largest:
            text = ", ".join(f"{source}:{first}-{last}" for _, source, first, last in largest)
            say(f"  {name}: {text}")
    say(f"missed branches per unit (all in {os.path.relpath(out, root)}/missed_branches.txt):")
    if not missed_branches:
        say("  none")
    for name, unit in rows:
        listed = missed_branches.get(name, [])
        if listed:
            more = f" and {len(listed) - REGIONS} more" if len(listed) > REGIONS else ""
            say(f"  {name}: {', '.join(listed[: REGIONS])}{more}")

    # check the cover points of the test plan
    planned = read_plan_points(os.path.join(root, PLAN))
    absent = [name for name in planned if name not in covers]
    if absent:
        raise CannotRun(f"cover points of the test plan not in the data: {', '.join(absent)}")
    say()
    say(f"cover points of the test plan: {len(planned)}")
    for name in planned:
        count = covers[name]
        say(f"  {name:<28} {count:>10}{'' if count else '  MISS not hit'}")
        if not count:
            misses.append((name, f"cover point {name} not hit"))
    extra = sorted(name for name in covers if name.startswith("cp_") and name not in planned)
    if extra:
        say(f"cover properties named cp_ but not in the test plan: {', '.join(extra)}")

    # Name every miss by the text that a known issue must quote, so that CI can
    # pass a listed miss without passing a different one.
    with open(misses_path, "w", encoding="utf-8") as handle:
        for key, _ in misses:
            handle.write(f"{key}\n")
    say()
    if misses:
        for key, text in misses:
            say(f"coverage target missed: {text} (named as '{key}')")
        say(f"coverage: targets missed: {len(misses)}")
        return TARGET_MISSED
    say("coverage: every target met")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=os.path.join(ROOT, "build", "coverage", "test"), help="test folders of the coverage run")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    options = parser.parse_args()
    try:
        return report(options)
    except (CannotRun, OSError) as error:
        say(f"ERROR: coverage cannot run: {error}")
        return CANNOT_RUN


if __name__ == "__main__":
    sys.exit(main())
