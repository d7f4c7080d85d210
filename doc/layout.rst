Layout
======

The block is about 1.25 million cells, far more than one layout run can
take in reasonable time, so we lay it out unit by unit. Each instance of
``mgn_top`` (``mgn_fe`` to ``mgn_ctl``) is synthesized alone from its own
file list and ``rtl/lib/lib.f``, then placed and routed on IHP SG13G2 by the
stock OpenROAD flow scripts, and its routed netlist is proved equal to its
RTL by way of the synthesized netlist. Every unit uses the same flow
configuration (``pnr/config.mk``) and the same constraints
(``syn/mgn_top.sdc``). ``make pnr`` does all of this
and prints the results table below; ``make pnr-<unit>`` runs one unit
(``make pnr-ctl``). Neither runs in CI.

Flow
----

A unit goes through these steps:

#. Synthesis at the slow corner (1.08 V, 125 °C) with the SRAM macros that
   the RAM wrappers select, writing the stages that guide the equivalence
   check.
#. Floorplan from a target utilization, macro placement with a 20 um halo,
   power grid, placement, clock tree, global and detailed routing, and
   fill, all timed at the slow and the fast corner (``CORNERS = slow
   fast``) with a hold margin of 0.2 ns.
#. Extraction of the routed layout and the sign-off report
   (``6_signoff.rpt``), written by ``pnr/signoff.tcl`` at the end of the
   flow: worst setup and hold slack of every path group at each corner,
   cell and macro counts, area and utilization, and the count of signal
   nets with two or more pins and no wire.
#. The equivalence check: the routed netlist against the synthesized one,
   register by register, then the synthesized netlist against the unit's
   RTL.

The results of unit ``u`` are in ``build/pnr/u/`` (``synth/``,
``results/``, ``reports/``, ``logs/`` and ``equiv/``). ``PNR_CORES`` sets
the cores one run may use (4 by default), and ``PNR_EQUIV_GB`` caps the
memory of each equivalence job on a shared machine. ``pnr/summary.py``
reads the reports of each unit and prints one row per unit. It fails when
a report, a section of the sign-off report or the router's violation count
is missing, or when a line in them cannot be read. It exits with 1 when a
unit misses timing, has a router violation or an unrouted net, or is not
proved equivalent.

Floorplan and power
~~~~~~~~~~~~~~~~~~~

The die is square and sized from a core utilization of 45 %. Units that
are mostly SRAM start lower, because the macros with their halos need more
room than their area suggests: ``mgn_snap`` at 25 %, ``mgn_det`` at 30 %,
``mgn_fft`` and ``mgn_wipe`` at 35 %. The macros of each unit are listed in
``config.mk`` (``MACROS_<unit>``), which builds ``ADDITIONAL_LEFS``,
``ADDITIONAL_SLOW_LIBS``, ``ADDITIONAL_TYP_LIBS``, ``ADDITIONAL_FAST_LIBS``
and ``ADDITIONAL_GDS`` from that list.

The standard cell grid is the platform's: Metal1 rails, TopMetal1 and
TopMetal2 stripes and a ring. The macros bring out ``VDD!``,
``VDDARRAY!`` and ``VSS!`` as vertical Metal4 bars. ``pnr/pdn.tcl`` ties ``VDD!`` and ``VDDARRAY!`` to ``VDD``
and ``VSS!`` to ``VSS``, lays horizontal Metal5 stripes (2.2 um wide,
12 um pitch) over every macro so that each bar is crossed, and connects
the stripes down to Metal4 and up to TopMetal1.

Fill uses ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because the decap
cells break rule M1.b of the kit's DRC deck.

Results
-------

Every unit was laid out at its full size on the release RTL (commit
``309b5ce``) by one call of ``make -j3 pnr PNR_CORES=2``. The units whose
RTL changed after that were laid out again with ``make pnr-<unit>``, and
their rows below come from their latest runs. The BOC addition and the tick
order changed ``mgn_lpa``, ``mgn_wipe`` and ``mgn_cgen`` (which now holds
the code memory macro), whose rows come from runs at ``e2d21bf``
(``mgn_cgen``, ``mgn_wipe``) and ``6b1ecc0`` (``mgn_lpa``). The repairs of
the queue start, the one-stream time base, the front-end reset crossing and
the snapshot reader status changed ``mgn_ctl``, ``mgn_trk``, ``mgn_fe``
(its asynchronous FIFO and the constraint on the FIFO's run flag) and
``mgn_snap``. Those four were laid out at ``6c1f79d``, whose RTL and
constraints are those of this tree (``mgn_fe`` ran at ``bd4f2ee``, whose
front-end sources and constraints are identical). ``mgn_ctl`` and
``mgn_snap`` also ran once before the FIFO change, at ``549ada9`` and
``fe5fc78``, and gave the same figures. The other five units (``mgn_fft``,
``mgn_gpc``, ``mgn_det``, ``mgn_pk`` and ``mgn_icm``) keep their release
rows: their logic did not change, and their sources changed only by new
localparams in the shared include and the size guard of the SRAM cell
wrappers, which no shipped size reaches.
The table is the summary as ``python3 pnr/summary.py build/pnr <units>
--rst`` gives it. Slacks are in ns, the worst over all path groups of the
corner (``clk_core``, ``clk_fe``, ``asynchronous`` for recovery and
removal, and ``path delay`` for the clock crossings). Cells are the logic
cells of the routed netlist, without fill and tap cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Util.
     - Setup slow
     - Hold slow
     - Setup fast
     - Hold fast
     - DRC
     - Unrouted
     - Equivalence
   * - trk
     - 595,711
     - 8,108,978
     - 47 %
     - +2.69
     - +0.20
     - +8.36
     - +0.16
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - fft
     - 111,183 + 10 SRAM
     - 5,603,064
     - 37 %
     - +6.38
     - +0.23
     - +7.42
     - +0.14
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - gpc
     - 100,814 + 7 SRAM
     - 2,535,696
     - 48 %
     - +5.55
     - +0.29
     - +7.08
     - +0.12
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - det
     - 153,801 + 24 SRAM
     - 14,104,326
     - 31 %
     - +3.15
     - +0.15
     - +7.53
     - +0.12
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - lpa
     - 138,991 + 17 SRAM
     - 2,976,469
     - 48 %
     - +5.82
     - +0.21
     - +9.62
     - +0.12
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - fe
     - 233,955
     - 2,829,506
     - 45 %
     - +7.67
     - +0.26
     - +7.95
     - +0.18
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - snap
     - 12,965 + 4 SRAM
     - 3,950,050
     - 25 %
     - +6.47
     - +0.35
     - +9.89
     - +0.18
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - ctl
     - 41,865 + 1 SRAM
     - 800,439
     - 48 %
     - +6.30
     - +0.16
     - +7.36
     - +0.17
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - pk
     - 47,474
     - 607,976
     - 47 %
     - +5.73
     - +0.25
     - +7.14
     - +0.18
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - icm
     - 41,450 + 2 SRAM
     - 896,716
     - 46 %
     - +8.95
     - +0.20
     - +10.87
     - +0.17
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - wipe
     - 31,755 + 4 SRAM
     - 2,426,902
     - 36 %
     - +7.17
     - +0.16
     - +10.21
     - +0.10
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - cgen
     - 7,622 + 1 SRAM
     - 1,046,239
     - 30 %
     - +6.39
     - +0.19
     - +7.41
     - +0.11
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)

Every unit routes with no router violation and no unrouted net, meets
setup and hold at both corners, and is proved equal to its RTL. The hold
repair aims at 0.2 ns, and several units end below that aim while still
positive. ``mgn_trk`` grew by the subcarrier per tap, the start checks
and the code jump (409,000 to 596,000 cells). Its worst setup slack,
+2.69 ns after the time-base repair (+1.26 ns in the layout before it, a
different placement of much the same logic), is the lowest of any unit,
with ``mgn_det`` next at +3.15 ns. ``mgn_det`` and ``mgn_ctl`` end at
+0.15 and +0.16 ns of hold at the slow corner, and most units between
+0.10 and +0.18 ns at the fast corner, ``mgn_wipe`` lowest at +0.10 ns.

The four layouts of the repairs took 2 (``mgn_ctl``), 3 (``mgn_snap``),
8 (``mgn_fe``) and 13 (``mgn_trk``) minutes of wall time, with
``PNR_CORES=2`` and 4 for ``mgn_trk``, on a machine shared with
simulations and synthesis (load average 4 to 8 on 8 cores). The
equivalence check of ``mgn_trk`` proved it in both modes in the first call.

The seven layouts of the BOC addition took 10, 8, 16 and 7 minutes of
wall time (``make -j2 pnr-fe pnr-snap pnr-ctl pnr-wipe PNR_CORES=2``,
``make -j2 pnr-lpa pnr-cgen PNR_CORES=2``, ``make pnr-trk PNR_CORES=4``
and the second ``make pnr-lpa PNR_CORES=2``) on a machine shared with
simulations. In the closing work ``make -j2 pnr-cgen pnr-wipe
PNR_CORES=2`` took 2 minutes, ``make pnr-ctl PNR_CORES=2`` 3, ``make
pnr-lpa PNR_CORES=2`` 7 and 5, and ``make pnr-trk PNR_CORES=3`` 14 at
``e2d21bf`` and 85 at ``7f45ce8``. In that last run the equivalence
checker gave no answer in either mode (mode replace 1,030 s, mode reset
out of its 3,600 s budget at 3,133 s) with the machine loaded to 10 to
15, and a second call of ``tools/pnr_equiv.py`` on the same netlists with
a replace budget of 2,700 s proved the unit equal in 287 s at a lower
load, which the row gives.

``mgn_fft`` (see Equivalence) was not proved before the RAM wrappers
reset their held write: its delay lines tie the write enable high, so synthesis
had removed the unreset ``write_pend_q`` as the constant 1, and the
netlist wrote from the first clock edge where the RTL's first write
enable was unknown.

Runs
~~~~

``make -j3 pnr PNR_CORES=2`` ran on a machine shared with the long
simulations of the release (load average 3 to 20 on 8 cores). A first
call synthesized all twelve units and then stopped in the flow, because
the flow's own make ran with the job slots of the parallel make and looked
for side files before they existed. The flow's make now runs alone, and a
second call reused the twelve syntheses and took 85 minutes of wall time
(9,297 s user and 655 s system) to lay out, prove and summarize all
twelve units. Flow is the sum of the flow's own step times, and its
memory the largest step. Each equivalence job is given as wall and
processor time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flow
     - Flow memory
     - Layout half
     - RTL half (replace)
   * - ``mgn_trk``
     - 3,758 s
     - 4.2 GB
     - 35 s / 67 s
     - 323 s / 535 s
   * - ``mgn_fft``
     - 1,753 s
     - 2.6 GB
     - 6 s / 11 s
     - 231 s / 361 s
   * - ``mgn_gpc``
     - 1,789 s
     - 1.3 GB
     - 9 s / 16 s
     - 59 s / 92 s
   * - ``mgn_det``
     - 2,129 s
     - 6.9 GB
     - 9 s / 16 s
     - 156 s / 243 s
   * - ``mgn_lpa``
     - 1,393 s
     - 1.2 GB
     - 13 s / 27 s
     - 100 s / 158 s
   * - ``mgn_fe``
     - 748 s
     - 1.9 GB
     - 10 s / 22 s
     - 140 s / 228 s
   * - ``mgn_snap``
     - 190 s
     - 2.6 GB
     - 1 s / 2 s
     - 8 s / 13 s
   * - ``mgn_ctl``
     - 132 s
     - 0.7 GB
     - 3 s / 6 s
     - 18 s / 26 s
   * - ``mgn_pk``
     - 133 s
     - 0.7 GB
     - 3 s / 5 s
     - 47 s / 76 s
   * - ``mgn_icm``
     - 116 s
     - 0.7 GB
     - 3 s / 6 s
     - 38 s / 53 s
   * - ``mgn_wipe``
     - 138 s
     - 1.3 GB
     - 3 s / 5 s
     - 15 s / 23 s
   * - ``mgn_cgen``
     - 12 s
     - 0.4 GB
     - 0 s / 1 s
     - 4 s / 6 s


Constraints
-----------

The core clock ``clk_core`` has a period of 16.29 ns and the sample clock
``clk_fe`` (``mgn_fe`` and ``mgn_top`` only) 48.87 ns. Every data input
has a maximum delay of a quarter of its clock's period and a minimum delay
of 0.5 ns. Only the front-end sample ports (``fe_a_*``, ``fe_b_*``) belong
to ``clk_fe``. Every output has the same pair of delays on ``clk_core``.

The external resets of ``mgn_top`` (``rst_core_n``, ``rst_fe_n``) have
false paths, because they assert asynchronously and are released by the
reset synchronizers. The unit resets (``core_rst_n``, ``fe_rst_n``) are
the outputs of those synchronizers, so their release is a timed path. Each
drives every register of its unit, and timing-driven placement would
chase that unbuffered net, so the SDC leaves them out. ``pnr/reset_delays.tcl``
runs before the clock tree is built, once placement has buffered the
resets, and gives them the same delays as data inputs. Recovery and
removal checks then appear in the ``asynchronous`` path group.

Clock crossings
~~~~~~~~~~~~~~~

The two clocks have no known phase relation. Each crossing is bounded by
a maximum delay on the data path alone (clock latency ignored) and has no
hold check. Every crossing sits in ``mgn_fe`` and its FIFO. A path between
the clocks that is not in this table is timed as if the clocks were
synchronous, so a new crossing shows up as a timing miss rather than
passing unseen.

.. list-table::
   :header-rows: 1

   * - Crossing
     - From
     - To
     - Bound
     - Reason
   * - FIFO write pointer
     - ``wr_gray_q`` (``clk_fe``)
     - first stage of ``u_wr_ptr_sync``
     - 48.87 ns
     - The pointer steps at most once a sample period, so the reader never
       sees bits of two steps at once.
   * - FIFO read pointer
     - ``rd_gray_q`` (``clk_core``)
     - first stage of ``u_rd_ptr_sync``
     - 16.29 ns
     - The pointer can step every core cycle.
   * - FIFO entries
     - ``fifo_mem`` (``clk_fe``)
     - ``clk_core`` registers
     - 16.29 ns
     - An entry is read four core cycles after its pointer reaches the
       synchronizer at the earliest, so it has settled by then.
   * - FIFO run flag
     - ``wr_run_q`` (``clk_fe``)
     - first stage of ``u_wr_run_sync``
     - 8.15 ns
     - The flag stops the read side in a front-end reset. It must arrive
       within a core period of the write pointer's jump to zero, which has
       two more stages. Half a period leaves the rest for skew between the
       two flops' resets.
   * - Core reset into the front end
     - ``core_rst_n`` (unit port) or ``u_core_rst_sync`` (``mgn_top``)
     - ``clk_fe`` reset synchronizers
     - 48.87 ns
     - Asserted asynchronously, released on ``clk_fe`` by the
       synchronizers.

Equivalence
-----------

The reference is the unit's RTL as the layout's synthesis reads it (SRAM
macros selected, assertions left out). The proof comes in two halves that
chain through the synthesized netlist, and the SRAM macros are boxes
compared at their pins in both.

#. The routed netlist (``6_final.v``) against the synthesized netlist,
   with registers paired one to one. Placement, clock tree and routing add
   buffers and resize cells, but every register keeps its name, so this
   half is a combinational comparison and takes seconds to two minutes.
#. The reference against the synthesized netlist, with the stages that
   synthesis wrote as hints and registers matched freely. The first job
   claims most: every power-up state of the netlist must behave as some
   power-up state of the reference, with no reset assumed (mode replace,
   budget 1,200 s). If it ends without an answer, a job from the unit
   resets follows, with the resets held low for two cycles (mode reset,
   budget 3,600 s). A difference ends the check.

The references of most units hold some ``x``, such as a constant or index
of unknown value or, on six units, the read past the last word of a macro
line in the RAM wrappers (``ram_word_s1``). Synthesis may pick any value
there, so where the reference lists an ``x`` the check takes it as a
don't-care, as the checker asks for such a reference. ``mgn_cgen`` and
``mgn_fe`` list none and are checked with every ``x`` free. The
equivalence column names the job that gave the proof. For ``mgn_fe``
the checker cannot judge the crossings between its two clocks, and they
rest on the constraints above.

Before this release the check compared the reference with the routed
netlist directly, with an ``x`` of the reference free in the first job.
That job gave no answer on ``mgn_lpa`` (42 minutes) and on ``mgn_gpc``,
``mgn_det`` and ``mgn_fft`` (600 s each), and the jobs from reset that
followed used up their budget or were still searching when the runs were
stopped. With the two halves and ``x`` as a don't-care, ``mgn_gpc`` passed
in 295 s and the layout half took 24 s. A job from the reference straight
to the routed ``mgn_gpc`` netlist, with ``x`` as a don't-care and
otherwise as before, passed in 295 s as well, so the ``x`` setting is what
the earlier jobs lacked. We keep the two halves because the layout half
costs little and shows at once whether the flow moved a register.
