================================
Epicenter-L0CALO Release Notes
================================

Release 1.0 is the first release of the Level-0 calorimeter trigger processor. One Verilog-2005
netlist runs as an ECAL cluster chip, an HCAL cluster chip or the top-n selector, as set at run
time. Every unit of the requirements is built and runs at the top level, and the four performance
targets are met in simulation. The release misses the limit on waived mutants, six of the
fourteen layout partitions have not been laid out under the present constraints, and the netlist of
the present RTL has not been simulated.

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

The figures that release 1.0 misses or has not measured are listed in the following table with
their best values.

====================================  ================  ==========================  ========================================  ===========================
Figure                                Target            Best value                  Reason                                    Measured by
====================================  ================  ==========================  ========================================  ===========================
Waived mutants                        At most 2         8 of 39 rows waived, 31     The eight rows change nothing seen at a   ``make mutants``
                                                        killed                      port or by a bound checker, and each has
                                                                                    a passing eqy proof
``hcal_comb`` layout                  Every target met  +20.8 ps setup at WC,       Laid out under the earlier constraints    ``make pnr UNIT=hcal_comb``
                                                        +12.5 ps hold at BC, 0 DRC  only, with no recovery or removal check
``topn`` layout, 4 of 16 sources      Every target met  Not run                     Stopped in detailed placement for lack    ``make pnr UNIT=topn``
                                                                                    of time
``cluster`` layout, 8 of 16 columns   Every target met  Not run                     Not yet laid out                          ``make pnr UNIT=cluster``
``align`` layout                      Every target met  Not run                     Not yet laid out                          ``make pnr UNIT=align``
``cfg`` layout                        Every target met  Not run                     Not yet laid out                          ``make pnr UNIT=cfg``
``spy`` layout                        Every target met  Not run                     Not yet laid out                          ``make pnr UNIT=spy``
Slack between units before placement  At least 300 ps   No net under 300 ps         Listed by ``make synth``, which does not  ``make synth``
                                                                                    fail on a net below the margin
Netlist from X and netlist test       Both passed       Passed on the netlist of    Not yet run on the netlist of the         ``make gatesim``
                                                        an earlier RTL (394,366     present RTL (392,581 cells)
                                                        cells)
====================================  ================  ==========================  ========================================  ===========================

Of the eight waived rows, m04 and m10 are counted against the limit, and m17, m18, m20, m25, m28
and m38 are printed by ``make mutants`` as over it. The 300 ps margin is set by section 4.3 of the
Microarchitecture. Figures before placement carry no wire load, and a change in one unit has moved
the slack of other units by up to 180 ps between runs.

The whole ``epc_top`` (about 393,000 cells and 56 macros) is not laid out as one block, because
60,000 cells already take 18 GB of the 24 GB layout machine. It is laid out unit by unit instead,
with the top-n selector and the cluster former at reduced size.

3. Continuous integration run
=============================

The figures below are from the last recorded run of ``bash .ci/run``, not from a run of the
release commit. Each one must be replaced by the figure of the release run, which is entered in
the empty column.

==============================  ==================================  ===========  ======================
Figure                          Last recorded run                   Release run  Measured by
==============================  ==================================  ===========  ======================
Checkout                        Fresh clone, empty HOME, 8 cores                 ``bash .ci/run``
Run time                        10 min 54 s                                      ``bash .ci/run``
Tests passed                    642                                              ``make coverage``
Line coverage                   100 % of 2,109                                   ``make coverage``
Branch coverage                 100 % of 820                                     ``make coverage``
Functional bins hit             55 of 55                                         ``make coverage``
Proofs passed                   11 of 11                                         ``make formal``
Mutant rows                     39, with 31 killed and 8 waived                  ``make mutants``
==============================  ==================================  ===========  ======================

A later full run of ``make coverage``, made on a loaded machine before the last changes to the
tests, measured 100 % of 2,102 lines and 822 branches in every unit and hit 55 of 55 bins.

The requirements give the run 30 minutes. The tests run once, on the models built with line
coverage, and lint, elaboration, the proofs and the mutants run beside them.

4. Known issues
===============

Every open item is listed in Known Issues, and the README summarizes the main ones. The
deviations of frame contents listed there follow a BCR that moves the timeline. A frame that they
affect is flagged degraded, left out, or cut short before its CRC word, so a receiving chip never
takes it as a clean crossing.
