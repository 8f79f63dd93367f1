#!/usr/bin/env python3
# ============================================================================
# draw.py : one-time draw of the mutant lines
# ============================================================================
"""Append the mutant rows of newly passing units, of growth units or of the top-up."""

from __future__ import annotations

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT    = Path(__file__).resolve().parents[2]
TABLE   = ROOT / "dv" / "mutants" / "mutants.tsv"
TOTAL   = 30
COLUMNS = 9
SEED    = "epicenter-l0calo-mutants"

# ----------------------------------------------------------------------------
# Units of the first release
# ----------------------------------------------------------------------------
# The shares were set at the first draw, from the line counts of the units
# built then and the estimates of the units still to come. They stay frozen,
# so that every later draw keeps its unit's share of the 30.
SIZES = {
    "lane_rx":     519,
    "bx_timer":    190,
    "align":       709,
    "tower":       266,
    "cluster":     404,
    "maxfind":     214,
    "pid":         365,
    "framer":      229,
    "cfg":        1375,
    "topn":       3200,
    "hcal":       1400,
    "spy":        2000,
    "monitor":     600,
    "failover":    800,
    "cfg_growth": 1200,
}

# Units that later features add draw at the first release's rate of rows per
# size, and never fewer than MIN_ROWS, with the line count of their file when
# its own tests first passed.
LATER_SIZES = {
    "cog":               295,
    "pi0":               256,
    "pid_pi0":            79,
    "topn_pi0":          141,
    "cfg_pi0":            56,
    "bx_timer_121":       40,
    "failover_121":        5,
    "monitor_121":        20,
    "hcal_121":            7,
    "failover_121_off":    4,
}

# A growth unit holds the lines that a feature or a corrective release added
# to the files of a unit drawn before it, sized by those lines. Its pool is
# taken from a diff against the last commit before the change, which is fixed
# here because a diff against any later commit would miss the change's own
# lines, and the older lines already had their draw. The top level has no
# growth unit, because the lines that release 1.2.1 added to it are one
# declaration and two port connections, which no operator changes. The
# failover drop with failover disabled came after the release's first growth
# draw, so its lines are taken against the commit just before that change.
PI0_BASE          = "e87b78af509b2ca215289df9ca4dc7e0833f5fff"
RELEASE_121_BASE  = "e1199dce8dc70e6841154a8b4df81117a0aeca5f"
FAILOVER_OFF_BASE = "8b32439fb1f3a987e00e026e25c6d16de63813da"
GROWTH = {
    "pid_pi0":          PI0_BASE,
    "topn_pi0":         PI0_BASE,
    "cfg_pi0":          PI0_BASE,
    "bx_timer_121":     RELEASE_121_BASE,
    "failover_121":     RELEASE_121_BASE,
    "monitor_121":      RELEASE_121_BASE,
    "hcal_121":         RELEASE_121_BASE,
    "failover_121_off": FAILOVER_OFF_BASE,
}

CFG_FILES = ["rtl/cfg/epc_cfg.v", "rtl/cfg/epc_cfg_apb.v", "rtl/cfg/epc_cfg_bank.v",
             "rtl/cfg/epc_cfg_commit.v", "rtl/cfg/epc_cfg_setup.v"]
FILES = {
    "lane_rx":    ["rtl/rx/epc_lane_rx.v", "rtl/rx/epc_rx_counter.v", "rtl/common/epc_crc16_d32.v"],
    "bx_timer":   ["rtl/align/epc_bx_timer.v"],
    "align":      ["rtl/align/epc_align.v", "rtl/align/epc_align_xbar.v", "rtl/align/epc_halo_tx.v"],
    "tower":      ["rtl/cluster/epc_tower.v"],
    "cluster":    ["rtl/cluster/epc_cluster.v"],
    "maxfind":    ["rtl/pid/epc_maxfind.v"],
    "pid":        ["rtl/pid/epc_pid.v"],
    "framer":     ["rtl/out/epc_out_framer.v"],
    "cfg":        CFG_FILES,
    "topn":       ["rtl/topn/epc_topn.v", "rtl/topn/epc_topn_count.v", "rtl/topn/epc_topn_prefix.v",
                   "rtl/topn/epc_topn_slot.v", "rtl/topn/epc_topn_stage.v"],
    "hcal":       ["rtl/hcal/epc_hcal_comb.v", "rtl/hcal/epc_hcal_lut.v"],
    "spy":        ["rtl/spy/epc_spy.v", "rtl/spy/epc_spy_play.v"],
    "monitor":    ["rtl/spy/epc_monitor.v", "rtl/spy/epc_monitor_popcount.v"],
    "failover":   ["rtl/align/epc_align_failover.v"],
    "cfg_growth": CFG_FILES,
    "cog":        ["rtl/pid/epc_cog.v"],
    "pi0":        ["rtl/pid/epc_pi0.v"],
}
FILES["pid_pi0"] = FILES["pid"]
FILES["topn_pi0"] = FILES["topn"]
FILES["cfg_pi0"] = CFG_FILES
FILES["bx_timer_121"] = FILES["bx_timer"]
FILES["failover_121"] = FILES["failover"]
FILES["monitor_121"] = FILES["monitor"]
FILES["hcal_121"] = FILES["hcal"]
FILES["failover_121_off"] = FILES["failover"]

# Every unit of GROUPS holds at least MIN_ROWS rows. A unit below that after
# its share gets top-up rows, one control and one data line first.
MIN_ROWS = 2
GROUPS = {
    "lane_rx":  FILES["lane_rx"],
    "bx_timer": FILES["bx_timer"],
    "align":    ["rtl/align/epc_align.v", "rtl/align/epc_align_xbar.v",
                 "rtl/align/epc_align_failover.v"],
    "halo_tx":  ["rtl/align/epc_halo_tx.v"],
    "tower":    FILES["tower"],
    "cluster":  FILES["cluster"],
    "maxfind":  FILES["maxfind"],
    "pid":      FILES["pid"],
    "hcal":     FILES["hcal"],
    "topn":     FILES["topn"],
    "framer":   FILES["framer"],
    "cfg":      CFG_FILES,
    "spy":      FILES["spy"],
    "monitor":  FILES["monitor"],
    "cog":      FILES["cog"],
    "pi0":      FILES["pi0"],
}

# first catching test of each unit, changed per row only when a run needs it
TESTS = {
    "lane_rx":    "dv/unit/lane_rx/test_lane_rx_unit.py::test_lane_rx_unit[tags_and_rows]",
    "bx_timer":   "dv/tests/test_lane_path.py::test_lane_path[short_orbit]",
    "align":      "dv/tests/test_lane_path.py::test_lane_path[lane_errors]",
    "halo_tx":    "dv/tests/test_lane_path.py::test_lane_path[lane_errors]",
    "tower":      "dv/tests/test_cluster_path.py::test_cluster_path[random_crossings_2x2]",
    "cluster":    "dv/unit/cluster/test_cluster_unit.py::test_cluster_unit[random_masks_3x3]",
    "maxfind":    "dv/unit/cluster/test_cluster_unit.py::test_cluster_unit[random_showers_both_modes]",
    "pid":        "dv/tests/test_cluster_path.py::test_cluster_path[pid_lut_and_erase]",
    "framer":     "dv/tests/test_cluster_path.py::test_cluster_path[random_crossings_2x2]",
    "cfg":        "dv/tests/test_registers.py::test_registers[bank_views]",
    "topn":       "dv/unit/topn/test_topn_unit.py::test_topn_unit[random_crossings]",
    "hcal":       "dv/tests/test_hcal.py::test_hcal[random_crossings]",
    "spy":        "dv/tests/test_spy.py::test_spy[inject_showers]",
    "monitor":    "dv/tests/test_monitor.py::test_monitor[counts_over_random_crossings]",
    "failover":   "dv/tests/test_failover.py::test_failover[link_dies_mid_run]",
    "cfg_growth": "dv/tests/test_registers.py::test_registers[bank_views]",
    "cog":        "dv/unit/cog/test_cog_unit.py::test_cog_unit[divider_sweep]",
    "pi0":        "dv/unit/pi0/test_pi0_unit.py::test_pi0_unit[random_crossings]",
    "pid_pi0":    "dv/tests/test_pi0.py::test_pi0[ranking]",
    "topn_pi0":   "dv/unit/topn/test_topn_unit.py::test_topn_unit[pion_random_crossings]",
    "cfg_pi0":    "dv/tests/test_registers.py::test_registers[bank_views]",
    "bx_timer_121": "dv/tests/test_first_bcr_window.py::test_first_bcr_window[first_bcr_ecal]",
    "failover_121": "dv/tests/test_failover_disabled_latch.py::"
                    "test_failover_disabled_latch[disabled_lane_frees_spare_0]",
    "monitor_121":  "dv/tests/test_monitor_restart.py::test_monitor_restart[release_phase_8]",
    "hcal_121":     "dv/tests/test_hcal_entry_pair.py::test_hcal_entry_pair[phase0_level]",
    "failover_121_off": "dv/tests/test_failover_drop_probe.py::"
                        "test_failover_drop_probe[failover_off_drops_latch]",
}

# ----------------------------------------------------------------------------
# Line pools
# ----------------------------------------------------------------------------
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|parameter\b|"
                  r"localparam\b|genvar\b|integer\b|for\s*\(|function\b|task\b|\.)")
DECLARATION = re.compile(r"^\s*(reg|wire)\b[^=]*;")
# A keyword counts only as a whole part of a name, so that block, threshold or
# spare_ do not read as lock, hold or re_.
CONTROL = re.compile(r"\bif\s*\(|\bcase\b|(?<![A-Za-z0-9])(valid|en|enable|state|phase|strobe|"
                     r"first|last|lock|commit|arm|disarm|cnt|count|seq|sync|restart|we|re|ready|"
                     r"err|hunt|miss|pending|busy|shift|emit|done|clear|irq|mode|hold|select)"
                     r"(ed|es|s|ing|er|or)?(?![A-Za-z])")


def logic_lines(path: Path) -> list:
    """(line number, text) of the lines that hold logic, comments stripped."""
    lines = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0].rstrip()
        if not code.strip() or SKIP.match(code) or DECLARATION.match(code):
            continue
        lines.append((number, code))
    return lines


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def close_paren(text: str, start: int) -> int:
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def invert_condition(code: str):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = close_paren(code, start)
    if end < 0:
        return None
    return code[:start + 1] + "!(" + code[start + 1:end] + ")" + code[end:]


def swap_and_or(code: str):
    for old, new in (("&&", "||"), ("||", "&&"), (" & ", " | "), (" | ", " & ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def change_compare(code: str):
    rhs_start = code.find("<=") + 2 if re.search(r"\w\s*<=", code) else 0
    for old, new in ((" == ", " != "), (" != ", " == "), (" >= ", " > "), (" > ", " >= "),
                     (" < ", " <= ")):
        position = code.find(old, rhs_start)
        if position >= 0:
            return code[:position] + new + code[position + len(old):]
    return None


def change_constant(code: str):
    rhs_start = max(code.find("="), 0)
    match = re.compile(r"(\d+)'([dh])([0-9a-fA-F]+)\b").search(code, rhs_start)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3)
    value = int(digits, 16 if base == "h" else 10)
    value = value - 1 if value > 0 else value + 1
    if value >= 1 << width:
        return None
    digits = f"{value:x}" if base == "h" else str(value)
    return code[:match.start()] + f"{width}'{base}{digits}" + code[match.end():]


def swap_mux(code: str):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", code)
    if not match or match.group(1) == match.group(2):
        return None
    return (code[:match.start()] + f"? {match.group(2)} : {match.group(1)};"
            + code[match.end():])


OPERATORS = {
    "invert condition": invert_condition,
    "swap and/or":      swap_and_or,
    "change compare":   change_compare,
    "constant by one":  change_constant,
    "swap mux inputs":  swap_mux,
}


def faults(code: str) -> list:
    return [(name, new) for name, operator in OPERATORS.items()
            if (new := operator(code)) is not None and new != code]


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def shares() -> dict:
    """Share of the 30 per unit, largest remainder over the frozen sizes."""
    total = sum(SIZES.values())
    exact = {unit: TOTAL * size / total for unit, size in SIZES.items()}
    counts = {unit: int(value) for unit, value in exact.items()}
    spare = TOTAL - sum(counts.values())
    for unit in sorted(exact, key=lambda unit: exact[unit] - counts[unit], reverse=True)[:spare]:
        counts[unit] += 1
    for unit, size in LATER_SIZES.items():
        counts[unit] = max(MIN_ROWS, round(TOTAL * size / total))
    return counts


def shuf(items: list, count: int, label: str) -> list:
    """``count`` items drawn by shuf with a fixed random source."""
    if count == 0 or not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{SEED}/{label}/{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def changed_lines(name: str, base: str) -> set:
    """Numbers of the lines of ``name`` added or changed since commit ``base``."""
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", base, "--", name],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"error: no diff of {name} against {base}: {result.stderr.strip()}")
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first, count = int(hunk.group(1)), int(hunk.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def pools(files: list, taken: set, base=None) -> dict:
    """Control and data lines of ``files`` that hold a fault and are not in the table.

    With ``base``, only the lines added or changed since that commit count.
    """
    lines = {"control": [], "data": []}
    for name in files:
        changed = changed_lines(name, base) if base else None
        for number, code in logic_lines(ROOT / name):
            if changed is not None and number not in changed:
                continue
            if faults(code) and (name, code.strip()) not in taken:
                kind = "control" if CONTROL.search(code) else "data"
                lines[kind].append(f"{name}:{number}")
    return lines


def make_rows(unit: str, picks: list, label: str) -> list:
    rows = []
    chooser = random.Random(label)
    for pick in picks:
        name, number = pick.rsplit(":", 1)
        code = (ROOT / name).read_text().splitlines()[int(number) - 1].split("//")[0].rstrip()
        operator, new = chooser.choice(faults(code))
        kind = "control" if CONTROL.search(code) else "data"
        rows.append([unit, name, number, kind, operator, code.strip(), new.strip(), TESTS[unit]])
    return rows


def draw(unit: str, count: int, control_first: bool, taken: set) -> list:
    lines = pools(FILES[unit], taken, GROWTH.get(unit))
    control = (count + (1 if control_first else 0)) // 2
    picks = shuf(lines["control"], control, f"{unit}/control")
    picks += shuf(lines["data"], count - len(picks), f"{unit}/data")
    return make_rows(unit, picks, f"{SEED}/{unit}")


def top_up(group: str, existing: list, taken: set) -> list:
    """Rows that bring ``group`` to MIN_ROWS, the kinds it lacks first.

    A group already at MIN_ROWS gets none, so a repeated top-up adds rows only
    where a row has left the table.
    """
    held = [row for row in existing if row[2] in GROUPS[group]]
    missing = MIN_ROWS - len(held)
    if missing <= 0:
        return []
    kinds = {row[4] for row in held}
    order = [kind for kind in ("control", "data") if kind not in kinds]
    order += [kind for kind in ("control", "data") if kind in kinds]
    wanted = {"control": 0, "data": 0}
    for position in range(missing):
        wanted[order[position % len(order)]] += 1

    # a kind whose pool is short hands its rows to the other
    lines = pools(GROUPS[group], taken)
    for kind, other in (("control", "data"), ("data", "control")):
        short = max(0, wanted[kind] - len(lines[kind]))
        wanted[kind] -= short
        wanted[other] += short

    picks = []
    for kind in ("control", "data"):
        picks += shuf(lines[kind], wanted[kind], f"{group}/top-up/{kind}")
    return make_rows(group, picks, f"{SEED}/{group}/top-up")


def main() -> int:
    parser = argparse.ArgumentParser(description="Append the mutant rows of units to the table.")
    parser.add_argument("units", nargs="*", help=f"units whose share is drawn: {' '.join(FILES)}")
    parser.add_argument("--top-up", action="store_true",
                        help=f"bring every unit of GROUPS to {MIN_ROWS} rows")
    arguments = parser.parse_args()

    text = TABLE.read_text() if TABLE.is_file() else ""
    existing = [line.split("\t") for line in text.splitlines()
                if line and not line.startswith("#")]
    broken = [row[0] for row in existing if len(row) != COLUMNS]
    if broken:
        print(f"error: rows {' '.join(broken)} do not have {COLUMNS} columns", file=sys.stderr)
        return 1
    drawn = {row[1] for row in existing}
    for unit in arguments.units:
        if unit not in FILES:
            print(f"error: {unit} is not a unit", file=sys.stderr)
            return 1
        if unit in drawn:
            print(f"error: {unit} already has rows, a unit is drawn once", file=sys.stderr)
            return 1

    # Row numbers follow the last id, so that a row that left keeps its gap.
    taken = {(row[2], row[6]) for row in existing}
    counts = shares()
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    control_first = sum(1 for row in existing if row[4] == "control") <= len(existing) / 2
    new_rows = []
    for unit in arguments.units:
        rows = draw(unit, counts[unit], control_first, taken)
        # A growth unit takes every line of a short pool, because most lines
        # that a feature adds are declarations, port maps or bit constants,
        # which no operator changes.
        if len(rows) != counts[unit] and (unit not in GROWTH or not rows):
            print(f"error: {unit} has lines for {len(rows)} of its {counts[unit]} rows",
                  file=sys.stderr)
            return 1
        if len(rows) != counts[unit]:
            print(f"note: {unit} has lines for {len(rows)} of its {counts[unit]} rows",
                  file=sys.stderr)
        for row in rows:
            new_rows.append([f"m{next_id:02d}", *row])
            taken.add((row[1], row[5]))
            next_id += 1
        control_first = not control_first if counts[unit] % 2 else control_first

    if arguments.top_up:
        for group in GROUPS:
            for row in top_up(group, existing + new_rows, taken):
                new_rows.append([f"m{next_id:02d}", *row])
                taken.add((row[1], row[5]))
                next_id += 1

    rule = "# " + "=" * 76 + "\n"
    header = (rule
              + "# mutants.tsv : one-line RTL faults drawn by draw.py\n"
              + rule
              + "# Rows are appended by draw.py and never redrawn. run.py applies each fault\n"
                "# to a copy of rtl/, never to the design itself. The test column names the\n"
                "# catching test, the reason of a row that its eqy proof settles as\n"
                "# equivalent, or the reason of a waived row.\n"
                "# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
    # A last row without its newline would take the first new row onto its line.
    with TABLE.open("a") as table:
        if text and not text.endswith("\n"):
            table.write("\n")
        if not existing:
            table.write(header)
        table.write("".join("\t".join(row) + "\n" for row in new_rows))
    for row in new_rows:
        print("\t".join(row[:6]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
