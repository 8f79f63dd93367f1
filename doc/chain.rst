=====================================
Epicenter-L0CALO Chain Testbench
=====================================

The chain testbench joins six ``epc_top`` instances as they sit in the crates: four ECAL chips in a
2 x 2 arrangement, one HCAL chip and one selector. The wrapper ``epc_chain`` (``dv/chain``) connects
their output lanes to the input lanes of the receiving chips through link models, whose delays the
testbench sets before reset, and every lane that no chip feeds is a PHY port driven from Python. The
six chips share the clock, ``rst_n`` and ``bcr``, so they run on one crossing timeline. They are
configured over one APB bus, on which ``apb_chip`` selects the chip that gets ``psel`` and
``penable`` and whose read data, ready and error are returned.

The chain model is built by ``make models`` with ``epc_top`` verilated once as a hierarchy block
(``dv/chain/hier.vlt``), because Verilator otherwise writes the code of every instance on its own.
The chain runs from zeroed initial state, since a hierarchy block can see a clock edge at time zero.

1. Arrangement
==============

The ECAL chips are placed as A (lower left), B (lower right), C (upper left) and D (upper right).
Together they cover 32 columns by 64 rows of towers, with the tower (0, 0) of each chip at the
global positions given in the following table. The HCAL chip lies behind all four, one HCAL tower
behind 2 x 2 ECAL towers.

=====  ========  ===================
Chip   APB chip  Global tower (0, 0)
=====  ========  ===================
A      0         (0, 0)
B      1         (16, 0)
C      2         (0, 32)
D      3         (16, 32)
HCAL   4         Behind A to D
SEL    5         None
=====  ========  ===================

2. Links
========

Each link delays the words and ``out_valid`` of one output lane by 1 to 127 cycles. The delay is
taken from one byte of the wrapper input ``link_delay``, in the order of the table below, which the
testbench drives before reset and holds for the whole run. The links, the logical lane that each one
feeds and the default delays are listed in the following table. The physical lane of a linked input
equals its logical lane, and the OUT_LANE_ID of the sending lane is set to it.

=============================  =================  =====
Sender and output lane         Receiver and lane  Delay
=============================  =================  =====
C halo down                    A lane 16          3
D halo down                    B lane 16          4
B halo left                    A lane 17          2
D halo left                    C lane 17          5
A candidates (unerased)        HCAL lane 18       6
B candidates (unerased)        HCAL lane 19       7
C candidates (unerased)        HCAL lane 20       4
D candidates (unerased)        HCAL lane 21       5
A maxima                       SEL lane 0         3
B maxima                       SEL lane 1         2
C maxima                       SEL lane 2         5
D maxima                       SEL lane 3         4
HCAL maxima                    SEL lane 4         6
=============================  =================  =====

The corner tower (16, 32) of A is tower (0, 0) of D. D sends it to C on its left halo, and C relays
it in word 5 of its down halo to A. The selector types lane 4 as hadrons through SOURCE_KIND bit 4.

The edge halo lanes (lane 17 of B and D, lane 16 of C and D) and the halo lanes of the HCAL chip
have no neighbour in the chain. Each test either drives the ECAL edge lanes from Python as a
neighbour with the ECAL settings and a link delay of 3 would send them, or switches them off in
LANE_ENABLE. The HCAL halo lanes are always switched off.

3. Timing
=========

A frame of crossing ``x`` leaves an output lane ``10 D + P + K`` cycles after the start of ``x``,
where ``D`` is the delay of the read point that produces it, ``P`` is RELEASE_PHASE, and ``K`` is 14
for the halo lanes and 32 for the maxima and candidate lanes. The latency of the receiving lane is
that figure plus the link delay, and LANE_LATENCY holds it as ``(q, r) = divmod(latency, 10)``.

A lane is in time for a read point when its CRC word, nine cycles after the header, reaches the pins
at least five cycles before the check cycle of that point, that is when
``latency + 14 <= 10 D + P + offset`` with the check offsets 0 (main), 1 (left halo) and 8 (down
halo). Two cycles after the header the window distance ``ALIGN - floor((latency + 2 - P) / 10)``
must lie between 1 and 31. The testbench checks both rules for every enabled lane before it starts,
and at the end compares LANE_STATUS of every linked lane with the latency worked out here.

The read point settings are given in the following table.

======  ======  ======  =====  =============
Chip    H_LEFT  H_DOWN  ALIGN  RELEASE_PHASE
======  ======  ======  =====  =============
A to D  2       5       9      4
HCAL    2       2       14     9
SEL     1       1       20     3
======  ======  ======  =====  =============

H_DOWN of the ECAL chips is set so that C's down halo point finds D's left halo, which carries the
corner that C relays. The Python lanes arrive 0 to 9 cycles after the start of their crossing. The
latency and the margin to the earliest check that consumes each linked lane are given in the
following table.

=================  =======  ==================  ======
Receiver and lane  Latency  LANE_LATENCY        Margin
=================  =======  ==================  ======
A lane 16          71       (7, 1)              9
B lane 16          72       (7, 2)              8
A lane 17          40       (4, 0)              8
C lane 17          43       (4, 3)              5
HCAL lane 18       132      (13, 2)             3
HCAL lane 19       133      (13, 3)             2
HCAL lane 20       130      (13, 0)             5
HCAL lane 21       131      (13, 1)             4
SEL lanes 0 to 3   128-131  (12, 8) to (13, 1)  58-61
SEL lane 4         187      (18, 7)             2
=================  =======  ==================  ======

Python edge lanes have a latency of 71 (lane 16) and 41 (lane 17). With these settings the
selector's frames of crossing ``x`` leave 235 cycles after the start of ``x``.

A test can set its own read point settings and link delays. The testbench then applies both rules
of this section to them before it starts, and the latencies it programs and checks in LANE_STATUS
follow from them in the same way.

4. Checks
=========

The testbench records the PHY words, output words and ``out_valid`` at the pins of every chip in
every cycle. After the run, the chip model (``dv/model/chip.py``) is run per chip on the words that
chip saw, and every output frame of every chip after the BCR is compared with it word for word.

The end-to-end checks are computed over the whole calorimeter image, independent of the chip model.
Each ECAL chip's released image is built from the global image with the relays of section 2, its 2x2
sums and block maxima are taken with all towers joined, and its maxima and unerased maxima frames
are compared with them. The HCAL maxima are compared the same way, with the ECAL energy of the
routed and matching ECAL maxima added, and the selector candidates with an independent selection
over the five source lanes.

All chips commit their first bank at the same BX ID, which is the first crossing that carries
showers, so no crossing along the chain mixes epochs. A test that commits again gives each chip's
model run one bank per commit and the ARM cycle of every commit. Setup writes under traffic
(BCR_OFFSET) and failover latches are modelled per chip in the same way.

In 3x3 mode the end-to-end maxima are found with SciPy's ndimage filters. The raw sums come from a
3 x 3 correlation, and the neighbours that precede and follow the center in address order from two
maximum filters. Every tower is joined in these checks.

5. Tests
========

The tests of ``dv/chain/test_chain.py`` are listed in the following table. Unless a test says
otherwise, the chips run 2x2 clusters with every tower joined, the default delays and one commit.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Stimulus and checks
     - Edge lanes
   * - ``boundary_showers``
     - Isolated showers across every chip boundary, on the four-chip corner and across the outer
       edges of D. The highest 2x2 cluster of each shower is reported once, with its full ET, by the
       chip that holds its lower-left tower.
     - Driven
   * - ``halo_disabled_at_split``
     - A split between A and B and between C and D. Lane 17 of A and C is switched off while B and
       D still send, and B sends degraded halos in two crossings. A and C lose column 16 and the
       corner and are never degraded.
     - Off
   * - ``crc_error_two_chips_away``
     - CRC errors on D's column 0 in three crossings, with a shower on the relayed corner. D's
       frames, C's down halo, the maxima of A, B, C and the HCAL chip and both selector lanes are
       degraded, and the relayed corner is zero.
     - Driven
   * - ``random_showers``
     - 40 crossings of random showers over a 5 to 10 percent background, random preshower bits and
       HCAL showers, end to end to the selector candidates.
     - Driven
   * - ``erase_keeps_hcal_input``
     - Erase on, with hadronic ECAL clusters in front of HCAL clusters and ROUTE and the match LUT
       joining each HCAL block to the ECAL block in front. The erased maxima reach the selector, the
       unerased maxima reach the HCAL chip pins, and the HCAL maxima carry the ECAL energy.
     - Driven

The tests of ``dv/chain/test_chain_more.py`` are listed in the following table. Every one of them
also compares every crossing end to end, from the ECAL maxima to the selector candidates, except the
crossings that its faults flag.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and checks
   * - ``hadron_straddles_ecal_chips``
     - Hadron showers across A|B, A|C, B|D and C|D, each with an ECAL shower on both sides and an
       HCAL shower behind the boundary. ROUTE sends the HCAL block to the ECAL blocks of both chips
       in slots 0 and 1. In every fourth crossing the match bit of the higher ECAL maximum is left
       out, so that the lower one is added. The ECAL maxima are checked at the HCAL chip pins, the
       combined HCAL words at its maxima lane and the combined ET among the selector's hadrons.
   * - ``cluster3_along_chain``
     - 3x3 mode on the four ECAL chips and the HCAL chip, with FRACTION 0, 16, 24, 32 and 20, a
       preshower-only PID LUT and showers centered on the chip boundaries. A center on column 0 or
       row 0 of a chip is reported by no chip.
   * - ``commits_along_chain``
     - 52 commits under random traffic. Before each one every chip's STATUS shows the shadow bank
       free and the last epoch, and one or two knobs change per chip (CLUSTER_3X3 and FRACTION of
       the cluster chips, ERASE of the ECAL chips, a SEL_SLOT or SOURCE_KIND of the selector).
       All six chips are armed for the same BX ID. Every frame of a crossing, at every output lane
       and every linked input lane, carries the epoch of the commits up to that crossing, and every
       crossing is compared end to end under its own banks.
   * - ``failover_and_bcr_error``
     - B's lane 0 dies in one crossing and its sender moves to the standby spare lane 23 one crossing
       later. C gets a BCR_OFFSET that moves it two crossings ahead at a BCR that is no error for the
       other chips, and the correct one at the next BCR six crossings later. B flags only the
       failover crossing and counts one failover, C counts two BCR errors and flags a window of at
       least 32 crossings, and the selector flags every crossing that B or C flags.
   * - ``link_delays_spread``
     - Link delays of 3 to 100 cycles, with the read points moved out to match (ECAL H_DOWN 7 and
       ALIGN 13, HCAL ALIGN 23, selector ALIGN 29). The window distances of the linked lanes run
       from 2 to 9 on the ECAL chips, 2 to 7 on the HCAL chip and 2 to 13 on the selector. Every
       linked frame arrives good with its crossing's BX ID.

6. Results
==========

The results below were measured with ``python -m pytest -n 2 --maxschedchunk=1 chain`` in ``dv``,
which runs the chain tests as ``make test`` does but with two workers, on a shared machine whose
load average stayed near 20. The wall times are therefore several times those of an idle machine.
Every test passes. Each compares every output frame of every chip after the BCR with its own model
run, all end-to-end checks pass, and LANE_STATUS of every linked lane equals the latency of section
3. The results per test are given in the following table.

=================================  =========  ===============  ======  =========  =======
Test                               Crossings  Frames per chip  Cycles  Wall time  Outcome
=================================  =========  ===============  ======  =========  =======
``boundary_showers``               20         237              1468    15.9 s     pass
``halo_disabled_at_split``         16         221              1428    20.6 s     pass
``crc_error_two_chips_away``       14         213              1408    14.6 s     pass
``random_showers``                 40         317              1668    19.7 s     pass
``erase_keeps_hcal_input``         10         197              1487    13.7 s     pass
``hadron_straddles_ecal_chips``    16         221              1632    16.9 s     pass
``cluster3_along_chain``           24         253              1540    14.1 s     pass
``commits_along_chain``            1549       6353             16758   191.1 s    pass
``failover_and_bcr_error``         92         545              2252    21.1 s     pass
``link_delays_spread``             30         313              1658    19.4 s     pass
=================================  =========  ===============  ======  =========  =======

Most of the wall time is spent in the chain model. Every cycle takes three evaluations of it (the
rising edge, the inputs written after it and the falling edge), and through the hierarchy-block
interface each evaluation runs the input logic of every chip more than once. The commit test spends
136 s in the simulation loop, the testbench's work in every cycle included, and 35 s in the chip
model runs.

The crossings column counts the crossings that carry showers. The frames column gives the frames of
each ECAL chip. The boundary test checks 140 showers, each reported once. The random test sends 480
nonzero candidate words, and the erase test erases 81 maxima for the selector and adds ECAL energy
to 30 HCAL maxima. The straddle test combines 64 HCAL maxima with ECAL maxima of two chips, 58 with
both matching and 6 with the lower one alone, and finds all 64 among the selector's hadrons. The 3x3
test reports 748 maxima and drops 48 showers centered on a chip's column 0 or row 0. The commit test
checks the epoch of 37,176 frames, and 40 of its 51 commits under traffic change the selector
candidates of the commit crossing. The failover test flags 46 crossings at the selector and checks
the other 46 end to end, and B flags only the crossing in which its lane died.

An earlier build of the chain model took 4 minutes 20 seconds with three jobs. The build for these
results took 13 minutes with two jobs (``python3 dv/sim.py --build build --jobs 2 chain``) on the
loaded machine. With the model code compiled at -O1 instead of -O2, the same command took 4 min 43 s
and 341 s of processor time at a load between 14 and 18.
