# ============================================================================
# test_regs_header.py : register header against RTL include and specification
# ============================================================================
import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "epc_regs.h"
REGS_VH = ROOT / "rtl" / "include" / "epc_regs.vh"
DEFS_VH = ROOT / "rtl" / "include" / "epc_defs.vh"
SPEC = ROOT / "doc" / "interface.rst"

# range registers and the name of their word count
COUNT_NAMES = {
    "SPY_DATA": "EPC_SPY_DATA_WORDS",
    "MON_COUNT": "EPC_MON_COUNT_WORDS",
    "SEL_SLOT": "EPC_NUM_SEL_SLOTS",
    "REMAP": "EPC_NUM_REMAP_WORDS",
    "ROUTE": "EPC_NUM_ROUTE_WORDS",
    "ADJ": "EPC_NUM_ADJ_WORDS",
    "PID_LUT": "EPC_NUM_PID_WORDS",
}

# registers whose upper-case field names are checked against the header
FIELD_REGISTERS = {
    "CONTROL", "STATUS", "DELAY", "IRQ_STATUS", "PARITY_STATUS", "MON_CTRL",
    "LANE_CTRL", "MODE", "SPARE", "SEL_SLOT",
}

# RTL field names and the header field they must equal
RTL_FIELDS = {
    "EPC_CTRL_ARM": "EPC_CONTROL_ARM_SHIFT",
    "EPC_CTRL_DISARM": "EPC_CONTROL_DISARM_SHIFT",
    "EPC_CTRL_PARITY_INJ": "EPC_CONTROL_PARITY_INJECT_SHIFT",
    "EPC_CTRL_FAILOVER_CLR": "EPC_CONTROL_FAILOVER_CLEAR_SHIFT",
    "EPC_CTRL_COUNTER_CLR": "EPC_CONTROL_COUNTER_CLEAR_SHIFT",
    "EPC_STAT_ARMED": "EPC_STATUS_ARMED_SHIFT",
    "EPC_STAT_SHADOW_FREE": "EPC_STATUS_SHADOW_FREE_SHIFT",
    "EPC_STAT_ACTIVE_BANK": "EPC_STATUS_ACTIVE_BANK_SHIFT",
    "EPC_STAT_BX_SYNCED": "EPC_STATUS_BX_SYNCED_SHIFT",
    "EPC_STAT_EPOCH_LSB": "EPC_STATUS_EPOCH_SHIFT",
    "EPC_STAT_OUT_EPOCH_LSB": "EPC_STATUS_OUT_EPOCH_SHIFT",
    "EPC_STAT_PARITY_INJ": "EPC_STATUS_PARITY_INJECT_SHIFT",
    "EPC_DLY_H_LEFT_LSB": "EPC_DELAY_H_LEFT_SHIFT",
    "EPC_DLY_H_DOWN_LSB": "EPC_DELAY_H_DOWN_SHIFT",
    "EPC_DLY_ALIGN_LSB": "EPC_DELAY_ALIGN_SHIFT",
    "EPC_DLY_PHASE_LSB": "EPC_DELAY_RELEASE_PHASE_SHIFT",
    "EPC_IRQ_PARITY": "EPC_IRQ_STATUS_PARITY_SHIFT",
    "EPC_IRQ_BCR_ERROR": "EPC_IRQ_STATUS_BCR_ERROR_SHIFT",
    "EPC_IRQ_LOCK_LOSS": "EPC_IRQ_STATUS_LOCK_LOSS_SHIFT",
    "EPC_IRQ_COMMIT": "EPC_IRQ_STATUS_COMMIT_SHIFT",
    "EPC_PAR_VALID": "EPC_PARITY_STATUS_VALID_SHIFT",
    "EPC_PAR_LUT_LSB": "EPC_PARITY_STATUS_LUT_SHIFT",
    "EPC_PAR_BANK": "EPC_PARITY_STATUS_BANK_SHIFT",
    "EPC_PAR_ADDR_LSB": "EPC_PARITY_STATUS_ADDR_SHIFT",
    "EPC_MODE_CHIP_LSB": "EPC_BK_MODE_CHIP_SHIFT",
    "EPC_MODE_CLUSTER3": "EPC_BK_MODE_CLUSTER_3X3_SHIFT",
    "EPC_MODE_ERASE": "EPC_BK_MODE_ERASE_SHIFT",
    "EPC_MODE_POLARITY": "EPC_BK_MODE_MAGNET_POLARITY_SHIFT",
    "EPC_MODE_FAILOVER": "EPC_BK_MODE_FAILOVER_EN_SHIFT",
    "EPC_SPARE_ENABLE": "EPC_BK_SPARE_EN_SHIFT",
    "EPC_SLOT_MIN_ET_LSB": "EPC_BK_SEL_SLOT_MIN_ET_SHIFT",
    "EPC_SLOT_TYPE_LSB": "EPC_BK_SEL_SLOT_TYPE_SHIFT",
    "EPC_SLOT_COUNT_LSB": "EPC_BK_SEL_SLOT_COUNT_SHIFT",
    "EPC_SLOT_COUNT_MAX": "EPC_SEL_SLOT_COUNT_MAX",
    "EPC_LAT_CYCLES_LSB": "EPC_LANE_LATENCY_CYCLES_SHIFT",
    "EPC_LAT_CROSS_LSB": "EPC_LANE_LATENCY_CROSSINGS_SHIFT",
    "EPC_LSTAT_SYNC_LSB": "EPC_LANE_STATUS_SYNC_SHIFT",
    "EPC_LSTAT_LAT_LSB": "EPC_LANE_STATUS_PHASE_SHIFT",
    "EPC_MODE_ECAL": "EPC_CHIP_MODE_ECAL",
    "EPC_MODE_HCAL": "EPC_CHIP_MODE_HCAL",
    "EPC_MODE_SEL": "EPC_CHIP_MODE_SELECTOR",
    "EPC_PT_PHOTON": "EPC_TYPE_PHOTON",
    "EPC_PT_ELECTRON": "EPC_TYPE_ELECTRON",
    "EPC_PT_HADRON": "EPC_TYPE_HADRON",
    "EPC_SYNC_HUNT": "EPC_SYNC_HUNT",
    "EPC_SYNC_CONFIRM": "EPC_SYNC_CONFIRM",
    "EPC_SYNC_LOCKED": "EPC_SYNC_LOCKED",
    "EPC_NUM_LANES": "EPC_NUM_LANES",
}

NOT_OFFSETS = ("_RESET", "_SHIFT", "_MASK", "_BITS", "_WORD")


# ----------------------------------------------------------------------------
# Parsers
# ----------------------------------------------------------------------------
def read(path):
    assert path.is_file(), f"{path.relative_to(ROOT)} does not exist"
    return path.read_text()


def header_defines():
    names = {}
    for line in read(HEADER).splitlines():
        match = re.match(r"\s*#\s*define\s+(EPC_\w+)\s+(0[xX][0-9a-fA-F]+|\d+)[uU]?\s*$", line)
        if match:
            assert match.group(1) not in names, f"{match.group(1)} defined twice"
            names[match.group(1)] = int(match.group(2), 0)
    assert names, "no EPC_ defines in the header"
    return names


def verilog_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hHdDbB])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2).lower()])
    return int(text)


def vh_localparams(path):
    names = {}
    for line in read(path).splitlines():
        match = re.match(r"\s*localparam\s+(?:integer\s+|\[[^\]]+\]\s+)?(EPC_\w+)\s*=\s*([^;]+);",
                         line)
        if match:
            names[match.group(1)] = verilog_number(match.group(2))
    assert names, f"no localparams in {path.relative_to(ROOT)}"
    return names


def spec_sections():
    """Map section numbers such as '12.2' to their text."""
    lines = read(SPEC).splitlines()
    sections = {}
    current = None
    for index, line in enumerate(lines):
        following = lines[index + 1] if index + 1 < len(lines) else ""
        match = re.match(r"(\d+(?:\.\d+)?)\s+\S", line)
        if match and re.fullmatch(r"[-=]{3,}", following.strip()):
            current = match.group(1)
            sections[current] = []
        elif current:
            sections[current].append(line)
    return {number: "\n".join(text) for number, text in sections.items()}


def is_border(line):
    return re.fullmatch(r"=+( +=+)+", line.rstrip()) is not None


def simple_tables(text):
    """Every reStructuredText simple table as (header cells, row cells)."""
    lines = text.splitlines()
    tables = []
    index = 0
    while index < len(lines):
        if not is_border(lines[index]):
            index += 1
            continue
        starts = [match.start() for match in re.finditer(r"=+", lines[index])]

        def cells(line):
            padded = line.ljust(starts[-1])
            bounds = starts[1:] + [None]
            return [padded[start:end].strip() for start, end in zip(starts, bounds)]

        end_header = index + 1
        while not is_border(lines[end_header]):
            end_header += 1
        header = cells(lines[index + 1])
        rows = []
        row = end_header + 1
        while not is_border(lines[row]):
            values = cells(lines[row])
            if values[0] or not rows:
                rows.append(values)
            else:
                rows[-1] = [" ".join(filter(None, (old, new))) for old, new in zip(rows[-1], values)]
            row += 1
        tables.append((header, rows))
        index = row + 1
    return tables


def register_table(section):
    text = spec_sections()[section]
    tables = [rows for header, rows in simple_tables(text) if header[:2] in (["Offset", "Name"],)]
    assert len(tables) == 1, f"section {section} should hold one register table"
    header = [head for head, rows in simple_tables(text) if head[:2] == ["Offset", "Name"]][0]
    return [dict(zip(header, row)) for row in tables[0]]


def split_name(name):
    """'SEL_SLOT0-2' gives ('SEL_SLOT', 'SEL_SLOT0', 3), 'MODE' gives ('MODE', 'MODE', 1)."""
    match = re.fullmatch(r"([A-Z_]+?)(\d+)-(\d+)", name)
    if match:
        first, last = int(match.group(2)), int(match.group(3))
        return match.group(1), f"{match.group(1)}{first}", last - first + 1
    assert re.fullmatch(r"[A-Z][A-Z0-9_]*", name), f"unexpected register name {name!r}"
    return name, name, 1


def spec_reset(row, text):
    value = row["Reset"]
    if value == "see below":
        match = re.search(rf"\b{row['Name']} resets to (0x[0-9A-Fa-f]+)", text)
        assert match, f"reset value of {row['Name']} not found"
        return int(match.group(1), 16)
    if value.startswith("``"):
        return None
    return int(value, 0)


def top_level_items(text):
    items, depth, current = [], 0, ""
    for character in text:
        if character == "(":
            depth += 1
        elif character == ")":
            depth -= 1
        if character == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += character
    items.append(current.strip())
    return items


def spec_fields(fields):
    """Upper-case fields of a register as {name: (msb, lsb)}."""
    found = {}
    for item in top_level_items(fields):
        match = re.match(r"(\d+)(?::(\d+))?\s+([A-Z][A-Z0-9_]*)(?=\s|$|\()", item)
        if match:
            msb = int(match.group(1))
            lsb = int(match.group(2)) if match.group(2) else msb
            found[match.group(3)] = (msb, lsb)
    return found


# ----------------------------------------------------------------------------
# Register sets from the specification
# ----------------------------------------------------------------------------
def global_registers():
    for row in register_table("12.2"):
        stem, first, count = split_name(row["Name"])
        yield row, stem, f"EPC_REG_{first}", int(row["Offset"], 0), count


def lane_registers():
    for row in register_table("12.3"):
        stem, first, count = split_name(row["Name"])
        assert count == 1
        name = f"EPC_{first}" if first.startswith("LANE_") else f"EPC_LANE_{first}"
        yield row, stem, name, int(row["Offset"], 0), count


def bank_registers():
    for row in register_table("12.4"):
        stem, first, count = split_name(row["Name"])
        bounds = [int(value, 0) for value in row["Offset"].split("-")]
        if count > 1:
            assert len(bounds) == 2, f"{row['Name']} needs an offset range"
            assert bounds[1] == bounds[0] + 4 * (count - 1), f"{row['Name']} offset range"
        yield row, stem, f"EPC_BK_{first}", bounds[0], count


def all_registers():
    yield from (("global",) + entry for entry in global_registers())
    yield from (("lane",) + entry for entry in lane_registers())
    yield from (("bank",) + entry for entry in bank_registers())


def reset_name(kind, stem, address_name):
    if kind == "global":
        return f"EPC_{stem}_RESET"
    if kind == "lane":
        return f"{address_name}_RESET"
    return f"EPC_BK_{stem}_RESET"


def field_prefix(kind, stem):
    return f"EPC_BK_{stem}" if kind == "bank" else f"EPC_{stem}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def test_header_is_plain_defines():
    text = read(HEADER)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    lines = [line.split("//")[0].strip() for line in text.splitlines()]
    lines = [line for line in lines if line]
    assert lines[0] == "#ifndef EPC_REGS_H" and lines[1] == "#define EPC_REGS_H"
    assert lines[-1] == "#endif"
    for line in lines[2:-1]:
        assert re.fullmatch(r"#define EPC_\w+\s+(0x[0-9A-F]+u|\d+)", line), f"not a plain define: {line}"


def test_rtl_names_match_header():
    header = header_defines()
    rtl = vh_localparams(REGS_VH)
    missing = sorted(name for name in rtl if name not in header)
    differ = sorted(f"{name}: RTL {rtl[name]:#x}, header {header[name]:#x}"
                    for name in rtl if name in header and rtl[name] != header[name])
    assert not missing, f"RTL names missing in the header: {missing}"
    assert not differ, f"RTL and header values differ: {differ}"


@pytest.mark.parametrize("kind", ["global", "lane", "bank"])
def test_spec_addresses(kind):
    header = header_defines()
    rtl = vh_localparams(REGS_VH)
    problems = []
    for entry_kind, row, stem, name, offset, count in all_registers():
        if entry_kind != kind:
            continue
        for source, names in (("header", header), ("RTL include", rtl)):
            if name not in names:
                problems.append(f"{row['Name']}: {name} missing in the {source}")
            elif names[name] != offset:
                problems.append(f"{row['Name']}: {source} {names[name]:#x}, spec {offset:#x}")
        if count > 1:
            count_name = COUNT_NAMES.get(stem)
            if count_name is None or header.get(count_name) != count:
                problems.append(f"{row['Name']}: header count {count_name} should be {count}")
            elif count_name in rtl and rtl[count_name] != count:
                problems.append(f"{row['Name']}: RTL count {count_name} should be {count}")
    assert not problems, "\n".join(problems)


def test_header_offsets_are_in_spec():
    header = header_defines()
    documented = {name for _, _, _, name, _, _ in all_registers()}
    extra = []
    for name in header:
        if name in ("EPC_REG_LANE_BASE", "EPC_REG_LANE_STRIDE") or name.endswith(NOT_OFFSETS):
            continue
        if re.match(r"EPC_(REG|LANE|BK)_", name) and name not in documented:
            extra.append(name)
    assert not extra, f"header offsets not in the specification: {extra}"


def test_spec_reset_values():
    header = header_defines()
    sections = spec_sections()
    problems = []
    for kind, row, stem, name, _, _ in all_registers():
        text = sections[{"global": "12.2", "lane": "12.3", "bank": "12.4"}[kind]]
        value = spec_reset(row, text)
        reset = reset_name(kind, stem, name)
        if value is None:
            continue
        if header.get(reset) != value:
            problems.append(f"{row['Name']}: {reset} should be {value:#x}, is {header.get(reset)}")
    assert not problems, "\n".join(problems)


def test_rtl_reset_values():
    rtl = vh_localparams(REGS_VH)
    spec = {}
    for kind, row, stem, name, _, _ in all_registers():
        sections = spec_sections()
        text = sections[{"global": "12.2", "lane": "12.3", "bank": "12.4"}[kind]]
        spec[(kind, row["Name"])] = spec_reset(row, text)

    delay = ((rtl["EPC_RST_H_LEFT"] << rtl["EPC_DLY_H_LEFT_LSB"])
             | (rtl["EPC_RST_H_DOWN"] << rtl["EPC_DLY_H_DOWN_LSB"])
             | (rtl["EPC_RST_ALIGN"] << rtl["EPC_DLY_ALIGN_LSB"])
             | (rtl["EPC_RST_PHASE"] << rtl["EPC_DLY_PHASE_LSB"]))
    assert spec[("global", "ID")] == rtl["EPC_ID_VALUE"]
    assert spec[("global", "VERSION")] == rtl["EPC_VERSION_VALUE"]
    assert spec[("global", "ORBIT_LEN")] == rtl["EPC_RST_ORBIT_LEN"]
    assert spec[("global", "DELAY")] == delay
    assert spec[("global", "STATUS")] == 1 << rtl["EPC_STAT_SHADOW_FREE"]
    assert spec[("bank", "SPARE")] == rtl["EPC_RST_SPARE"]


def test_spec_fields():
    header = header_defines()
    problems = []
    checked = 0
    for kind, row, stem, _, _, _ in all_registers():
        if stem not in FIELD_REGISTERS:
            continue
        prefix = field_prefix(kind, stem)
        for field, (msb, lsb) in spec_fields(row["Fields"]).items():
            if field.startswith(stem + "_"):
                field = field[len(stem) + 1:]
            mask = ((1 << (msb - lsb + 1)) - 1) << lsb
            for suffix, value in (("_SHIFT", lsb), ("_MASK", mask)):
                name = f"{prefix}_{field}{suffix}"
                checked += 1
                if header.get(name) != value:
                    problems.append(f"{row['Name']}.{field}: {name} should be {value:#x}")
    assert checked >= 60, f"only {checked} field values found in the specification"
    assert not problems, "\n".join(problems)


def test_rtl_fields_match_header_fields():
    header = header_defines()
    rtl = {**vh_localparams(DEFS_VH), **vh_localparams(REGS_VH)}
    problems = []
    for rtl_name, header_name in RTL_FIELDS.items():
        if rtl_name not in rtl:
            problems.append(f"{rtl_name} missing in the RTL include files")
        elif header.get(header_name) != rtl[rtl_name]:
            problems.append(f"{rtl_name} = {rtl[rtl_name]}, {header_name} = {header.get(header_name)}")
    assert not problems, "\n".join(problems)


def test_regions():
    header = header_defines()
    rtl = vh_localparams(REGS_VH)
    defs = vh_localparams(DEFS_VH)
    sections = spec_sections()
    regions = {}
    for head, rows in simple_tables(sections["12.1"]):
        if head[:2] == ["Addresses", "Region"]:
            for addresses, region in rows:
                low, high = (int(value, 16) for value in addresses.split("-"))
                regions[region] = (low, high + 1 - low)
    assert regions, "address space table not found"

    def region(words):
        matches = [span for text, span in regions.items() if all(word in text for word in words)]
        assert len(matches) == 1, f"region {words} not unique"
        return matches[0]

    lane_base, lane_size = region(["Per physical lane"])
    stride = re.search(r"``(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) \* p``", sections["12.3"])
    assert stride, "lane address rule not found"
    expected = {
        "EPC_REG_LANE_BASE": int(stride.group(1), 16),
        "EPC_REG_LANE_STRIDE": int(stride.group(2), 16),
        "EPC_NUM_LANES": lane_size // int(stride.group(2), 16),
        "EPC_BANK_SHADOW_BASE": region(["Banked", "shadow"])[0],
        "EPC_BANK_ACTIVE_BASE": region(["Banked", "active"])[0],
        "EPC_BANK_SIZE": region(["Banked", "shadow"])[1],
        "EPC_HLUT_SHADOW_BASE": region(["HCAL", "shadow"])[0],
        "EPC_HLUT_ACTIVE_BASE": region(["HCAL", "active"])[0],
    }
    assert lane_base == expected["EPC_REG_LANE_BASE"]
    assert region(["Banked", "active"])[1] == expected["EPC_BANK_SIZE"]

    slots = re.search(r"``base \+ (0x[0-9A-Fa-f]+) \* s \+ 4 \* row``", sections["12.6"])
    shape = re.search(r"(\w+) slots of (\d+) rows per bank", sections["12.6"])
    assert slots and shape, "HCAL LUT window rule not found"
    words = {"four": 4}
    expected["EPC_HLUT_SLOT_STRIDE"] = int(slots.group(1), 16)
    expected["EPC_HLUT_SLOTS"] = words.get(shape.group(1).lower(), None)
    expected["EPC_HLUT_ROWS"] = int(shape.group(2))
    assert region(["HCAL", "shadow"])[1] == expected["EPC_HLUT_SLOTS"] * expected["EPC_HLUT_SLOT_STRIDE"]

    problems = []
    for name, value in expected.items():
        if header.get(name) != value:
            problems.append(f"header {name} should be {value:#x}, is {header.get(name)}")
        for source, names in (("epc_regs.vh", rtl), ("epc_defs.vh", defs)):
            if name in names and names[name] != value:
                problems.append(f"{source} {name} should be {value:#x}, is {names[name]:#x}")
    assert not problems, "\n".join(problems)
