==============================
Epicenter-L0CALO Known Issues
==============================

The list below holds every feature that is not built yet, every target not yet measured or missed,
and every test that is known to fail. Each line gives the issue and its reason. A test marked as an
expected failure names its line here.

1. Features not built
=====================

None at present.

2. Targets not yet measured or missed
=====================================

* Coverage and formal runs and ``make pnr`` are not set up yet. Every unit now runs at the top
  level, so they are the next targets to join.
* The mutant table holds the 10 rows of the units that passed their own tests in earlier landings
  (9 after row m03 left it when its aligner line was rewritten), with both waivers taken by reset
  values that reach no port (rows m04 and m10). The 20 rows of the top-n selector, HCAL combiner,
  spy, monitor and spare failover, whose own tests pass in this landing, were drawn and run outside
  the table but not added to it, for two reasons. Three of them (reset values of ``sel_idx_s1``,
  ``hcb_block_h3`` and ``hcb_parity_slot_o``, read only after their first load) survive every test
  and were shown equivalent only with Yosys's equiv passes, not with eqy or mcy, which the runner
  does not accept. And the whole table took 976 s of ``make mutants`` with 8 processes on a machine
  shared with other runs, because every top-level row builds its own ``epc_top``, which does not fit
  the CI budget.
* ``make synth`` misses 400 MHz in the aligner by 69.9 ps on 5 endpoints at the slow corner before
  placement (an earlier run of this landing missed by 53.1 ps on 288 endpoints, and decoding the
  aligner's evaluation strobes in the BX timer a cycle ahead moved the miss to these 5). The path
  starts at a schedule flop of ``epc_bx_timer``, whose output net crosses into the aligner, the
  configuration unit and the 24 receivers on one unbuffered inverter (945 ps), and ends through an
  AO21 with 794 ps of load delay. Per-unit synthesis does not buffer nets between units, so the
  figure is expected to change in layout, but no layout has been run to show it.
* ``make pnr`` has taken only the occupancy monitor and the BX timer through their layout
  targets. One lane receiver misses setup at the slow corner by 53.9 ps on its unregistered tag
  write address, whose budget of section 4.2 of the microarchitecture specification leaves it
  500 ps. The particle ID partition was stopped in detailed routing after its first pass (6,349
  DRC violations after 39 min on a shared machine), and the halo transmitter stopped in clock tree
  synthesis, whose hold repair reached the flow's buffer limit with -46.5 ps left. The other
  partitions were not run, and the cluster former has no partition, because it has no parameter
  to reduce it below the machine's memory. ``syn/pnr/README.rst`` gives the figures.
* ``bash .ci/run`` takes 10 min 52 s on 8 cores from a clean checkout, just over the aim of about
  ten minutes. The ``epc_top`` and chain model builds take about five minutes of it, and the top-level
  simulations run several times slower than before the selector, because its logic and checker are
  evaluated in every cycle of every mode.

3. Known test failures
======================

None at present.

4. Weaknesses
=============

* The 64 fraction products are the largest part of the cluster former, about a third of its area
  after the product registers were removed. They cannot be shared, because every candidate of a
  row group can be a local maximum when the masks clear its links.
* ``make synth`` times the netlist before placement. abc buffers and sizes the logic inside each unit
  only, so a net that leaves a unit is driven by a single gate. The worst paths of the aligner, the
  receivers and the configuration unit start at such a net in ``epc_bx_timer`` (about 900 ps on one
  inverter), and their slack figures assume the layout flow buffers it.
* gcc 12 stores a wide signal of the Verilator model with an aligned vector store where the signal
  is only 8-byte aligned, which crashes the model at its first evaluation. The models are built
  with ``-fno-tree-vectorize`` to avoid it.
* The registered-boundary budget gives every partition input an early arrival of 40 ps against the
  ideal clock at the pin, while the partition's own clock tree is propagated. Every input-to-flop
  path then needs the tree's insertion delay in hold buffers (816 in the monitor partition, more
  than the flow allows in the halo transmitter). The neighbour's launch flop sits on a tree of its
  own, so the early arrival should include its insertion delay, for example by timing the input
  delays against a clock pin of the partition (``set_input_delay -reference_pin``).
* The cfg submodules each repeat the address decode constants of the lane and bank regions.
* After a BCR that moves the timeline, frames are flagged by a fixed window of header cycles. Some
  crossings whose data were complete before the BCR are flagged as well.
* The bound stream checkers of the tower, cluster former and maximum finder hold their order checks
  off for 40 cycles after a stream is cut, so a fault in those cycles is not seen by them.
* The output framer checker is bound to ``epc_top``, so a testbench of the framer alone needs its own
  bind.
* It is not known whether the ASAP7 register-file macro holds its read data while read enable is low.
  The aligner captures every read in the cycle it arrives, so it does not depend on it.
* A setup write made before the first BCR marks no degraded window. The frames it discards are
  flagged by the lane checks, but a crossing that it repeats or skips is not.
* The HCAL match LUT keeps a written flag per row in flops (1,024 in all), so that a row not written
  since reset reads as zero. A row scrub at reset would save them but makes reset last 256 cycles.
* The HCAL match LUT wait-state bound of section 12.6 does not hold around a BCR that moves the
  timeline, and no test measures the wait in that case.
* A lane moved straight back from the spare to its primary costs every crossing until
  FAILOVER_CLEAR, about ALIGN + 1, all flagged degraded. Only a sender that carries the lane on both
  links until the clear moves it back without loss, and the failover tests use that procedure.
* Target 4 holds only while the sender moves a failed lane onto the spare within one crossing and
  the spare's LANE_LATENCY already matches its link. The tests measure that case and no later move.
* A BCR error is tested only while a lane is already latched, not in the crossings of a failover.
  A FAILOVER_CLEAR in an evaluation cycle is tested at the main point only.
* The top-n selector is 118,551 cells in ``make synth``, about three times the 40,000 that the
  architecture planned for it, mostly in the ten threshold stages of each of the three slots. It
  has a source-count parameter for a reduced-size layout, which has not been run.
* The failover latches are not banked. A commit that changes REMAP or SPARE leaves a latched lane
  reading the spare named by the new bank until FAILOVER_CLEAR.
* The top-n selector copies its capture planes to a snapshot in the last cycle before the next
  crossing can overwrite them, so it needs crossings at least ten cycles apart. After a BCR that
  moves the timeline, a crossing started sooner spoils the result of the one in flight. That frame
  falls inside the flagged restart window, but the selector itself does not detect the overlap.
* The top-n selector reads SEL_SLOT and SOURCE_KIND of the crossing's bank in several stages. It
  relies on the commit rule that a bank in use is never written.
* The top-n selector checker holds its result checks off for 37 cycles after a cut stream or an
  early crossing, so a fault in those crossings is not seen by it.
* The selector's tie order on the address within a block is never exercised, because every source
  block carries one maximum. Ties are decided by lane and block alone.
* No test lets a PID and an HCAL parity error meet in one cycle, which needs a mode change at a
  commit with both LUTs holding bad parity.
* The chain tests run 2x2 clusters with every tower joined, one bank per chip and one commit before
  the showers. 3x3 mode, commits under traffic, failover and BCR errors are not run along the chain.
* Along the chain the HCAL combination is checked for hadron showers that lie inside one ECAL chip
  (``test_chain.py::erase_keeps_hcal_input``). A hadron shower straddling two ECAL chips, with its
  HCAL maximum routed to ECAL maxima of both, is not run along the chain. The routing by quadrant
  at an HCAL block edge is tested on one chip (``test_hcal.py::directed_combinations``).
* All six chips of the chain share clock, reset and BCR, and every link has a fixed delay, so the
  chain has no skew between chips beyond the link delays. The HCAL chip's halo lanes are always
  switched off, because the chain holds one HCAL chip.
* The chain starts from zeroed state, not random initial state. Each chip is verilated as a
  hierarchy block, whose clock input can show an edge at time zero, and a bound checker then fires
  on random state before reset. The single-chip tests keep random initial state.
* With ``epc_top`` as a hierarchy block, Verilator also binds the output framer checker to the outer
  view of each chip, where the nets it reads do not exist and are created undriven (14 IMPLICIT and
  2 WIDTHEXPAND warnings in the chain build). That copy checks nothing. The copy inside each chip is
  the working one.
* The PID flags of the chain's end-to-end checks come from constant LUTs or a preshower-only LUT.
  Along the chain the bi-pad match path is checked only by the per-chip model runs.
* The BCR restart window is checked along the chain only after the first BCR, with every chip in
  epoch 0.
* Playback always regenerates the CRC word of a frame whose header carries the marker, so a pattern
  cannot replay a deliberate CRC error. ``phy_valid`` is not captured, and played lanes are valid in
  every cycle.
* The playback header BX ID uses the timeline predicted two cycles ahead. A BCR that moves the
  timeline within those two cycles gives that one header a wrong BX ID, and playback does not
  realign its frames to a moved timeline.
* The spy keeps a written flag per RAM row in flops (1,024 in all), as the HCAL match LUT does, so
  that an unwritten row reads and plays as zero.
* The monitor counts saturate after about 67 million crossings at threshold 0, and no register
  presets them, so no test reaches the saturation of MON_COUNT0-7.
* No spy test plays a pattern across an ORBIT_LEN write or within two cycles of a BCR, a header
  without the marker, or an unwritten row.
* The spy capture tests read back a sample of about 15 rows of each RAM per window, not all 256.
* The monitor tests place each crossing by its maxima header and accept either side of a MON_CTRL
  or MON_THRESHOLD write for every crossing whose header leaves within 32 cycles of it. A count added
  at the wrong cycle inside that span is not seen, and no test shows which write of the phase sweep
  met the cycle in which a crossing is added.
* After a reset in mid-playback ``test_spy.py`` checks the spy and monitor registers and RAM rows,
  and ``test_spy_smoke.py`` checks that the ECAL lanes lock on their PHY input again.
* The selector playback test uses eight source lanes, to keep the pattern load short, and its
  candidates do not move when every MIN_ET is raised by 5.
* The 2:1 multiplexer in front of every receiver input register, which selects the spy's playback,
  lies on the path from the PHY pins. ``make synth`` times it only against the 500 ps input budget
  of its constraints, because the PHY interface timing is not specified.
* The monitor skips every crossing degraded at the main release, but counts a crossing degraded later
  by a PID or HCAL parity error.
* The RELEASE_PHASE wait leaves a gap of 1 to 9 zero words between two frames on every output lane.
  The testbench lane monitors accept it only where a test announces it (``allow_gap``).
* The testbench takes the first BCR after reset as a move of the timeline, so the output monitors
  accept cut frames around it even when it happens to fall on the timer's own wrap.
* The specification does not give the cycle in which a count or an event is recorded. The clear
  tests therefore sweep the clear over ten consecutive cycles and judge the rule by the number of
  reads that still see the event (two when a meeting event is lost, three when it is kept).
* In the random commit runs about 15 percent of the commit boundaries in ECAL mode, 27 percent in
  HCAL mode and 20 percent in selector mode give the same payloads under both banks. There a
  crossing computed with the old bank under the new epoch would not be seen.
* A changed HCAL match LUT row shows in the output only when a routed ECAL maximum reads it, which
  happens for few of the rows that the random commits change.
* The setup-write tests complete every write at schedule offset 4 and change ORBIT_LEN only while
  the BX ID is below 40. A RELEASE_PHASE write in the last cycles of a schedule crossing and an
  ORBIT_LEN below the present BX ID are not tried, and the specification does not settle either.
* The BCR_ERRORS saturation test takes 70 to 110 seconds with the selector, the spy and their
  checkers in the top level, because 65,535 BCR errors need 131,070 cycles.
