"""Operator list, mutant table and line handling shared by the mutant scripts."""

import re
from pathlib import Path

OPERATORS = Path("dv/mutants/operators.txt")
TABLE = Path("dv/mutants/mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "state", "waiver", "old", "new"]
ENABLED = "ci"
PENDING = "pending"
DECLARATION = re.compile(
    r"^(module|endmodule|interface|endinterface|package|endpackage|input|output|inout"
    r"|parameter|localparam|logic|wire|reg|typedef|import|function|task|genvar|int|bit"
    r"|assert|assume|cover)\b|^[`$]|^(\w+::)?\w+_t\b"
)


class Operator:
    def __init__(self, name, kind, match, replace, description):
        self.name = name
        self.kind = kind
        self.pattern = re.compile(match)
        self.replace = replace
        self.description = description

    def apply(self, code):
        """Return code with the first match changed, or None."""
        found = self.pattern.search(code)
        if not found:
            return None
        if self.replace == "{plus_one}":
            text = plus_one(found)
        else:
            text = found.expand(self.replace)
        changed = code[: found.start()] + text + code[found.end() :]
        return changed if changed != code else None


def plus_one(found):
    groups = found.groupdict()
    value = groups["value"].replace("_", "")
    if groups.get("base") is None:
        return str(int(value) + 1)
    width = int(groups["width"])
    radix = {"b": 2, "d": 10, "h": 16}[groups["base"]]
    number = (int(value, radix) + 1) % (1 << width)
    digits = {"b": format(number, "b"), "d": str(number), "h": format(number, "x")}
    return f"{width}'{groups['base']}{digits[groups['base']]}"


def read_operators():
    operators = []
    lines = OPERATORS.read_text().splitlines()
    for line in lines[1:]:
        if line.strip():
            operators.append(Operator(*line.split("\t")))
    return operators


def read_table(path=TABLE):
    rows = []
    lines = Path(path).read_text().splitlines()
    for line in lines[1:]:
        if line.strip():
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(rows, path=TABLE):
    with open(path, "a") as table:
        for row in rows:
            fields = [str(row[column]) for column in COLUMNS]
            if any("\t" in field or "\n" in field for field in fields):
                raise ValueError(f"tab or newline in mutant row {row['id']}")
            table.write("\t".join(fields) + "\n")


def code_lines(path):
    """Yield (line number, indentation, code) of lines without comments."""
    in_block = False
    for number, raw_line in enumerate(Path(path).read_text().splitlines(), start=1):
        line = raw_line
        if in_block:
            if "*/" not in line:
                continue
            line = line.split("*/", 1)[1]
            in_block = False
        if "/*" in line:
            before, after = line.split("/*", 1)
            if "*/" not in after:
                in_block = True
            line = before
        code = line.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if not stripped or '"' in stripped or DECLARATION.match(stripped):
            continue
        if stripped != raw_line.strip():
            continue
        indentation = raw_line[: len(raw_line) - len(raw_line.lstrip())]
        yield number, indentation, stripped
