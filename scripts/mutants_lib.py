"""Mutant table and fault operators"""

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
MAX_WAIVERS = 2

TABLE_HEADER = """\
# Mutant table
#
# Every row is a deliberate test bug. It is applied only to a copy of rtl/
# in the build folder and never to the shipped RTL. A row names one line, its
# exact old and new text, and the test that must fail on it.
#
# Rows are drawn by scripts/mutants_draw.py and only added, never edited.
# A row leaves the table only when its mutant no longer builds or its line
# is gone.
#
# id\tunit\tfile\tline\tclass\told\tnew\ttest
"""

# words that mark a signal as control when assigned or tested
CONTROL_WORDS = (
    "state",
    "valid",
    "ready",
    "req",
    "gnt",
    "grant",
    "busy",
    "done",
    "start",
    "end",
    "en",
    "enable",
    "flag",
    "sel",
    "abort",
    "release",
    "full",
    "empty",
    "last",
    "first",
    "pass",
    "pending",
    "flip",
    "bank",
    "ack",
    "err",
    "error",
    "hit",
    "stall",
    "ce",
    "we",
    "rd",
    "wr",
)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|real|logic)\b"
)
SKIPPED_START = re.compile(
    r"^\s*(`|module\b|endmodule\b|function\b|endfunction\b|task\b|endtask\b|generate\b|"
    r"endgenerate\b|initial\b|default_nettype)"
)
OPERAND_END = r"[\w\)\]']"


class Mutation:
    def __init__(self, operator, start, end, replacement):
        self.operator = operator
        self.start = start
        self.end = end
        self.replacement = replacement

    def apply(self, text):
        return text[: self.start] + self.replacement + text[self.end :]


def code_part(text):
    """Return the line without a trailing // comment."""
    match = re.search(r"//", text)
    return text[: match.start()] if match else text


def is_candidate(text):
    """A line is drawn only when it holds logic."""
    code = code_part(text).strip()
    if not code or code.startswith(("/*", "*")):
        return False
    if "\t" in text:
        return False
    if SKIPPED_START.match(code):
        return False
    if DECLARATION.match(code) and "=" not in code:
        return False
    return True


def expression_span(code):
    """Return the start and end of the part of a line that is an expression."""
    # condition of if, while or case
    match = re.search(r"\b(if|while|case|casez)\s*\(", code)
    if match:
        depth = 0
        for position in range(match.end() - 1, len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    return match.end(), position
        return None
    # right-hand side of an assignment
    match = re.match(r"^\s*(assign\s+)?[\w\.\[\]\:\+\-\*\{\}\s,']+?\s*(<=|=)(?!=)", code)
    if match:
        end = code.rfind(";")
        return match.end(), end if end > match.end() else len(code)
    # a declaration with an initial value
    match = re.match(r"^\s*(wire|reg|logic)\b[^=]*=(?!=)", code)
    if match:
        end = code.rfind(";")
        return match.end(), end if end > match.end() else len(code)
    # a case item or a ternary continuation
    match = re.match(r"^\s*[\w'\s,]+:\s*(\w+\s*(<=|=)(?!=))?", code)
    if match and match.group(1):
        end = code.rfind(";")
        return match.end(), end if end > match.end() else len(code)
    return None


def find_mutations(text):
    """List every mutation that the fixed operator list allows on a line."""
    code = code_part(text)
    span = expression_span(code)
    if span is None:
        return []
    low, high = span
    region = code[low:high]
    found = []

    def add(operator, pattern, replacement, group=0):
        for match in re.finditer(pattern, region):
            start = low + match.start(group)
            end = low + match.end(group)
            new = replacement(match) if callable(replacement) else replacement
            found.append(Mutation(operator, start, end, new))

    # fixed operator list, in order
    add("eq_to_ne", r"(?<![=!<>])==(?!=)", "!=")
    add("ne_to_eq", r"!=(?!=)", "==")
    add("lt_to_le", r"(?<=[\w\)\]\s])<(?![<=])", "<=")
    add("le_to_lt", r"(?<=[\w\)\]\s])<=(?!=)", "<")
    add("gt_to_ge", r"(?<=[\w\)\]\s])>(?![>=])", ">=")
    add("ge_to_gt", r"(?<=[\w\)\]\s])>=", ">")
    add("and_to_or", r"(?<=" + OPERAND_END + r"\s)&(?![&])(?=\s)", "|")
    add("or_to_and", r"(?<=" + OPERAND_END + r"\s)\|(?![|])(?=\s)", "&")
    add("land_to_lor", r"&&", "||")
    add("lor_to_land", r"\|\|", "&&")
    add("xor_to_and", r"(?<=" + OPERAND_END + r"\s)\^(?=\s)", "&")
    add("plus_to_minus", r"(?<=" + OPERAND_END + r"\s)\+(?=\s)", "-")
    add("minus_to_plus", r"(?<=" + OPERAND_END + r"\s)-(?=\s)", "+")
    add("shift_left_to_right", r"<<(?!<)", ">>")
    add("shift_right_to_left", r">>(?!>)", "<<")
    add("not_removed", r"~(?=[\w\(\{])", "")
    add("lnot_removed", r"!(?=[\w\(\{])", "")
    add(
        "constant_bit_flip",
        r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b",
        lambda match: flip_constant(match.group(1), match.group(2), match.group(3)),
    )
    add("index_plus_one", r"(?<=\w)\[([^\[\]:]+)\]", lambda match: f"[{match.group(1)} + 1]")

    # condition inverted
    if re.search(r"\b(if|while)\s*\($", code[:low]):
        found.append(Mutation("condition_inverted", low, high, f"!({code[low:high]})"))
    return [item for item in found if item.apply(text) != text]


def flip_constant(size, base, digits):
    digits = digits.replace("_", "")
    width = int(size)
    if base == "b":
        flipped = digits[:-1] + ("1" if digits[-1] == "0" else "0")
    elif base == "d":
        flipped = str(int(digits) ^ 1)
        if int(flipped) >= (1 << width):
            return f"{size}'{base}{digits}"
    else:
        flipped = digits[:-1] + format(int(digits[-1], 16) ^ 1, "x")
    return f"{size}'{base}{flipped}"


def classify(text, mutation):
    """Call a mutant control when it touches a decision or a control signal."""
    code = code_part(text)
    if mutation.operator in (
        "eq_to_ne",
        "ne_to_eq",
        "lt_to_le",
        "le_to_lt",
        "gt_to_ge",
        "ge_to_gt",
        "land_to_lor",
        "lor_to_land",
        "lnot_removed",
        "condition_inverted",
    ):
        return "control"
    if re.search(r"\b(if|case|casez|while)\b", code):
        return "control"
    target = re.match(r"^\s*(assign\s+)?([\w\.]+)", code)
    name = target.group(2).lower() if target else ""
    words = re.split(r"[_\.]", name)
    if any(word in CONTROL_WORDS for word in words):
        return "control"
    return "data"


def tsv_rows(path):
    """Yield the line number and tab-separated fields of every row, without blank and comment lines."""
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if text.strip() and not text.startswith("#"):
                yield number, text.split("\t")


def row_error(path, number, message):
    return ValueError(f"{os.path.relpath(path, ROOT)}:{number}: {message}")


def read_table(path=TABLE):
    rows = []
    if not os.path.exists(path):
        return rows
    seen = set()
    for number, fields in tsv_rows(path):
        if len(fields) != len(COLUMNS):
            raise row_error(path, number, f"expected {len(COLUMNS)} columns")
        row = dict(zip(COLUMNS, fields))
        if row["id"] in seen:
            raise row_error(path, number, f"id {row['id']} is used twice")
        seen.add(row["id"])
        if not row["line"].isdigit() or int(row["line"]) < 1:
            raise row_error(path, number, f"bad line number '{row['line']}'")
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


def read_waivers(path=WAIVERS):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    for number, fields in tsv_rows(path):
        if len(fields) != 2 or not fields[1].strip():
            raise row_error(path, number, "expected an id and a reason")
        waivers[fields[0]] = fields[1].strip()
    return waivers


def read_equivalent(path=EQUIVALENT):
    """Rows of the equivalence table: id, options of the proof script ("-" for none), reason."""
    rows = {}
    if not os.path.exists(path):
        return rows
    for number, fields in tsv_rows(path):
        if len(fields) != 3 or not fields[2].strip():
            raise row_error(path, number, "expected an id, options and a reason")
        options = [] if fields[1].strip() == "-" else fields[1].split()
        rows[fields[0]] = (options, fields[2].strip())
    return rows


def moved_to(lines, row):
    """Return the numbers of the lines that now read the row's old text."""
    return [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]


def mutate_lines(lines, row):
    """Return the lines with the row's fault applied, or None when its line no longer reads the old text."""
    number = row["line"]
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return None
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    mutated = list(lines)
    mutated[number - 1] = indent + row["new"]
    return mutated
