#!/usr/bin/env python3
# =============================================================================
# vgm_coverage_report.py : merge coverage data and summarize per unit
# =============================================================================
"""Exits non-zero whenever the coverage cannot be measured. A percentage
below target is reported but is not an error."""
import argparse
import fnmatch
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
COVER_FILE = "rtl/checkers/vgm_cover_points.sv"
TARGET = 90.0

# verilator_coverage writes every point as a BRDA record. Only the decision
# arms are branches, a "block" record is the statement point of its line.
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Blocks of 'exclude PATH[:LINE] ["TEXT"]' followed by a 'reason' line."""
    exclusions = []
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = re.fullmatch(r'exclude\s+(\S+?)(?::(\d+))?(?:\s+"(.*)")?', line)
        if match:
            if current and not current["reason"]:
                fail(f"{current['where']}: exclusion without a reason")
            current = {
                "where": where,
                "pattern": match.group(1),
                "line": int(match.group(2)) if match.group(2) else None,
                "text": match.group(3),
                "reason": "",
                "points": 0,
            }
            if current["line"] is not None and current["text"] is None:
                fail(f"{where}: a line exclusion must quote the text of its line")
            exclusions.append(current)
            continue
        match = re.fullmatch(r"reason\s+(.+)", line)
        if match and current:
            current["reason"] = (current["reason"] + " " + match.group(1)).strip()
            continue
        fail(f"{where}: cannot parse '{line}'")
    if current and not current["reason"]:
        fail(f"{current['where']}: exclusion without a reason")

    # A line exclusion must still point at its text, so that an edit above it
    # cannot move it silently onto other code.
    for item in exclusions:
        if item["line"] is None:
            continue
        source = ROOT / item["pattern"]
        if not source.is_file():
            fail(f"{item['where']}: {item['pattern']} does not exist")
        lines = source.read_text().splitlines()
        if item["line"] > len(lines) or item["text"] not in lines[item["line"] - 1]:
            fail(f"{item['where']}: {item['pattern']}:{item['line']} no longer reads '{item['text']}'")
    return exclusions


def excluded(exclusions, path, line):
    for item in exclusions:
        if not fnmatch.fnmatch(path, item["pattern"]):
            continue
        if item["line"] is None or item["line"] == line:
            return item
    return None


# -----------------------------------------------------------------------------
# lcov records from verilator_coverage
# -----------------------------------------------------------------------------
def read_info(path):
    files = {}
    current = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if line.startswith("TN:") or line.startswith(("BRF:", "BRH:", "LF:", "LH:")):
            continue
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
            continue
        if line == "end_of_record":
            current = None
            continue
        if current is None:
            fail(f"{path}:{number}: record outside a source file: '{line}'")
        match = re.fullmatch(r"DA:(\d+),(\d+)", line)
        if match:
            key = int(match.group(1))
            current["lines"][key] = current["lines"].get(key, 0) + int(match.group(2))
            continue
        match = re.fullmatch(r"BRDA:(\d+),(\d+),([^,]+),(\d+|-)", line)
        if match:
            key = (int(match.group(1)), match.group(2), match.group(3))
            count = 0 if match.group(4) == "-" else int(match.group(4))
            current["branches"][key] = current["branches"].get(key, 0) + count
            continue
        fail(f"{path}:{number}: cannot parse '{line}'")
    return files


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def expected_cover_points():
    text = (ROOT / COVER_FILE).read_text()
    return re.findall(r"^bind\s+(\w+)\s+vgm_cover_points\s+(\w+)", text, re.M)


def read_cover_points(path):
    """Hit counts of the vgm_cover_points instances, summed over hierarchies."""
    counts = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = pattern.match(raw)
        if not match:
            fail(f"{path}:{number}: cannot parse coverage record")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        if fields.get("t") != "user" or fields.get("f") != COVER_FILE:
            continue
        hierarchy = fields.get("h", "")
        instance = next((part for part in hierarchy.split(".") if part.startswith("u_cover_")), None)
        if instance is None:
            fail(f"{path}:{number}: cover point without a u_cover_ instance ({hierarchy})")
        counts[instance] = counts.get(instance, 0) + int(match.group(2))
    return counts


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def column(hit, total):
    share = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
    return f"{hit:>6}/{total:<6} {share}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    exclusions = read_exclusions(pathlib.Path(args.exclusions))

    # Data from every run
    data = []
    for run in args.runs:
        found = sorted((build / "data" / run).glob("*.dat"))
        if not found:
            fail(f"test-{run} wrote no coverage data")
        data += found

    # Merge, never onto the output of an earlier run
    merged = build / "coverage.dat"
    info = build / "coverage.info"
    annotated = build / "annotated"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    shutil.rmtree(annotated, ignore_errors=True)
    if shutil.which("verilator_coverage") is None:
        fail("verilator_coverage not found")
    for arguments, output in ((["--write", str(merged)] + [str(d) for d in data], merged),
                              (["--write-info", str(info)] + [str(d) for d in data], info),
                              (["--annotate", str(annotated), str(merged)], annotated)):
        result = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True)
        if result.returncode != 0 or not output.exists():
            fail(f"verilator_coverage {arguments[0]} failed: {result.stderr.strip()[-400:]}")

    files = read_info(info)

    # A shipped file with procedural code must have been compiled by some run.
    # Packages and files of continuous assignments and instances alone carry
    # no line or branch point.
    shipped = [line.strip() for line in (ROOT / "rtl/vgm_lsr.f").read_text().splitlines() if line.strip()]
    structural = []
    for path in shipped:
        if path in files:
            continue
        if re.search(r"^\s*(always\w*|initial|final)\b", (ROOT / path).read_text(), re.M):
            fail(f"no coverage data for {path}")
        structural.append(path)

    # Per unit, after exclusions
    units = {}
    uncovered = []
    for path, records in sorted(files.items()):
        if not path.startswith("rtl/"):
            continue
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        source = (ROOT / path).read_text().splitlines()
        for line, count in sorted(records["lines"].items()):
            item = excluded(exclusions, path, line)
            if item:
                item["points"] += 1
                continue
            unit[0] += count > 0
            unit[1] += 1
            if count == 0:
                uncovered.append(f"{path}:{line} line      {source[line - 1].strip()}")
        for (line, _, arm), count in sorted(records["branches"].items()):
            if arm == "block":
                continue
            item = excluded(exclusions, path, line)
            if item:
                item["points"] += 1
                continue
            if arm not in BRANCH_ARMS:
                fail(f"{path}:{line}: unknown branch arm '{arm}'")
            unit[2] += count > 0
            unit[3] += 1
            if count == 0:
                uncovered.append(f"{path}:{line} {arm:<9} {source[line - 1].strip()}")
    (build / "uncovered.txt").write_text("".join(entry + "\n" for entry in uncovered))
    units = {name: value for name, value in units.items() if value[1] or value[3]}

    # Cover points
    expected = expected_cover_points()
    if not expected:
        fail(f"no cover point found in {COVER_FILE}")
    counts = read_cover_points(merged)

    # Report
    out = []
    out.append(f"{'unit':<10} {'lines':>13} {'%':>6}   {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches = units[name]
        total = [a + b for a, b in zip(total, units[name])]
        out.append(f"{name:<10} {column(hit_lines, all_lines)}   {column(hit_branches, all_branches)}")
    out.append(f"{'total':<10} {column(total[0], total[1])}   {column(total[2], total[3])}")
    out.append("")
    out.append(f"{'cover point':<28} {'unit':<22} {'hits':>10}")
    missing = []
    for module, instance in expected:
        if instance not in counts:
            missing.append(instance)
            out.append(f"{instance:<28} {module:<22} {'no data':>10}")
        else:
            out.append(f"{instance:<28} {module:<22} {counts[instance]:>10}")
    out.append("")
    out.append("files without line or branch points: " + ", ".join(structural))
    out.append("")
    out.append(f"{'exclusion':<48} {'points':>6}")
    for item in exclusions:
        where = item["pattern"] + (f":{item['line']}" if item["line"] else "")
        out.append(f"{where:<48} {item['points']:>6}")
    out.append(f"points not hit: {len(uncovered)}, listed in {build / 'uncovered.txt'}")
    out.append("")
    for label, hit, all_points in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        gap = TARGET - percent(hit, all_points)
        state = "met" if gap <= 0 else f"missed by {gap:.1f} points"
        out.append(f"{label} target {TARGET:.0f}%: {state}")
    not_hit = [instance for instance, count in counts.items() if count == 0]
    out.append(f"cover points hit: {sum(1 for count in counts.values() if count)} of {len(expected)}"
               + (f" (not hit: {', '.join(sorted(not_hit))})" if not_hit else ""))

    text = "\n".join(out) + "\n"
    (build / "summary.txt").write_text(text)
    print(text, end="")

    if missing:
        fail(f"cover points without data: {', '.join(missing)}")
    unused = [item["where"] for item in exclusions if item["points"] == 0 and item["line"] is not None]
    if unused:
        fail(f"line exclusions that match no coverage point: {', '.join(unused)}")


if __name__ == "__main__":
    main()
