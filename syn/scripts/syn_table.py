#!/usr/bin/env python3
# =============================================================================
# syn_table.py : synthesis and timing table from the STA summaries
# =============================================================================
import argparse
import re
import sys
from pathlib import Path

FIELDS = ("cells", "flops", "macros", "area", "failing", "slack", "start", "end", "internal")
INTEGERS = ("cells", "flops", "macros", "failing")
DECIMALS = ("area", "slack")
PAIR = re.compile(r"(\w+)=(\S+)")
STATES = {
    "started": "stopped or still running",
    "synthesis_failed": "synthesis failed",
    "synthesis_timeout": "synthesis stopped at SYN_TIMEOUT",
    "timing_failed": "timing run failed",
    "no_summary": "timing run left no summary",
    "no_constrained_path": "no constrained path",
    "no_unit_instances": "no unit instances",
    "units_missing": "units missing or stale:",
    "unlinked_cells": "cells without a library view:",
}


class ReportError(Exception):
    pass


def parse_pairs(text, where):
    pairs = {}
    for token in text.split():
        match = PAIR.fullmatch(token)
        if not match:
            raise ReportError(f"{where}: cannot parse '{token}'")
        pairs[match.group(1)] = match.group(2)
    return pairs


def number(pairs, key, where):
    try:
        return int(pairs[key]) if key in INTEGERS else float(pairs[key])
    except ValueError as error:
        raise ReportError(f"{where}: {key} is not a number") from error


# -----------------------------------------------------------------------------
# One design
# -----------------------------------------------------------------------------
# A summary holds either the figures of a finished run or one word (started,
# synthesis_failed, ...) that names the state of a run without figures.
def read_design(sta_dir, design):
    summary = sta_dir / f"{design}.sum"
    if not summary.exists():
        return {"design": design, "state": "not run"}
    lines = summary.read_text().splitlines()
    if len(lines) != 1:
        raise ReportError(f"{summary}: expected one line, found {len(lines)}")
    words = lines[0].split(maxsplit=2)
    if len(words) < 3 or words[0] != "SUMMARY" or words[1] != design:
        raise ReportError(f"{summary}: cannot parse '{lines[0]}'")
    rest = words[2]
    if not rest.startswith("cells="):
        state = STATES.get(rest.split("=")[0])
        if state is None:
            raise ReportError(f"{summary}: cannot parse '{lines[0]}'")
        detail = rest.split("=", 1)[1] if "=" in rest else ""
        return {"design": design, "state": f"{state} {detail}".strip()}

    pairs = parse_pairs(rest, summary)
    missing = [key for key in FIELDS if key not in pairs]
    if missing:
        raise ReportError(f"{summary}: missing {', '.join(missing)}")
    row = {"design": design, "state": "finished"}
    for key in INTEGERS + DECIMALS:
        row[key] = number(pairs, key, summary)
    row["internal"] = None if pairs["internal"] == "none" else number(
        {"internal": pairs["internal"]}, "internal", summary)
    row["path"] = f"{pairs['start']} to {pairs['end']}"

    # The full report must hold the sections the summary was taken from
    report = sta_dir / f"{design}.rpt"
    if not report.exists():
        raise ReportError(f"{report}: missing")
    text = report.read_text()
    for section in ("Startpoint:", "\nwns ", "\ntns ", lines[0]):
        if section not in text:
            raise ReportError(f"{report}: no '{section.strip()}' section")
    return row


# -----------------------------------------------------------------------------
# Paths through units at the top
# -----------------------------------------------------------------------------
def read_through(sta_dir, design):
    through = sta_dir / f"{design}.through"
    if not through.exists():
        raise ReportError(f"{through}: missing")
    rows = []
    for line in through.read_text().splitlines():
        words = line.split(maxsplit=2)
        if len(words) < 3 or words[0] != "THROUGH":
            raise ReportError(f"{through}: cannot parse '{line}'")
        if words[2] == "none":
            rows.append((words[1], None, ""))
            continue
        pairs = parse_pairs(words[2], through)
        if sorted(pairs) != ["end", "slack", "start"]:
            raise ReportError(f"{through}: cannot parse '{line}'")
        rows.append((words[1], number(pairs, "slack", through), f"{pairs['start']} to {pairs['end']}"))
    if not rows:
        raise ReportError(f"{through}: empty")
    return rows


def print_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    for line in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sta", required=True, type=Path)
    parser.add_argument("--top")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    try:
        designs = [read_design(args.sta, design) for design in args.designs]
        through = []
        if args.top and next(row for row in designs if row["design"] == args.top)["state"] == "finished":
            through = read_through(args.sta, args.top)
    except (ReportError, StopIteration) as error:
        print(f"syn_table: {error}", file=sys.stderr)
        return 2

    # Design table
    rows = []
    for row in designs:
        if row["state"] != "finished":
            rows.append([row["design"], "", "", "", "", "", "", row["state"]])
            continue
        internal = "none" if row["internal"] is None else f"{row['internal']:.1f}"
        rows.append([row["design"], f"{row['cells']:,}", f"{row['flops']:,}", f"{row['macros']:,}",
                     f"{row['slack']:.1f}", str(row["failing"]), internal, row["path"]])
    print_table(["Design", "Cells", "Flops", "Macros", "Slack", "Failing", "Internal", "Worst path"], rows)

    # Through-path table
    if through:
        print()
        print_table(["Unit instance", "Slack", "Worst path through the unit"],
                    [[name, "none" if slack is None else f"{slack:.1f}", path]
                     for name, slack, path in through])

    clean = all(row["state"] == "finished" and row["slack"] >= 0 and row["failing"] == 0
                for row in designs)
    clean = clean and all(slack is None or slack >= 0 for _, slack, _ in through)
    return 0 if clean else 1


if __name__ == "__main__":
    sys.exit(main())
