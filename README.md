# Epicenter-L0CALO

Epicenter-L0CALO is the Level-0 calorimeter trigger processor of the front-end crates. One
Verilog-2005 netlist runs, per crossing, as an ECAL cluster chip, an HCAL cluster chip or the top-n
selector. It takes 24 link lanes of 32 bits per 400 MHz cycle, checks and aligns them, finds 2x2 or
3x3 clusters over 16 x 32 towers plus halo, tags photons and electrons, and sends one frame per
25 ns crossing on four output lanes at a fixed latency, with no dead time. Settings are taken under
beam through two-bank commits, and every crossing is computed under one configuration epoch.

The interface specification is `doc/interface.rst`, the unit boundaries and their timing are in
`doc/microarchitecture.rst`, and the review findings are in `doc/design_review.rst`. Software sees
the block through `sw/epc_regs.h`.

## Block diagram

```
                 +---------------------------------------------------------------+
 phy_data[24] -->| epc_lane_rx x24 --> epc_align (delay RAMs, remap, release)     |
 phy_valid[24]   |   sync, CRC,          |  main release      | left/down halo    |
                 |   BX checks           v                    v                   |
 bcr ----------->| epc_bx_timer     epc_tower --> epc_cluster  epc_halo_tx        |
                 |   read points          --> epc_maxfind --> epc_pid   |         |
                 |                  epc_topn (selector) --------+       |         |
                 |                                              |       |         |
 APB4 ---------->| epc_cfg (banks,        +---------------------+-------+         |
 irq <-----------|   commit, epoch ring)  v                                       |
                 |                  epc_out_framer ------------------------------->|--> out_data[4]
                 | epc_spy (capture, playback in front of the receivers)          |
                 | epc_monitor (occupancy counts from epc_tower)                  |
                 +---------------------------------------------------------------+
```

## Features

Working now:

* 24 lane receivers with frame sync, 32-bit parallel CRC-16, the per-lane BX latency check, the
  buffer window check and saturating error counters.
* Per-lane delay buffers with full-BX slot tags, slot valid bits cleared at release, three read
  points with a programmable release phase, the banked logical-to-physical remap and lane enables.
* ECAL and HCAL cluster path: tower image with halo and adjacency masks, 2x2 and 3x3 clusters with
  saturation, the 3x3 local maximum and fraction test, block maxima, electron match with magnet
  polarity, the 256-entry flag LUT with parity, and erase.
* Top-n selector over the 128 source maxima with three type slots, a ten-stage bit-by-bit
  threshold search on saturating population counts, ties to the lower address and a four-word sort.
* Four output lanes (maxima, halo down, halo left, candidates) at a fixed latency.
* APB4 register file with two banks of every banked register, commit at a programmed BX ID, the
  4-bit epoch carried with every crossing, and the C register header.
* Spy capture of all 24 input lanes and the four output lanes, 256 cycles around a trigger BX ID,
  frame-aligned playback in place of chosen lanes with the header BX ID and CRC regenerated, and
  per-block occupancy counts with an atomic snapshot.

The features not built yet are listed in `doc/known_issues.rst`.

## Running the tests

The test command is

```
make lint test elab mutants
```

with the packages of `dv/requirements.txt` installed in the Python that runs it. `bash .ci/run`
creates that environment in `build/venv` from a clean checkout and runs the same command. The
targets need Verilator 5.052, slang and Yosys with `read_slang` on the path. Single targets:

| Target      | What it runs                                                                 |
|-------------|------------------------------------------------------------------------------|
| `make lint` | Verilator `-Wall` and slang on the design, and Verilator on the design with the bound checkers |
| `make test` | Builds the Verilator models and runs every unit and top-level test with pytest |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its catching test |

`make synth` runs outside CI. It synthesizes `epc_top` with Yosys on the ASAP7 RVT cells at the slow
corner, with the register-file macros as black boxes, and times the netlist with OpenSTA at 400 MHz.
It needs `FLOW_HOME` pointing at the OpenROAD flow scripts, whose ASAP7 platform files it reads, and
writes the netlist, the timing report and a per-unit summary to `build/syn/`.

## Measured results

The figures below were measured by the make target named with each. Synthesis and layout have not
been run yet, so there are no area or timing figures.

| Figure | Result | Requirement | Measured by |
|--------|--------|-------------|-------------|
| Latency, last payload word to maxima header, ECAL and HCAL mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py`) |
| Latency in ECAL and HCAL mode | 38 cycles | at most 40 | `make test` (`test_cluster_path.py::latency_ecal`, `latency_hcal`) |
| Latency in selector mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py::latency_in_selector_mode`) |
| Fully occupied crossings in a row, every frame present, in order and equal to the model | 2,006 | 2,000 with no dead time | `make test` (`test_cluster_path.py::no_dead_time`) |
| Fully occupied crossings in a row in selector mode, every input nonzero | 2,011 | 2,000 with no dead time | `make test` (`test_selector.py::no_dead_time`) |
| Random commits under traffic with no mixed crossing | not measured; 20 random commits without lane traffic pass | 200 under traffic | `make test` (`test_commit.py::many_commits`) |
| Failover cost, spare in hunt and the sender one crossing late | 3 crossings, all flagged degraded, none wrong | at most four crossings, all degraded | `make test` (`test_failover.py::link_dies_mid_run`) |
| Lint and elaboration findings | none | none | `make lint`, `make elab` |

## Known issues

See `doc/known_issues.rst`.
