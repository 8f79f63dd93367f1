# ============================================================================
# cases.py : loader of the stored test inputs
# ============================================================================
"""Test inputs that the project writes itself, from dv/tests/cases.

The folder is found from the repository root, so that the cocotb processes and
pytest read the same files wherever they run.
"""

from __future__ import annotations

import csv
import json
from functools import lru_cache
from pathlib import Path
from typing import Dict, List, Optional, Tuple

import numpy as np

ROOT        = Path(__file__).resolve().parents[2]
CASES       = ROOT / "dv" / "tests" / "cases"
IMAGE_SHAPE = (33, 17)


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def path_of(name: str) -> Path:
    """A file of the cases folder. Fails when it does not exist."""
    path = CASES / name
    if not path.is_file():
        raise FileNotFoundError(f"test input {path} does not exist")
    return path


def _text_lines(name: str) -> List[str]:
    lines = []
    for line in path_of(name).read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            lines.append(line)
    return lines


def _grid(name: str, shape: Tuple[int, int]) -> np.ndarray:
    rows = [[int(value) for value in line.split()] for line in _text_lines(name)]
    grid = np.array(rows, dtype=np.int64)
    if grid.shape != shape:
        raise ValueError(f"{path_of(name)}: {grid.shape[0]} x {grid.shape[1:]} values, "
                         f"expected {shape}")
    return grid


# ----------------------------------------------------------------------------
# Seeds
# ----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def _seed_table() -> Dict[Tuple[str, str], List[int]]:
    table: Dict[Tuple[str, str], List[int]] = {}
    rows = csv.reader(_text_lines("seeds.csv"))
    if next(rows) != ["module", "name", "seed"]:
        raise ValueError(f"{path_of('seeds.csv')}: header is not module,name,seed")
    for module, name, seed in rows:
        table.setdefault((module, name), []).append(int(seed))
    return table


def seeds_of(module: str, name: str) -> List[int]:
    """Every seed listed for ``name`` in ``module``, in file order."""
    seeds = _seed_table().get((module, name))
    if not seeds:
        raise KeyError(f"no seed for {module} {name} in {path_of('seeds.csv')}")
    return list(seeds)


def seed_of(module: str, name: str) -> int:
    """The one seed listed for ``name`` in ``module``."""
    seeds = seeds_of(module, name)
    if len(seeds) != 1:
        raise ValueError(f"{module} {name} has {len(seeds)} seeds, expected one")
    return seeds[0]


# ----------------------------------------------------------------------------
# Tower images
# ----------------------------------------------------------------------------
def tower_images(group: str) -> Dict[str, np.ndarray]:
    """Images of images/<group>/, by file name with spaces for underscores."""
    folder = CASES / "images" / group
    files = sorted(folder.glob("*.txt"))
    if not files:
        raise FileNotFoundError(f"no tower image in {folder}")
    return {path.stem.replace("_", " "): _grid(str(path.relative_to(CASES)), IMAGE_SHAPE)
            for path in files}


def playback_towers(name: str) -> np.ndarray:
    """Tower ET of a spy playback pattern, one row per tower lane."""
    return _grid(f"spy/{name}.txt", (16, 32))


# ----------------------------------------------------------------------------
# LUT tables
# ----------------------------------------------------------------------------
def pid_table(name: str) -> List[int]:
    """The 256 PID LUT flags, match bits by preshower bits."""
    return [int(value) for value in _grid(f"pid_lut/{name}.txt", (16, 16)).flatten()]


def hcal_directed(name: str) -> List[List[dict]]:
    """Crossings of directed HCAL cases, fields as the Case class of the tests takes them."""
    crossings = json.loads(path_of(f"hcal/{name}.json").read_text())["crossings"]
    return [[{"name": case["name"],
              "anchor": tuple(case["anchor"]),
              "towers": {(column, row): et for column, row, et in case["towers"]},
              "routes": list(case["routes"]),
              "ecal": {index: (et, address) for index, et, address in case["ecal"]},
              "matching": set(case["matching"]),
              "et": case["et"],
              "flags": case["flags"]}
             for case in crossing] for crossing in crossings]


def hcal_case_tables(name: str):
    """ROUTE entries (None for an empty slot) and match LUT rows of a directed HCAL set."""
    route: List[List[Optional[int]]] = []
    for line in _text_lines(f"hcal/{name}_route.csv")[1:]:
        route.append([None if entry == "-" else int(entry) for entry in line.split(",")[1:]])
    rows = [[int(value, 16) for value in line.split(",")[1:]]
            for line in _text_lines(f"hcal/{name}_lut.csv")[1:]]
    lut = [list(column) for column in zip(*rows)]
    if len(route) != 32 or len(lut) != 4 or any(len(slot) != 128 for slot in lut):
        raise ValueError(f"hcal/{name}: table sizes {len(route)} routes, "
                         f"{[len(slot) for slot in lut]} LUT rows")
    return route, lut
