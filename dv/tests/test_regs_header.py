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
    "LANE_CTRL", "MODE", "SPARE", "SEL_SLOT", "PI0_CTRL",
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
    "EPC_PT_PI0": "EPC_TYPE_PI0",
    "EPC_PI0_MIN_ET_LSB": "EPC_BK_PI0_CTRL_MIN_ET_SHIFT",
    "EPC_PI0_ENABLE": "EPC_BK_PI0_CTRL_ENABLE_SHIFT",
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


# ----------------------------------------------------------------------------
# Every field of the register tables
# ----------------------------------------------------------------------------
# Fields that the tables describe in words, by register and the first word of
# the description. A name ending in _MASK is a whole-register field with no
# shift define, so its least significant bit must be 0.
WORDED_FIELDS = {
    "COMMIT_BX": {"BX": "EPC_COMMIT_BX_MASK"},
    "ORBIT_LEN": {"orbit": "EPC_ORBIT_LEN_MASK"},
    "BCR_OFFSET": {"BX": "EPC_BCR_OFFSET_MASK"},
    "IRQ_ENABLE": {"enables": "EPC_IRQ_ENABLE_MASK"},
    "PARITY_STATUS": {"bank": "EPC_PARITY_STATUS_BANK", "address.": "EPC_PARITY_STATUS_ADDR"},
    "BCR_ERRORS": {"BCR": "EPC_BCR_ERRORS_MASK"},
    "SPY_TRIGGER_BX": {"trigger": "EPC_SPY_TRIGGER_BX_MASK"},
    "SPY_POST": {"cycles": "EPC_SPY_POST_MASK"},
    "SPY_INJECT": {"physical": "EPC_SPY_INJECT_MASK"},
    "SPY_CRC_KEEP": {"played": "EPC_SPY_CRC_KEEP_MASK"},
    "MON_THRESHOLD": {"lowest": "EPC_MON_THRESHOLD_MASK"},
    "LANE_LATENCY": {"cycles": "EPC_LANE_LATENCY_CYCLES", "crossings": "EPC_LANE_LATENCY_CROSSINGS"},
    "LANE_STATUS": {"sync": "EPC_LANE_STATUS_SYNC", "observed phase": "EPC_LANE_STATUS_PHASE",
                    "observed distance": "EPC_LANE_STATUS_DISTANCE"},
    "CNT_CRC": {"CRC": "EPC_LANE_CNT_MASK"},
    "CNT_BX": {"BX": "EPC_LANE_CNT_MASK"},
    "CNT_LOCK_LOSS": {"losses": "EPC_LANE_CNT_MASK"},
    "CNT_FAILOVER": {"failovers": "EPC_LANE_CNT_MASK"},
    "MODE": {"chip": "EPC_BK_MODE_CHIP"},
    "FRACTION": {"3x3": "EPC_BK_FRACTION_MASK"},
    "LANE_ENABLE": {"one": "EPC_BK_LANE_ENABLE_MASK"},
    "SPARE": {"physical": "EPC_BK_SPARE_LANE"},
    "OUT_LANE_ID": {"maxima": "EPC_BK_OUT_LANE_ID_MAXIMA",
                    "halo down": "EPC_BK_OUT_LANE_ID_HALO_DOWN",
                    "halo left": "EPC_BK_OUT_LANE_ID_HALO_LEFT",
                    "candidates": "EPC_BK_OUT_LANE_ID_CANDIDATES"},
    "SOURCE_KIND": {"selector": "EPC_BK_SOURCE_KIND_MASK"},
    "SEL_SLOT": {"type": "EPC_BK_SEL_SLOT_TYPE"},
    "PI0_MASS_LO": {"lowest": "EPC_BK_PI0_MASS_LO_MASK"},
    "PI0_MASS_HI": {"highest": "EPC_BK_PI0_MASS_HI_MASK"},
    "REMAP": {"physical": "EPC_BK_REMAP_LANE_MASK"},
    "ROUTE": {"valid": "EPC_BK_ROUTE_VALID", "ECAL": "EPC_BK_ROUTE_INDEX"},
    "ADJ": {"join-right": "EPC_BK_ADJ_JOIN_RIGHT", "join-up": "EPC_BK_ADJ_JOIN_UP"},
}

# upper-case fields whose header name does not follow the register prefix
NAMED_FIELDS = {
    ("SPARE", "SPARE_EN"): "EPC_BK_SPARE_EN",
    ("STATUS", "PARITY_INJECT"): "EPC_STATUS_PARITY_INJECT",
}

# value lists in the tables, by register, field and word
ENUMERATIONS = {
    ("MODE", "EPC_BK_MODE_CHIP"): {"ECAL": "EPC_CHIP_MODE_ECAL", "HCAL": "EPC_CHIP_MODE_HCAL",
                                   "selector": "EPC_CHIP_MODE_SELECTOR"},
    ("SEL_SLOT", "EPC_BK_SEL_SLOT_TYPE"): {"photon": "EPC_TYPE_PHOTON",
                                           "electron": "EPC_TYPE_ELECTRON",
                                           "hadron": "EPC_TYPE_HADRON",
                                           "neutral": "EPC_TYPE_PI0"},
    ("SOURCE_KIND", "EPC_BK_SOURCE_KIND_MASK"): {"ECAL": "EPC_SOURCE_ECAL",
                                                 "HCAL": "EPC_SOURCE_HCAL"},
    ("LANE_STATUS", "EPC_LANE_STATUS_SYNC"): {"hunt": "EPC_SYNC_HUNT",
                                              "confirm": "EPC_SYNC_CONFIRM",
                                              "locked": "EPC_SYNC_LOCKED"},
    ("PARITY_STATUS", "EPC_PARITY_STATUS_LUT"): {"PID": "EPC_LUT_PID", "HCAL": "EPC_LUT_HCAL0"},
    # the input RAMs have no define of their own, EPC_SPY_RAM_OUTPUT follows them
    ("SPY_ADDR", "EPC_SPY_ADDR_RAM"): {"input": None, "output": "EPC_SPY_RAM_OUTPUT"},
}

# value ranges in the tables and the header limits they fix
RANGES = {
    ("ORBIT_LEN", "EPC_ORBIT_LEN_MASK"): ("EPC_ORBIT_LEN_MIN", "EPC_ORBIT_LEN_MAX"),
    ("SEL_SLOT", "EPC_BK_SEL_SLOT_COUNT"): (None, "EPC_SEL_SLOT_COUNT_MAX"),
}

# header masks that describe values rather than register fields
VALUE_MASKS = {"EPC_BK_PID_PHOTON_MASK", "EPC_BK_PID_ELECTRON_MASK"}


def table_fields(row):
    """Every bit field of a table row as (msb, lsb, description)."""
    found = []
    for item in top_level_items(row["Fields"]):
        for part in re.split(r":\s+(?=\d)", item):
            match = re.match(r"(\d+)(?::(\d+))?\s+(?!to\b)(\S.*)", part)
            if match:
                msb = int(match.group(1))
                lsb = int(match.group(2)) if match.group(2) else msb
                found.append((msb, lsb, match.group(3)))
            elif found:
                # a value range such as "64 to 4095" belongs to the field before it
                msb, lsb, description = found[-1]
                found[-1] = (msb, lsb, f"{description}, {part}")
    return found


def field_header_name(kind, stem, description):
    named = re.match(r"([A-Z][A-Z0-9_]*)(?=\s|$|\()", description)
    if named and (stem, named.group(1)) in NAMED_FIELDS:
        return NAMED_FIELDS[(stem, named.group(1))]
    for start, name in WORDED_FIELDS.get(stem, {}).items():
        if description.startswith(start):
            return name
    if named and len(named.group(1)) > 1:
        field = named.group(1)
        if field.startswith(stem + "_"):
            field = field[len(stem) + 1:]
        return f"{field_prefix(kind, stem)}_{field}"
    return None


def table_field_names():
    """(register, header base name, msb, lsb, description) for every field of 12.2 to 12.4."""
    entries = []
    for kind, row, stem, _, _, _ in all_registers():
        for msb, lsb, description in table_fields(row):
            entries.append((kind, row["Name"], stem, field_header_name(kind, stem, description),
                            msb, lsb, description))
    return entries


def test_every_table_field_in_header():
    header = header_defines()
    problems = []
    entries = table_field_names()
    for _, register, _, name, msb, lsb, description in entries:
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        if name is None:
            problems.append(f"{register} {msb}:{lsb} {description!r} has no header name")
        elif name.endswith("_MASK"):
            if lsb != 0 or header.get(name) != mask:
                problems.append(f"{register} {msb}:{lsb}: {name} should be {mask:#010x}, "
                                f"is {header.get(name)}")
        else:
            for suffix, value in (("_SHIFT", lsb), ("_MASK", mask)):
                if header.get(name + suffix) != value:
                    problems.append(f"{register} {msb}:{lsb}: {name}{suffix} should be "
                                    f"{value:#x}, is {header.get(name + suffix)}")
    assert len(entries) >= 70, f"only {len(entries)} fields found in the register tables"
    assert not problems, "\n".join(problems)


def test_every_header_mask_in_tables():
    header = header_defines()
    claimed = {name if name.endswith("_MASK") else name + "_MASK"
               for _, _, _, name, _, _, _ in table_field_names() if name}
    extra = sorted(name for name in header
                   if name.endswith("_MASK") and name not in claimed and name not in VALUE_MASKS)
    assert not extra, f"header masks with no field in the register tables: {extra}"


def test_fields_of_a_register_do_not_overlap():
    problems = []
    by_register = {}
    for _, register, _, _, msb, lsb, _ in table_field_names():
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        if msb > 31:
            problems.append(f"{register} field {msb}:{lsb} beyond bit 31")
        if by_register.get(register, 0) & mask:
            problems.append(f"{register} field {msb}:{lsb} overlaps another field")
        by_register[register] = by_register.get(register, 0) | mask
    assert not problems, "\n".join(problems)


def test_table_values_in_header():
    header = header_defines()
    problems = []
    seen = set()
    for _, register, stem, name, msb, lsb, description in table_field_names():
        values = re.search(r"\(([^)]*)\)", description)
        if (stem, name) in ENUMERATIONS:
            seen.add((stem, name))
            words = ENUMERATIONS[(stem, name)]
            pairs = re.findall(r"(\d+)(?: to \d+)? (?!to\b)([A-Za-z]+)",
                               values.group(1) if values else "")
            found = {word for _, word in pairs}
            if found != set(words):
                problems.append(f"{register}.{name}: values {sorted(found)}, expected "
                                f"{sorted(words)}")
            for value, word in pairs:
                if words.get(word) and header.get(words[word]) != int(value):
                    problems.append(f"{register}: {words[word]} should be {value}, is "
                                    f"{header.get(words[word])}")
        if (stem, name) in RANGES:
            seen.add((stem, name))
            bounds = re.search(r"(\d+) to (\d+)", description)
            low_name, high_name = RANGES[(stem, name)]
            if not bounds:
                problems.append(f"{register}.{name}: no value range in {description!r}")
                continue
            low, high = int(bounds.group(1)), int(bounds.group(2))
            if low_name and header.get(low_name) != low:
                problems.append(f"{register}: {low_name} should be {low}")
            if header.get(high_name) != high:
                problems.append(f"{register}: {high_name} should be {high}")
            if high >= 1 << (msb - lsb + 1):
                problems.append(f"{register}: {high} does not fit in {msb}:{lsb}")
    missing = sorted(key for key in set(ENUMERATIONS) | set(RANGES) if key not in seen)
    assert not missing, f"value lists not found in the register tables: {missing}"
    assert not problems, "\n".join(problems)


def test_irq_enable_follows_irq_status():
    header = header_defines()
    status = sum(value for name, value in header.items()
                 if name.startswith("EPC_IRQ_STATUS_") and name.endswith("_MASK"))
    assert header["EPC_IRQ_ENABLE_MASK"] == status


def test_packed_tables():
    """ROUTE bytes and PID_LUT entries as the banked register table gives them."""
    header = header_defines()
    text = {row["Name"]: row["Fields"] for row in register_table("12.4")}
    route = re.search(r"byte ``s`` for slot ``s``", text["ROUTE0-31"])
    assert route, "ROUTE byte rule not found"
    assert header["EPC_BK_ROUTE_SLOT_BITS"] == 8
    assert header["EPC_BK_ROUTE_VALID_MASK"] | header["EPC_BK_ROUTE_INDEX_MASK"] < 1 << 8

    pid = re.search(r"Entries ``(\d+)i`` to ``\d+i\+(\d+)``, entry ``\d+i \+ j`` in bits "
                    r"``(\d+)j\+1:\d+j`` \(bit ``\d+j`` (\w+)\)", text["PID_LUT0-15"])
    assert pid, "PID_LUT entry rule not found"
    per_word, last, bits, low_flag = (int(pid.group(1)), int(pid.group(2)), int(pid.group(3)),
                                      pid.group(4))
    assert last == per_word - 1
    assert header["EPC_BK_PID_ENTRIES_PER_WORD"] == per_word
    assert header["EPC_BK_PID_ENTRY_BITS"] == bits
    assert per_word * header["EPC_NUM_PID_WORDS"] == header["EPC_PID_ENTRIES"]
    assert low_flag == "photon"
    assert header["EPC_BK_PID_PHOTON_MASK"] == 1 and header["EPC_BK_PID_ELECTRON_MASK"] == 2


def test_spy_limits():
    header = header_defines()
    sections = spec_sections()
    rows = re.search(r"holds four single-port RAMs of (\d+) rows", sections["15.1"])
    played = re.search(r"replay rows 0 to (\d+) in\s+a loop", sections["15.3"])
    assert rows and played, "spy RAM size or playback rows not found"
    assert header["EPC_SPY_ROWS"] == int(rows.group(1))
    assert header["EPC_SPY_PLAY_ROWS"] == int(played.group(1)) + 1
    assert header["EPC_SPY_ADDR_ROW_MASK"] == header["EPC_SPY_ROWS"] - 1


# ----------------------------------------------------------------------------
# Field widths of the RTL include files
# ----------------------------------------------------------------------------
def field_width(header, name):
    mask = header[name + "_MASK"] if name + "_MASK" in header else header[name]
    mask >>= header.get(name + "_SHIFT", 0)
    assert mask and mask & (mask + 1) == 0, f"{name} is not one contiguous field"
    return mask.bit_length()


# RTL width or count and the header fields that must have it
RTL_WIDTHS = {
    "EPC_BX_W": ["EPC_COMMIT_BX", "EPC_ORBIT_LEN", "EPC_BCR_OFFSET", "EPC_SPY_TRIGGER_BX",
                 "EPC_LANE_STATUS_DISTANCE"],
    "EPC_CNT_W": ["EPC_LANE_CNT", "EPC_BCR_ERRORS"],
    "EPC_DELAY_W": ["EPC_DELAY_H_LEFT", "EPC_DELAY_H_DOWN", "EPC_DELAY_ALIGN"],
    "EPC_PHASE_W": ["EPC_DELAY_RELEASE_PHASE", "EPC_LANE_LATENCY_CYCLES",
                    "EPC_LANE_STATUS_PHASE"],
    "EPC_LAT_CROSS_W": ["EPC_LANE_LATENCY_CROSSINGS"],
    "EPC_EPOCH_W": ["EPC_STATUS_EPOCH", "EPC_STATUS_OUT_EPOCH"],
    "EPC_IRQ_W": ["EPC_IRQ_ENABLE"],
    "EPC_FRAC_W": ["EPC_BK_FRACTION"],
    "EPC_NUM_LANES": ["EPC_BK_LANE_ENABLE", "EPC_SPY_INJECT", "EPC_SPY_CRC_KEEP"],
    "EPC_LANE_IDX_W": ["EPC_BK_SPARE_LANE", "EPC_BK_REMAP_LANE", "EPC_BK_OUT_LANE_ID_MAXIMA",
                       "EPC_BK_OUT_LANE_ID_HALO_DOWN", "EPC_BK_OUT_LANE_ID_HALO_LEFT",
                       "EPC_BK_OUT_LANE_ID_CANDIDATES", "EPC_SPY_GAP_LANE"],
    "EPC_NUM_SOURCES": ["EPC_BK_SOURCE_KIND"],
    "EPC_SUM_W": ["EPC_BK_SEL_SLOT_MIN_ET"],
    "EPC_SEL_TYPE_W": ["EPC_BK_SEL_SLOT_TYPE"],
    "EPC_SEL_COUNT_W": ["EPC_BK_SEL_SLOT_COUNT"],
    "EPC_SPY_ADDR_W": ["EPC_SPY_ADDR_ROW", "EPC_SPY_STATUS_START", "EPC_SPY_STATUS_END",
                       "EPC_SPY_GAP_FIRST", "EPC_SPY_GAP_LAST"],
    "EPC_ET_W": ["EPC_MON_THRESHOLD"],
    "EPC_COLS": ["EPC_BK_ADJ_JOIN_RIGHT", "EPC_BK_ADJ_JOIN_UP"],
}

# RTL value and the header value that must equal it
RTL_VALUES = {
    "EPC_ORBIT_MIN": "EPC_ORBIT_LEN_MIN",
    "EPC_SEL_COUNT_MAX": "EPC_SEL_SLOT_COUNT_MAX",
    "EPC_SEL_SLOTS": "EPC_NUM_SEL_SLOTS",
    "EPC_HC_SLOTS": "EPC_HLUT_SLOTS",
    "EPC_SPY_DEPTH": "EPC_SPY_ROWS",
    "EPC_SPY_IN_RAMS": "EPC_SPY_RAM_OUTPUT",
    "EPC_NUM_BLOCKS": "EPC_MON_COUNT_WORDS",
    "EPC_ROWS": "EPC_NUM_ADJ_WORDS",
    "EPC_NUM_OUT_LANES": "EPC_HLUT_SLOTS",
    "EPC_MODE_SEL": "EPC_CHIP_MODE_SELECTOR",
}


def test_rtl_widths_match_header():
    header = header_defines()
    rtl = {**vh_localparams(DEFS_VH), **vh_localparams(REGS_VH)}
    problems = []
    for rtl_name, names in RTL_WIDTHS.items():
        for name in names:
            if field_width(header, name) != rtl[rtl_name]:
                problems.append(f"{name} is {field_width(header, name)} bits, "
                                f"{rtl_name} = {rtl[rtl_name]}")
    for rtl_name, name in RTL_VALUES.items():
        if header.get(name) != rtl[rtl_name]:
            problems.append(f"{name} = {header.get(name)}, {rtl_name} = {rtl[rtl_name]}")

    # derived sizes
    derived = {
        "EPC_ORBIT_LEN_MAX": (1 << rtl["EPC_BX_W"]) - 1,
        "EPC_NUM_REMAP_WORDS": rtl["EPC_NUM_LANES"],
        "EPC_NUM_ROUTE_WORDS": rtl["EPC_NUM_BLOCKS"] * (1 << rtl["EPC_QUAD_W"]),
        "EPC_HLUT_ROWS": rtl["EPC_HLUT_DEPTH"] // 2,
        "EPC_SPY_DATA_WORDS": rtl["EPC_SPY_IN_W"] // rtl["EPC_WORD_W"],
        "EPC_BK_ROUTE_VALID_SHIFT": rtl["EPC_HC_ROUTE_W"] - 1,
        "EPC_BK_PID_PHOTON_MASK": 1 << rtl["EPC_FLAG_PHOTON"],
        "EPC_BK_PID_ELECTRON_MASK": 1 << rtl["EPC_FLAG_ELECTRON"],
    }
    for name, value in derived.items():
        if header.get(name) != value:
            problems.append(f"{name} = {header.get(name)}, RTL gives {value}")
    if (header["EPC_HLUT_SLOT_STRIDE"] // 4) != header["EPC_HLUT_ROWS"]:
        problems.append("HCAL LUT slot stride does not hold exactly its rows")
    if rtl["EPC_LSTAT_LAT_LSB"] + rtl["EPC_LAT_W"] != 32:
        problems.append("LANE_STATUS latency field does not end at bit 31")
    if (field_width(header, "EPC_LANE_STATUS_PHASE") + field_width(header, "EPC_LANE_STATUS_DISTANCE")
            != rtl["EPC_LAT_W"]):
        problems.append("LANE_STATUS phase and distance do not fill EPC_LAT_W")
    assert not problems, "\n".join(problems)
