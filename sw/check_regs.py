#!/usr/bin/env python3
# =============================================================================
# check_regs.py : register header and package against the register map
# =============================================================================
"""Checks sw/hrm_regs.h and rtl/pkg/hrm_pkg.sv against the interface
specification's register map, then compiles the header once.

Usage: check_regs.py [OUTPUT_DIR]. Exits 1 on any mismatch or unparsed line.
"""

import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "hrm_regs.h"
PACKAGE = ROOT / "rtl" / "pkg" / "hrm_pkg.sv"

# -----------------------------------------------------------------------------
# Header names of the specification's fields
# -----------------------------------------------------------------------------

# A field is REG.name when a table of the specification lists it, and
# REG[msb:lsb] when only the description in the map gives its bits. Every
# macro base below needs BASE_MASK (or BASE alone for one bit), and may add
# BASE_SHIFT.
TIME_REGS = ["REG_ACK_DELAY", "REG_OOS_IVL", "REG_NACK_IVL", "REG_RNR_MIN", "REG_RTO_MIN",
             "REG_RTO_MAX", "REG_TLP", "REG_REORDER", "REG_TXN_TIMEOUT", "REG_TGT_TIMEOUT"]

HEADER_FIELDS = {
    "HRM_BUILD_CONN_LOG2":        ["REG_BUILD.conn_log2"],
    "HRM_BUILD_POOL_LOG2":        ["REG_BUILD.pool_log2"],
    "HRM_BUILD_DWIN_LOG2":        ["REG_BUILD.data_win_log2"],
    "HRM_BUILD_RWIN_LOG2":        ["REG_BUILD.req_win_log2"],
    "HRM_BUILD_DATA_W":           ["REG_BUILD.data_w"],
    "HRM_BUILD_MTU":              ["REG_BUILD.mtu"],
    "HRM_CTRL_ENABLE":            ["REG_CTRL[0]"],
    "HRM_STATUS_INIT_BUSY":       ["REG_STATUS.init_busy"],
    "HRM_STATUS_TX_INIT_DONE":    ["REG_STATUS.tx_init_done"],
    "HRM_STATUS_RX_INIT_DONE":    ["REG_STATUS.rx_init_done"],
    "HRM_STATUS_TMR_INIT_DONE":   ["REG_STATUS.tmr_init_done"],
    "HRM_STATUS_RUE_INIT_DONE":   ["REG_STATUS.rue_init_done"],
    "HRM_STATUS_FREE":            ["REG_STATUS.free"],
    "HRM_IRQ_EVT":                ["REG_IRQ_STATUS.event"],
    "HRM_IRQ_OVERFLOW":           ["REG_IRQ_STATUS.overflow"],
    "HRM_IRQ_CMD":                ["REG_IRQ_STATUS.command"],
    "HRM_IRQ":                    ["REG_IRQ_ENABLE[2:0]"],
    "HRM_TIMER_TICK_SHIFT":       ["REG_TIMER[4:0]"],
    "HRM_ACK_THR":                ["REG_ACK_THR[7:0]"],
    "HRM_TIME":                   [reg + "[31:0]" for reg in TIME_REGS],
    "HRM_RETRY_LIMIT":            ["REG_RETRY_LIMIT[7:0]"],
    "HRM_RESERVE":                ["REG_RESERVE[12:0]"],
    "HRM_PULL_CAP":               ["REG_PULL_CAP[12:0]"],
    "HRM_RUE_FABRIC":             ["REG_RUE_FABRIC[31:0]"],
    "HRM_RUE_HOST":               ["REG_RUE_HOST[31:0]"],
    "HRM_RUE_AI":                 ["REG_RUE_AI[15:0]"],
    "HRM_RUE_BETA":               ["REG_RUE_BETA[15:0]"],
    "HRM_RUE_MD_MAX":             ["REG_RUE_MD_MAX[15:0]"],
    "HRM_RUE_CWND":               ["REG_RUE_CWND_MIN[21:0]", "REG_RUE_CWND_MAX[21:0]"],
    "HRM_RUE_REPATH":             ["REG_RUE_REPATH[7:0]"],
    "HRM_ARG0_CONN":              ["REG_CMD_ARG0.conn"],
    "HRM_ARG0_GEN":               ["REG_CMD_ARG0.gen"],
    "HRM_ARG0_ORDERED":           ["REG_CMD_ARG0.ordered"],
    "HRM_ARG0_UNSYNC":            ["REG_CMD_ARG0.unsync"],
    "HRM_ARG1_REMOTE_INDEX":      ["REG_CMD_ARG1.remote index"],
    "HRM_ARG1_REMOTE_GEN":        ["REG_CMD_ARG1.remote gen"],
    "HRM_ARG2_FLOW_LABEL":        ["REG_CMD_ARG2.flow_label"],
    "HRM_ARG2_WEIGHT":            ["REG_CMD_ARG2.weight"],
    "HRM_ARG3_DATA_WIN":          ["REG_CMD_ARG3.data_win"],
    "HRM_ARG3_REQ_WIN":           ["REG_CMD_ARG3.req_win"],
    "HRM_ARG_SEQ":                ["REG_CMD_ARG4.transmit", "REG_CMD_ARG5.transmit",
                                   "REG_CMD_ARG6.transmit", "REG_CMD_ARG7.receive",
                                   "REG_CMD_ARG8.receive", "REG_CMD_ARG9.receive",
                                   "REG_CMD_ARG10.tx_pdata_psn", "REG_CMD_ARG11.rx_pdata_psn"],
    "HRM_CMD_OP":                 ["REG_CMD[1:0]"],
    "HRM_CMD_STATUS_BUSY":        ["REG_CMD_STATUS.busy"],
    "HRM_CMD_STATUS_DONE":        ["REG_CMD_STATUS.done"],
    "HRM_CMD_STATUS_ERROR":       ["REG_CMD_STATUS.error"],
    "HRM_CMD_STATUS_CODE":        ["REG_CMD_STATUS.reason"],
    "HRM_CMD_STATUS_OP":          ["REG_CMD_STATUS.op"],
    "HRM_QUERY0_TX_STATE":        ["REG_QUERY0.tx_state"],
    "HRM_QUERY0_RX_STATE":        ["REG_QUERY0.rx_state"],
    "HRM_QUERY0_ORDERED":         ["REG_QUERY0.ordered"],
    "HRM_QUERY0_RX_IDLE":         ["REG_QUERY0.rx_idle"],
    "HRM_QUERY0_TX_IDLE":         ["REG_QUERY0.tx_idle"],
    "HRM_QUERY0_SCHED":           ["REG_QUERY0.sched"],
    "HRM_QUERY0_TX_GEN":          ["REG_QUERY0.tx_gen"],
    "HRM_QUERY0_RX_GEN":          ["REG_QUERY0.rx_gen"],
    "HRM_QUERY1_RX_RSN":          ["REG_QUERY1[23:0]"],
    "HRM_QUERY2_RX_REQ_BASE":     ["REG_QUERY2[23:0]"],
    "HRM_QUERY3_RX_DATA_BASE":    ["REG_QUERY3[23:0]"],
    "HRM_QUERY4_RX_PDATA_BASE":   ["REG_QUERY4[23:0]"],
    "HRM_EVT_COUNT":              ["REG_EVT_COUNT[6:0]"],
    "HRM_EVT_COUNT_OVERFLOW":     ["REG_EVT_COUNT[31]"],
    "HRM_EVT_INFO":               ["REG_EVT_DATA.info"],
    "HRM_EVT_CONN":               ["REG_EVT_DATA.conn"],
    "HRM_EVT_KIND":               ["REG_EVT_DATA.kind"],
    "HRM_EVT_HOST_DESC":          ["EVT_HOST_READ.info[11:0]"],
    "HRM_EVT_HOST_KIND":          ["EVT_HOST_READ.info[13:12]"],
    "HRM_EVT_GEN":                ["EVT_STALE_GEN.info[7:0]"],
    "HRM_EVT_CMD_OP":             ["EVT_CMD_ERR.info[1:0]"],
    "HRM_EVT_CMD_CODE":           ["EVT_CMD_ERR.info[5:2]"],
    "HRM_RES_TIMER_ARMED":        ["REG_RES_TIMER[15:0]"],
    "HRM_RES_RNR_USED":           ["REG_RES_RNR[15:0]"],
    "HRM_RES_TGT_SLOTS":          ["REG_RES_TGT[7:0]"],
    "HRM_RES_TGT_CIE":            ["REG_RES_TGT[15:8]"],
    "HRM_RES_TGT_CREDITS":        ["REG_RES_TGT[23:16]"],
    "HRM_RES_BUF_BEATS":          ["REG_RES_TGT_BUF[10:0]", "REG_RES_PD_BUF[10:0]"],
    "HRM_RES_BUF_PKTS":           ["REG_RES_TGT_BUF[21:16]", "REG_RES_PD_BUF[21:16]"],
}

# Code lists given inside a field description, with the header prefix of
# each and, where the header abbreviates, its names
INLINE_CODES = {
    "REG_BUILD.data_w":      ("HRM_BUILD_DATA_W_", None),
    "REG_QUERY0.sched":      ("HRM_SCHED_", None),
    "REG_CMD_STATUS.reason": ("HRM_CMD_ERR_", {"none": "NONE", "init busy": "INIT",
                                               "command busy": "BUSY", "wrong state": "STATE",
                                               "argument out of range": "ARG"}),
}

# Package enums, the specification's code table and the field they fill
PACKAGE_ENUMS = {
    "conn_state_e":  ("states",   "",     ["REG_QUERY0.tx_state", "REG_QUERY0.rx_state"]),
    "conn_cmd_e":    ("commands", "",     ["REG_CMD[1:0]", "REG_CMD_STATUS.op"]),
    "err_evt_e":     ("events",   "",     ["REG_EVT_DATA.kind"]),
    "sched_state_e": ("sched",    "SCH_", ["REG_QUERY0.sched"]),
    "stat_e":        ("stats",    "",     []),
}

# Access types and symbolic reset values of the map
ACCESS = {"RO", "RW", "WO", "RO, W1C", "RO, pop"}
RESET_WORDS = {"build", "see 12.3", "see 12.8", "POOL/8", "POOL/2", "none"}

problems = []
parse_failures = 0


def fail(text):
    problems.append(text)


def parse_fail(path, line, text):
    global parse_failures
    parse_failures += 1
    problems.append(f"{path.name}:{line}: {text}")


def number(text):
    text = text.replace(",", "")
    if re.fullmatch(r"0[xX][0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def mask_of(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def bits_text(msb, lsb):
    return f"{msb}" if msb == lsb else f"{msb}:{lsb}"


# -----------------------------------------------------------------------------
# Tables of the specification
# -----------------------------------------------------------------------------

SIMPLE_RULE = re.compile(r"^=+( +=+)+\s*$")
GRID_RULE = re.compile(r"^\+([-=]+\+)+\s*$")
HEADING_RULE = re.compile(r"[=\-~^]{3,}")


class Table:
    def __init__(self, first, header, rows, before):
        self.first = first      # line number of the top rule
        self.header = header
        self.rows = rows        # (line number, cells)
        self.before = before    # paragraph above the table


def paragraph_before(lines, index):
    end = index - 1
    while end >= 0 and not lines[end].strip():
        end -= 1
    start = end
    while start > 0 and lines[start - 1].strip():
        start -= 1
    return " ".join(line.strip() for line in lines[start:end + 1])


def simple_table(lines, index):
    spans = [m.span() for m in re.finditer(r"=+", lines[index])]

    def cells(line, number_):
        out = []
        for column, (start, end) in enumerate(spans):
            stop = spans[column + 1][0] if column + 1 < len(spans) else len(line)
            if column + 1 < len(spans) and line[end:stop].strip():
                parse_fail(SPEC, number_, "text between table columns")
            out.append(line[start:end if column + 1 < len(spans) else len(line)].strip())
        return out

    header = cells(lines[index + 1], index + 2)
    if not SIMPLE_RULE.match(lines[index + 2]):
        parse_fail(SPEC, index + 3, "table header is not followed by a rule")
        return None, index + 3
    rows = []
    position = index + 3
    while position < len(lines) and not SIMPLE_RULE.match(lines[position]):
        line = lines[position]
        if not line.strip():
            parse_fail(SPEC, position + 1, "blank line inside a table")
        else:
            row = cells(line, position + 1)
            if row[0] == "" and rows:
                rows[-1][1][:] = [(a + " " + b).strip() for a, b in zip(rows[-1][1], row)]
            elif row[0] == "":
                parse_fail(SPEC, position + 1, "table continuation without a row")
            else:
                rows.append((position + 1, row))
        position += 1
    if position == len(lines):
        parse_fail(SPEC, index + 1, "table has no closing rule")
    return Table(index + 1, header, rows, paragraph_before(lines, index)), position + 1


def grid_table(lines, index):
    bounds = [m.start() for m in re.finditer(r"\+", lines[index])]

    def cells(line, number_):
        if any(len(line) <= b or line[b] != "|" for b in bounds):
            parse_fail(SPEC, number_, "grid table line does not fit the columns")
            return [""] * (len(bounds) - 1)
        return [line[a + 1:b].strip() for a, b in zip(bounds, bounds[1:])]

    header = None
    rows = []
    current = None
    position = index + 1
    while position < len(lines):
        line = lines[position].rstrip()
        if GRID_RULE.match(line):
            if [m.start() for m in re.finditer(r"\+", line)] != bounds:
                parse_fail(SPEC, position + 1, "grid rule does not fit the columns")
            if current is not None:
                if "=" in line:
                    header = current[1]
                else:
                    rows.append(current)
            current = None
        elif line.startswith("|"):
            row = cells(line, position + 1)
            if current is None:
                current = (position + 1, row)
            else:
                current[1][:] = [(a + " " + b).strip() for a, b in zip(current[1], row)]
        else:
            break
        position += 1
    if header is None:
        parse_fail(SPEC, index + 1, "grid table has no header")
        header = []
    return Table(index + 1, header, rows, paragraph_before(lines, index)), position


def section(lines, title):
    """Line range of the numbered section whose heading starts with title."""
    level = title.count(".")
    for index, line in enumerate(lines):
        if line.strip() == title or re.match(re.escape(title) + r" \S", line):
            if index + 1 < len(lines) and HEADING_RULE.fullmatch(lines[index + 1].strip()):
                end = index + 2
                while end < len(lines):
                    if end + 1 < len(lines) and HEADING_RULE.fullmatch(lines[end + 1].strip()) \
                            and re.match(r"\d+(\.\d+){0,%d} " % level, lines[end]):
                        break
                    end += 1
                return index, end
    return None


def tables_in(lines, span):
    out = []
    index = span[0]
    while index < span[1]:
        line = lines[index]
        if SIMPLE_RULE.match(line):
            table, index = simple_table(lines, index)
            if table:
                out.append(table)
        elif GRID_RULE.match(line.rstrip()):
            table, index = grid_table(lines, index)
            out.append(table)
        else:
            index += 1
    return out


def one_table(tables, header, where):
    found = [t for t in tables if t.header == header]
    if len(found) != 1:
        fail(f"interface.rst: {len(found)} tables with columns {', '.join(header)} in {where}, "
             "expected 1")
        return None
    return found[0]


def bit_range(text):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        return None
    msb = int(match.group(1))
    lsb = int(match.group(2)) if match.group(2) else msb
    return (msb, lsb) if msb >= lsb and msb < 32 else None


def description_ranges(text):
    """Bit ranges of a map description: 'Bits 7:0 ...', 'Bit 31 ...' at a
    sentence start, and 'Enables for REG_X bits 2:0'."""
    found = [(m.group(1), m.group(2)) for m in
             re.finditer(r"(?:^|\.\s)Bits? (\d+)(?::(\d+))?\b", text)]
    found += [(m.group(1), m.group(2)) for m in
              re.finditer(r"^Enables for REG_\w+ bits (\d+):(\d+)\b", text)]
    return [(int(h), int(l) if l else int(h)) for h, l in found]


def code_list(text, line, key):
    """'0 idle, 1 ring, ...' after the last colon of a description."""
    match = re.search(r":\s*(\d.*?)\.?$", text) or re.search(r"^(\d.*?)\.?$", text)
    if not match:
        parse_fail(SPEC, line, f"no code list in the description of {key}")
        return {}
    out = {}
    for item in match.group(1).split(", "):
        item_match = re.fullmatch(r"(\d+) (?:for )?(.+?)(?: bits)?", item.strip())
        if not item_match:
            parse_fail(SPEC, line, f"cannot read code '{item}' of {key}")
            continue
        out[item_match.group(2)] = int(item_match.group(1))
    return out


def read_spec():
    lines = SPEC.read_text().splitlines()
    spec = {"regs": {}, "fields": {}, "codes": {}, "inline": {}, "stat_range": None}

    span = section(lines, "12 Register map")
    if not span:
        fail("interface.rst: section 12 Register map not found")
        return spec
    tables = tables_in(lines, span)

    # Statistics range
    text = " ".join(lines[span[0]:span[1]])
    match = re.search(r"statistics range \((0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)\)", text)
    if match:
        spec["stat_range"] = (int(match.group(1), 16), int(match.group(2), 16))
    else:
        fail("interface.rst: the statistics range of section 12.1 not found")

    # Map
    table = one_table(tables, ["Offset", "Name", "Access", "Reset", "Description"], "section 12")
    map_ranges = {}
    if table:
        for line, (offset, name, access, reset, description) in table.rows:
            value = number(offset)
            if value is None or not re.fullmatch(r"REG_[A-Z0-9_]+", name) \
                    or access not in ACCESS \
                    or (number(reset) is None and reset not in RESET_WORDS):
                parse_fail(SPEC, line, f"cannot parse map row '{offset} {name} {access} {reset}'")
                continue
            if value % 4:
                fail(f"interface.rst:{line}: {name} at {offset} is not word aligned")
            if name in spec["regs"]:
                fail(f"interface.rst:{line}: {name} listed twice")
            if any(r["offset"] == value for r in spec["regs"].values()):
                fail(f"interface.rst:{line}: offset {offset} listed twice")
            spec["regs"][name] = {"offset": value, "access": access, "reset": number(reset),
                                  "line": line}
            map_ranges[name] = (line, description_ranges(description))

    # Field tables, each named by the first register of the paragraph above
    field_tables = {}
    for header in (["Bits", "Field", "Value"], ["Bits", "Field", "Description"],
                   ["Bit", "Field", "Set when"]):
        for table in [t for t in tables if t.header == header]:
            match = re.search(r"\bREG_[A-Z0-9_]+", table.before)
            if not match:
                parse_fail(SPEC, table.first, "field table without a register above it")
                continue
            field_tables[match.group(0)] = table
    for name in ("REG_BUILD", "REG_STATUS", "REG_CMD_STATUS", "REG_QUERY0", "REG_IRQ_STATUS"):
        if name not in field_tables:
            fail(f"interface.rst: no field table for {name}")
    for name, table in field_tables.items():
        for line, row in table.rows:
            add_field(spec, name, row[1], row[0], line, row[2])

    # Command arguments
    table = one_table(tables, ["Register", "Bits", "Field", "Description"], "section 12")
    if table:
        for line, (register, bits, field, description) in table.rows:
            match = re.fullmatch(r"(REG_[A-Z_]+?)(\d+)(?: to (\d+))?", register)
            if not match:
                parse_fail(SPEC, line, f"cannot parse argument register '{register}'")
                continue
            last = int(match.group(3) or match.group(2))
            for index in range(int(match.group(2)), last + 1):
                add_field(spec, f"{match.group(1)}{index}", field, bits, line, description)

    # Bits given in the map itself. A register with a field table must agree
    # with it, and a read-write register with neither uses all 32 bits.
    for name, (line, ranges) in map_ranges.items():
        table_fields = [v for k, v in spec["fields"].items() if k.startswith(name + ".")]
        if table_fields:
            for msb, lsb in ranges:
                if not any((f["msb"], f["lsb"]) == (msb, lsb) for f in table_fields):
                    fail(f"interface.rst:{line}: {name} bits {bits_text(msb, lsb)} of the map "
                         "are not in its field table")
        elif ranges:
            for msb, lsb in ranges:
                add_field(spec, name, f"[{bits_text(msb, lsb)}]", bits_text(msb, lsb), line, "")
        elif spec["regs"][name]["access"] == "RW":
            add_field(spec, name, "[31:0]", "31:0", line, "")

    # Event layout and kinds
    span_events = section(lines, "12.6 Error events and interrupt")
    text = " ".join(lines[span_events[0]:span_events[1]]) if span_events else ""
    layout = re.findall(r"``(\w+)`` in bits (\d+):(\d+)", text)
    if len(layout) != 3:
        fail("interface.rst: the event layout (kind, conn, info) of section 12.6 not found")
    for field, msb, lsb in layout:
        add_field(spec, "REG_EVT_DATA", field, f"{msb}:{lsb}", span_events[0] + 1, "")
    table = one_table(tables, ["Kind", "Value", "Queued when", "info"], "section 12")
    if table:
        spec["codes"]["events"] = code_table(table, r"EVT_[A-Z_]+")
        for line, (kind, _, _, info) in table.rows:
            found = [(m.group(1), m.group(2)) for m in
                     re.finditer(r"\b[Bb]its (\d+):(\d+)\b", info)]
            if not found and info != "0":
                parse_fail(SPEC, line, f"cannot read the info of {kind}")
            for msb, lsb in found:
                add_field(spec, kind, f"info[{msb}:{lsb}]", f"{msb}:{lsb}", line, "")

    # Commands and statistics
    table = one_table(tables, ["Command", "Value", "Effect"], "section 12")
    if table:
        spec["codes"]["commands"] = code_table(table, r"CMD_[A-Z_]+")
    table = one_table(tables, ["n", "Offset", "Counter", "Counts"], "section 12")
    if table:
        stats = {}
        for line, (index, offset, counter, _) in table.rows:
            if number(index) is None or number(offset) is None \
                    or not re.fullmatch(r"ST_[A-Z_]+", counter):
                parse_fail(SPEC, line, f"cannot parse counter row '{index} {offset} {counter}'")
                continue
            stats[counter] = (number(index), line)
            spec.setdefault("stat_offsets", {})[counter] = number(offset)
        spec["codes"]["stats"] = stats

    # Connection states
    span_states = section(lines, "6.1 States and generation")
    if span_states:
        table = one_table(tables_in(lines, span_states), ["State", "Value", "Meaning"],
                          "section 6.1")
        if table:
            spec["codes"]["states"] = code_table(table, r"CONN_[A-Z_]+")
    else:
        fail("interface.rst: section 6.1 not found")

    # Codes inside field descriptions
    for key in INLINE_CODES:
        field = spec["fields"].get(key)
        if not field:
            fail(f"interface.rst: field {key} not found")
            continue
        spec["inline"][key] = code_list(field["text"], field["line"], key)
    if "REG_QUERY0.sched" in spec["inline"]:
        spec["codes"]["sched"] = {name.upper(): (value, spec["fields"]["REG_QUERY0.sched"]["line"])
                                  for name, value in spec["inline"]["REG_QUERY0.sched"].items()}
    return spec


def add_field(spec, register, field, bits, line, text):
    span = bit_range(bits)
    if span is None or not field:
        parse_fail(SPEC, line, f"cannot parse field '{bits} {field}' of {register}")
        return
    if field == "rsvd":
        return
    key = f"{register}.{field}" if not field.startswith("[") else f"{register}{field}"
    if key in spec["fields"]:
        fail(f"interface.rst:{line}: field {key} listed twice")
    spec["fields"][key] = {"msb": span[0], "lsb": span[1], "line": line, "text": text}


def code_table(table, pattern):
    out = {}
    for line, row in table.rows:
        value = number(row[1])
        if not re.fullmatch(pattern, row[0]) or value is None:
            parse_fail(SPEC, line, f"cannot parse code row '{row[0]} {row[1]}'")
            continue
        if row[0] in out:
            fail(f"interface.rst:{line}: {row[0]} listed twice")
        out[row[0]] = (value, line)
    return out


# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------

def read_header():
    defines, functions, enums = {}, {}, {}
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), HEADER.read_text(),
                  flags=re.S)
    lines = text.splitlines()
    guard = None
    enum_name = None
    enum_next = 0
    for number_, raw in enumerate(lines, 1):
        line = re.sub(r"//.*", "", raw).strip()
        if not line:
            continue
        if enum_name:
            if line.startswith("}"):
                enum_name = None
                continue
            match = re.fullmatch(r"(\w+)(?:\s*=\s*(\w+))?\s*,?", line)
            value = number(re.sub(r"[uU]$", "", match.group(2))) if match and match.group(2) \
                else enum_next
            if not match or value is None:
                parse_fail(HEADER, number_, f"cannot parse enum member '{line}'")
                continue
            enums[match.group(1)] = (value, number_)
            enum_next = value + 1
            continue
        match = re.fullmatch(r"enum\s+\w+\s*\{", line)
        if match:
            enum_name = line
            enum_next = 0
            continue
        match = re.fullmatch(r"#\s*ifndef\s+(\w+)", line)
        if match and guard is None:
            guard = match.group(1)
            continue
        if re.fullmatch(r"#\s*(endif|include\s+<\w+\.h>)", line):
            continue
        match = re.fullmatch(r"#\s*define\s+(\w+)(\([^)]*\))?(?:\s+(.+))?", line)
        if not match or raw.rstrip().endswith("\\"):
            parse_fail(HEADER, number_, f"cannot parse '{raw.strip()}'")
            continue
        name, args, value = match.groups()
        if args:
            functions[name] = (value, number_)
        elif value is None:
            if name != guard:
                parse_fail(HEADER, number_, f"{name} has no value")
        else:
            parsed = number(re.sub(r"[uU]$", "", value))
            if parsed is None:
                parse_fail(HEADER, number_, f"cannot parse the value of {name}")
                continue
            if name in defines:
                fail(f"hrm_regs.h:{number_}: {name} defined twice")
            defines[name] = (parsed, number_)
    if enum_name:
        parse_fail(HEADER, len(lines), "enum without an end")
    return defines, functions, enums


# -----------------------------------------------------------------------------
# Package
# -----------------------------------------------------------------------------

def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text) if re.fullmatch(r"\d+", text) else None


def read_package():
    text = PACKAGE.read_text()
    clean = re.sub(r"//[^\n]*", "", text)

    def line_of(position):
        return clean.count("\n", 0, position) + 1

    params = {}
    for match in re.finditer(r"localparam\s+[^;=]*?\b(REG_\w+|HRM_ID_VALUE)\s*=\s*([^;]+);", clean):
        value = sv_number(match.group(2))
        if value is None:
            parse_fail(PACKAGE, line_of(match.start()), f"cannot parse {match.group(1)}")
            continue
        params[match.group(1)] = (value, line_of(match.start()))

    enums = {}
    for match in re.finditer(r"typedef\s+enum\s+([^{]*)\{([^}]*)\}\s*(\w+)\s*;", clean):
        base, body, name = match.groups()
        if name not in PACKAGE_ENUMS:
            continue
        width = re.fullmatch(r"logic\s*\[(\d+):0\]\s*", base)
        width = int(width.group(1)) + 1 if width else 32 if base.strip() == "int unsigned" else None
        members = {}
        following = 0
        offset = match.start(2)
        for item in body.split(","):
            line = line_of(offset + len(item) - len(item.lstrip()))
            offset += len(item) + 1
            item_match = re.fullmatch(r"\s*(\w+)\s*(?:=\s*([^\s]+))?\s*", item)
            value = sv_number(item_match.group(2)) if item_match and item_match.group(2) \
                else following
            if not item_match or value is None:
                parse_fail(PACKAGE, line, f"cannot parse member '{item.strip()}' of {name}")
                continue
            members[item_match.group(1)] = (value, line)
            following = value + 1
        enums[name] = (width, members, line_of(match.start()))
    for name in PACKAGE_ENUMS:
        if name not in enums:
            fail(f"hrm_pkg.sv: enum {name} not found")
    return params, enums


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------

def compare(spec, header, package):
    defines, functions, header_enum = header
    params, enums = package
    used = set()
    counts = {"registers": 0, "fields": 0, "codes": 0}

    def expect(name, value, what, width=None):
        if name not in defines:
            fail(f"hrm_regs.h: {name} missing ({what} is {hex_or_dec(value, width)})")
            return
        used.add(name)
        got, line = defines[name]
        if got != value:
            fail(f"hrm_regs.h:{line}: {name} is {hex_or_dec(got, width)}, "
                 f"{what} is {hex_or_dec(value, width)}")

    def expect_param(name, value, what):
        if name not in params:
            fail(f"hrm_pkg.sv: {name} missing ({what} is 0x{value:03X})")
            return
        got, line = params[name]
        if got != value:
            fail(f"hrm_pkg.sv:{line}: {name} is 0x{got:03X}, {what} is 0x{value:03X}")

    # Offsets
    for name, reg in spec["regs"].items():
        what = f"interface.rst:{reg['line']}"
        expect("HRM_" + name, reg["offset"], what, 4)
        expect_param(name, reg["offset"], what)
        counts["registers"] += 1
    for name, (_, line) in params.items():
        if name.startswith("REG_") and name not in spec["regs"]:
            fail(f"hrm_pkg.sv:{line}: {name} is not in the register map")
    if "REG_ID" in spec["regs"]:
        reset = spec["regs"]["REG_ID"]["reset"]
        what = f"the reset of REG_ID (interface.rst:{spec['regs']['REG_ID']['line']})"
        expect("HRM_ID_VALUE", reset, what, 8)
        if params.get("HRM_ID_VALUE", (None,))[0] != reset:
            fail(f"hrm_pkg.sv: HRM_ID_VALUE is not {what}, 0x{reset:08X}")

    # Fields
    named = set()
    for base, keys in HEADER_FIELDS.items():
        spans = set()
        for key in keys:
            named.add(key)
            if key not in spec["fields"]:
                fail(f"check_regs.py: {base} names {key}, which the specification does not list")
                continue
            field = spec["fields"][key]
            spans.add((field["msb"], field["lsb"], field["line"]))
        if len({(m, l) for m, l, _ in spans}) > 1:
            fail(f"interface.rst: the fields of {base} ({', '.join(keys)}) differ in their bits")
            continue
        if not spans:
            continue
        msb, lsb, line = sorted(spans)[0]
        what = f"bits {bits_text(msb, lsb)} (interface.rst:{line})"
        counts["fields"] += 1
        if msb == lsb and base in defines:
            expect(base, mask_of(msb, lsb), what, 8)
        else:
            expect(base + "_MASK", mask_of(msb, lsb), what, 8)
        if base + "_SHIFT" in defines:
            expect(base + "_SHIFT", lsb, what)
    for key, field in spec["fields"].items():
        if key not in named:
            fail(f"interface.rst:{field['line']}: field {key} has no header name in check_regs.py")

    # Codes of the tables and of the field descriptions
    for key, (prefix, names) in INLINE_CODES.items():
        line = spec["fields"].get(key, {}).get("line")
        for text, value in spec["inline"].get(key, {}).items():
            if names is not None and text not in names:
                fail(f"interface.rst:{line}: code '{text}' of {key} has no header name")
                continue
            suffix = names[text] if names else re.sub(r"\W", "", text).upper()
            expect(prefix + suffix, value, f"'{text}' of {key} (interface.rst:{line})")
            counts["codes"] += 1
    for table in ("states", "commands", "events"):
        for name, (value, line) in spec["codes"].get(table, {}).items():
            expect("HRM_" + name, value, f"interface.rst:{line}")
            counts["codes"] += 1
    events = spec["codes"].get("events", {})
    if "HRM_EVT_NONE" in defines and all(v != 0 for v, _ in events.values()):
        # an empty queue reads as 0, a kind that the table leaves free
        expect("HRM_EVT_NONE", 0, "an empty queue read (section 12.6)")

    # Statistics
    stats = spec["codes"].get("stats", {})
    base = spec["regs"].get("REG_STAT_BASE", {}).get("offset")
    for name, (index, line) in stats.items():
        offset = spec["stat_offsets"][name]
        if base is None or offset != base + 8 * index:
            fail(f"interface.rst:{line}: {name} offset 0x{offset:03X} is not REG_STAT_BASE + 8n")
    if stats and spec["stat_range"] and base is not None:
        if (base, base + 8 * len(stats) - 4) != spec["stat_range"]:
            fail(f"interface.rst: {len(stats)} counters from 0x{base:03X} do not fill the "
                 "statistics range of section 12.1")
    if sorted(i for i, _ in stats.values()) != list(range(len(stats))):
        fail("interface.rst: the counter numbers of section 12.7 are not 0 to n-1")
    for name, (index, line) in stats.items():
        if "HRM_" + name not in header_enum:
            fail(f"hrm_regs.h: HRM_{name} missing (interface.rst:{line} gives {index})")
        elif header_enum["HRM_" + name][0] != index:
            got, at = header_enum["HRM_" + name]
            fail(f"hrm_regs.h:{at}: HRM_{name} is {got}, interface.rst:{line} gives {index}")
    for name, (value, line) in header_enum.items():
        if name == "HRM_ST_NUM":
            if value != len(stats):
                fail(f"hrm_regs.h:{line}: HRM_ST_NUM is {value}, the specification lists "
                     f"{len(stats)} counters")
        elif name[4:] not in stats:
            fail(f"hrm_regs.h:{line}: {name} is not a counter of the specification")
    if "HRM_ST_NUM" not in header_enum:
        fail("hrm_regs.h: HRM_ST_NUM missing")
    for name in ("HRM_REG_STAT_LO", "HRM_REG_STAT_HI"):
        if name not in functions:
            fail(f"hrm_regs.h: {name}(i) missing")
    for name, (_, line) in functions.items():
        if name not in ("HRM_REG_STAT_LO", "HRM_REG_STAT_HI"):
            fail(f"hrm_regs.h:{line}: {name} is not in the register map")

    # Package enums
    for enum, (table, prefix, widths) in PACKAGE_ENUMS.items():
        if enum not in enums:
            continue
        width, members, at = enums[enum]
        codes = spec["codes"].get(table, {})
        for key in widths:
            field = spec["fields"].get(key)
            if field and width != field["msb"] - field["lsb"] + 1:
                fail(f"hrm_pkg.sv:{at}: {enum} is {width} bits wide, {key} has "
                     f"{field['msb'] - field['lsb'] + 1} (interface.rst:{field['line']})")
        for name, (value, line) in codes.items():
            if prefix + name not in members:
                fail(f"hrm_pkg.sv: {prefix + name} of {enum} missing (interface.rst:{line})")
            elif members[prefix + name][0] != value:
                fail(f"hrm_pkg.sv:{members[prefix + name][1]}: {prefix + name} is "
                     f"{members[prefix + name][0]}, interface.rst:{line} gives {value}")
        for name, (value, line) in members.items():
            bare = name[len(prefix):] if name.startswith(prefix) else None
            if bare in codes:
                continue
            if enum == "stat_e" and name == "ST_NUM":
                if value != len(codes):
                    fail(f"hrm_pkg.sv:{line}: ST_NUM is {value}, the specification lists "
                         f"{len(codes)} counters")
            elif enum == "err_evt_e" and name == "EVT_NONE" and value == 0 \
                    and all(v != 0 for v, _ in codes.values()):
                pass
            else:
                fail(f"hrm_pkg.sv:{line}: {name} of {enum} is not in the specification")

    for name, (_, line) in defines.items():
        if name not in used:
            fail(f"hrm_regs.h:{line}: {name} is not in the specification")
    return counts


def hex_or_dec(value, width):
    return f"0x{value:0{width}X}" if width else f"{value}"


# -----------------------------------------------------------------------------
# Compiler
# -----------------------------------------------------------------------------

def compile_header(spec, header, out_dir):
    compiler = os.environ.get("CC", "gcc")
    if not shutil.which(compiler):
        fail(f"C compiler '{compiler}' not found, the header was not compiled")
        return
    _, functions, header_enum = header
    out_dir.mkdir(parents=True, exist_ok=True)
    source = out_dir / "check_regs.c"
    checks = []
    if all(name in functions for name in ("HRM_REG_STAT_LO", "HRM_REG_STAT_HI")):
        for name, offset in spec.get("stat_offsets", {}).items():
            if "HRM_" + name not in header_enum:
                continue
            for half, value in (("LO", offset), ("HI", offset + 4)):
                checks.append(f"typedef char stat_{half}_{name}"
                              f"[(HRM_REG_STAT_{half}(HRM_{name}) == 0x{value:X}u) ? 1 : -1];")
    source.write_text(f'#include "{HEADER}"\n\n' + "\n".join(checks) + "\n")
    result = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror",
                             "-fsyntax-only", str(source)], capture_output=True, text=True,
                            env=dict(os.environ, LC_ALL="C"))
    if result.returncode == 0:
        return
    negative = re.findall(r"['\u2018]stat_(LO|HI)_(ST_\w+)['\u2019]", result.stderr)
    for half, name in sorted(set(negative)):
        value = spec["stat_offsets"][name] + (4 if half == "HI" else 0)
        fail(f"hrm_regs.h: HRM_REG_STAT_{half}(HRM_{name}) is not 0x{value:03X}")
    if not negative:
        fail(f"{compiler} failed on the header:\n{result.stderr.rstrip()}")


def main():
    out_dir = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "lint"
    for path in (SPEC, HEADER, PACKAGE):
        if not path.is_file():
            print(f"{path} not found")
            print("check_regs: FAIL")
            return 1

    spec = read_spec()
    header = read_header()
    package = read_package()
    counts = compare(spec, header, package)
    compile_header(spec, header, out_dir)

    for problem in problems:
        print(problem)
    status = "FAIL" if problems else "PASS"
    print(f"check_regs: {status}, {len(problems)} problems ({parse_failures} unparsed), "
          f"{counts['registers']} registers, {counts['fields']} fields, {counts['codes']} codes, "
          f"{len(spec['codes'].get('stats', {}))} counters checked")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
