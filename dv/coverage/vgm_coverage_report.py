#!/usr/bin/env python3
# =============================================================================
# vgm_coverage_report.py : exclusions, unit figures and cover points
# =============================================================================
import fnmatch
import pathlib
import re
import sys
import textwrap

ROOT = pathlib.Path(__file__).resolve().parents[2]
COVER_FILE = "rtl/checkers/vgm_cover_points.sv"
FILE_LIST = "rtl/vgm_lsr.f"
TARGET = 90.0

# verilator_coverage writes the statement point of a line as a BRDA record of
# arm "block" as well, so only the decision arms below are counted as branches.
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        exclude = re.fullmatch(r'exclude\s+([^\s:"]+)(?::(\d+)\s+"(.+)")?', line)
        reason = re.fullmatch(r"reason\s+(.+)", line)
        if exclude:
            exclusions.append({"where": f"{path.name}:{number}", "pattern": exclude[1],
                               "line": int(exclude[2]) if exclude[2] else None,
                               "text": exclude[3], "reason": "", "points": 0})
        elif reason and exclusions:
            exclusions[-1]["reason"] += reason[1] + " "
        else:
            fail(f"{path.name}:{number}: cannot parse '{line}'")

    # A line exclusion must still read its quoted text, so that an edit above
    # it cannot move it onto other code.
    for item in exclusions:
        if not item["reason"]:
            fail(f"{item['where']}: exclusion without a reason")
        if item["line"] is None:
            continue
        source = ROOT / item["pattern"]
        lines = source.read_text().splitlines() if source.is_file() else []
        if item["line"] > len(lines) or item["text"] not in lines[item["line"] - 1]:
            fail(f"{item['where']}: {item['pattern']}:{item['line']} no longer reads '{item['text']}'")
    return exclusions


def excluded(exclusions, path, line):
    for item in exclusions:
        if fnmatch.fnmatch(path, item["pattern"]) and item["line"] in (None, line):
            item["points"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Merged lcov tracefile
# -----------------------------------------------------------------------------
def read_info(path):
    files = {}
    records = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line_point = re.fullmatch(r"DA:(\d+),(\d+)", line)
        branch_point = re.fullmatch(r"BRDA:(\d+),(\d+),(\w+),(\d+|-)", line)
        if line.startswith("SF:"):
            records = files.setdefault(line[3:], {"lines": {}, "branches": {}})
        elif line == "end_of_record":
            records = None
        elif line_point and records is not None:
            key = int(line_point[1])
            records["lines"][key] = records["lines"].get(key, 0) + int(line_point[2])
        elif branch_point and records is not None:
            key = (int(branch_point[1]), branch_point[2], branch_point[3])
            count = 0 if branch_point[4] == "-" else int(branch_point[4])
            records["branches"][key] = records["branches"].get(key, 0) + count
        elif not re.fullmatch(r"(TN|BRF|BRH|LF|LH):.*", line):
            fail(f"{path.name}:{number}: cannot parse '{line}'")
    return files


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def read_cover_points(path):
    counts = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        record = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not record:
            fail(f"{path.name}:{number}: cannot parse coverage record")
        fields = dict(part.split("\x02", 1) for part in record[1].split("\x01") if "\x02" in part)
        if fields.get("t") != "user" or fields.get("f") != COVER_FILE:
            continue

        # The same instance runs under several tops, so hits are summed by name
        instance = next((part for part in fields.get("h", "").split(".") if part.startswith("u_cover_")), None)
        if instance is None:
            fail(f"{path.name}:{number}: cover point outside a u_cover_ instance")
        counts[instance] = counts.get(instance, 0) + int(record[2])
    return counts


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def column(hit, total):
    share = f"{100.0 * hit / total:6.1f}" if total else f"{'-':>6}"
    return f"{hit:>6}/{total:<6} {share}"


def main():
    if len(sys.argv) != 3:
        fail("usage: vgm_coverage_report.py BUILD_DIR EXCLUSIONS")
    build = pathlib.Path(sys.argv[1])
    exclusions = read_exclusions(pathlib.Path(sys.argv[2]))
    for name in ("coverage.info", "coverage.dat"):
        if not (build / name).is_file():
            fail(f"{build / name} not found")
    files = read_info(build / "coverage.info")

    # A shipped file with procedural code must have been compiled by some run
    structural = []
    for path in (ROOT / FILE_LIST).read_text().split():
        if path in files:
            continue
        if re.search(r"^\s*(always\w*|initial|final)\b", (ROOT / path).read_text(), re.M):
            fail(f"no coverage data for {path}")
        structural.append(path)

    # Hit and total lines and branches per RTL folder
    units = {}
    for path, records in sorted(files.items()):
        if not path.startswith("rtl/"):
            continue
        parts = pathlib.PurePosixPath(path).parts
        unit = units.setdefault(parts[1] if len(parts) > 2 else "top", [0, 0, 0, 0])
        for line, count in records["lines"].items():
            if not excluded(exclusions, path, line):
                unit[0] += count > 0
                unit[1] += 1
        for (line, _, arm), count in records["branches"].items():
            if arm == "block" or excluded(exclusions, path, line):
                continue
            if arm not in BRANCH_ARMS:
                fail(f"{path}:{line}: unknown branch arm '{arm}'")
            unit[2] += count > 0
            unit[3] += 1
    units = {name: value for name, value in units.items() if value[1] or value[3]}

    expected = re.findall(r"^bind\s+(\w+)\s+vgm_cover_points\s+(\w+)", (ROOT / COVER_FILE).read_text(), re.M)
    if not expected:
        fail(f"no cover point found in {COVER_FILE}")
    counts = read_cover_points(build / "coverage.dat")

    out = [f"{'unit':<10} {'lines':>13} {'%':>6}   {'branches':>13} {'%':>6}"]
    total = [0, 0, 0, 0]
    for name, value in sorted(units.items()):
        total = [a + b for a, b in zip(total, value)]
        out.append(f"{name:<10} {column(value[0], value[1])}   {column(value[2], value[3])}")
    out.append(f"{'total':<10} {column(total[0], total[1])}   {column(total[2], total[3])}")
    for label, hit, points in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        gap = TARGET - (100.0 * hit / points if points else 0.0)
        out.append(f"{label} target {TARGET:.0f}%: " + ("met" if gap <= 0 else f"missed by {gap:.1f} points"))

    out += ["", f"{'cover point':<28} {'unit':<22} {'hits':>10}"]
    for module, instance in expected:
        out.append(f"{instance:<28} {module:<22} {counts.get(instance, 'no data'):>10}")

    out += ["", f"{'exclusion':<48} {'points':>6}  reason"]
    for item in exclusions:
        where = item["pattern"] + (f":{item['line']}" if item["line"] else "")
        reason = textwrap.wrap(item["reason"], 72) or [""]
        out.append(f"{where:<48} {item['points']:>6}  {reason[0]}")
        out += [f"{'':<57}{part}" for part in reason[1:]]
    out += ["", "files without line or branch points: " + ", ".join(structural)]

    text = "\n".join(out) + "\n"
    (build / "summary.txt").write_text(text)
    print(text, end="")

    # Failures, after the tables so that they can be read
    for label, hit, points in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if not points or 100.0 * hit / points < TARGET:
            fail(f"{label} coverage below the {TARGET:.0f}% target")
    not_hit = [instance for _, instance in expected if not counts.get(instance)]
    if not_hit:
        fail(f"cover points not hit: {', '.join(not_hit)}")
    unused = [item["where"] for item in exclusions if item["line"] is not None and not item["points"]]
    if unused:
        fail(f"line exclusions that match no coverage point: {', '.join(unused)}")


if __name__ == "__main__":
    main()
