# Epicenter-L0CALO

Epicenter-L0CALO is the Level-0 calorimeter trigger processor of the front-end crates. One
Verilog-2005 netlist runs, per crossing, as an ECAL cluster chip, an HCAL cluster chip or the top-n
selector. It takes 24 link lanes of 32 bits per 400 MHz cycle, checks and aligns them, finds 2x2 or
3x3 clusters over 16 x 32 towers plus halo, tags photons, electrons and neutral-pion photon pairs,
and sends one frame per 25 ns crossing on four output lanes at a fixed latency, with no dead time. Settings are taken under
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
                 |                          epc_pi0          |             |          |
                 |          epc_topn (selector mode)         |             |          |
 APB4 ---------->| epc_cfg (banks, commit,                   v             v          |
 irq <-----------|   epoch ring, windows)        epc_out_framer ---------------------->|--> out_data[4]
                 | epc_spy capture of the input and output lanes                     |
                 +-------------------------------------------------------------------+
```

## Release 1.2.2

`VERSION` reads 1.2.2. The release makes `make pnr` lay out and judge every partition in one run,
adds a falling-edge stage in front of the aligner's register-file write pins, so that their hold no
longer needs thousands of buffers, and repairs hold with a margin in every partition. No behaviour at
the ports changes. Release 1.2.1 corrected six defects of release 1.2, which added the two-cluster
neutral-pion tag, the second of the later features, to the ECAL chip and the selector.
`doc/release_notes.rst` lists the changes, the closure figures and the record of the last CI run,
and what is still missed.

### Features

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
* Position refinement: every block maximum of ECAL and HCAL mode carries the center of gravity of
  its cluster as signed X and Y offsets in eighths of a tower (bits 21:18 and 25:22 of the maxima
  word), formed by two pipelined shift-and-subtract dividers in `epc_cog`, and the selector sends
  the offsets of its candidates in words 5 to 7 of its maxima frame. The latency is unchanged.
* Neutral-pion tag: an ECAL chip pairs its two leading photon maxima, forms the mass figure
  ET x ET x (dcol^2 + drow^2) in `epc_pi0` and tags the pair when the figure lies in the banked
  window of PI0_MASS_LO and PI0_MASS_HI (bit 26 of the lead's maxima word, the partner's block in
  bits 29:27). The selector ranks tagged pairs by their summed ET in slots of type 3. The latency
  is unchanged.

Every unit of the requirements is built and runs at the top level. Of the later work, the position
refinement and the neutral-pion tag are built and tested at the top level. `make pnr` lays out every
unit. Twelve partitions met every target on this release, four were not routed again on it, and
the full aligner has no routed layout yet (see the known issues).

### Targets and measured results

Every target of the requirements is listed below with its figure and the make target that measured
it. A target marked missed or partly run is described in the release notes with its best value.

| Target | Requirement | Measured | Status | Measured by |
|--------|-------------|----------|--------|-------------|
| Latency, last payload word to maxima header, alignment delay excluded | at most 40 core cycles from the last payload word to the first output word in every mode, excluding the programmed alignment delay, identical for every crossing from empty to fully occupied (target 1), and a fixed latency under four bunch crossings (the summary), which the tests assert as at most 39 cycles | 38 cycles in ECAL, HCAL and selector mode at arrival phases 0 to 9, the same for every crossing, empty or fully occupied, 38 cycles with shower traffic at the minimum alignment, and 38 cycles, alignment excluded, over 2,000 fully occupied selector crossings | met | `make test` (`test_latency.py::latency_at_phase`, `hcal_latency_at_phase`, `latency_in_selector_mode`, `test_cluster_path.py::latency_ecal`, `latency_hcal`, `test_selector.py::no_dead_time`, and with pions tagged `test_pi0_timing.py::latency_ecal`, `latency_hcal`, `latency_selector`) |
| No dead time | 2,000 consecutive crossings with every tower nonzero | 2,006 fully occupied crossings in ECAL mode and 2,011 in selector mode with every input nonzero, every frame present, in order and equal to the model, and with pions 2,004 ECAL crossings (1,325 tagged) and 2,011 selector crossings with type-3 candidates | met | `make test` (`test_cluster_path.py::no_dead_time`, `test_selector.py::no_dead_time`, `test_pi0_timing.py::no_dead_time_ecal`, `no_dead_time_selector`) |
| Commits under traffic | 200 random commits with no crossing computed under mixed settings | 201 commits in each mode with 0 mixed crossings (1,787 crossings in ECAL, 2,225 in HCAL and 1,701 in selector mode), and 52 commits along the six-chip chain with 0 mixed in 37,176 frame epochs, and with the neutral-pion registers and slot types 201 commits in ECAL and 201 in selector mode with 0 mixed (1,849 and 1,673 crossings) | met | `make test` (`test_commit_traffic.py::commits_ecal`, `commits_hcal`, `commits_selector`, `test_chain_more.py::commits_along_chain`, `test_pi0_commits.py::commits_ecal`, `commits_selector`) |
| Failover to the spare | at most four crossings, all flagged degraded | 3 crossings, all flagged degraded and none wrong, with the spare in hunt and the sender one crossing late | met | `make test` (`test_failover.py::link_dies_mid_run`) |
| Cluster ownership at chip boundaries | exactly one maximum per shower across a boundary | 140 showers across every boundary and the corner of a 2 x 2 ECAL chain, each reported once by the chip holding its lower-left tower | met | `make test` (`test_chain.py::boundary_showers`) |
| Errors flagged | a crossing with a CRC error, a BX-ID mismatch or a lane in realignment is flagged degraded with that lane's data zeroed, never silently wrong | CRC, valid, lane ID and type errors, a lane one BX ahead, a lane whose latency moves and a lane that loses lock each degrade their crossings with that lane's data left out, and every frame equals the model, and a CRC error two chips away from the selector shows as the degraded bit on both selector output lanes | met | `make test` (`test_lane_path.py::lane_errors`, `bx_mismatch`, `lane_realignment`, `test_chain.py::crc_error_two_chips_away`) |
| Lint and elaboration | no finding, every waiver with a reason | none | met | `make lint`, `make elab` |
| Coverage | 90 % of lines and of branches, every exclusion with a reason, every cover point of the test plan | 100 % of 2,513 lines in every unit and of 972 branches in every unit that has any, after 12 excluded points and files, 92 of 92 functional bins, 1,183 tests passed and none marked as an expected failure | met | `make coverage` |
| Formal proofs | proofs at small sizes of what simulation misses most easily, a bounded proof stating its depth, each property also written as concurrent SVA and run in Verilator | 19 of 19 passed (10 proofs of eight units by PDR or k-induction, and 9 reachability covers of stated depth, one or more per harness), every proof unbounded, and each proof's property also asserted by a bound checker in the Verilator tests of `make test` | met | `make formal` |
| Mutants | 30 one-line RTL faults on lines drawn once with shuf across the units, half in control logic, each killed by its test or proved equivalent by eqy or mcy, at most two waived | 57 rows, 28 of them labelled control (m18 among them, a data line by the draw's rule), 46 killed and 11 proved equivalent by eqy, none waived | met | `make mutants` |
| CI run time | within 30 minutes | 39 min 15 s from a fresh clone with an empty HOME on 8 cores, beside the detailed routing of two layouts, and 15 min 52 s on the otherwise idle machine for release 1.2.1 | not measured on an idle machine for this release | `bash .ci/run` |
| Clock | one 400 MHz clock on ASAP7 | +712.6 ps worst setup slack at the slow corner before placement (`u_cfg`), and no net between units under 300 ps | met before placement | `make synth` |
| Synthesis of the full-size design | `epc_top` synthesized and timed | 511,192 cells, 72,437.0 um2, plus 48 register-file and 8 SRAM macros | met | `make synth` |
| Layout | every net routed, no routing DRC violation, no negative setup or hold slack at the slow and fast corners, separate minimum and maximum delays on all ports | `bx_timer`, `monitor`, `lane_rx`, `cog`, `reset_sync`, `pi0`, `halo_tx`, `out_framer`, `maxfind`, `hcal_comb`, `spy` and `topn` (4 of 16 sources) met every target at both corners on release 1.2.2, `topn` with +16.8 ps of hold slack at BC. `cfg`, `tower`, `cluster` (8 of 16 columns) and `pid` met every target on release 1.2.1 and were not routed again. The full `align` has no routed layout. Its global routing overflowed on 1,249 edges in a 180 um die and on 10 in a 200 um die, and passed in a 210 um die, whose detailed routing had not finished | met for twelve partitions on release 1.2.2 and four on release 1.2.1, not measured for the full `align` | `make pnr` |
| Netlist from X | started from X in Icarus, every control output known after reset | every output known from the first reset cycle to 400 cycles after the release | met | `make gatesim` |
| Netlist test | the netlist passes one top-level test | `test_cluster_path.py::latency_ecal` passed on the netlist of the present RTL, every frame equal to the model with the offsets, latency 38 cycles, in 306 s | met | `make gatesim-test` |

### Synthesis by unit

The cells, area and worst slack of each unit from `make synth` are given below. The 24 lane
receivers are counted together, and macro area is not included. No net between units is buffered
before placement, so every path that crosses a unit boundary is timed with the single gate that
drives it. The timing report also lists every net read by three or more units with the worst
slack through it (the worst is `cfg_setup_moved`, read by 25 units, at +1,386.2 ps), and every
net between units with less than 300 ps of slack (none). The worst path of the design starts at
the APB address input (`apb_paddr[3]`) and ends at a flop of the configuration unit.

| Unit                                | Cells   | Area (um2) | Sequential area (um2) | Worst slack (ps) |
| ----------------------------------- | ------: | ---------: | --------------------: | ---------------: |
| Top-n selector (`u_topn`)           | 186,923 |   24,549.4 |               7,647.9 |         +1,147.7 |
| Cluster former (`u_cluster`)        |  87,382 |   13,204.2 |               5,056.3 |         +1,143.9 |
| Lane receivers (`u_lane_rx`, 24)    |  48,127 |    7,142.4 |               3,075.4 |         +1,100.5 |
| Aligner and failover (`u_align`)    |  39,679 |    6,448.8 |               2,947.2 |           +726.9 |
| Configuration (`u_cfg`)             |  39,312 |    5,368.5 |               2,533.8 |           +712.6 |
| Spy (`u_spy`)                       |  27,779 |    4,183.0 |               1,485.1 |           +718.2 |
| HCAL combiner (`u_hcal_comb`)       |  20,048 |    2,737.9 |               1,199.5 |         +1,582.4 |
| Tower image (`u_tower`)             |  17,442 |    2,716.2 |               1,537.8 |         +1,885.6 |
| Particle ID (`u_pid`)               |  14,948 |    1,794.2 |                 492.1 |         +1,599.6 |
| Maximum finder (`u_maxfind`)        |  10,312 |    1,190.3 |                 240.3 |         +1,144.0 |
| Output framer (`u_out_framer`)      |   4,868 |      877.0 |                 506.7 |         +1,636.2 |
| Monitor (`u_monitor`)               |   4,064 |      605.4 |                 256.6 |         +1,261.7 |
| BX timer (`u_bx_timer`)             |   3,557 |      598.3 |                 407.9 |           +938.6 |
| Neutral-pion tag (`u_pi0`)          |   2,851 |      343.1 |                  48.2 |           +920.0 |
| Halo transmitter (`u_halo_tx`)      |   2,267 |      435.7 |                 295.3 |         +1,988.4 |
| Position refinement (`u_cog`)       |   1,552 |      225.7 |                  89.4 |         +1,346.6 |
| Reset synchronizer (`u_reset_sync`) |      81 |       17.0 |                  15.2 |         +2,207.2 |

The last `make synth`, on the present RTL, took 23 min 11 s and 2.36 GB resident on a machine
shared with layouts, measured with GNU time. The last `make gatesim`, on that netlist, built the
cell models in 134 s and 4.7 GB, compiled the reset check in 99 s and 7.1 GB and ran it in 129 s,
and built the netlist model in 95 s and ran the netlist test in 306 s.

### Layout partitions

`make pnr` lays out every unit as a partition of its own on the stock OpenROAD flow scripts for
ASAP7, from one flow configuration and one constraint file in `syn/pnr`, with the unit-boundary
budget of section 4 of `doc/microarchitecture.rst`, and judges every partition at both corners.
Partitions run side by side as the machine's memory allows, and `make pnr UNIT=<partition>` lays
out one. The whole `epc_top`, about 511,000 cells with 56 macros, does not fit the 24 GB layout
machine, where the configuration unit alone peaks at about 20 GB, so it is not laid out as one
block. The top-n selector is laid out at 4 of its 16 sources (`NUM_SOURCES`), the lane receiver as
one of the 24 and the cluster former at 8 of its 16 columns (`NUM_COLS`). Every other unit is laid
out whole, the aligner with its 48 register files.

The partitions are listed below. Besides the targets of the requirements, each partition must
show no negative recovery or removal slack at either corner. The constraints time `rst_n` as a
registered input and take every boundary delay against a clock leaf of the partition. The release
column gives the RTL and flow settings of each row's run, and the attempt counts the runs of a
partition on that release. Setup is given as worst slack, and its total negative slack is zero in
every routed row. Four partitions were not routed again on release 1.2.2 for lack of time, so
their rows give the runs of release 1.2.1.

| Partition    | Size                            | Release | Attempt | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Recovery / removal (ps) | Routing DRC | Outcome                                              |
| ------------ | ------------------------------- | ------- | ------- | ------------: | ------------: | -----------: | -----------: | ----------------------: | ----------: | ---------------------------------------------------- |
| `bx_timer`   | full                            | 1.2.2   | first   |        +311.3 |        +404.2 |        +19.2 |        +15.3 |        +1,350.4 / +16.5 |           0 | met                                                  |
| `monitor`    | full                            | 1.2.2   | first   |        +322.0 |        +408.7 |        +11.3 |         +8.2 |        +1,287.5 / +14.2 |           0 | met                                                  |
| `lane_rx`    | one of 24                       | 1.2.2   | first   |        +141.3 |        +337.9 |         +6.5 |         +5.7 |        +1,667.0 / +15.3 |           0 | met                                                  |
| `cog`        | full                            | 1.2.2   | first   |        +333.6 |        +415.5 |        +31.5 |        +17.8 |        +1,808.3 / +21.9 |           0 | met                                                  |
| `reset_sync` | full, 39 copies                 | 1.2.2   | first   |        +340.4 |        +416.2 |        +23.8 |        +19.7 |        +1,841.8 / +19.7 |           0 | met                                                  |
| `pi0`        | full, 45 um die                 | 1.2.2   | first   |        +343.2 |        +417.9 |        +26.2 |        +17.8 |        +1,820.0 / +20.3 |           0 | met                                                  |
| `halo_tx`    | full                            | 1.2.2   | first   |        +318.9 |        +405.9 |        +32.1 |        +20.6 |        +1,709.3 / +20.6 |           0 | met                                                  |
| `out_framer` | full                            | 1.2.2   | first   |        +334.9 |        +410.8 |        +21.4 |        +16.8 |        +1,677.8 / +18.4 |           0 | met                                                  |
| `maxfind`    | full, 100 um die                | 1.2.2   | first   |        +312.1 |        +396.0 |        +40.9 |        +18.5 |        +1,713.6 / +23.1 |           0 | met                                                  |
| `hcal_comb`  | full, 4 SRAMs                   | 1.2.2   | first   |        +325.6 |        +412.7 |        +20.0 |         +5.8 |        +1,217.2 / +21.4 |           0 | met                                                  |
| `spy`        | full, 4 SRAMs, 175 um           | 1.2.2   | first   |         +21.3 |        +331.2 |        +12.3 |        +13.4 |        +1,153.3 / +33.7 |           0 | met                                                  |
| `topn`       | 4 of 16 sources                 | 1.2.2   | first   |        +298.5 |        +395.7 |        +31.3 |        +16.8 |        +1,286.1 / +39.0 |           0 | met                                                  |
| `align`      | full, 48 register files, 210 um | 1.2.2   | third   |    not routed |    not routed |   not routed |   not routed |              not routed |  not routed | global routing passed, detailed routing not finished |
| `cfg`        | full, 150 um die                | 1.2.1   | second  |         +13.6 |        +318.5 |        +34.4 |        +10.5 |        +1,060.3 / +34.4 |           0 | met on 1.2.1, not routed on 1.2.2                    |
| `tower`      | full                            | 1.2.1   | second  |        +259.9 |        +365.3 |        +42.9 |         +2.8 |        +1,737.5 / +48.6 |           0 | met on 1.2.1, not routed on 1.2.2                    |
| `cluster`    | 8 of 16 columns                 | 1.2.1   | second  |        +331.4 |        +402.9 |         +1.4 |         +0.1 |         +1,661.0 / +9.7 |           0 | met on 1.2.1, not routed on 1.2.2                    |
| `pid`        | full, 120 um die                | 1.2.1   | first   |        +298.3 |        +393.1 |        +17.9 |         +0.1 |        +1,412.5 / +10.2 |           0 | met on 1.2.1, not routed on 1.2.2                    |

`syn/pnr/README.rst` gives cells, areas, utilization, macros, RTL commits, run times and memory,
and the earlier runs of every partition.

### Known issues

Every open item is listed in `doc/known_issues.rst`. The main ones are these.

* The full aligner has no routed layout, so whether `make pnr` passes is not yet known. With the
  falling-edge write stage hold repair needs about 2,300 buffers instead of 10,800. Global routing
  overflowed in a 180 um and a 200 um die (10 edges) and passed in a 210 um die with a 4 um halo
  around every register file, whose detailed routing had not finished when this release was made
  (`syn/pnr/README.rst`, section 3.5). `epc_top` is not laid out whole.
* `cfg`, `tower`, `cluster` and `pid` were not routed again on release 1.2.2 for lack of time, so
  their figures are those of release 1.2.1, before the 5 ps hold margin and, for `cfg`, before the
  copies of its setup unit were kept apart in the flow's synthesis.
* `make synth` times the netlist before placement and lists, without failing, every net between
  units under the 300 ps margin of section 4.3 of the microarchitecture specification. The worst
  path runs from the APB address input to a flop of the configuration unit, and every net between
  units is unbuffered, so it will cost more after placement.
* The top-n selector is 186,923 cells in `make synth`, over four times the 40,000 planned for it,
  and is laid out at 4 of its 16 sources.
* Around a BCR that cuts a crossing, a maxima or candidate frame can carry the payload of another
  crossing behind its header, frames can be left out or sent twice, and a halo down frame can be
  cut short before its CRC word, as section 5.1 of the interface specification allows. A receiving
  chip sees every such frame as degraded or missing.
* Target 4 holds while the sender moves a failed lane onto the spare within one crossing and the
  spare's LANE_LATENCY already matches its link. A lane moved straight back to its primary costs
  every crossing until FAILOVER_CLEAR.
* A functional bin is hit when the model computes its case, not when a test compares the output,
  and toggle and expression coverage are not measured.
* `make gatesim` runs one top-level test in ECAL mode, so the HCAL combiner, the selector, the
  spy and failover are not simulated at gate level, and the neutral-pion tag is off in that test.

## Running the tests

The test command is

```
make lint elab formal mutants coverage
```

with the packages of `dv/requirements.txt` installed in the Python that runs it. `make coverage`
runs `make test` on models built with line coverage (`make LINE_COVERAGE=1 test`) and then the
coverage report, so the suite runs once and a failed test fails it as well as a coverage shortfall.
The test inputs that the project writes itself, seeds among them, are kept in `dv/tests/cases` (see
its README), and nothing is taken from elsewhere. `bash .ci/run` creates that environment in
`build/venv` from a clean checkout and runs the same targets, with lint, elaboration, the proofs and
the mutants beside the model builds and tests. The targets need Verilator 5.052 with
`verilator_coverage`, slang and Yosys with `read_slang` on the path. `make mutants` also needs eqy
with the Yices solver, and `make formal` needs SymbiYosys (`sby`) with yices. Single targets:

| Target      | What it runs                                                                 |
|-------------|------------------------------------------------------------------------------|
| `make lint` | Verilator `-Wall` and slang on the design, and Verilator on the design with the bound checkers |
| `make test` | Builds the Verilator models and runs every unit and top-level test with pytest |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Builds one copy of the RTL per model with every deliberate fault of `dv/mutants/mutants.tsv` selectable by plusarg, runs each fault's catching test, and runs the eqy proof of each row marked equivalent |
| `make coverage` | Runs `make test` on models built with line coverage in `build/cov`, then reports line and branch coverage per unit and the functional coverage bins. It fails on a failed test, a unit below 90 % of its lines or branches, or an unhit bin of the test plan, except for the rows of `dv/coverage/exclusions.tsv` |
| `make formal` | Runs the SymbiYosys proofs of `dv/formal` and prints one line per proof (`doc/formal.rst`) |

`make synth` runs outside CI. It synthesizes `epc_top` with Yosys on the ASAP7 RVT cells at the slow
corner, with the register-file and SRAM macros as black boxes, and times the netlist with OpenSTA at
400 MHz. It needs `FLOW_HOME` pointing at the OpenROAD flow scripts, whose ASAP7 platform files it
reads, and writes the netlist, the timing report and a per-unit summary to `build/syn/`. It leaves
reset untimed. Before placement each reset copy drives its whole unit with no buffer tree, so
recovery and removal are checked per partition after routing by `make pnr` instead.

`make gatesim` runs outside CI on that netlist and needs Icarus Verilog and Yosys. It refuses a
netlist that is missing or older than the RTL. Yosys writes Icarus models of the ASAP7 cells from
the Liberty files of the synthesis run and checks that every flop and macro is clocked by `clk`
itself, and the macros are simulated by the project's own models in `dv/gate/macros`. The netlist
is started from X through the reset of the interface specification (section 1.1) and must show no
unknown output, and it then runs `test_cluster_path.py::latency_ecal` under cocotb. The test plan,
section 5, describes both checks.
