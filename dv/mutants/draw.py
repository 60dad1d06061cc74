#!/usr/bin/env python3
# =============================================================================
# draw.py : draw RTL lines and write the mutant table
# =============================================================================
"""Draws the mutant lines once with shuf and writes dv/mutants/table.tsv.

The table lists deliberate test bugs. Each row is applied to a copy of the
repository by run.sh, never to the product. Later draws only add rows.
--refresh moves rows whose line moved and replaces rows whose line is gone.
--drop ID... also replaces the named rows, which do not build.
"""
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
TOTAL = 30

# Unit, RTL folder, test target that should catch its faults
UNITS = [
    ("timing", "rtl/timing", "test-frontctl"),
    ("pose", "rtl/pose", "test-pose"),
    ("axi_rd", "rtl/axi", "test-frontctl"),
    ("mesh_fetch", "rtl/mesh", "test-coord"),
    ("coord_gen", "rtl/coord", "test-coord"),
    ("texel_cache", "rtl/cache", "test-cache"),
    ("filter", "rtl/filter", "test-filter"),
    ("line_buffer", "rtl/linebuf", "test-backend"),
    ("slice_enc", "rtl/enc", "test-enc"),
    ("packer", "rtl/packer", "test-backend"),
    ("regs", "rtl/regs", "test-backend"),
]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("le_to_lt", r"(?<![<])<=(?=\s*[\w(])", "<"),
    ("ge_to_gt", r">=", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![->:])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("not_dropped", r"!(?!=)", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|ptr|full|empty|pending|busy|stall|"
    r"\bif\b|\bcase\b|enable|_en\b|last|first|hit|miss|free|alloc|done")
# An lvalue alone before <= makes it a nonblocking assignment
LVALUE = re.compile(r"^\s*[\w.\[\]:+\-\s']*$")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|"
                  r"input|output|typedef|assert|a_|assume|cover)")


def find_operator(code):
    """First operator of the list that applies, skipping the assignment <=."""
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if name == "le_to_lt" and LVALUE.match(code[:match.start()]):
                continue
            return name, match, replacement
    return None


def candidates(folder):
    rows = []
    for path in sorted((ROOT / folder).glob("*.sv")):
        text = path.read_text().splitlines()
        for number, line in enumerate(text, start=1):
            code = line.split("//")[0]
            if SKIP.match(line) or "=" not in code:
                continue
            if find_operator(code):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((str(path.relative_to(ROOT)), number, kind))
    return rows


def shuf(lines, count, seed):
    """Draw count lines with shuf, its random source fixed by the seed."""
    if count <= 0 or not lines:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed + "\n").encode() * 8192)
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(lines).encode(), capture_output=True, check=True)
    return result.stdout.decode().splitlines()


def mutate(line):
    code, _, comment = line.partition("//")
    found = find_operator(code)
    if not found:
        return None, None
    name, match, replacement = found
    new = code[:match.start()] + replacement + code[match.end():]
    return name, (new + ("//" + comment if comment else "")).rstrip()


def refresh(dropped=()):
    """Moves each row to the line that now holds its old text, and takes out
    a row whose text is gone or that is named in dropped (it does not build).
    Each row taken out is replaced by a new row of its unit and class."""
    lines = TABLE.read_text().splitlines()
    header, rows = lines[0], [line.split("\t") for line in lines[1:]]
    unknown = set(dropped) - {row[0] for row in rows}
    if unknown:
        sys.exit(f"no such rows: {' '.join(sorted(unknown))}")
    kept, lost = [], []
    for row in rows:
        file, number, old = row[2], int(row[3]), row[6]
        path = ROOT / file
        text = path.read_text().splitlines() if path.exists() else []
        places = [n for n, line in enumerate(text, start=1) if line.strip() == old]
        if row[0] in dropped:
            lost.append((row[1], row[4]))
            print(f"{row[0]} leaves the table: it does not build")
        elif number <= len(text) and text[number - 1].strip() == old:
            kept.append(row)
        elif len(places) == 1:
            print(f"{row[0]} moves from line {number} to {places[0]} of {file}")
            row[3] = str(places[0])
            kept.append(row)
        else:
            lost.append((row[1], row[4]))
            print(f"{row[0]} leaves the table: its line is gone from {file}")

    # Replacements, drawn with shuf from the lines of the same unit and class
    used = {(row[2], row[3]) for row in kept + rows}
    mutant = max(int(row[0][1:]) for row in rows)
    for unit, folder, test in UNITS:
        for kind in ("control", "data"):
            count = lost.count((unit, kind))
            if not count:
                continue
            pool = [(f, n, k) for f, n, k in candidates(folder) if (f, str(n)) not in used]
            same = [f"{f}:{n}" for f, n, k in pool if k == kind]
            picks = shuf(same or [f"{f}:{n}" for f, n, k in pool], count,
                         f"{unit}-{kind}-redraw{mutant}")
            for pick in picks:
                file, number = pick.rsplit(":", 1)
                old = (ROOT / file).read_text().splitlines()[int(number) - 1]
                operator, new = mutate(old)
                drawn = "control" if CONTROL.search(old.split("//")[0]) else "data"
                mutant += 1
                kept.append([f"M{mutant:02d}", unit, file, number, drawn, operator,
                             old.strip(), new.strip(), test])
                print(f"M{mutant:02d} drawn for {unit} ({drawn}): {file}:{number}")
    TABLE.write_text("\n".join([header] + ["\t".join(row) for row in kept]) + "\n")


def main():
    if TABLE.exists():
        if sys.argv[1:] == ["--refresh"]:
            refresh()
            return
        if len(sys.argv) > 2 and sys.argv[1] == "--drop":
            refresh(set(sys.argv[2:]))
            return
        sys.exit("table exists: later draws only add rows "
                 "(draw.py --refresh, or draw.py --drop ID... for rows that do not build)")
    per_unit = [TOTAL // len(UNITS)] * len(UNITS)
    for index in range(TOTAL - sum(per_unit)):
        per_unit[index] += 1
    out = ["id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest"]
    mutant = 0
    for (unit, folder, test), count in zip(UNITS, per_unit):
        rows = candidates(folder)
        control = [f"{f}:{n}" for f, n, k in rows if k == "control"]
        data = [f"{f}:{n}" for f, n, k in rows if k == "data"]
        n_control = (count + 1) // 2 if data else count
        picks = shuf(control, n_control, unit) + \
            shuf(data, count - n_control, unit + "-data")
        for pick in picks:
            file, number = pick.rsplit(":", 1)
            old = (ROOT / file).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(old)
            kind = "control" if pick in control else "data"
            mutant += 1
            out.append("\t".join([f"M{mutant:02d}", unit, file, number, kind,
                                  operator, old.strip(), new.strip(), test]))
    TABLE.write_text("\n".join(out) + "\n")
    print(f"wrote {mutant} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
