#!/usr/bin/env python3
"""Fails on any layout of make pnr that misses routing, DRC or timing, or whose reports are unread."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = ("max", "min", "recovery", "removal")
NUMBER = r"-?\d+(?:\.\d+)?"


def read_signoff(path):
    """Worst slack per corner and check from the end-format path reports of the final hook:
    setup (max), hold (min), and recovery and removal at the asynchronous pins."""
    slacks = {}
    area = None
    section = None
    for line in path.read_text().splitlines():
        text = line.strip()
        header = re.fullmatch(r"corner (\S+) (max|min|recovery|removal)", text)
        if header:
            section = (header.group(1), header.group(2))
            slacks[section] = None
            continue
        design_area = re.fullmatch(rf"Design area ({NUMBER}) um\^2 ({NUMBER})% utilization\.", text)
        if design_area:
            area = float(design_area.group(1))
            section = None
            continue
        if not text or set(text) <= set("-"):
            continue
        if re.fullmatch(r"(max_delay/setup|min_delay/hold) group \S+", text):
            continue
        if re.fullmatch(r"Required Actual|Endpoint\s+Delay\s+Delay\s+Slack", text):
            continue
        row = re.fullmatch(
            rf"(\S+)(?: \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+\((MET|VIOLATED)\)", text
        )
        if row is None or section is None:
            raise ValueError(f"{path}: unparsed line: {line}")
        slack = float(row.group(4))
        if slacks[section] is None or slack < slacks[section]:
            slacks[section] = slack
    return slacks, area


def count_drc(path):
    """Violations left by the detailed router."""
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            raise ValueError(f"{path}: unparsed line: {line}")
    return count


def count_unrouted(path):
    """Nets of the final DEF with two or more connections and no wire."""
    text = path.read_text()
    nets = re.search(r"^NETS \d+ ;\n(.*?)^END NETS", text, re.M | re.S)
    if nets is None:
        raise ValueError(f"{path}: no NETS section")
    connected = 0
    unrouted = 0
    for net in nets.group(1).split(";")[:-1]:
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net))
        if pins >= 2:
            connected += 1
            if "ROUTED" not in net:
                unrouted += 1
    if connected == 0:
        raise ValueError(f"{path}: no connected nets")
    return unrouted


def count_cells(path):
    """Instances of the final netlist, fill and tap cells left out by the flow."""
    keywords = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "reg"}
    cells = 0
    for line in path.read_text().splitlines():
        word = re.match(r"\s*([A-Za-z_]\w*)\s+\S+\s*\(", line)
        if word and word.group(1) not in keywords:
            cells += 1
    return cells


def check(unit, folder):
    reports = folder / "reports" / "asap7" / unit / "base"
    results = folder / "results" / "asap7" / unit / "base"
    slacks, area = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    unrouted = count_unrouted(results / "6_final.def")
    cells = count_cells(results / "6_final.v")
    misses = []
    for corner in CORNERS:
        for delay in DELAYS:
            slack = slacks.get((corner, delay))
            if slack is None:
                misses.append(f"no {delay} path at {corner}")
            elif slack < 0:
                misses.append(f"{delay} slack {slack} ps at {corner}")
    if area is None:
        misses.append("no design area")
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    figures = " ".join(
        f"{c}_{d}={slacks.get((c, d))}" for c in CORNERS for d in DELAYS
    )
    print(f"{unit}: area={area} cells={cells} drc={drc} unrouted={unrouted} {figures}")
    return misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py PNR_FOLDER UNIT...")
    folder = Path(sys.argv[1])
    failed = False
    for unit in sys.argv[2:]:
        try:
            misses = check(unit, folder / unit)
        except (OSError, ValueError) as error:
            misses = [str(error)]
        for miss in misses:
            print(f"{unit}: FAIL {miss}")
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
