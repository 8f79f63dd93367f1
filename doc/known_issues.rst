==============================
Epicenter-L0CALO Known Issues
==============================

The list below holds every feature that is not built yet, every target not yet measured or missed,
and every test that is known to fail. Each line gives the issue and its reason. A test marked as an
expected failure names its line here.

1. Features not built
=====================

* Three features of the requirements' later work are not built: triple-voted control registers
  with LUT scrubbing, the isolation sum per candidate and the crate-level merge of selector outputs.

2. Targets not yet measured or missed
=====================================

* A functional coverage bin is recorded when the model computes that case for a simulation, not
  when a test compares the output it affects, and the degraded causes are told apart by the model's
  record of the frame meant for each failing lane. A test that computes a case without checking its
  output still hits the bin.
* Only line and branch coverage are measured. Toggle and expression coverage are not built, and
  ``epc_monitor_popcount.v``, which holds continuous assignments only, has no point at all.
* The full aligner (48 register files) has no routed layout, so whether ``make pnr`` passes is not
  yet known. With the
  falling-edge write stage, hold repair after clock tree synthesis needs 2,288 buffers in the 180 um
  die, against 10,804 before, but global routing still overflowed on 1,249 edges after its first 30
  extra iterations, and the run was stopped in the second round. In a 200 um die with a 4 um halo
  around every register file, hold repair inserted 1,528 buffers and global routing stopped on
  congestion (``GRT-0116``) with 10 edges overflowing (a total overflow of 14). In a 210 um die with
  the same halo, global routing finished with no overflow, and its detailed routing had not
  finished when this release was made (``syn/pnr/README.rst``, section 3.5).
* ``make pnr`` routes the partitions whose detailed routing peaks near the machine's memory
  (``cfg``, ``topn``, ``spy``, ``cluster`` and the full ``align``, 16.4 to about 21 GB) one at a
  time, so a run of every partition takes several hours on the eight-core machine. The run of this
  release was stopped after 2 h 54 min with six partitions unrouted, of which the spy and the top-n
  selector were then finished, and four were not routed (``syn/pnr/README.rst``, section 3.5).
* The CI run of this release took 39 min 15 s, over the 30-minute target, because it shared the
  machine with the detailed routing of two layouts. It has not been run on the idle machine, where
  the run of release 1.2.1 took 15 min 52 s.
* ``run.py`` reserves 15 % of a partition's routing peak for its placement phase, an estimate, and
  the routing peaks (``PNR_MEMORY_GB``) were measured at other thread counts than the eight that
  ``make pnr`` gives a large partition.
* The configuration unit, the cluster former, the tower image and the particle ID were placed and
  globally routed on release 1.2.2 but not routed in detail for lack of time, so their figures are
  those of release 1.2.1, with no hold margin. The configuration unit's figures also describe the
  smaller netlist in which the flow's synthesis merged the copies of its setup unit.
* The reset synchronizer's partition times its input ``rst_n_i``, the block's asynchronous reset
  pin, with the registered-input budget of every other input, so its recovery and removal figures
  show that budget met, not the timing of an asynchronous pin.

3. Known test failures
======================

No test is marked as an expected failure.

4. Weaknesses
=============

* The 64 fraction products are the largest part of the cluster former, about a third of its area.
  They cannot be shared, because every candidate of a row group can be a local maximum when the
  masks clear its links.
* The cluster former is laid out at 8 of its 16 columns. Its column logic is the same at both
  sizes, but the mode, fraction and row-group registers of its pipeline drive twice as many
  candidates at full size, so their fan-out at full size is timed only by ``make synth``, before
  placement.
* The aligner's only routed layouts are at 12 of its 24 lanes, on the RTL of release 1.2.1,
  before the falling-edge write stage. Its crossbar, failover and read logic serve twice as many
  lanes at full size, so their fan-out and wires at full size are timed only by ``make synth``,
  before placement.
* ``make synth`` times the netlist before placement. abc buffers and sizes the logic inside each
  unit only, so a net that leaves a unit is driven by one gate sized for a small load. Every
  timeline net and every copy of ORBIT_LEN reaches one unit, and the BX timer sends the tag read
  strobe and slot from flops, one copy per six lanes, since ``bcr`` goes into a flop at the pin. The
  README gives the slack figures of the last ``make synth``. Every path between units is timed there
  with the single gate that drives the boundary net, so wires after placement will cost more than
  that netlist shows.
* Recovery and removal against ``rst_n`` are timed per partition after routing, with ``rst_n``
  taken as a registered input from the unit's own copy flop, but not across ``epc_top``, which has
  not been laid out whole. ``make synth`` leaves reset untimed before placement.
* The unit bench of the lane receiver ties the playback inputs low, so the playback select behind
  the input register is exercised only by the top-level spy tests.
* gcc 12 stores a wide signal of the Verilator model with an aligned vector store where the signal
  is only 8-byte aligned, which crashes the model at its first evaluation. The models are built
  with ``-fno-tree-vectorize`` to avoid it.
* The partition constraints take every boundary delay against the clock arrival at one flop of
  the partition (``-reference_pin``), which stands for the neighbour's flop on a tree of the same
  depth. OpenSTA keeps one reference pin per port for the minimum and the maximum delay, so an
  output's required time moves out by the insertion delay as well as an input's early arrival, and
  an input's late arrival moves out by the same amount. Summed over a boundary the budget is
  unchanged, but an output alone is timed with that much more room than the ideal-clock budget gave
  it. A skew between the chosen flop and the launching or capturing flop of the neighbour beyond the
  20 ps of clock uncertainty is not modelled.
* The cfg submodules each repeat the address decode constants of the lane and bank regions.
  ``epc_cfg_apb``, ``epc_cfg_setup`` and ``epc_cfg_bank`` each decode the address themselves from
  the byte addresses of ``epc_regs.vh``, so a change to the layout of a region must be made in
  every one of them.
* The mutant draw over the neutral-pion changes of the configuration unit has one row, where every
  other unit has at least two. The changed lines there are declarations, case labels, port
  connections and constants that none of the five operators of the draw script changes, so only one
  line was in its pool.
* After a BCR that moves the timeline, frames are flagged by a fixed window of header cycles. Some
  crossings whose data were complete before the BCR are flagged as well.
* The bound stream checkers of the tower, cluster former and maximum finder hold their order checks
  off for 40 cycles after a stream is cut, so a fault in those cycles is not seen by them.
* The output framer checker (``dv/sva/epc_out_framer_checker.sv``) checks header spacing and BX
  order only once seven crossings (70 cycles) have passed after a BCR or a DELAY, RELEASE_PHASE or
  ORBIT_LEN write. An ORBIT_LEN write below the BX ID sends a header through the main point that can
  leave about six crossings after the write, and ``test_spy_timeline.py::orbit_at_position_7`` met
  one 52 cycles after it. A fault in the spacing or order of those headers is not seen by the
  checker.
* The output framer checker is bound to ``epc_top``, so a testbench of the framer alone needs its
  own bind.
* It is not known whether the ASAP7 register-file macro holds its read data while read enable is
  low. The aligner captures every read in the cycle it arrives, so it does not depend on it.
* The HCAL match LUT keeps a written flag per row in flops (1,024 in all), so that a row not written
  since reset reads as zero. A row scrub at reset would save them but makes reset last 256 cycles.
* Around a BCR that moves the timeline an HCAL match LUT access can wait longer than the 11 wait
  states of section 12.6, which the section allows without giving a figure.
  ``test_hcal_lut_bcr.py`` checks the wait states at BCRs that keep the BX ID running and cut a
  crossing after phases 0 to 8 against 19, the bound when the lookups of two crossings (16 cycles)
  run together. On its fixed seed in ``make test`` it measures at most 10 near a BCR and 11
  elsewhere. Each BCR meets one stream of accesses, so not every alignment of an access with the
  lookups is tried.
* A lane moved straight back from the spare to its primary costs every crossing until
  FAILOVER_CLEAR, about ALIGN + 1, all flagged degraded. Only a sender that carries the lane on both
  links until the clear moves it back without loss, and the failover tests use that procedure.
* Target 4 holds only while the sender moves a failed lane onto the spare within one crossing and
  the spare's LANE_LATENCY already matches its link. The tests measure that case and no later move.
* A BCR error in the crossings of a failover is run twice (``test_failover_more.py``), once between
  the left point's latch and the main point's with a standby spare and a BCR in phase 7, whose
  restart falls on the natural phase 0, and once while a spare in hunt confirms its second frame.
  ``test_failover_bcr_latch.py`` aims BCR errors, one jumping the BX ID and one keeping it, with the
  restart one cycle before, in and after the evaluation in which each point latches lane 0 onto a
  standby spare, in ECAL and HCAL mode, on one seed each. Four more BCR errors restart the timer in
  one point's evaluation cycle at the evaluation offset of another point (release phases 9, 8 and
  1), with the BX ID jumping only. A FAILOVER_CLEAR in an evaluation cycle is run once per point and
  chip mode (main for a new latch in ECAL mode, each point for a drop in HCAL mode), and at the down
  point only for a drop by REMAP.
* ``test_halo_restart_check.py`` runs the halo checks that a BCR restart leaves without their
  own read (section 7.1 of the interface specification) with one seed per case. A restart in the
  evaluation cycle of the left or down point repeats that point's check in ECAL and HCAL mode. The
  cases in which the read of the other halo point serves the check (H_LEFT equal to H_DOWN) are
  run in ECAL mode only, each beside one with H_LEFT below H_DOWN, and no commit drops a latch in
  such an evaluation.
* The commits that move a latched lane are tested with spares locked on standby frames, in HCAL mode
  and, for one REMAP case each, in ECAL and selector mode. A commit while a spare is in hunt is run
  for a commit that moves no lane (ECAL mode), for one that moves SPARE away from the hunting spare
  (HCAL mode), and for REMAP changes in ECAL and HCAL mode (``test_remap_hunting_spare.py``). Those
  map the failed lane onto the spare lane itself or onto a free link (HCAL only, because ECAL mode
  has none), map a healthy lane onto the spare, or swap two healthy lanes. Every REMAP commit fires
  while the spare confirms its first frame, never in hunt proper, and none moves a lane that is
  already latched.
* The HCAL commits of ``test_failover.py::spare_changed_by_commit`` and ``test_failover_more.py``
  write the second bank's 512 match LUT rows into bank 0 before the BCR, between two commits from
  reset, while no lookup reads the RAMs. Those tests therefore write no LUT row under traffic, which
  ``test_hcal.py`` and ``test_remap_hunting_spare.py`` do. The second bank differs from the first in
  every ROUTE entry and every LUT row, every crossing within six of the commit must read differently
  under the two banks, and at least 12 checked crossings after it must change under each table
  alone. ``test_failover_commit.py`` routes slot 0 only and sets a few LUT rows near its commit, and
  ``test_remap_hunting_spare.py`` writes full random tables.
* The top-n selector is 186,923 cells in ``make synth``, more than four times the 40,000 that the
  architecture planned for it, mostly in the ten threshold stages of each of the three slots and in
  the pair-ET planes and comparators. It is laid out at 4 of its 16 sources (``NUM_SOURCES``), so
  the fan-out of its pipeline registers at full size is timed only by ``make synth``, before
  placement.
* The top-n selector copies its capture planes to a snapshot in the last cycle before the next
  crossing can overwrite them, so it needs crossings at least ten cycles apart. After a BCR that
  moves the timeline, a crossing started sooner spoils the candidates of the one in flight, and the
  last threshold stages of that crossing read the bank of the next one. That frame falls inside the
  flagged restart window and keeps its own header, but the selector itself does not detect the
  overlap.
* In ECAL and HCAL mode a maxima or candidate frame of a crossing cut by a BCR that starts the
  next crossing fewer than nine cycles after it can carry the payload of another crossing behind
  its own header. The particle ID and HCAL crossing registers are loaded by a crossing's last block
  pair or block, which the cut crossing may not have. Section 5.1 of the interface specification
  leaves that payload undefined and the header is flagged, so a receiving chip drops the frame, but
  nothing in the frame shows whose payload it holds. A parity error in a pair or block that is
  mixed from two crossings by the cut is charged to the crossing whose timing the pair or block
  keeps.
* Inside the restart windows a BCR that cuts a crossing leaves out or repeats output frames in
  every chip mode, as section 5.1 allows. When the restart comes one or two cycles after the main
  release check of the cut crossing, zero words take the place of its maxima and candidate frames,
  so a receiving chip sees that crossing as missing, not as degraded. At RELEASE_PHASE 8 with the
  restart one cycle after that check, the frame of the crossing before is cut after nine words and
  sent again from its header in place of the cut crossing's, so a receiving chip gets the crossing
  before twice, flagged both times. At most release phases a zero word also takes the place of one
  halo left or halo down header in the window, other halo headers leave early, and after a restart
  one cycle after offset 0 the halo down headers carry the epoch of the crossing before.
  ``test_cut_crossing_header.py`` checks these frames only as far as section 5.1 guarantees them.
* When the restart comes three cycles after the main release check of the cut crossing, the halo
  down frame whose header leaves in cycle ``t + 4``, one cycle before the halo window, is cut short
  by the next halo down header, which leaves early inside the window. Its header is not flagged.
  Section 5.1 allows the cut, and a receiving chip fails the frame because its CRC word never
  arrives, so the crossing is lost there rather than taken as clean.
* The HCAL combiner holds the ECAL maxima of two crossings. A block pair takes the newer entry when
  its BX ID equals the pair's, and otherwise the older one. Only a BCR that moves the timeline can
  give both entries the same BX ID, or neither the right one. ``test_hcal_entry_pair.py`` places
  HCAL crossings on such entries after single BCRs that repeat the BX ID just sent, keep it
  running, jump it ahead by seven or take it back by two, in every timer phase, at release phases
  0 to 9, with the ECAL maxima lanes 2, 15 and 28 cycles late. The placed crossings are found from
  the combiner timing of the Microarchitecture, not from signals inside the combiner, and each case
  runs on one seed. Two BCRs 1 to 9 cycles apart are run by ``test_bcr_pairs.py::pairs_hcal`` at
  release phases 1 and 0 on one seed each. In every top-level test ``a_ecal_own_stream`` of the
  combiner checker requires that a block outside the restart windows reads the entry that its own
  stream loaded.
* The top-n selector reads SEL_SLOT and SOURCE_KIND of the crossing's bank in several stages. It
  relies on the commit rule that a bank in use is never written.
* The top-n selector checker holds its payload checks off for 37 cycles after a cut stream or an
  early crossing, so a fault in the candidates of those crossings is not seen by it. The result
  header is checked at every strobe.
* The selector's tie order on the address within a block is never exercised, because every source
  block carries one maximum. Ties are decided by lane and block alone.
* The neutral-pion tag uses the tower positions of the two maxima, not their refined offsets,
  because the offsets of block 7 come too late for the multiply. A pion whose photons fall in one
  cluster or on two chips is not tagged, and a chip whose towers span a cell-size boundary must keep
  PI0_CTRL.ENABLE clear (section 9.8 of the interface specification).
* The selector compares every input's pair ET with the MIN_ET of each of the three slots in cycle
  8, as the microarchitecture places it. These 384 comparators are about a third of the logic that
  the type-3 slot adds, and in the ``topn`` partition the selector at 4 sources synthesizes to
  53,554 cells, against 37,693 without the slot. Applying MIN_ET to the four extracted words of a
  type-3 slot would give the same candidates at less cost, but it departs from the
  microarchitecture and has not been made.
* The restart sweep of the neutral-pion tests (``test_pi0_timing.py``) runs in ECAL 2x2 mode and in
  selector mode. It does not run in 3x3 mode or in HCAL mode, where the tag bits are zero.
* The functional bins of the neutral-pion tag are hit when the model computes a case, like every
  other bin, so a test that computes a tag case without comparing its frame still hits the bin.
* A PID and an HCAL parity error reach the status in the same cycle only when a BCR restart starts
  an ECAL crossing nine cycles after the main release check of an HCAL crossing, with the HCAL
  error in block 7 and the PID error in block pair 0 (``test_parity_meet.py``). At a plain mode
  change they stay one cycle apart one way and six the other
  (``test_silent_frames.py::parity_at_mode_change``). The test measures the cycle at the ``irq``
  pin.
* A crossing cut by a restart one to eight cycles after its main release check reports none of its
  parity errors. Section 5.1 allows it, because the crossing is flagged, but a bad LUT entry read
  only by that crossing is not reported until another crossing reads it.
* The chain tests run every tower joined (ADJ at its reset value). The commits along the chain
  (``test_chain_more.py::commits_along_chain``) change CLUSTER_3X3, FRACTION, ERASE, SEL_SLOT and
  SOURCE_KIND only, so a commit that changes the PID LUT, ADJ, REMAP, LANE_ENABLE, ROUTE or the
  HCAL match LUT is run on one chip but not along the chain.
* In ``test_chain_more.py::hadron_straddles_ecal_chips`` the match bit left out of a crossing is
  often needed by another crossing with the same HCAL and ECAL addresses, so only 6 of the 16
  crossings planned to add the lower ECAL maximum do so. The rest add the higher one.
* The six chips of the chain share ``bcr``, so a BCR error is made by giving one chip a BCR_OFFSET
  that the others do not have. That chip is out of step until the next BCR, which is a second BCR
  error. A BCR that reaches one chip alone is not run.
* All six chips of the chain share clock and reset, and a link delay is set before reset and held
  for the whole run (1 to 127 cycles), so the chain has no skew between chips beyond the link
  delays and no delay that changes under traffic. The HCAL chip's halo lanes are always switched
  off, because the chain holds one HCAL chip.
* The chain starts from zeroed state, not random initial state. Each chip is verilated as a
  hierarchy block, whose clock input can show an edge at time zero, and a bound checker then fires
  on random state before reset. The single-chip tests keep random initial state.
* With ``epc_top`` as a hierarchy block, Verilator also binds the output framer and selector strobe
  checkers to the outer view of each chip, where the nets they read do not exist and are created
  undriven (15 IMPLICIT and 2 WIDTHEXPAND warnings in the chain build). Those copies check nothing.
  The copies inside each chip are the working ones.
* The PID flags of the chain's end-to-end checks come from constant LUTs or a preshower-only LUT.
  Along the chain the bi-pad match path is checked only by the per-chip model runs.
* The BCR restart window is checked along the chain after the first BCR, with every chip in epoch
  0, and at the BCR errors of ``test_chain_more.py::failover_and_bcr_error``, in epoch 1. A BCR
  that meets a commit is not run along the chain.
* ``phy_valid`` is not captured, so a capture played back loses the valid gaps it saw. The eight
  32-bit lane words fill the whole 256-bit row of an input RAM (one 256 x 256 macro each), so the
  valid bits would need another RAM. SPY_GAP plays gaps on one lane and one row range at a time.
* Playback does not realign its frames to a timeline moved by a BCR. The spy aligns only row 0 to
  the phase and then steps one row per cycle, and it has no input from the BCR restart, so after
  such a BCR the played headers reach the receivers at another phase until the playback is stopped
  and started again.
* The spy keeps a written flag per RAM row in flops (1,024 in all), as the HCAL match LUT does, so
  that an unwritten row reads and plays as zero.
* The monitor counts saturate after about 67 million crossings at threshold 0, and no register
  presets them. ``test_monitor_saturation.py`` reaches the saturation of the 32-bit counts only by
  writing the live counts through the simulator, and ``make formal`` proves that the counts
  saturate and hold at a count width of 8 (``monitor_saturation``).
* Headers without the marker are played only from unwritten rows (``test_spy_unmarked.py``).
  ``test_spy_timeline.py`` writes ORBIT_LEN at every position of a played frame, lowered above and
  below the BX ID and raised, each position at two timer phases, so 20 of the 100 pairs of frame
  position and timer phase are run.
* ``test_spy.py::capture_read_in_full`` and ``capture_without_trigger`` read back all 256 rows of
  the four spy RAMs, the first a triggered window of 165 rows under ECAL shower traffic with 91
  rows unwritten since reset, the second a wrapped ring under random PHY words. The other capture
  tests of ``test_spy.py`` and ``test_spy_smoke.py`` read about 15 rows of each RAM per window. No
  test checks that a row written by an earlier capture keeps its data when a later capture leaves
  it alone.
* A MON_CTRL write with SNAPSHOT and CLEAR both set that completes 14 cycles after the main
  release check of a crossing acts in the add cycle of that crossing, which is then left out of the
  snapshot and out of the measurement that the clear starts (section 15.4 of the interface
  specification). Measurements taken back to back with such writes can each lose one crossing at
  their boundary. ``test_monitor.py::strobe_meets_a_count`` checks this outcome and the add cycle.
* Section 15.4 of the interface specification requires the new MON_THRESHOLD only for crossings
  added 11 or more cycles after the write, so ``test_monitor.py::threshold_change_while_counting``
  accepts either value for a crossing added 1 to 10 cycles after it.
* After a reset in mid-playback ``test_spy.py`` checks the spy and monitor registers and RAM rows,
  and ``test_spy_smoke.py`` checks that the ECAL lanes lock on their PHY input again.
* The selector playback test uses eight source lanes, to keep the pattern load short, and its
  candidates do not move when every MIN_ET is raised by 5.
* The RELEASE_PHASE wait leaves a gap of zero words between two frames on every output lane.
  The testbench lane monitors accept it only where a test announces it (``allow_gap``).
* The testbench takes the first BCR after reset as a move of the timeline, so the output monitors
  accept cut frames around it even when it happens to fall on the timer's own wrap.
* The clear tests sweep the clear over ten consecutive cycles and judge the rule by the number of
  reads that still see the event (two when a meeting event is lost, three when it is kept), not by
  the cycles that section 12.2 of the interface specification gives.
* In the random commit runs of ``make test`` about 16 percent of the commit boundaries in ECAL
  mode, 24 percent in HCAL mode and 20 percent in selector mode give the same payloads under both
  banks. There a crossing computed with the old bank under the new epoch would not be seen. On the
  fixed seeds 168, 152 and 160 of 201 commit boundaries tell the banks apart, and a run below 70,
  60 or 65 percent fails.
* A changed HCAL match LUT row shows in the output only when a routed ECAL maximum reads it, which
  happens for few of the rows that the random commits change.
* ``test_setup_traffic.py`` completes every write at schedule offset 4. Writes at every offset,
  RELEASE_PHASE writes in the last cycles of a schedule crossing and an ORBIT_LEN below the present
  BX ID are run by ``test_silent_frames.py``, which compares every frame with the model in both
  directions, degraded bit included, and checks that no crossing is repeated or skipped unflagged.
* The BCR_ERRORS saturation test (``test_clears.py::bcr_errors_saturate``) is one of the long
  tests of ``make test``, because 65,535 BCR errors need 131,070 cycles of the whole top level with
  the selector, the spy and their checkers.
* Sections 5.4 and 13.2 of the interface specification give no landing for a RELEASE_PHASE change
  that completes near a BCR before its wait starts, and cover a BCR during the wait only. With the
  BCR in cycle ``t``, the RTL applies a change completing in ``t - 2`` to ``t`` at the restart, and
  one completing in ``t + 1`` or ``t + 2`` only after offset 9 of the first schedule crossing of the
  new timeline, with a wait (at RELEASE_PHASE 9 changed to 4, the first offset 0 comes 14 cycles
  after the restart). The reference model applies all of them at the restart. So
  ``test_bcr_release_write.py::write_1_after_bcr`` does not assert the landing and judges the frames
  after the windows by their own data, not by the model.
* The reference model counts CNT_BX for a header that fails its checks in cycle ``w - 2`` or
  ``w - 1`` of a FORCE_HUNT write, which section 6.1 of the interface specification and the RTL do
  not count. No test meets this case.
* The spy model starts a playback in the first phase-0 cycle at least three cycles after the write,
  where section 15.3 of the interface specification starts it after a cycle at phase 9, and sets
  WRAPPED at the second write of row 0, where section 15.1 sets it with row 255. The two differ
  only after a BCR restart between the write and the start, and in a status read of the one cycle
  between row 255 and row 0. No test meets either case.
* The reference model applies a RELEASE_PHASE change that completes during a wait, or at offset 8
  or 9 while an earlier change is due, at the end of the next schedule crossing. Section 5.4 of the
  interface specification, like the RTL, ends the wait with it when it completes at least three
  cycles before the offset 0 of the earlier value. A test that compares frames with the model
  after such a write fails until the model follows section 5.4.
* The model accepts every ARM write, so the commit tests issue only ARM writes that the chip
  accepts. The refusals of section 12.5 are checked by ``test_registers.py`` alone.
* After an ORBIT_LEN write below the present BX ID, the BX ID stays above the new length until its
  next step, and a main BX loaded before the write can lie above it until the next point load. The
  timer, the receivers and the spy bring such values into the orbit by subtracting the length once,
  which is exact while they are below twice the new length. A write to half of the present BX ID
  or less, or to half of the main BX or less (the main point has wrapped in the first ALIGN
  crossings of an orbit), leaves them out of range for up to ten cycles. Headers checked then are
  refused and counted in CNT_BX where section 6.2 accepts them, a played header carries a BX ID
  above the orbit and fails its check, and a point can read a BX ID at or above ORBIT_LEN, which no
  slot holds, and send it in the frame header. Those crossings are degraded by the write (section
  5.4), or before the first BCR by section 5.1. The BX timer proof assumes that no write goes
  below half of the lead BX ID. The writes below the BX ID in ``test_silent_frames.py`` and
  ``test_spy_timeline.py`` stay above that bound.
* A BCR pulse in cycle ``w - 1`` is judged natural or not by the BX timer in cycle ``w``, with the
  BX ID that follows under the old length, where section 5.4 makes the step of ``w + 2`` take the
  new one. When the two lengths disagree on the wrap there, a BCR that section 5.1 calls natural
  moves the timeline (a BCR error once BX_SYNCED is set), with a restart window and RELEASE_PHASE
  taken at once, or the reverse. The BX ID and phase that follow are the same either way. The BX
  timer proof assumes that no ORBIT_LEN write completes in that cycle, and no test aims a BCR at it.
* The formal proofs of the top-n count and prefix run at widths 8 and 13, and that of the spare
  failover at four lanes. At the full widths (128 inputs, 24 lanes) the proofs gave no result
  within 300 s and 400 s, so they are not part of ``make formal``.
* The commit proofs drive the epoch ring with two delay settings (H_LEFT, H_DOWN and ALIGN of
  0, 0, 1 and 1, 2, 4) and a free BCR, which alone changes the release phase there, so a
  release-phase wait is not modelled. No proof covers which bank ``epc_cfg_bank`` writes, which only
  simulation checks.
* The commit proofs name two internal registers of ``epc_cfg_commit`` (``cfg_ring_q`` and
  ``cfg_left_next_q``) in their lemmas, so renaming them breaks the proofs.
* ``a_jump_offset_bound`` of ``epc_bx_timer_checker`` bounds the first offset 0 after a BCR that
  moves the timeline only while RELEASE_PHASE keeps the value it had at the last BCR. A
  RELEASE_PHASE write in between adds the wait of section 5.4 of the interface specification, which
  repeated writes can stretch without limit, so only the disturbed mark of that offset 0 is checked
  then. ``test_bcr_release_write.py`` writes RELEASE_PHASE 1 to 12 cycles after such a BCR.
* No timer assertion checks that a moving BCR applies a pending RELEASE_PHASE change at once, since
  ``a_release_taken`` also allows the applied phase to stay and the other offset checks compare
  with the applied value. On a copy of the timer that leaves the change to the wait, a change that
  lowers the phase stopped ``a_jump_offset_bound``, but one that raises it fired no assertion and
  was caught only by the frame checks of ``test_first_bcr_edges.py`` and
  ``test_first_crossing_writes.py`` (``doc/formal.rst``, section 5).
* A BCR in phase 7 whose BCR_OFFSET differs from the BX ID that follows moves the timeline without
  moving the schedule offsets, so the crossings around it still stream whole. The occupancy monitor
  leaves out the crossings checked in the nine cycles before it all the same, as section 15.4 of the
  interface specification states for every BCR that moves the timeline.
* ``test_monitor_restart.py`` sweeps the BCR over the ten phases in ECAL mode at MON_THRESHOLD 0
  only. At that threshold the part sums of two crossings added as one cannot be told from one whole
  crossing, and a cut crossing added after a clear at a nonzero threshold is not tried. The add
  cycles are checked whatever the threshold: the proof ``monitor_saturation`` shows that no
  crossing is added when it is not due, and the assertion ``a_add_when_due`` compares the add
  cycles with the reference in both directions in every top-level test.
* ``a_add_when_due`` reads the internal register ``mon_add_q`` of ``epc_monitor``, so renaming it
  breaks the checker. Its reference ``epc_ref_monitor`` states the same cut window as the RTL, so
  the assertion shows that the two agree, and the evidence that the window follows section 15.4 of
  the interface specification comes from the frame and count checks of the Python tests.
* Every crossing with a BX ID sent twice after a BCR lies in a BCR window, so the check of
  ``test_hcal_repeated_bx.py`` that no clean frame carries a repeated BX ID cannot fail. Its
  degraded twin frames are compared with the model only, because section 5.1 lets a crossing in
  the window be read from a frame of the old timeline.
* Most top-level tests start their checks after the 32 crossings that the first BCR degrades
  (``Env.sync`` in ``dv/tb/env.py``), so the crossings of that window are checked only by the tests
  of the first BCR and of cut crossings (``test_first_bcr_window.py``, ``test_bcr_sync.py``,
  ``test_cut_crossing_header.py`` and ``test_cut_header_pid.py``).
* The frame-sync proof names four internal registers of ``epc_lane_rx`` as lemmas, so renaming
  them breaks it.
* Verilator 5.052 samples ``$past`` of a wire declared inside a generate loop from the loop's first
  iteration. The failover and monitor checkers therefore keep their per-lane and per-block history
  in flops. A ``$past`` of a slice of a signal declared outside the loop is sampled correctly.
* ``make gatesim`` runs one top-level test on the netlist, ``test_cluster_path.py::latency_ecal``
  in ECAL mode with the neutral-pion tag disabled. The HCAL combiner, the top-n selector, the
  tag, the spy and the failover paths are not simulated at gate level, and no bound checker runs on
  the netlist.
* The reset check of ``make gatesim`` holds every input low, so it shows that every output is known
  after reset with the lanes idle and no APB access. Under traffic only the top-level test looks
  at them, and it samples ``out_valid``, ``out_data`` and ``irq`` every cycle and fails on an
  unknown bit.
* The macro models of ``dv/gate/macros`` hold a register file's read data while ``ren_in`` is low,
  as the RAM wrapper assumes. The Verilog model shipped with the ASAP7 platform drives unknown read
  data in that case and merges a write with the old row by OR, so it cannot run the block. The
  hold has not been confirmed for a real register-file macro.
* Icarus compiles the netlist without its nodangle pass, which did not finish in 18 minutes on the
  55,000 flops in the Icarus compile of ``make gatesim`` (test plan, section 5). The compile
  depends on the layout of the Icarus installation that ``iverilog-vpi --install-dir`` reports.
* The BX timer proof reads three internal registers of ``epc_bx_timer`` (``bxt_seq_q`` and
  ``bxt_disturb_count_q``, which its k-induction needs, and ``bxt_bx_q`` in its bound on
  ORBIT_LEN), so renaming them breaks it.
* In the cycle after a DELAY write the main tag slot is still formed with the old ALIGN. The aligner
  fails that tag, and the write has already discarded every held frame, so the crossing reads as
  zero either way. The checkers allow exactly that case.
* After a setup write that moves the timeline, the receivers' slot valid bits stay set for one
  cycle, and only the aligner's check masks them (``bxt_discard``). A later reader of the valid bits
  would not be masked. The discard flop and the receivers' flush must keep the same latency, which
  ``a_discard_fails_checks`` and the receiver's ``a_flush_clears`` check only together with the
  setup-write tests.
* STATUS.BX_SYNCED is read in the cycles around the first BCR only (``test_bcr_sync.py``), one read
  per phase, because an APB read takes three cycles. The check that a natural BCR flags nothing sees
  8 frames of a chip with no live lane. Natural BCRs under traffic are run by the random commit
  tests. ``first_bcr_cycle`` needs 16 frames before the first BCR and its phase-4 case has exactly
  16, so a longer reset or start-up would need a later BCR there.
* ``make synth`` lists every net between units with less than 300 ps of slack (``syn/sta.tcl``)
  but does not fail on one. The slack is that of the netlist before placement, with no wire load,
  so the margin after layout is smaller. Identical RTL gives identical figures, but a change in one
  unit moved the figures of others by up to 180 ps between runs.
* The last CI run (``bash .ci/run``) took 15 min 52 s of its 30-minute limit with the machine
  otherwise idle, and an earlier run of a smaller suite took 27 min 8 s beside two layouts, so CI
  must not share the machine with a layout.
* CI builds only the coverage models, so a fault that only a plain build would show is not seen
  there. The two builds differ only in line coverage, and the random initial state is seeded per
  variable name, so both start from the same state.
* Some testbench code is still repeated between tests. Every failover test lists the kills and moves
  of its run in full, and ``test_cluster_path.py`` and ``test_position.py`` each pick the qualified
  candidates of a block for the cluster size. ``test_commit.py`` writes a subset of the banked
  registers that ``test_commit_traffic.py`` writes, and the chain bench
  (``dv/chain/chain_bench.py``) packs the same registers and keeps its own copy of the cycle waits
  of ``dv/tb/env.py``. ``test_cluster_path.py``, ``test_registers.py`` and ``dv/tb/spy.py`` type
  their own register fields. ``test_hcal_entry_pair.py`` keeps its own frame judge, which differs
  from ``judge_lanes`` of ``test_spy_timeline.py`` in its idle frames, its lane IDs taken from each
  epoch's bank and the frames it reads from the pins beside a BCR. The other repeated parts are
  cocotb tests, pytest entries and test openings (seed, environment and generator) of the same
  shape, among them the test lists of ``test_cut_header_pid.py``, ``test_failover_bcr_latch.py``,
  ``test_delay_after_commit.py`` and ``test_remap_hunting_spare.py`` and the test bodies of
  ``dv/unit/cog/cog_tests.py``.
