================================
Epicenter-L0CALO Release Notes
================================

This is release 1.0 of the Level-0 calorimeter trigger processor. One Verilog-2005 netlist runs
as an ECAL cluster chip, an HCAL cluster chip or the top-n selector, as set at run time. Every unit
of the requirements is built and runs at the top level, and the four performance targets are met
in simulation. The release misses the limit on waived mutants, the hold target of the aligner
partition and the setup target of the spy partition.

1. Contents
===========

The parts of the release are listed in the following table.

=================================  ======================================================
Part                               Location
=================================  ======================================================
RTL and file lists                 ``rtl``, top level ``epc_top`` in ``rtl/epc_top.f``
Register header                    ``sw/epc_regs.h``
Reference model and testbench      ``dv/model``, ``dv/tb``, ``dv/tests``, ``dv/unit``
Chain testbench                    ``dv/chain``
Bound checkers                     ``dv/sva``
Formal harnesses                   ``dv/formal``
Mutant table                       ``dv/mutants/mutants.tsv``
Gate-level macro models            ``dv/gate/macros``
Synthesis and layout scripts       ``syn``, ``syn/pnr``
Specifications and test documents  ``doc``
=================================  ======================================================

The documents are the Interface Specification, the Microarchitecture, the Design Review, the Test
Plan, Formal Verification, the Chain Testbench, Known Issues and these notes. The register map
version read from VERSION is 0x00010000.

The later work of the requirements is not part of release 1.0. It comprises the 3x3
center-of-gravity position refinement, the two-cluster neutral-pion tag, triple-voted control
registers with LUT scrubbing, the isolation sum per candidate and the crate-level merge of
selector outputs.

The figure of every target, with the make target that measured it, is given in the README. The
figures of ``make synth``, ``make gatesim`` and ``make pnr`` come from runs outside CI, each on the
RTL of its own run. The RTL commit of each layout is given in the Partition Layout document.

2. Closure figures not met
==========================

The figures that the release misses are listed in the following table with their best values.

====================================  ================  ==========================  ========================================  ===========================
Figure                                Target            Best value                  Reason                                    Measured by
====================================  ================  ==========================  ========================================  ===========================
Waived mutants                        At most 2         8 of 39 rows waived, 31     The eight rows change nothing seen at a   ``make mutants``
                                                        killed                      port or by a bound checker, and each has
                                                                                    a passing eqy proof
``align`` layout                      Every target met  -68.5 ps hold slack         Both attempts stopped in clock tree       ``make pnr UNIT=align``
                                                        (-12.6 ns in all) after     synthesis, where hold repair on the
                                                        9,943 hold buffers, not     register files' write pins reached the
                                                        routed                      flow's buffer limit
``spy`` layout                        Every target met  -53.6 ps setup slack at     The window decode from the register-bus   ``make pnr UNIT=spy``
                                                        WC (-107.0 ps in all),      address pins to the unregistered monitor
                                                        routed with no DRC          strobes needs more than its 730 ps, and
                                                        violation                   timing repair could not close it
Slack between units before placement  At least 300 ps   No net under 300 ps         Listed by ``make synth``, which does not  ``make synth``
                                                                                    fail on a net below the margin
====================================  ================  ==========================  ========================================  ===========================

Of the eight waived rows, m04 and m10 are counted against the limit, and m17, m18, m20, m25, m28
and m38 are printed by ``make mutants`` as over it. The aligner's register files take their clock
up to about 150 ps after the flop that the partition's boundary delays are taken against, and the
second attempt gave them smaller clock clusters. The 300 ps margin is set by section 4.3 of the
Microarchitecture. Figures before placement carry no wire load, and a change in one unit has moved
the slack of other units by up to 180 ps between runs.

The whole ``epc_top`` (about 393,000 cells and 56 macros) is not laid out as one block, because
60,000 cells already take 18 GB of the 24 GB layout machine. It is laid out unit by unit instead,
with the top-n selector and the cluster former at reduced size.

3. Continuous integration run
=============================

The figures of the release's run of ``bash .ci/run`` are given in the following table. It ran
from a fresh clone of commit ``a5760a7`` with an empty HOME on the eight-core machine, while a
layout of the spy partition ran beside it on six threads. The commits after it change only
documents, ``VERSION`` and the spy partition's layout settings.

==============================  ======================================  ======================
Figure                          Result                                  Measured by
==============================  ======================================  ======================
Run time                        14 min 20 s, within the 30 minutes      ``bash .ci/run``
Tests passed                    729, and 8 expected failures            ``make coverage``
Line coverage                   100 % of 2,102 in every unit            ``make coverage``
Branch coverage                 100 % of 822 in every unit              ``make coverage``
Functional bins hit             55 of 55                                ``make coverage``
Proofs passed                   19 of 19 (10 proofs and 9 covers)       ``make formal``
Mutant rows                     39, with 31 killed and 8 waived         ``make mutants``
Lint and elaboration            No finding                              ``make lint``, ``make elab``
==============================  ======================================  ======================

The tests run once, on the models built with line coverage, and lint, elaboration, the proofs and
the mutants run beside them.

4. Known issues
===============

Every open item is listed in Known Issues, and the README summarizes the main ones. Eight test
runs are marked as expected failures, each with its line in Known Issues. One stops on a bound
checker at a BCR error that puts two frames of a lane into one slot. Three show an ORBIT_LEN write
below the present BX ID that leaves some headers under the old length and, at schedule offset 8,
makes the BX timer wrap one crossing late, so every crossing is degraded until the next BCR. Four
show a BCR in the main read point's evaluation cycle delaying the CNT_FAILOVER count. In the runs
that complete, every frame that differs from the model is flagged degraded. The
deviations of frame contents listed there follow a BCR that moves the timeline. A frame that they
affect is flagged degraded, left out, or cut short before its CRC word, so a receiving chip never
takes it as a clean crossing.
