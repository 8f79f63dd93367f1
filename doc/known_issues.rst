==============================
Epicenter-L0CALO Known Issues
==============================

The list below holds every feature that is not built yet, every target not yet measured or missed,
and every test that is known to fail. Each line gives the issue and its reason. A test marked as an
expected failure names its line here.

1. Features not built
=====================

* Spare failover is not built. CNT_FAILOVER reads zero, and MODE.FAILOVER_EN, SPARE and
  CONTROL.FAILOVER_CLEAR have no effect yet.
* The top-n selector is not built. In selector mode the maxima and candidate lanes send idle frames,
  and SOURCE_KIND and SEL_SLOT have no effect.
* Spy, inject and monitor are not built. Their registers answer with PSLVERR.

2. Targets not yet measured
===========================

* Target 3 (200 random commits under traffic with no mixed crossing) is measured in ECAL and HCAL
  mode only. Selector mode waits for the selector.
* Target 4 (failover within four crossings) waits for spare failover.
* The chain wrapper of four ECAL chips, one HCAL chip and a selector is not written yet.
* Coverage, formal and mutant runs, ``make synth`` and ``make pnr`` are not set up yet.

3. Known test failures
======================

* ORBIT_LEN and DELAY writes under traffic degrade no crossing.
  Section 5.4 of the specification marks the 32 schedule crossings after such a write as degraded,
  and the RTL of that rule is not built yet.
* A RELEASE_PHASE change under traffic cuts output frames.
  Section 5.4 asks for one run of zero words with ``out_valid`` high instead, and the RTL of that
  rule is not built yet.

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
* ``epc_align`` has no lane-count parameter, so it cannot yet be laid out at a reduced size.
* The testbench takes the first BCR after reset as a move of the timeline, so the output monitors
  accept cut frames around it even when it happens to fall on the timer's own wrap.
* The specification does not give the cycle in which a count or an event is recorded. The clear
  tests therefore sweep the clear over ten consecutive cycles and judge the rule by the number of
  reads that still see the event (two when a meeting event is lost, three when it is kept).
* In the random commit runs about 15 percent of the commit boundaries in ECAL mode and 27 percent in
  HCAL mode give the same output under both banks. A commit taken one crossing early or late is seen
  only at the other boundaries.
* A changed HCAL match LUT row shows in the output only when a routed ECAL maximum reads it, which
  happens for few of the rows that the random commits change.
* The setup-write tests complete every write at schedule offset 4 and change ORBIT_LEN only while
  the BX ID is below 40. A RELEASE_PHASE write in the last cycles of a schedule crossing and an
  ORBIT_LEN below the present BX ID are not tried, and the specification does not settle either.
* The BCR_ERRORS saturation test takes about 30 seconds, because 65,535 BCR errors need 131,070
  cycles.
