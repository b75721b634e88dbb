#!/usr/bin/env python3
"""Prints the allocator's port bits and the cells of the request stages of every input plus the
allocator from gatesyn's cell reports, and fails on a figure over its budget or a report it
cannot read."""

import argparse
import re
import sys
from pathlib import Path

PORT_BITS = re.compile(r"^\s*(\d+)\s+- port bits$")
CELLS = re.compile(r"^\s*(\d+)\s+\d+(?:\.\d+)?\s+cells$")


def read_counts(folder):
    path = Path(folder) / "cells.rpt"
    if not path.is_file():
        sys.exit(f"check_budgets: {path}: missing")
    bits = cells = None
    for line in path.read_text().splitlines():
        match = PORT_BITS.match(line)
        if match and bits is None:
            bits = int(match.group(1))
        match = CELLS.match(line)
        if match and cells is None:
            cells = int(match.group(1))
    if bits is None or cells is None:
        sys.exit(f"check_budgets: {path}: no port bit or cell count")
    return bits, cells


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--alloc", required=True, help="synthesis folder of gd_alloc")
    parser.add_argument("--stage", required=True, help="synthesis folder of gd_voq_req")
    parser.add_argument("--inputs", type=int, required=True)
    parser.add_argument("--port-budget", type=int, required=True)
    parser.add_argument("--cell-budget", type=int, required=True)
    args = parser.parse_args()

    alloc_bits, alloc_cells = read_counts(args.alloc)
    _, stage_cells = read_counts(args.stage)
    total = args.inputs * stage_cells + alloc_cells
    print(f"alloc port bits            {alloc_bits:>10,}  budget {args.port_budget:,}")
    print(f"request stages plus alloc  {total:>10,}  budget {args.cell_budget:,} "
          f"({args.inputs} x {stage_cells:,} + {alloc_cells:,} cells)")
    failed = False
    if alloc_bits > args.port_budget:
        print("check_budgets: alloc port bits over budget")
        failed = True
    if total > args.cell_budget:
        print("check_budgets: cells over budget")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
