==============================
Epicenter-L0CALO Known Issues
==============================

The list below holds every feature that is not built yet, every target not yet measured or missed,
and every test that is known to fail. Each line gives the issue and its reason. A test marked as an
expected failure names its line here.

1. Features not built
=====================

* Spy, inject and monitor are not built. Their registers answer with PSLVERR.

2. Targets not yet measured
===========================

* Target 4 (failover within four crossings) has no test in the repository yet.
* The chain wrapper of four ECAL chips, one HCAL chip and a selector is not written yet.
* Coverage, formal and mutant runs, ``make synth`` and ``make pnr`` are not set up yet.

3. Known test failures
======================

* The first crossing read after a RELEASE_PHASE wait is sent with a zero payload.
  Its lanes all pass, and section 5.4 reads that crossing as any other, so the maxima and unerased
  maxima frames should carry the computed maxima (with the degraded bit of the write's window).

4. Weaknesses
=============

* A generic Yosys synthesis of the cluster former, run outside the make targets, came out at about
  twice the size that the plan allotted, mostly in the 64 per-candidate fraction products. No make
  target measures area yet.
* The particle ID unit latches its own copy of the preshower image although the tower unit already
  holds it until the next crossing, which costs about 1,250 flops.
* The cfg submodules each repeat the address decode constants of the lane and bank regions.
* After a BCR that moves the timeline, frames are flagged by a fixed window of header cycles. Some
  crossings whose data were complete before the BCR are flagged as well.
* The bound stream checkers of the tower, cluster former and maximum finder hold their order checks
  off for 40 cycles after a stream is cut, so a fault in those cycles is not seen by them.
* The output framer checker is bound to ``epc_top``, so a testbench of the framer alone needs its own
  bind.
* It is not known whether the ASAP7 register-file macro holds its read data while read enable is low.
  The aligner captures every read in the cycle it arrives, so it does not depend on it.
* After a DELAY write that lowers ALIGN or RELEASE_PHASE, the slots of the crossings that the main
  point skips stay valid. On a lane that then stops sending, such a slot matches again when its
  sequence number and BX ID repeat (after 64 crossings at orbit length 64, eight orbits at 3564), and
  an old frame is released without a flag.
* After a DELAY write that changes H_LEFT, the left point skips or repeats epoch ring entries. The
  main and down points can then read an entry written 32 crossings earlier, or one rewritten after a
  commit. Those crossings fall in the degraded window of the write, but one of them can be computed
  with a bank that software is writing.
* A setup write made before the first BCR flags no crossing, although it moves the timeline of the
  frames sent before that BCR.
* The HCAL match LUT keeps a written flag per row in flops (1,024 in all), so that a row not written
  since reset reads as zero. A row scrub at reset would save them but makes reset last 256 cycles.
* The ECAL maxima staging register of the HCAL combiner also stores word 8, which is never read from
  it (64 flops).
* In HCAL mode the combiner's payload multiplexer sits in front of the framer's own frame
  multiplexer on a path from the particle ID result register. No synthesis of that path has been
  run.
* The HCAL match LUT wait-state bound of section 12.6 does not hold around a BCR that moves the
  timeline, and no test measures the wait in that case.
* No test lets a commit fire while an HCAL match LUT write waits for a free cycle, and no test lets
  a PID and an HCAL parity error meet in one cycle.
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
* The BCR_ERRORS saturation test takes about 30 seconds, because 65,535 BCR errors need 131,070
  cycles.

