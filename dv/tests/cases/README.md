# Test cases

This folder holds the test inputs that the project writes itself. The tests read them through
`dv/tb/cases.py`. Nothing is taken from elsewhere, so there is no `dv/tests/fixtures` folder beside it.

Every file except `seeds.csv` is written by `generate.py`, which must be run again after one of
its definitions is changed (`python3 dv/tests/cases/generate.py`). Text files hold one value
per whitespace-separated column and `#` comment lines.

The files are listed in the following table.

| File | Contents | Written by |
|------|----------|------------|
| `seeds.csv` | Seed of every random test or stimulus helper, by module and name | not generated |
| `images/ties/*.txt` | Tower images with equal maxima, isolated towers and plateaus, 33 rows of 17 towers | `generate.py` |
| `images/fractions/boundary.txt` | 3x3 centers at the fraction-test boundary for FRACTION 32 and 63 | `generate.py` |
| `images/position/*.txt` | Tower images for the refined positions: offsets at their limits, exact halves, saturated and heavy clusters, halo towers and a corner without a 3x3 center | `generate.py` |
| `pid_lut/match.txt` | PID LUT flags, electron on a match and photon on preshower only, by match bits (row) and preshower bits (column) | `generate.py` |
| `hcal/directed.json` | Directed HCAL combiner cases with their expected outcomes | `generate.py` |
| `hcal/directed_route.csv` | ROUTE entries that realize the directed cases, `-` for an empty slot | `generate.py` |
| `hcal/directed_lut.csv` | HCAL match LUT rows of the four slots for the directed cases | `generate.py` |
| `spy/monitor_towers.txt` | Tower ET of the spy playback pattern of the monitor test, 16 lanes of 32 rows | `generate.py` |

The image of `images/ties/noisy_plateau.txt` holds only the plateaus, which the stimulus lays
over a noise background drawn from the test's seed. Random stimulus is drawn at run time from the
seeds of `seeds.csv`, so only the seeds are stored. An offset that a test adds to its seed (a
phase, a lane or a mode) stays in the test.
