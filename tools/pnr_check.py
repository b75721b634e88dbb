#!/usr/bin/env python3
"""Fails on any layout of make pnr that misses routing, DRC, timing, constraints or equivalence, or
whose reports are unread."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = ("max", "min", "recovery", "removal")
NUMBER = r"-?\d+(?:\.\d+)?"

# Core clock of the specification, 360 MHz
CLOCK_PERIOD = 2778.0

DELAY_FLAGS = {"-min", "-max", "-rise", "-fall", "-add_delay", "-network_latency_included"}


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


def read_pins(path):
    """Signal pins of the final DEF by name."""
    text = path.read_text()
    pins = re.search(r"^PINS \d+ ;\n(.*?)^END PINS", text, re.M | re.S)
    if pins is None:
        raise ValueError(f"{path}: no PINS section")
    names = set()
    for pin in pins.group(1).split(";")[:-1]:
        name = re.match(r"\s*-\s+(\S+)\s", pin)
        if name is None:
            raise ValueError(f"{path}: unparsed pin: {pin.strip()}")
        use = re.search(r"\+ USE (\S+)", pin)
        if use is None or use.group(1) == "SIGNAL":
            names.add(name.group(1))
    if not names:
        raise ValueError(f"{path}: no signal pins")
    return names


def read_constraints(path):
    """Clock periods, and the minimum and maximum delays set on each port, from the routed SDC.
    A delay line without -min or -max sets both, and one without -rise or -fall both edges."""
    periods = {}
    clock_ports = set()
    delays = {}
    for line in path.read_text().splitlines():
        if line.startswith("create_clock"):
            clock = re.fullmatch(
                rf"create_clock -name (\S+) -period ({NUMBER})(?: -waveform \{{[^}}]*\}})?"
                r"(?: \[get_ports \{([^}]*)\}\])?",
                line,
            )
            if clock is None:
                raise ValueError(f"{path}: unparsed line: {line}")
            periods[clock.group(1)] = float(clock.group(2))
            clock_ports.update((clock.group(3) or "").split())
            continue
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        delay = re.fullmatch(
            rf"set_(input|output)_delay {NUMBER} -clock \[get_clocks \{{\S+\}}\]((?: -\S+)*)"
            r"(?: -reference_pin \[get_pins \{[^}]*\}\])? \[get_ports \{([^}]*)\}\]",
            line,
        )
        if delay is None:
            raise ValueError(f"{path}: unparsed line: {line}")
        flags = delay.group(2).split()
        if set(flags) - DELAY_FLAGS:
            raise ValueError(f"{path}: unparsed line: {line}")
        limits = [f for f in ("min", "max") if f"-{f}" in flags] or ["min", "max"]
        edges = [f for f in ("rise", "fall") if f"-{f}" in flags] or ["rise", "fall"]
        for port in delay.group(3).split():
            for limit in limits:
                for edge in edges:
                    delays.setdefault(port, set()).add((delay.group(1), limit, edge))
    return periods, clock_ports, delays


def unconstrained_ports(pins, clock_ports, delays):
    """Ports, the clock's aside, without a minimum and a maximum delay on both edges."""
    missing = []
    for pin in sorted(pins - clock_ports):
        kinds = delays.get(pin, set())
        directions = {direction for direction, _, _ in kinds}
        if len(directions) != 1 or len(kinds) != 4:
            missing.append(pin)
    return missing


def read_exit(path):
    """Exit code that make pnr kept for a step of the unit."""
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ValueError(f"{path}: unparsed exit code: {text}")
    return int(text)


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
    misses = []
    layout = read_exit(folder / "layout.exit")
    if layout != 0:
        return [f"layout exit code {layout}"]
    reports = folder / "reports" / "asap7" / unit / "base"
    results = folder / "results" / "asap7" / unit / "base"
    slacks, area = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    unrouted = count_unrouted(results / "6_final.def")
    cells = count_cells(results / "6_final.v")
    periods, clock_ports, delays = read_constraints(results / "6_final.sdc")
    unconstrained = unconstrained_ports(read_pins(results / "6_final.def"), clock_ports, delays)
    equivalence = read_exit(folder / "equiv.exit")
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
    if not periods:
        misses.append("no clock")
    for clock, period in periods.items():
        if period > CLOCK_PERIOD:
            misses.append(f"clock {clock} period {period} ps over {CLOCK_PERIOD} ps")
    if unconstrained:
        first = unconstrained[0]
        misses.append(f"{len(unconstrained)} ports without both delays, first {first}")
    if equivalence != 0:
        misses.append(f"equivalence exit code {equivalence}")
    figures = " ".join(
        f"{c}_{d}={slacks.get((c, d))}" for c in CORNERS for d in DELAYS
    )
    print(
        f"{unit}: area={area} cells={cells} drc={drc} unrouted={unrouted} "
        f"unconstrained={len(unconstrained)} equivalence={equivalence} {figures}"
    )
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
