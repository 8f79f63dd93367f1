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

The figures below were measured by the make target named with each. Layout has not been run yet.

| Figure | Result | Requirement | Measured by |
|--------|--------|-------------|-------------|
| Latency, last payload word to maxima header, ECAL mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py`) |
| Latency in ECAL and HCAL mode | 38 cycles | at most 40 | `make test` (`test_cluster_path.py::latency_ecal`, `latency_hcal`) |
| Latency in selector mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py::latency_in_selector_mode`) |
| Fully occupied crossings in a row, every frame present, in order and equal to the model | 2,006 | 2,000 with no dead time | `make test` (`test_cluster_path.py::no_dead_time`) |
| Fully occupied crossings in a row in selector mode, every input nonzero | 2,011 | 2,000 with no dead time | `make test` (`test_selector.py::no_dead_time`) |
| Random commits under traffic with no mixed crossing | not measured; 20 random commits without lane traffic pass | 200 under traffic | `make test` (`test_commit.py::many_commits`) |
| Failover cost | not measured, failover not built | at most four crossings | none |
| Lint and elaboration findings | none | none | `make lint`, `make elab` |
| Worst setup slack at 400 MHz, slow corner, before placement | +49 ps (`u_align`), no failing path | no negative slack | `make synth` |
| Standard cells, full-size `epc_top` | 342,589 cells, 47,895 um2, plus 48 register-file and 4 SRAM macros | none | `make synth` |
| Mutants killed | 7 of the 9 rows in the table, 2 waived | every mutant killed or waived, at most 2 waived | `make mutants` |

The cells, area and worst slack of each unit from `make synth` are given below. The 24 lane
receivers are counted together. Macro area is not included, and the slack assumes that the layout
flow buffers the nets between units.

| Unit | Cells | Area (um2) | Sequential area (um2) | Worst slack (ps) |
|------|------:|-----------:|----------------------:|-----------------:|
| Top-n selector (`u_topn`) | 105,067 | 14,733.6 | 5,514.3 | +1,518 |
| Cluster former (`u_cluster`) | 58,868 | 8,218.3 | 2,436.3 | +1,197 |
| Lane receivers (`u_lane_rx`, 24) | 41,319 | 6,252.0 | 2,847.3 | +309 |
| Configuration (`u_cfg`) | 38,137 | 5,064.5 | 2,362.4 | +610 |
| Aligner and failover (`u_align`) | 33,815 | 4,568.7 | 1,160.8 | +49 |
| HCAL combiner (`u_hcal_comb`) | 21,327 | 2,862.8 | 1,214.1 | +1,588 |
| Tower image (`u_tower`) | 17,472 | 2,716.5 | 1,537.8 | +1,851 |
| Particle ID (`u_pid`) | 13,434 | 1,476.7 | 244.0 | +1,568 |
| Output framer (`u_out_framer`) | 4,887 | 878.9 | 506.7 | +1,633 |
| Maximum finder (`u_maxfind`) | 5,164 | 571.7 | 89.6 | +1,056 |
| Halo transmitter (`u_halo_tx`) | 2,267 | 435.7 | 295.3 | +1,983 |
| BX timer (`u_bx_timer`) | 827 | 114.5 | 39.0 | +508 |

## Known issues

See `doc/known_issues.rst`.
