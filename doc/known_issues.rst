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

* Target 3 (200 random commits under traffic with no mixed crossing) has no test yet.
* Target 4 (failover within four crossings) has no test in the repository yet.
* The chain wrapper of four ECAL chips, one HCAL chip and a selector is not written yet.
* Coverage and formal runs and ``make pnr`` are not set up yet.
* The mutant table holds the 10 rows of the units built so far. The other 20 of the 30 are drawn
  when the top-n selector, HCAL combiner, spare failover, spy and monitor pass their own tests.
  Both waivers are taken by reset values that reach no port (rows m04 and m10), so a later survivor
  needs a new test or an equivalence proof.

3. Known test failures
======================

None at present.

4. Weaknesses
=============

* The 64 fraction products are the largest part of the cluster former, about a third of its area
  after the product registers were removed. They cannot be shared, because every candidate of a
  row group can be a local maximum when the masks clear its links.
* ``make synth`` times the netlist before placement. abc buffers and sizes the logic inside each unit
  only, so a net that leaves a unit is driven by a single gate. The worst paths of every unit start
  at such a net in ``epc_bx_timer`` (about 900 ps on one inverter), and the slack figures assume the
  layout flow buffers it.
* gcc 12 stores a wide signal of the Verilator model with an aligned vector store where the signal
  is only 8-byte aligned, which crashes the model at its first evaluation. The models are built
  with ``-fno-tree-vectorize`` to avoid it.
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
* The RELEASE_PHASE wait leaves a gap of 1 to 9 zero words between two frames on every output lane.
  The testbench lane monitors take it as a framing error.
* The testbench monitors resynchronize on every BCR and drop the frame in progress, even at a BCR on
  the natural orbit wrap. The lane-path tests read the output pins directly instead.
* The HCAL match LUT keeps a written flag per row in flops (1,024 in all), so that a row not written
  since reset reads as zero. A row scrub at reset would save them but makes reset last 256 cycles.
* The ECAL maxima staging register of the HCAL combiner also stores word 8, which is never read from
  it (64 flops).
* The HCAL match LUT wait-state bound of section 12.6 does not hold around a BCR that moves the
  timeline, and no test measures the wait in that case.
* No test lets a commit fire while an HCAL match LUT write waits for a free cycle, and no test lets
  a PID and an HCAL parity error meet in one cycle.
* Three outcomes of section 13.2 have no test, because they need a lane event at a known cycle: a
  counter clear meeting a count, an IRQ_STATUS clear meeting an event and a PARITY_STATUS clear meeting
  an error. Saturation of BCR_ERRORS is not tested either.
