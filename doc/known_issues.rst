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
* The HCAL combiner is not built. HCAL maxima carry flags 0 and no ECAL energy, ROUTE has no effect,
  and the HCAL match LUT window answers with PSLVERR.
* The top-n selector is not built. In selector mode the maxima and candidate lanes send idle frames,
  and SOURCE_KIND and SEL_SLOT have no effect.
* Spy, inject and monitor are not built. Their registers answer with PSLVERR.

2. Targets not yet measured
===========================

* Target 3 (200 random commits under traffic with no mixed crossing) has no test yet.
* Target 4 (failover within four crossings) waits for spare failover.
* The chain wrapper of four ECAL chips, one HCAL chip and a selector is not written yet.
* Coverage, formal and mutant runs, ``make synth`` and ``make pnr`` are not set up yet.

3. Known test failures
======================

None at present.
