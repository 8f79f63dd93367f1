# ============================================================================
# fcov.py : functional coverage bins of the test plan
# ============================================================================
"""Bins of the test plan's cover points, hit by the model and the environment.

Recording is on only in a simulation started by ``sim.run`` while EPC_FCOV
names a folder (``make coverage``). Each simulation then writes the bins it
hit to its own JSON file, rewritten whenever a new bin is hit, so a run that
ends early still leaves what it reached.
"""

from __future__ import annotations

import json
import os
from pathlib import Path

# ----------------------------------------------------------------------------
# Bins
# ----------------------------------------------------------------------------
BINS = {
    "mode/ecal/2x2":             "ECAL mode crossing, 2x2 clusters",
    "mode/ecal/3x3":             "ECAL mode crossing, 3x3 local maxima",
    "mode/hcal/2x2":             "HCAL mode crossing, 2x2 clusters",
    "mode/hcal/3x3":             "HCAL mode crossing, 3x3 local maxima",
    "mode/selector":             "Selector mode crossing",
    "commit/fired":              "Armed commit taking effect at COMMIT_BX",
    "commit/last_bx":            "Commit at the last BX ID of the orbit",
    "commit/first_bx":           "Commit at BX ID 0, right after the orbit wrap",
    "commit/disarmed":           "Armed commit withdrawn by DISARM",
    "degraded/crc":              "Crossing degraded by a CRC error",
    "degraded/bx_id":            "Crossing degraded by a BX ID mismatch",
    "degraded/lane_id":          "Crossing degraded by a lane ID mismatch",
    "degraded/realignment":      "Crossing degraded by a lane in realignment",
    "degraded/failover":         "Crossing degraded while its lane fails over to the spare",
    "degraded/sender":           "Crossing degraded by the sender's degraded bit",
    "degraded/pid_parity":       "Crossing degraded by a PID LUT parity error",
    "degraded/hcal_parity":      "Crossing degraded by an HCAL match LUT parity error",
    "degraded/setup_write":      "Crossing degraded by a setup write that moves the timeline",
    "degraded/restart":          "Crossing degraded by a BCR that moves the timeline",
    "failover/main":             "Failover latched at the main read point",
    "failover/left":             "Failover latched at the left halo read point",
    "failover/down":             "Failover latched at the down halo read point",
    "failover/clear":            "FAILOVER_CLEAR written",
    "failover/drop_unused":      "Latch dropped because the point no longer evaluates its lane",
    "parity/pid":                "PID LUT read with a parity error",
    "parity/hcal0":              "HCAL match LUT slot 0 lookup with a parity error",
    "parity/hcal1":              "HCAL match LUT slot 1 lookup with a parity error",
    "parity/hcal2":              "HCAL match LUT slot 2 lookup with a parity error",
    "parity/hcal3":              "HCAL match LUT slot 3 lookup with a parity error",
    "parity/inject":             "PARITY_INJECT written",
    "selector/count0":           "Selector slot with COUNT 0 and an eligible input",
    "selector/count1":           "Selector slot with COUNT 1, filled",
    "selector/count2":           "Selector slot with COUNT 2, filled",
    "selector/count3":           "Selector slot with COUNT 3, filled",
    "selector/count4":           "Selector slot with COUNT 4, filled",
    "selector/overflow":         "Selector slot with more eligible inputs than COUNT",
    "selector/tie_at_cut":       "Equal ET on both sides of the COUNT cut, lower address chosen",
    "selector/et_at_min":        "Input of the slot's type with ET equal to MIN_ET, not eligible",
    "position/ecal/2x2":         "ECAL maximum with a nonzero offset, 2x2 clusters",
    "position/ecal/3x3":         "ECAL maximum with a nonzero offset, 3x3 local maxima",
    "position/hcal/2x2":         "HCAL maximum with a nonzero offset, 2x2 clusters",
    "position/hcal/3x3":         "HCAL maximum with a nonzero offset, 3x3 local maxima",
    "position/edge_2x2":         "2x2 offset of -4 or +4, all energy in one column or row",
    "position/edge_3x3":         "3x3 offset of -6 or +6",
    "position/half_away":        "Offset quotient exactly half way, rounded away from zero",
    "position/raw_zero":         "Maximum with raw sum 0, zero offsets",
    "position/no_candidate":     "3x3 block without a qualified candidate, zero offsets",
    "position/saturated":        "Saturated maximum with offsets from the unsaturated ETs",
    "position/masked":           "Offsets of a cluster with a nonzero tower cut off by a mask",
    "position/halo":             "Offsets of a cluster that includes a halo tower",
    "position/erased":           "Erased maximum, offsets zero in the maxima frame only",
    "position/hcal_added":       "HCAL maximum with ECAL energy added, offsets kept",
    "position/hcal_alone":       "HCAL maximum without matching ECAL energy, offsets kept",
    "position/selector_full":    "Selector slot with four candidates, offsets forwarded",
    "position/selector_partial": "Selector slot with one to three candidates, offsets forwarded",
    "pi0/tag":                   "Pair tagged, M inside the window",
    "pi0/below_lo":              "Pair formed with M below PI0_MASS_LO, not tagged",
    "pi0/above_hi":              "Pair formed with M above PI0_MASS_HI, not tagged",
    "pi0/at_lo":                 "Pair tagged with M equal to PI0_MASS_LO",
    "pi0/at_hi":                 "Pair tagged with M equal to PI0_MASS_HI",
    "pi0/few_photons":           "ENABLE set with fewer than two photons, no pair",
    "pi0/disabled":              "ENABLE clear with two or more photons, no pair",
    "pi0/three_photons":         "Three or more photons, the two leading paired",
    "pi0/et_tie":                "Photons of equal ET, the lower block taken first",
    "pi0/electron_excluded":     "Electron maximum above MIN_ET, not a photon",
    "pi0/min_et_equal":          "Photon-only maximum with ET equal to MIN_ET, not a photon",
    "pi0/tag_3x3":               "Pair tagged in 3x3 mode",
    "pi0/columns_0_15":          "Pair in columns 0 and 15",
    "pi0/rows_0_31":             "Pair in rows 0 and 31",
    "pi0/slot_selected":         "Type-3 slot selecting a neutral-pion input",
    "pi0/pair_et_saturated":     "Type-3 candidate with its pair ET saturated at 1023",
    "pi0/beside_photon":         "One input selected by a photon slot and a type-3 slot",
    "pi0/pair_et_tie":           "Type-3 candidate whose pair ET equals another eligible input's",
    "mask/halo_right":           "Join-right of column 15 cut, halo column split off",
    "mask/halo_up":              "Join-up of row 31 cut, halo row split off",
    "mask/cell_size":            "Join cut inside the chip's own towers",
    "spy/capture_triggered":     "Capture stopped by its trigger window",
    "spy/capture_stopped":       "Capture stopped by a write clearing CAPTURE",
    "spy/capture_wrapped":       "Capture that wrapped past row 255",
    "spy/capture_reprogrammed":  "SPY_TRIGGER_BX or SPY_POST written during a capture",
    "spy/ram0":                  "Readout or load of input RAM 0",
    "spy/ram1":                  "Readout or load of input RAM 1",
    "spy/ram2":                  "Readout or load of input RAM 2",
    "spy/ram_out":               "Readout or load of the output RAM",
    "inject/header":             "Played frame with a marker, BX ID and CRC regenerated",
    "inject/unmarked":           "Played frame without a marker, played as stored",
    "inject/some_lanes":         "SPY_INJECT with some lanes replaced",
    "inject/all_lanes":          "SPY_INJECT with all 24 lanes replaced",
    "inject/playback_stop":      "Write clearing PLAYBACK",
    "monitor/snapshot":          "MON_CTRL snapshot",
    "monitor/clear":             "MON_CTRL clear",
    "monitor/restart_cut":       "Crossing not counted because a BCR restart cut its release",
}

_path = os.environ.get("EPC_FCOV_FILE")
_hits: set = set()


# ----------------------------------------------------------------------------
# Recording
# ----------------------------------------------------------------------------
def enabled() -> bool:
    return _path is not None


def missing(*names: str) -> bool:
    """True while recording is on and one of ``names`` is not hit yet."""
    return _path is not None and not _hits.issuperset(names)


def hit(name: str) -> None:
    if _path is None or name in _hits:
        return
    if name not in BINS:
        raise KeyError(f"unknown coverage bin {name}")
    _hits.add(name)
    path = Path(_path)
    scratch = path.with_suffix(".tmp")
    scratch.write_text(json.dumps(sorted(_hits)))
    scratch.replace(path)


def load(folder) -> dict:
    """Hit count per bin, counted in simulations, from the files in ``folder``."""
    counts = {name: 0 for name in BINS}
    for path in sorted(Path(folder).glob("*.json")):
        names = json.loads(path.read_text())
        if not isinstance(names, list):
            raise ValueError(f"{path}: not a list of bins")
        for name in names:
            if name not in counts:
                raise ValueError(f"{path}: unknown coverage bin {name}")
            counts[name] += 1
    return counts
