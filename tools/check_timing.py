#!/usr/bin/env python3
"""Reads the timing reports of gatesyn runs and fails on negative setup slack of the first run,
or on any report that is missing, incomplete or holds a line it does not know."""

import re
import sys
from pathlib import Path

NUM = r"-?\d+(?:\.\d+)?"

WNS_LINES = {
    "worst slack": re.compile(rf"^worst slack ({NUM})$"),
    "wns": re.compile(rf"^wns ({NUM})$"),
    "tns": re.compile(rf"^tns ({NUM})$"),
}

ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUM})$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (?:rising|falling) edge of \S+$")
SLACK = re.compile(rf"^\s+({NUM})\s+slack \((?:met|violated)\)$")
PATH_LINES = [
    re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"),
    re.compile(rf"^\s+{NUM}\s+{NUM}\s+input delay and latency$"),
    re.compile(rf"^\s+{NUM}\s+{NUM}\s+clock latency$"),
    re.compile(rf"^\s+{NUM}\s+{NUM}\s+[\^v]\s+\d+\s+{NUM}\s+{NUM}\s+\S.*$"),
    re.compile(rf"^\s+{NUM}\s+arrival at \S.*$"),
    re.compile(rf"^\s+{NUM}\s+required$"),
]


class ReportError(Exception):
    pass


def read_wns(folder):
    path = folder / "wns.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for name, pattern in WNS_LINES.items():
            match = pattern.match(line)
            if match:
                if name in values:
                    raise ReportError(f"{path}:{number}: second '{name}' line")
                values[name] = float(match.group(1))
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    for name in WNS_LINES:
        if name not in values:
            raise ReportError(f"{path}: no '{name}' line")
    return values


def read_worst_path(folder):
    """Checks every line of timing.rpt and returns the first path's endpoints and slack."""
    path = folder / "timing.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    paths = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if match:
            if current is not None:
                raise ReportError(f"{where}: path without a slack line")
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None}
            continue
        if current is None:
            raise ReportError(f"{where}: line outside a path: {line!r}")
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = SLACK.match(line)
        if match:
            if current["start"] is None:
                raise ReportError(f"{where}: path without a startpoint")
            if abs(float(match.group(1)) - current["slack"]) > 0.1:
                raise ReportError(f"{where}: slack differs from its endpoint line")
            paths.append(current)
            current = None
            continue
        if not any(pattern.match(line) for pattern in PATH_LINES):
            raise ReportError(f"{where}: unparsed line: {line!r}")
    if current is not None:
        raise ReportError(f"{path}: last path has no slack line")
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return paths[0]


def main(folders):
    if not folders:
        print("usage: check_timing.py SWITCH_DIR [UNIT_DIR ...]", file=sys.stderr)
        return 2
    failed = False
    print(f"{'run':<16} {'worst slack':>12} {'tns':>12}  worst path")
    for index, name in enumerate(folders):
        folder = Path(name)
        try:
            wns = read_wns(folder)
            worst = read_worst_path(folder)
        except ReportError as error:
            print(f"check_timing: {error}", file=sys.stderr)
            failed = True
            continue
        if abs(worst["slack"] - wns["worst slack"]) > 0.1:
            print(f"check_timing: {folder}: worst path and wns.rpt disagree", file=sys.stderr)
            failed = True
        print(f"{folder.name:<16} {wns['worst slack']:>12.1f} {wns['tns']:>12.1f}  "
              f"{worst['start']} -> {worst['end']}")
        if index == 0 and wns["worst slack"] < 0:
            print(f"check_timing: {folder}: negative setup slack", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
