Layout
======

The block is about 1.06 million cells, far more than one layout run can
take in reasonable time, so we lay it out unit by unit. Each instance of
``mgn_top`` (``mgn_fe`` to ``mgn_ctl``) is synthesized alone from its own
file list and ``rtl/lib/lib.f``, then placed and routed on IHP SG13G2 by the
stock OpenROAD flow scripts, and its routed netlist is proved equal to its
RTL. Every unit uses the same flow configuration (``pnr/config.mk``) and
the same constraints (``syn/mgn_top.sdc``). ``make pnr`` does all of this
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
#. The equivalence check of the routed netlist against the unit's RTL.

The results of unit ``u`` are in ``build/pnr/u/`` (``synth/``,
``results/``, ``reports/``, ``logs/`` and ``equiv/``). ``PNR_CORES`` sets
the cores one run may use (4 by default). ``pnr/summary.py`` reads the
reports of each unit and prints one row per unit. It fails when a report,
a section of the sign-off report or the router's violation count is
missing, or when a line in them cannot be read. It exits with 1 when a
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

Every unit was laid out at its full size. None needed the reduced size
that a unit past about 150,000 cells may use: ``mgn_trk`` (412,000 cells
after layout) took 37 minutes in the flow on two cores and ``mgn_fe``
(233,000) 13 minutes. The table below is the output of ``python3
pnr/summary.py build/pnr <units> --rst`` after the runs listed under
Runs, but for the equivalence column of the three units whose check had
not finished. Slacks are in ns, the worst over all path groups of the corner
(``clk_core``, ``clk_fe``, ``asynchronous`` for recovery and removal, and
``path delay`` for the clock crossings). Cells are the logic cells of the
routed netlist, without fill and tap cells.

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
   * - ctl
     - 41,212 + 1 SRAM
     - 792,371
     - 48 %
     - +6.42
     - +0.18
     - +7.41
     - +0.13
     - 0
     - 0
     - equivalent (mode replace)
   * - cgen
     - 2,842
     - 42,604
     - 49 %
     - +9.40
     - +0.28
     - +11.02
     - +0.20
     - 0
     - 0
     - equivalent (mode replace)
   * - snap
     - 12,861 + 4 SRAM
     - 3,949,446
     - 25 %
     - +6.14
     - +0.30
     - +9.71
     - +0.16
     - 0
     - 0
     - equivalent (mode replace)
   * - icm
     - 42,000 + 2 SRAM
     - 900,735
     - 47 %
     - +8.91
     - +0.22
     - +10.87
     - +0.17
     - 0
     - 0
     - equivalent (mode replace)
   * - fe
     - 233,096
     - 2,842,486
     - 45 %
     - +8.43
     - +0.27
     - +10.66
     - +0.19
     - 0
     - 0
     - equivalent
   * - wipe
     - 31,502 + 4 SRAM
     - 2,425,543
     - 36 %
     - +7.04
     - +0.34
     - +10.04
     - +0.16
     - 0
     - 0
     - equivalent (mode replace)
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
     - equivalent (mode replace)
   * - trk
     - 411,798
     - 5,957,439
     - 47 %
     - +4.28
     - +0.12
     - +8.74
     - +0.13
     - 0
     - 0
     - equivalent (mode reset)
   * - lpa
     - 101,273 + 13 SRAM
     - 2,214,292
     - 48 %
     - +7.37
     - +0.21
     - +10.25
     - +0.13
     - 0
     - 0
     - not proved (mode reset, exit 2, INCONCLUSIVE (exit 2): budget-exhausted the search for a relation used up its share at 3012 s; no-proof no relation between the registers was found)
   * - gpc
     - 99,091 + 7 SRAM
     - 2,518,450
     - 48 %
     - +6.67
     - +0.14
     - +7.54
     - +0.13
     - 0
     - 0
     - equivalence not finished
   * - det
     - 155,461 + 24 SRAM
     - 14,110,956
     - 31 %
     - +3.56
     - +0.03
     - +7.81
     - +0.11
     - 0
     - 0
     - equivalence not finished
   * - fft
     - 109,014 + 10 SRAM
     - 5,587,379
     - 36 %
     - +6.03
     - +0.23
     - +7.46
     - +0.14
     - 0
     - 0
     - equivalence not finished

Every unit routes with no router violation and no unrouted net, and
meets setup and hold at both corners. The hold repair aims at 0.2 ns, but
several units end below that aim while still positive (``mgn_det`` at
0.03 ns at the slow corner).

The routed netlist of ``mgn_lpa`` is not proved equal to its RTL after
four attempts, none of which found a difference. Mode replace ran 42
minutes and then 600 s without an answer. A job from reset with every
``x`` free was stopped after 22 minutes in favour of one with ``x`` as a
don't-care, and that job used up its budget at 3,012 s with no relation
found between the registers. The checker lists 201 registers of the
reference that synthesis found constant and four that it merged. The
equivalence jobs of ``mgn_gpc``, ``mgn_det`` and ``mgn_fft`` had not
finished when this table was taken. Mode replace gave no answer within
600 s on each of them, and the job from reset was still searching.

The ``mgn_fe`` row was proved by the first version of the check, which
ran mode replace alone. The ``mgn_trk`` row was proved from reset with
every ``x`` of the reference free, before the second job took ``x`` as a
don't-care.

Every row is laid out on the RTL of this release, with the latest changes
to tracking, the loop assist, the grid, the peak search, the carrier wipe
and the candidate and peak widths of ``mgn_gpc``.

Runs
~~~~

Each unit ran alone with ``make pnr-<unit>`` on a shared machine (load
between 18 and 46 on 8 cores). Wall times cover synthesis, the flow and
the equivalence check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cores
     - Flow
     - Whole run
   * - ``mgn_ctl``
     - 4
     - 90 s
     - about 4 min (the sign-off step was run again after a fix)
   * - ``mgn_cgen``
     - 4
     - 9 s
     - 103 s
   * - ``mgn_snap``
     - 4
     - 140 s
     - 270 s
   * - ``mgn_icm``
     - 4
     - 99 s
     - 241 s
   * - ``mgn_fe``
     - 2
     - 781 s
     - 1,835 s
   * - ``mgn_wipe``
     - 2
     - 207 s
     - 578 s
   * - ``mgn_pk``
     - 2
     - 250 s
     - 802 s
   * - ``mgn_trk``
     - 2
     - 2,227 s
     - 3,932 s
   * - ``mgn_lpa``
     - 2
     - 489 s
     - 2,520 s to the first equivalence answer, 3,012 s more for the last
   * - ``mgn_gpc``
     - 2
     - 679 s
     - equivalence not finished
   * - ``mgn_det``
     - 2
     - 1,411 s
     - equivalence not finished
   * - ``mgn_fft``
     - 2
     - 1,343 s
     - equivalence not finished

``make pnr`` as a whole, which runs the units one after another, was not
run.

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
     - An entry is read two core cycles after its pointer reaches the
       synchronizer at the earliest, so it has settled by then.
   * - FIFO reset
     - ``u_port_rst_sync`` (``clk_fe``)
     - ``u_rd_rst_sync`` clear
     - 48.87 ns
     - Asserted asynchronously, released on ``clk_core`` by the
       synchronizer.
   * - Core reset into the front end
     - ``core_rst_n`` (unit port) or ``u_core_rst_sync`` (``mgn_top``)
     - ``clk_fe`` reset synchronizers
     - 48.87 ns
     - Asserted asynchronously, released on ``clk_fe`` by the
       synchronizers.

Equivalence
-----------

The reference is the unit's RTL as the layout's synthesis reads it (SRAM
macros selected, assertions left out). The routed netlist, without fill
and tap cells, is compared against it with the synthesis stages as hints
and the SRAM macros as boxes compared at their pins. Registers are matched
freely, not one to one.

The first job asks for the stronger claim: every power-up state of the
netlist behaves as some power-up state of the reference, with no reset
assumed, and the netlist must agree whatever value an ``x`` of the
reference takes. On some units the checker finds no relation between the
registers that way within its budget of 600 s. ``mgn_lpa`` searched for
42 minutes in a first try, and the checker named the reset and ``x``
values in the reference as the likely cause. An open answer is therefore
followed by a job that compares both designs from their unit resets, held
low for two cycles, and lets an ``x`` of the reference stand for any value
(as synthesis may choose one). A difference ends the check without a
second job. The equivalence column names the job that gave the proof
(``mode replace`` or ``mode reset``). For ``mgn_fe`` the checker cannot
judge the crossings between its two clocks, and they rest on the
constraints above.
