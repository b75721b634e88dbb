#!/usr/bin/env python3
"""Compare the register map in the RTL package, the C header and the register document."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "gd_csr_pkg.sv"
SHARED_PKG = ROOT / "rtl" / "gd_pkg.sv"
HEADER = ROOT / "sw" / "gd_switch_regs.h"
DOC = ROOT / "doc" / "registers.rst"

# Arrays in the RTL package: base parameters (summed) and stride parameters, outermost index first
RTL_ARRAYS = {
    "VL_WEIGHT": (["REG_VL_WEIGHT"], ["VL_WEIGHT_STRIDE"]),
    "STUCK_IN": (["REG_STUCK_IN"], ["STUCK_STRIDE"]),
    "STUCK_OUT": (["REG_STUCK_OUT"], ["STUCK_STRIDE"]),
    "DEP_MASK": (["REG_DEP_MASK"], ["DEP_MASK_CH_STRIDE", "DEP_MASK_WORD_STRIDE"]),
    "CNT_PKTS_IN": (["REG_CNT_TRAFFIC", "CNT_PKTS_IN"],
                    ["CNT_TRAFFIC_PORT_STRIDE", "CNT_TRAFFIC_VL_STRIDE"]),
    "CNT_UNITS_IN": (["REG_CNT_TRAFFIC", "CNT_UNITS_IN"],
                     ["CNT_TRAFFIC_PORT_STRIDE", "CNT_TRAFFIC_VL_STRIDE"]),
    "CNT_PKTS_OUT": (["REG_CNT_TRAFFIC", "CNT_PKTS_OUT"],
                     ["CNT_TRAFFIC_PORT_STRIDE", "CNT_TRAFFIC_VL_STRIDE"]),
    "CNT_UNITS_OUT": (["REG_CNT_TRAFFIC", "CNT_UNITS_OUT"],
                      ["CNT_TRAFFIC_PORT_STRIDE", "CNT_TRAFFIC_VL_STRIDE"]),
    "CNT_CAUSE": (["REG_CNT_CAUSE"], ["CNT_CAUSE_PORT_STRIDE", "CNT_CAUSE_STRIDE"]),
}

# Package parameters that are sizes or values, not map entries
RTL_OTHER = {"MAP_ADDR_W", "ID_VALUE", "VERSION_VALUE", "NUM_IRQS", "CH_WORDS", "CH_WORDS_W"}

# Field groups whose layout belongs to another unit, so the package has no copy of them
TWO_WAY_FIELDS = {"UC_IMAGE"}

errors = []


def fail(message):
    errors.append(message)


def parse_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_rtl():
    params = {}
    text = PKG.read_text()
    for match in re.finditer(r"localparam\s+(?:reg_addr_t|logic\s*\[[^\]]*\]|int\s+unsigned)\s+"
                             r"(\w+)\s*=\s*([^;]+);", text):
        name, value = match.group(1), match.group(2)
        number = parse_number(value)
        if number is None:
            if name not in RTL_OTHER:
                fail(f"RTL: cannot read localparam {name} = {value}")
            continue
        params[name] = number
    if len(re.findall(r"\blocalparam\b", text)) != len(
            re.findall(r"localparam\s+(?:reg_addr_t|logic\s*\[[^\]]*\]|int\s+unsigned)\s+\w+\s*=",
                       text)):
        fail("RTL: a localparam of an unexpected form")

    registers = {}
    used = set(RTL_OTHER)
    for name, (bases, strides) in RTL_ARRAYS.items():
        missing = [p for p in bases + strides if p not in params]
        if missing:
            fail(f"RTL: array {name} needs {missing}")
            continue
        registers[name] = (sum(params[p] for p in bases), tuple(params[p] for p in strides))
        used.update(bases + strides)
    for name, value in params.items():
        if name.startswith("REG_") and name not in used:
            registers[name[4:]] = (value, ())
            used.add(name)

    fields = {}
    for name, value in params.items():
        if name.endswith("_LSB"):
            stem = name[:-4]
            width = params.get(stem + "_WIDTH")
            if width is None:
                fail(f"RTL: {name} has no width")
                continue
            fields[stem] = (value, width)
            used.update({name, stem + "_WIDTH"})
    for name in params:
        if name not in used:
            fail(f"RTL: localparam {name} is neither a register, an array stride nor a field")
    return registers, fields, params


def read_shared_pkg():
    text = SHARED_PKG.read_text()
    causes = {m.group(1): int(m.group(2))
              for m in re.finditer(r"\bCAUSE_(\w+)\s*=\s*(\d+)", text)}
    tables = {m.group(1): int(m.group(2))
              for m in re.finditer(r"\bTBL_(\w+)\s*=\s*2'd(\d+)", text)}
    tables.pop("RSVD", None)
    match = re.search(r"NUM_CAUSES\s*=\s*(\d+)", text)
    if not causes or not tables or not match:
        fail("RTL: cannot read the cause or table enums of the shared package")
    elif int(match.group(1)) != len(causes):
        fail("RTL: NUM_CAUSES differs from the number of causes")
    return causes, tables


def read_header():
    registers, fields, causes, tables, values = {}, {}, {}, {}, {}
    shifts, masks = {}, {}
    for number, line in enumerate(HEADER.read_text().splitlines(), 1):
        if not line.startswith("#define"):
            continue
        if re.fullmatch(r"#define GD_SWITCH_REGS_H", line):
            continue
        match = re.fullmatch(r"#define GD_(\w+)_OFFSET 0x([0-9A-F]{4})u", line)
        if match:
            registers[match.group(1)] = (int(match.group(2), 16), ())
            continue
        match = re.fullmatch(r"#define GD_(\w+)_OFFSET\(([a-z, ]+)\) \(0x([0-9A-F]{4})u((?: \+ "
                             r"\d+u \* \([a-z]\))+)\)", line)
        if match:
            arguments = [a.strip() for a in match.group(2).split(",")]
            terms = re.findall(r"(\d+)u \* \(([a-z])\)", match.group(4))
            if [t[1] for t in terms] != arguments:
                fail(f"header line {number}: stride terms do not follow the arguments")
            registers[match.group(1)] = (int(match.group(3), 16),
                                         tuple(int(t[0]) for t in terms))
            continue
        match = re.fullmatch(r"#define GD_(\w+)_SHIFT (\d+)u", line)
        if match:
            shifts[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"#define GD_(\w+)_MASK 0x([0-9A-F]{8})u", line)
        if match:
            masks[match.group(1)] = int(match.group(2), 16)
            continue
        match = re.fullmatch(r"#define GD_CAUSE_(\w+) (\d+)u", line)
        if match:
            causes[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"#define GD_TBL_(UC|MC|SL2VL) (\d+)u", line)
        if match:
            tables[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"#define GD_(ID|VERSION)_VALUE 0x([0-9A-F]{8})u", line)
        if match:
            values[match.group(1)] = int(match.group(2), 16)
            continue
        fail(f"header line {number}: not understood: {line}")
    for stem in sorted(set(shifts) | set(masks)):
        if stem not in shifts or stem not in masks:
            fail(f"header: {stem} needs both a shift and a mask")
            continue
        shift, mask = shifts[stem], masks[stem]
        width = bin(mask).count("1")
        if mask != ((1 << width) - 1) << shift:
            fail(f"header: mask of {stem} does not start at its shift or has a gap")
        fields[stem] = (shift, width)
    return registers, fields, causes, tables, values


def read_tables():
    """Return {title: [rows]} for every '.. table::' simple table and list-table in the document."""
    lines = DOC.read_text().splitlines()
    tables = {}
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. (?:list-)?table:: (.+)", lines[index])
        if not match:
            index += 1
            continue
        title = match.group(1).strip()
        index += 1
        while index < len(lines) and (not lines[index].strip() or
                                      lines[index].strip().startswith(":")):
            index += 1
        if lines[index].startswith("   ="):
            rows, index = read_simple_table(lines, index, title)
            tables[title] = rows
        else:
            tables[title] = None
    return tables


def read_simple_table(lines, index, title):
    border = lines[index][3:]
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", border)]
    borders_seen = 0
    rows = []
    while index < len(lines):
        line = lines[index][3:] if lines[index].startswith("   ") else None
        index += 1
        if line is None:
            fail(f"document: table '{title}' ends without its closing border")
            break
        if re.fullmatch(r"[= ]+", line):
            borders_seen += 1
            if borders_seen == 3:
                break
            continue
        if borders_seen < 2:
            continue
        cells = []
        for number, (start, end) in enumerate(spans):
            stop = spans[number + 1][0] if number + 1 < len(spans) else len(line)
            cells.append(line[start:stop].strip())
        if cells[0] == "" and rows:
            rows[-1] = [f"{a} {b}".strip() for a, b in zip(rows[-1], cells)]
        else:
            rows.append(cells)
    return rows, index


def read_doc():
    tables = read_tables()
    registers, fields, causes, values = {}, {}, {}, {}

    summary = tables.get("Register summary")
    if not summary:
        fail("document: no register summary table")
        summary = []
    for offset, name, _access, reset, _description in summary:
        match = re.fullmatch(r"(\w+)(?:\(([a-z, ]+)\))?", name)
        if not match:
            fail(f"document: register name not understood: {name}")
            continue
        arguments = [a.strip() for a in match.group(2).split(",")] if match.group(2) else []
        parts = [p.strip() for p in offset.split("+")]
        if not re.fullmatch(r"0x[0-9A-F]{4}", parts[0]):
            fail(f"document: offset of {name} not understood: {offset}")
            continue
        strides = []
        for part in parts[1:]:
            term = re.fullmatch(r"(\d+)\*([a-z])", part.replace(" ", ""))
            if not term:
                fail(f"document: offset term of {name} not understood: {part}")
                continue
            strides.append((int(term.group(1)), term.group(2)))
        if [s[1] for s in strides] != arguments:
            fail(f"document: offset terms of {name} do not follow its indices")
        registers[match.group(1)] = (int(parts[0], 16), tuple(s[0] for s in strides))
        if match.group(1) in ("ID", "VERSION"):
            values[match.group(1)] = int(reset, 16)

    for title, rows in tables.items():
        match = re.fullmatch(r"(.+) fields", title)
        if not match:
            continue
        prefix = match.group(1).strip().upper().replace(" ", "_")
        for row in rows or []:
            bits = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", row[0])
            if not bits:
                fail(f"document: bits of {prefix}.{row[1]} not understood: {row[0]}")
                continue
            high = int(bits.group(1))
            low = int(bits.group(2)) if bits.group(2) else high
            fields[f"{prefix}_{row[1]}"] = (low, high - low + 1)

    for row in tables.get("Cause index") or []:
        causes[row[1]] = int(row[0])
    if not causes:
        fail("document: no cause index table")
    return registers, fields, causes, values


def compare(kind, sources):
    names = set()
    for content in sources.values():
        names |= set(content)
    for name in sorted(names):
        seen = {source: content.get(name) for source, content in sources.items()}
        if len(set(seen.values())) != 1:
            details = ", ".join(f"{source} {value}" for source, value in seen.items())
            fail(f"{kind} {name}: {details}")
    return len(names)


def main():
    rtl_registers, rtl_fields, rtl_params = read_rtl()
    rtl_causes, rtl_tables = read_shared_pkg()
    h_registers, h_fields, h_causes, h_tables, h_values = read_header()
    d_registers, d_fields, d_causes, d_values = read_doc()

    register_count = compare("register", {"RTL": rtl_registers, "header": h_registers,
                                          "document": d_registers})

    rtl_prefixed = {}
    for name, value in rtl_fields.items():
        rtl_prefixed[name] = value
    three_way = {k: v for k, v in d_fields.items()
                 if not any(k.startswith(p + "_") for p in TWO_WAY_FIELDS)}
    header_three = {k: v for k, v in h_fields.items()
                    if not any(k.startswith(p + "_") for p in TWO_WAY_FIELDS)}
    field_count = compare("field", {"RTL": rtl_prefixed, "header": header_three,
                                    "document": three_way})
    two_way_doc = {k: v for k, v in d_fields.items() if k not in three_way}
    two_way_header = {k: v for k, v in h_fields.items() if k not in header_three}
    field_count += compare("field", {"header": two_way_header, "document": two_way_doc})

    cause_count = compare("cause", {"RTL": rtl_causes, "header": h_causes, "document": d_causes})
    compare("table select", {"RTL": rtl_tables, "header": h_tables})
    compare("value", {"RTL": {"ID": rtl_params.get("ID_VALUE"),
                              "VERSION": rtl_params.get("VERSION_VALUE")},
                      "header": h_values, "document": d_values})

    if register_count == 0 or field_count == 0 or cause_count == 0:
        fail("nothing was compared")
    if errors:
        for message in errors:
            print(f"check_regs: {message}")
        print(f"check_regs: FAILED, {len(errors)} differences")
        return 1
    print(f"check_regs: {register_count} registers, {field_count} fields and {cause_count} causes "
          f"agree; {', '.join(sorted(TWO_WAY_FIELDS))} compared between header and document only")
    print("check_regs: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
