#!/usr/bin/env python3
"""Check the test documents against the test tables"""

import argparse
import fnmatch
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PLAN = "doc/test_plan.rst"
REVIEW = "doc/design_review.rst"
BUILD = "doc/build.rst"
LONG_TABLE = "dv/top/long.tsv"

COLUMNS = 7
NAME = re.compile(r"[A-Za-z0-9_.-]+")
SIMULATORS = ("verilator", "icarus")
STATUSES = ("ok", "known")

REGISTERED_SECTION = "Registered tests"
COVER_SECTION = "Cover points"
COVER_HEADER = "Cover point"
KNOWN_MARK = "known issue"

EPILOG = """\
rules:
  tables   Every row of dv/**/tests.tsv and dv/top/long.tsv has seven
           tab-separated columns, a name of letters, digits, '_', '.' or '-',
           a simulator of verilator or icarus and a status of ok or known.
           Names are unique over all tables.
  listed   The first column of every list-table under "Registered tests" in
           the test plan names tests in double backquotes. Each such name must
           be a registered test, and every registered test must be named in
           exactly one row there.
  names    A double-backquoted literal of the test plan or the design review
           is taken as a test name when it starts with a unit prefix and an
           underscore and holds only letters, digits, '_' and the glob
           characters '*', '?' and '[]'. The unit prefixes are the folder
           names under dv/ and the first word of every registered name. A name
           must be registered, and a glob, also one inside TESTS='...', must
           match at least one registered test. A plain name that occurs as an
           identifier in the RTL under rtl/ is taken as a signal, register or
           module name and skipped, except in the first column of the
           registered-test tables. "The N ``glob`` tests" must match N tests.
  known    The status cell of a registered-test row begins with "known issue"
           exactly when every test of the row has status known. A row that
           mixes ok and known tests is a mismatch.
  cover    Every ``cp_`` name of the plan and the review labels a cover
           property in dv/sva, every cp_ label of a cover property in dv/sva
           is named in the first column of the "Cover points" table, and no
           cp_ label sits on an assertion or assumption.
  proofs   Every dv/formal/*.sby file is named as ``FILE.sby`` in the test
           plan or the build guide, and every ``FILE.sby`` named in the plan,
           the review or the build guide exists in dv/formal.

exit status: 0 when everything agrees, 1 on any mismatch, 2 when a file is
missing or a line cannot be parsed."""

LITERAL = re.compile(r"``(?=\S)((?:(?!``)(?!\n[ \t]*\n).)+?)(?<=\S)``", re.S)
TEST_LIKE = re.compile(r"[A-Za-z0-9_*?\[\]]+")
GLOB_CHARS = re.compile(r"[*?\[]")
TESTS_ARG = re.compile(r"\bTESTS='([^']*)'")
COUNTED_GLOB = re.compile(r"\b(\d[\d,]*)\s+``([^`]+)``\s+tests\b", re.I)
ADORNMENT = re.compile(r"([=\-~^\"'`#*+:.])\1{2,}$")
IDENTIFIER = re.compile(r"\b[A-Za-z_][A-Za-z0-9_$]*\b")


class CannotRun(Exception):
    pass


def say(text):
    print(text, flush=True)


def read_text(root, path):
    full = os.path.join(root, path)
    try:
        with open(full, encoding="utf-8") as handle:
            return handle.read()
    except FileNotFoundError:
        raise CannotRun(f"{path}: no such file") from None
    except (OSError, UnicodeDecodeError) as error:
        raise CannotRun(f"{path}: cannot be read ({error})") from None


# test tables


class Test:
    def __init__(self, name, status, where):
        self.name = name
        self.status = status
        self.where = where


def read_test_table(root, path):
    tests = []
    for number, raw in enumerate(read_text(root, path).splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        fields = [field.strip() for field in raw.split("\t")]
        if len(fields) != COLUMNS:
            raise CannotRun(f"{where}: expected {COLUMNS} tab-separated columns, found {len(fields)}")
        name, sim, status = fields[0], fields[1], fields[6]
        if not NAME.fullmatch(name):
            raise CannotRun(f"{where}: bad test name '{name}'")
        if sim not in SIMULATORS:
            raise CannotRun(f"{where}: unknown simulator '{sim}'")
        if status not in STATUSES:
            raise CannotRun(f"{where}: unknown status '{status}'")
        tests.append(Test(name, status, where))
    return tests


def read_tests(root, mismatches):
    tables = sorted(
        os.path.relpath(path, root)
        for path in glob.glob(os.path.join(root, "dv", "**", "tests.tsv"), recursive=True)
    )
    if not tables:
        raise CannotRun("no dv/**/tests.tsv found")
    tables.append(LONG_TABLE)
    tests = {}
    for table in tables:
        for test in read_test_table(root, table):
            if test.name in tests:
                mismatches.append(f"{test.where}: test {test.name} already registered at {tests[test.name].where}")
                continue
            tests[test.name] = test
    if not tests:
        raise CannotRun("the test tables register no test")
    return tables, tests


# reStructuredText


def literals(path, text, first_line):
    """Inline literals of a text as (line, literal) pairs, whitespace folded."""
    found = []
    covered = 0
    for match in LITERAL.finditer(text):
        stray = text.find("``", covered, match.start())
        if stray >= 0:
            break
        line = first_line + text.count("\n", 0, match.start())
        found.append((line, " ".join(match.group(1).split())))
        covered = match.end()
    stray = text.find("``", covered)
    if stray >= 0:
        line = first_line + text.count("\n", 0, stray)
        raise CannotRun(f"{path}:{line}: unterminated inline literal")
    return found


def headings(lines):
    """Section titles as (line index, level, title)."""
    styles = []
    found = []
    index = 0
    while index < len(lines) - 1:
        title, under = lines[index], lines[index + 1]
        over = index > 0 and ADORNMENT.match(lines[index - 1]) is not None
        if (
            title.strip()
            and not title[0].isspace()
            and ADORNMENT.match(under)
            and len(under) >= len(title.rstrip())
        ):
            style = (under[0], over and lines[index - 1][0] == under[0])
            if style not in styles:
                styles.append(style)
            found.append((index, styles.index(style), title.strip()))
            index += 2
            continue
        index += 1
    return found


def section_span(lines, name):
    """Line range (start, end) of the section with this title, end exclusive."""
    found = headings(lines)
    for position, (index, level, title) in enumerate(found):
        if title == name:
            end = len(lines)
            for later, later_level, _ in found[position + 1:]:
                if later_level <= level:
                    end = later
                    break
            return index, end
    raise CannotRun(f"no section '{name}'")


class Cell:
    def __init__(self, line, text):
        self.line = line
        self.lines = [text]

    @property
    def text(self):
        return "\n".join(self.lines)

    @property
    def flat(self):
        return " ".join(self.text.split())


def list_tables(path, lines, start=0, end=None):
    """Every list-table between two line indexes, as (line, rows of cells)."""
    end = len(lines) if end is None else end
    tables = []
    index = start
    while index < end:
        directive = re.match(r"^(\s*)\.\. list-table::", lines[index])
        if not directive:
            index += 1
            continue
        base = len(directive.group(1))
        table_line = index + 1
        indent = " " * (base + 3)
        row_re = re.compile("^" + indent + r"\* - ?(.*)$")
        cell_re = re.compile("^" + indent + r"  - ?(.*)$")
        option_re = re.compile("^" + indent + r":[\w-]+:")
        rows = []
        cell = None
        index += 1
        while index < len(lines):
            text = lines[index]
            number = index + 1
            if not text.strip():
                if cell is not None:
                    cell.lines.append("")
                index += 1
                continue
            if len(text) - len(text.lstrip()) <= base:
                break
            row = row_re.match(text)
            more = cell_re.match(text)
            if row:
                cell = Cell(number, row.group(1))
                rows.append([cell])
            elif more and rows:
                cell = Cell(number, more.group(1))
                rows[-1].append(cell)
            elif option_re.match(text) and not rows:
                pass
            elif cell is not None and text.startswith(indent + "    "):
                cell.lines.append(text.strip())
            else:
                raise CannotRun(f"{path}:{number}: cannot parse list-table line {text.strip()!r}")
            index += 1
        if cell is not None:
            while cell.lines and not cell.lines[-1]:
                cell.lines.pop()
        if not rows:
            raise CannotRun(f"{path}:{table_line}: list-table without rows")
        width = len(rows[0])
        for row in rows:
            if len(row) != width:
                raise CannotRun(f"{path}:{row[0].line}: row has {len(row)} cells, the header {width}")
        tables.append((table_line, rows))
    return tables


# checks


def check_listed(plan_lines, tests, mismatches):
    """Registered-test tables: names in the first column, status column."""
    start, end = section_span(plan_lines, REGISTERED_SECTION)
    tables = list_tables(PLAN, plan_lines, start, end)
    if not tables:
        raise CannotRun(f"{PLAN}: no list-table under '{REGISTERED_SECTION}'")
    listed = {}
    rows = []
    for table_line, table in tables:
        header = [cell.flat for cell in table[0]]
        if header[0] not in ("Test", "Tests") or "Status" not in header:
            raise CannotRun(f"{PLAN}:{table_line}: registered-test table header {header} has no Tests and Status columns")
        status_column = header.index("Status")
        for row in table[1:]:
            names = []
            for line, literal in literals(PLAN, row[0].text, row[0].line):
                if not NAME.fullmatch(literal):
                    continue
                names.append(literal)
                listed.setdefault(literal, []).append(line)
                if literal not in tests:
                    mismatches.append(f"{PLAN}:{line}: {literal} is listed as a registered test but is in no test table")
            if not names:
                raise CannotRun(f"{PLAN}:{row[0].line}: registered-test row names no test")
            rows.append((row[0].line, names, row[status_column].flat))
    for name, test in sorted(tests.items()):
        if name not in listed:
            mismatches.append(f"{test.where}: test {name} is not listed under '{REGISTERED_SECTION}' in {PLAN}")
        elif len(listed[name]) > 1:
            places = ", ".join(str(line) for line in listed[name])
            mismatches.append(f"{PLAN}: test {name} is listed in more than one row, lines {places}")
    return len(tables), rows, set(listed)


def check_known(rows, tests, mismatches):
    known = sorted(name for name, test in tests.items() if test.status == "known")
    marked = 0
    for line, names, status in rows:
        is_marked = status.lower().startswith(KNOWN_MARK)
        registered = [name for name in names if name in tests]
        known_here = [name for name in registered if tests[name].status == "known"]
        ok_here = [name for name in registered if tests[name].status == "ok"]
        if is_marked:
            marked += len(registered)
        if known_here and ok_here:
            mismatches.append(
                f"{PLAN}:{line}: one row holds known tests ({', '.join(known_here)}) "
                f"and passing tests ({', '.join(ok_here)})"
            )
        elif known_here and not is_marked:
            for name in known_here:
                mismatches.append(f"{PLAN}:{line}: {name} has status known in {tests[name].where} but its row is not marked as a known issue")
        elif ok_here and is_marked:
            for name in ok_here:
                mismatches.append(f"{PLAN}:{line}: {name} is marked as a known issue but has status ok in {tests[name].where}")
    return len(known), marked


def rtl_identifiers(root):
    sources = [
        path
        for path in glob.glob(os.path.join(root, "rtl", "**", "*"), recursive=True)
        if path.endswith((".v", ".vh", ".sv", ".svh"))
    ]
    if not sources:
        raise CannotRun("no Verilog sources under rtl/")
    words = set()
    for path in sources:
        words.update(IDENTIFIER.findall(read_text(root, os.path.relpath(path, root))))
    return words


def matches_any(pattern, names):
    return any(fnmatch.fnmatchcase(name, pattern) for name in names)


def check_names(root, documents, tests, listed, mismatches):
    prefixes = {
        entry
        for entry in os.listdir(os.path.join(root, "dv"))
        if os.path.isdir(os.path.join(root, "dv", entry))
    }
    prefixes.update(name.split("_")[0] for name in tests)
    words = rtl_identifiers(root)
    names = skipped = patterns = counts = 0
    for path, text in documents:
        for line, literal in literals(path, text, 1):
            for argument in TESTS_ARG.findall(literal):
                for pattern in filter(None, argument.split(",")):
                    patterns += 1
                    if not matches_any(pattern, tests):
                        mismatches.append(f"{path}:{line}: TESTS='{pattern}' matches no registered test")
            if not TEST_LIKE.fullmatch(literal) or "_" not in literal:
                continue
            if literal.split("_")[0] not in prefixes:
                continue
            if GLOB_CHARS.search(literal):
                patterns += 1
                if not matches_any(literal, tests):
                    mismatches.append(f"{path}:{line}: pattern {literal} matches no registered test")
                continue
            if literal in tests:
                names += 1
            elif literal in words and literal not in listed:
                skipped += 1
            else:
                mismatches.append(f"{path}:{line}: {literal} is not a registered test")
        for match in COUNTED_GLOB.finditer(text):
            number, pattern = match.groups()
            line = text.count("\n", 0, match.start()) + 1
            counts += 1
            found = sum(1 for name in tests if fnmatch.fnmatchcase(name, pattern))
            if found != int(number.replace(",", "")):
                mismatches.append(f"{path}:{line}: says {number} ``{pattern}`` tests, the tables register {found}")
    return names, patterns, skipped, counts


def cover_labels(root, mismatches):
    sources = sorted(glob.glob(os.path.join(root, "dv", "sva", "*.sv")) + glob.glob(os.path.join(root, "dv", "sva", "*.svh")))
    if not sources:
        raise CannotRun("no checker sources in dv/sva")
    labels = {}
    for path in sources:
        rel = os.path.relpath(path, root)
        text = read_text(root, rel)
        # blank out comments and strings, keeping the line breaks
        code = re.sub(
            r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"',
            lambda match: re.sub(r"[^\n]", " ", match.group(0)),
            text,
            flags=re.S,
        )
        for match in re.finditer(r"\b(cp_\w+)\s*:(?!:)\s*(\w+)(?:\s+(\w+))?", code):
            name, keyword, kind = match.groups()
            line = code.count("\n", 0, match.start()) + 1
            if keyword == "cover" and kind in ("property", "sequence"):
                labels.setdefault(name, f"{rel}:{line}")
            elif keyword in ("assert", "assume", "restrict"):
                mismatches.append(f"{rel}:{line}: {name} labels an {keyword}, not a cover property")
    if not labels:
        raise CannotRun("no cp_ cover property label in dv/sva")
    return labels


def check_cover(root, plan_lines, documents, mismatches):
    labels = cover_labels(root, mismatches)
    start, end = section_span(plan_lines, COVER_SECTION)
    tables = [
        (line, rows)
        for line, rows in list_tables(PLAN, plan_lines, start, end)
        if rows[0][0].flat == COVER_HEADER
    ]
    if len(tables) != 1:
        raise CannotRun(f"{PLAN}: expected one '{COVER_HEADER}' table under '{COVER_SECTION}', found {len(tables)}")
    tabled = set()
    for row in tables[0][1][1:]:
        names = [literal for _, literal in literals(PLAN, row[0].text, row[0].line) if literal.startswith("cp_")]
        if not names:
            raise CannotRun(f"{PLAN}:{row[0].line}: cover point row names no cp_ point")
        tabled.update(names)
    named = set()
    for path, text in documents:
        for line, literal in literals(path, text, 1):
            if re.fullmatch(r"cp_\w+", literal):
                named.add(literal)
                if literal not in labels:
                    mismatches.append(f"{path}:{line}: cover point {literal} is no cover property label in dv/sva")
    for name, where in sorted(labels.items()):
        if name not in tabled:
            mismatches.append(f"{where}: cover point {name} is not in the '{COVER_SECTION}' table of {PLAN}")
    return len(named), len(tabled), len(labels)


def check_proofs(root, plan_text, review_text, build_text, mismatches):
    folder = os.path.join(root, "dv", "formal")
    if not os.path.isdir(folder):
        raise CannotRun("no dv/formal folder")
    files = sorted(os.path.basename(path) for path in glob.glob(os.path.join(folder, "*.sby")))
    if not files:
        raise CannotRun("no dv/formal/*.sby file")
    named = set()
    for path, text in ((PLAN, plan_text), (REVIEW, review_text), (BUILD, build_text)):
        for line, literal in literals(path, text, 1):
            if not literal.endswith(".sby") or " " in literal or GLOB_CHARS.search(literal):
                continue
            base = os.path.basename(literal)
            if path != REVIEW:
                named.add(base)
            if base not in files:
                mismatches.append(f"{path}:{line}: proof {literal} is not in dv/formal")
    for name in files:
        if name not in named:
            mismatches.append(f"dv/formal/{name}: proof named in neither {PLAN} nor {BUILD}")
    return len(files), len(set(files) & named)


def run(root):
    mismatches = []

    # read the tables and the documents
    tables, tests = read_tests(root, mismatches)
    plan_text = read_text(root, PLAN)
    review_text = read_text(root, REVIEW)
    build_text = read_text(root, BUILD)
    plan_lines = plan_text.splitlines()
    documents = ((PLAN, plan_text), (REVIEW, review_text))
    known = sum(1 for test in tests.values() if test.status == "known")
    say(f"tables: {len(tests)} registered tests in {len(tables)} tables, {known} known")

    # check every registered test against the plan's test tables
    count, rows, listed = check_listed(plan_lines, tests, mismatches)
    say(f"listed: {len(listed)} names in {len(rows)} rows of {count} registered-test tables in {PLAN}")

    # check the known issues
    known, marked = check_known(rows, tests, mismatches)
    say(f"known: {known} tests with status known, {marked} tests in rows marked as a known issue")

    # check every test name and pattern of the plan and the review
    names, patterns, skipped, counts = check_names(root, documents, tests, listed, mismatches)
    say(
        f"names: {names} test names and {patterns} patterns in {PLAN} and {REVIEW}, "
        f"{counts} test counts, {skipped} RTL identifiers skipped"
    )

    # check the cover points
    named, tabled, labels = check_cover(root, plan_lines, documents, mismatches)
    say(f"cover: {named} cp_ names in the documents, {tabled} in the cover point table, {labels} cp_ labels in dv/sva")

    # check the proofs
    files, proofs = check_proofs(root, plan_text, review_text, build_text, mismatches)
    say(f"proofs: {files} proof files in dv/formal, {proofs} named in {PLAN} or {BUILD}")

    for mismatch in mismatches:
        say(f"MISMATCH {mismatch}")
    return mismatches


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog=EPILOG,
        formatter_class=argparse.RawDescriptionHelpFormatter,
    )
    parser.add_argument("--root", default=ROOT, help="tree to check, the repository by default")
    options = parser.parse_args()
    try:
        mismatches = run(os.path.abspath(options.root))
    except CannotRun as error:
        say(f"ERROR: cannot check the documents: {error}")
        return 2
    if mismatches:
        say(f"check_docs: {len(mismatches)} mismatches")
        return 1
    say("check_docs: documents agree with the test tables, checkers and proofs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
