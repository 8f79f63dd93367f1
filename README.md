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
                 +-------------------------------------------------------------------+
 phy_data[24] -->| input regs + mux --> epc_lane_rx x24 --> epc_align                |
 phy_valid[24]   | (spy playback)         sync, CRC,         delay RAMs, remap,       |
                 |                        BX checks          failover, release        |
 bcr ----------->| epc_bx_timer             main release |          | left/down halo  |
                 |   read points                         v          v                 |
                 |          epc_tower --> epc_cluster --> epc_maxfind   epc_halo_tx   |
                 |          epc_monitor     epc_pid --> epc_hcal_comb      |          |
                 |          epc_topn (selector mode)         |             |          |
 APB4 ---------->| epc_cfg (banks, commit,                   v             v          |
 irq <-----------|   epoch ring, windows)        epc_out_framer ---------------------->|--> out_data[4]
                 | epc_spy capture of the input and output lanes                     |
                 +-------------------------------------------------------------------+
```

## Features

* 24 lane receivers with frame sync, 32-bit parallel CRC-16, the per-lane BX latency check, the
  buffer window check and saturating error counters.
* Per-lane delay buffers with full-BX slot tags, slot valid bits cleared at release, three read
  points with a programmable release phase, the banked logical-to-physical remap and lane enables.
* ECAL and HCAL cluster path: tower image with halo and adjacency masks, 2x2 and 3x3 clusters with
  saturation, the 3x3 local maximum and fraction test, block maxima, electron match with magnet
  polarity, the 256-entry flag LUT with parity, and erase.
* Top-n selector over the 128 source maxima with three type slots, a ten-stage bit-by-bit
  threshold search on saturating population counts, ties to the lower address and a four-word sort.
* HCAL combiner adding the highest matching ECAL maximum to each HCAL block maximum, routed by
  block and quadrant, with a four-slot address-match LUT in SRAM behind an APB window with wait
  states and parity.
* Spare failover with a latch per read point and logical lane, failover counters and a clear.
* Setup writes under traffic with a defined outcome: one frame per crossing, every touched crossing
  flagged degraded.
* Four output lanes (maxima, halo down, halo left, candidates) at a fixed latency.
* APB4 register file with two banks of every banked register, commit at a programmed BX ID, the
  4-bit epoch carried with every crossing, and the C register header.
* Spy capture of all 24 input lanes and the four output lanes, 256 cycles around a trigger BX ID,
  frame-aligned playback in place of chosen lanes with the header BX ID and CRC regenerated or
  the stored CRC word kept, valid gaps on a chosen lane, and per-block occupancy counts with an
  atomic snapshot.

Every unit of the first release is built and runs at the top level. Targets not yet met and the
known weaknesses are listed in `doc/known_issues.rst`.

## Running the tests

The test command is

```
make lint elab formal mutants coverage
```

with the packages of `dv/requirements.txt` installed in the Python that runs it. `make coverage`
runs `make test` on models built with line coverage (`make LINE_COVERAGE=1 test`) and then the coverage
report, so the suite runs once and a failed test fails it as well as a coverage shortfall. The test
inputs that the project writes itself, seeds among them, are kept in `dv/tests/cases` (see its
README), and nothing is taken from elsewhere. `bash .ci/run` creates that environment in
`build/venv` from a clean checkout and runs the same targets, with lint, elaboration, the proofs and
the mutants beside the model builds and tests. The targets need Verilator 5.052 with
`verilator_coverage`, slang and Yosys with `read_slang` on the path. `make mutants` also needs eqy
with the Yices solver, and `make formal` needs SymbiYosys (`sby`) with yices. Single targets:

| Target      | What it runs                                                                 |
|-------------|------------------------------------------------------------------------------|
| `make lint` | Verilator `-Wall` and slang on the design, and Verilator on the design with the bound checkers |
| `make test` | Builds the Verilator models and runs every unit and top-level test with pytest |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Builds one copy of the RTL per model with every deliberate fault of `dv/mutants/mutants.tsv` selectable by plusarg, runs each fault's catching test, and runs the eqy proof of each waived fault |
| `make coverage` | Runs `make test` on models built with line coverage in `build/cov`, then reports line and branch coverage per unit and the functional coverage bins. It fails on a failed test, a unit below 90 % of its lines or branches, or an unhit bin of the test plan, except for the rows of `dv/coverage/exclusions.tsv` |
| `make formal` | Runs the SymbiYosys proofs of `dv/formal` and prints one line per proof (`doc/formal.rst`) |

`make synth` runs outside CI. It synthesizes `epc_top` with Yosys on the ASAP7 RVT cells at the slow
corner, with the register-file and SRAM macros as black boxes, and times the netlist with OpenSTA at 400 MHz.
It needs `FLOW_HOME` pointing at the OpenROAD flow scripts, whose ASAP7 platform files it reads, and
writes the netlist, the timing report and a per-unit summary to `build/syn/`. It leaves reset
untimed: before placement each reset copy drives its whole unit with no buffer tree, so recovery
and removal are checked per partition after routing by `make pnr` instead.

`make gatesim` runs outside CI on that netlist and needs Icarus Verilog and Yosys. It refuses a
netlist that is missing or older than the RTL. Yosys writes Icarus models of the ASAP7 cells from
the Liberty files of the synthesis run and checks that every flop and macro is clocked by `clk`
itself, and the macros are simulated by the project's own models in `dv/gate/macros`. The netlist
is started from X through the reset of the interface specification (section 1.1) and must show no
unknown output, and it then runs `test_cluster_path.py::latency_ecal` under cocotb. The test plan,
section 5, describes both checks.

## Measured results

The figures below were measured by the make target named with each. The layout results of each
partition are given after them.

| Figure | Result | Requirement | Measured by |
|--------|--------|-------------|-------------|
| Latency, last payload word to maxima header, ECAL and HCAL mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py::latency_at_phase`, `hcal_latency_at_phase`) |
| Latency with shower traffic at the minimum alignment, ECAL and HCAL mode | 38 cycles | at most 40 | `make test` (`test_cluster_path.py::latency_ecal`, `latency_hcal`) |
| Latency in selector mode, arrival phases 0 to 9 | 38 cycles, the same for every crossing, empty or fully occupied | at most 40 | `make test` (`test_latency.py::latency_in_selector_mode`) |
| Fully occupied crossings in a row, every frame present, in order and equal to the model | 2,006 | 2,000 with no dead time | `make test` (`test_cluster_path.py::no_dead_time`) |
| Fully occupied crossings in a row in selector mode, every input nonzero | 2,011 | 2,000 with no dead time | `make test` (`test_selector.py::no_dead_time`) |
| Random commits under shower traffic, ECAL mode | 201 commits, 0 mixed crossings in 1,787 | 200 with no mixed crossing | `make test` (`test_commit_traffic.py::commits_ecal`) |
| Random commits under shower traffic, HCAL mode with ROUTE and match LUT | 201 commits, 0 mixed crossings in 2,225 | 200 with no mixed crossing | `make test` (`test_commit_traffic.py::commits_hcal`) |
| Random commits under maxima traffic, selector mode with SOURCE_KIND and SEL_SLOT | 201 commits, 0 mixed crossings in 1,701 | 200 with no mixed crossing | `make test` (`test_commit_traffic.py::commits_selector`) |
| Failover cost, spare in hunt and the sender one crossing late | 3 crossings, all flagged degraded, none wrong | at most four crossings, all degraded | `make test` (`test_failover.py::link_dies_mid_run`) |
| Boundary invariant over a 2 x 2 chain of ECAL chips | 140 showers across every chip boundary and the four-chip corner, each reported once, by the chip holding its lower-left tower | exactly one maximum per shower | `make test` (`test_chain.py::boundary_showers`) |
| Commits under shower traffic along the chain, every chip armed for the same BX ID | 52 commits, 0 mixed crossings in 1,549, every frame of a crossing on all six chips with its epoch | no mixed crossing | `make test` (`test_chain_more.py::commits_along_chain`) |
| CRC error on a lane two chips away from the selector | degraded bit on both selector output lanes | never silently wrong | `make test` (`test_chain.py::crc_error_two_chips_away`) |
| Line and branch coverage of every RTL unit, after 8 excluded points | 100 % of lines (2,109) and branches (820) in every unit, 55 of 55 functional bins hit, on the present RTL | at least 90 % of lines and of branches | `make coverage` (test plan, section 4) |
| Lint and elaboration findings | none | none | `make lint`, `make elab` |
| Worst setup slack at 400 MHz, slow corner, before placement | +726.9 ps in `u_align`, every unit meets with no buffering of the nets between units, and no net between units has less than 300 ps | no negative slack | `make synth` |
| Standard cells, full-size `epc_top` | 394,366 cells, 55,390 um2, plus 48 register-file and 8 SRAM macros | none | `make synth` |
| Netlist started from X in Icarus, held in reset for four cycles and released with the inputs idle | every output known from the first reset cycle to 400 cycles after the release (`apb_pready`, `apb_pslverr`, `out_valid`, `irq`, `apb_prdata`, `out_data`) | every control output known after reset | `make gatesim` (test plan, section 5) |
| One top-level test on the netlist in Icarus, `test_cluster_path.py::latency_ecal` | passed, 40 crossings equal to the model, latency 38 cycles, in 109 s, netlist of the present RTL | the test passes | `make gatesim` |
| Peak memory and run time of `make gatesim` | 5.57 GB resident, 5 min 19 s on a shared machine | none | `/usr/bin/time -v make gatesim` |
| Peak memory and run time of `make synth`, full-size `epc_top` | 1.87 GB resident, 29 min 28 s on a shared machine | none | `/usr/bin/time -v make synth` |
| Formal proofs of eight units at small sizes, by PDR or k-induction, and one cover | 11 of 11 passed in 136 s with 3 jobs beside the model builds of `bash .ci/run` | every proof complete, no bounded check called a proof | `make formal` |
| Mutants killed | 31 of the 39 rows killed, the other 8 equivalent and waived with passing eqy proofs, 6 of them over the limit of 2, in 453 s on 8 cores beside `make coverage` | every mutant killed or waived, at most 2 waived | `make mutants` (in `bash .ci/run`) |
| Continuous integration, lint, test with coverage, elaboration, proofs and mutants from a clean checkout | 10 min 54 s on 8 idle cores from a fresh clone with an empty HOME, 642 tests passed on the coverage models, 100 % line and branch coverage, 11 proofs, 39 mutant rows (31 killed, 8 proved) | within 30 minutes | `bash .ci/run` |

The cells, area and worst slack of each unit from `make synth` are given below. The 24 lane
receivers are counted together, and macro area is not included. No net between units is buffered
before placement, so every path that crosses a unit boundary is timed with the single gate that
drives it. The timing report also lists every net read by three or more units with the worst
slack through it (the worst is `cfg_setup_moved`, read by 25 units, at +1,237.5 ps), and every
net between units with less than 300 ps of slack (none).

| Unit | Cells | Area (um2) | Sequential area (um2) | Worst slack (ps) |
|------|------:|-----------:|----------------------:|-----------------:|
| Top-n selector (`u_topn`) | 121,002 | 16,528.6 | 5,663.6 | +1,526.0 |
| Cluster former (`u_cluster`) | 58,816 | 8,210.0 | 2,436.3 | +1,211.7 |
| Lane receivers (`u_lane_rx`, 24) | 44,177 | 6,709.7 | 3,084.2 | +1,134.2 |
| Configuration (`u_cfg`) | 38,370 | 5,196.1 | 2,478.4 | +753.2 |
| Aligner and failover (`u_align`) | 34,634 | 4,656.7 | 1,161.9 | +726.9 |
| Spy (`u_spy`) | 26,413 | 4,018.9 | 1,484.4 | +832.1 |
| HCAL combiner (`u_hcal_comb`) | 19,741 | 2,716.6 | 1,190.7 | +1,576.9 |
| Tower image (`u_tower`) | 17,472 | 2,716.5 | 1,537.8 | +1,889.9 |
| Particle ID (`u_pid`) | 13,523 | 1,498.3 | 244.0 | +1,557.7 |
| Output framer (`u_out_framer`) | 4,868 | 877.0 | 506.7 | +1,636.2 |
| BX timer (`u_bx_timer`) | 3,761 | 643.5 | 453.4 | +1,182.9 |
| Monitor (`u_monitor`) | 4,038 | 599.4 | 251.7 | +1,260.4 |
| Maximum finder (`u_maxfind`) | 5,207 | 567.0 | 89.6 | +1,059.5 |
| Halo transmitter (`u_halo_tx`) | 2,267 | 435.7 | 295.3 | +1,988.4 |
| Reset synchronizer (`u_reset_sync`) | 77 | 16.1 | 14.4 | +2,215.2 |

## Layout

Layout runs unit by unit with `make pnr UNIT=<partition>` on the stock OpenROAD flow scripts for
ASAP7, from one flow configuration and one constraint file in `syn/pnr`, with the unit-boundary
budget of section 4 of `doc/microarchitecture.rst`. The whole `epc_top`, about 394,000 cells with
56 macros, does not fit the 24 GB layout machine, where 60,000 cells already take 18 GB, so it has
not been laid out as one block. The top-n selector is laid out at 4 of its 16 sources
(`NUM_SOURCES`), the lane receiver as one of the 24 and the cluster former at 8 of its 16 columns
(`NUM_COLS`).

The partitions run so far are listed below, each measured by `make pnr UNIT=<partition>` with
two to six threads on a shared machine. The targets are every net routed, no routing DRC
violation, no negative setup slack at the slow corner (WC), no negative hold slack at the fast
corner (BC) and no negative recovery or removal slack at either corner. Every row but the HCAL
combiner's was run under the present constraints, which time `rst_n` as a registered input and take
every boundary delay against a clock leaf of the partition.

| Partition | Attempt | Setup WNS / TNS at WC (ps) | Hold WNS at BC (ps) | Recovery / removal (ps) | Routing DRC | Outcome |
|-----------|---------|---------------------------:|--------------------:|------------------------:|------------:|---------|
| `halo_tx` | first | +318.9 / 0 | +20.6 | +1,709.3 / +20.6 | 0 | met |
| `out_framer` | first | +335.1 / 0 | +7.8 | +1,703.1 / +7.8 | 0 | met |
| `tower` | first | +259.9 / 0 | +2.8 | +1,737.5 / +48.6 | 0 | met |
| `monitor` | first | +328.5 / 0 | +11.7 | +1,465.5 / +10.6 | 0 | met |
| `lane_rx` | first | +135.3 / 0 | +5.6 | +1,696.7 / +24.2 | 0 | met |
| `maxfind` | first | +338.6 / 0 | +21.4 | +1,750.9 / +22.5 | 0 | met |
| `bx_timer` | first | +187.3 / 0 | +10.9 | +1,710.9 / +13.2 | 0 | met |
| `pid` | second, 120 um die | +276.8 / 0 | +5.7 | +1,568.7 / +16.9 | 0 | met |
| `hcal_comb` (4 SRAMs) | earlier constraints | +20.8 / 0 | +12.5 | not checked | 0 | met under the earlier constraints |

The top-n selector, configuration, aligner, spy and cluster former partitions have their settings
but have not been run, and the HCAL combiner has not been run under the present constraints.
`syn/pnr/README.rst` gives cells, areas, utilization, macros, RTL commits, run times and memory.

## Known issues

See `doc/known_issues.rst`.
