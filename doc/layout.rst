Layout
======

The block is about 1.06 million cells, far more than one layout run can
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

Every unit was laid out at its full size on the RTL of this release. The
three units that the last round changed (``mgn_lpa``, ``mgn_fe`` and
``mgn_icm``) came from RTL identical to commit ``16049c8``, which holds
the final RTL. The other nine came from ``d779523``, and their RTL is the
same at ``16049c8``: between the two commits only ``rtl/lpa``,
``rtl/fe``, ``rtl/icm``, ``rtl/mgn_top.v`` and
``rtl/include/mgn_lpa_defs.vh`` changed, and only ``rtl/lpa`` includes
that file.

The table below is the output of ``python3 pnr/summary.py build/pnr
<units> --rst`` after the runs listed under Runs. Slacks are in ns, the
worst over all path groups of the corner (``clk_core``, ``clk_fe``,
``asynchronous`` for recovery and removal, and ``path delay`` for the
clock crossings). Cells are the logic cells of the routed netlist, without
fill and tap cells.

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
     - equivalent (mode replace, layout paired)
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
     - equivalent (mode replace, x as don't-care, layout paired)
   * - icm
     - 41,716 + 2 SRAM
     - 897,970
     - 46 %
     - +8.49
     - +0.26
     - +10.67
     - +0.13
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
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
     - equivalent (mode replace, x as don't-care, layout paired)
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
     - equivalent (mode replace, x as don't-care, layout paired)
   * - lpa
     - 105,347 + 13 SRAM
     - 2,250,095
     - 48 %
     - +8.03
     - +0.09
     - +10.57
     - +0.11
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)
   * - fe
     - 231,841
     - 2,840,349
     - 45 %
     - +8.36
     - +0.32
     - +10.68
     - +0.18
     - 0
     - 0
     - equivalent (mode replace, layout paired)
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
     - equivalent (mode replace, x as don't-care, layout paired)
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
     - not proved (mode reset, x as don't-care, exit 1, NOT-EQUIVALENT (exit 1))
   * - trk
     - 408,963
     - 5,937,952
     - 47 %
     - +3.62
     - +0.31
     - +8.56
     - +0.17
     - 0
     - 0
     - equivalent (mode replace, x as don't-care, layout paired)

Every unit routes with no router violation and no unrouted net, and meets
setup and hold at both corners. The hold repair aims at 0.2 ns, and most
units end below that aim while still positive (``mgn_det`` at +0.03 ns
and ``mgn_lpa`` at +0.09 ns at the slow corner, and seven units between
+0.11 and +0.14 ns at the fast corner). Eleven of the twelve routed
netlists are proved equal to their RTL.

The routed ``mgn_fft`` netlist is not proved. Its layout half passes.
Against the reference, the job in mode replace used up its 1,200 s with
5,262 compare points open (``fft_idle`` and the report words among them),
and the checker listed 337 registers of the reference without a partner:
166 that synthesis merged, 58 that it found constant, and 32 for which it
found none. The job from reset then found a difference in its first
frame, at the write enable (``A_WEN``) of the stage 8 delay RAM
(``u_core.g_stage[8].u_bf.u_delay.g_two_port.u_ram``). The RAM wrapper
holds every write for a cycle in ``write_pend_q``, which has no reset, and
the delay line ties its write enable high, so synthesis removed that
register as the constant 1, as its stages record. The netlist thus
enables the macro write from power-up, which is one of the power-up
states that the RTL allows, but the job from reset does not let an
unreset register of the reference power up to match. The same difference
came back when races between clock and reset were excluded.
A job by hand that compares the two designs only after four clock ticks
from any power-up (mode settled, which claims less) used up its 900 s
without an answer. The best figure for ``mgn_fft`` is thus the layout
half proved and one difference, at power-up, between the reference and
the synthesized netlist. A reset on ``write_pend_q`` in the RAM wrapper
would remove that difference, but it changes RTL that this round left
alone.

Runs
~~~~

Each unit ran with its own ``make pnr-<unit>`` call, up to three side by
side, on a machine shared with other long runs (load average 14 to 22 on
8 cores). ``make pnr`` as a whole was not run. Note that the merge of the
final RTL touched ``rtl/include``, on which every unit's synthesis depends
in make, so a ``make pnr`` now would lay out all twelve units again.
``mgn_gpc`` ran in two calls, ``make build/pnr/gpc/flow.done`` for
synthesis and layout and then ``make pnr-gpc`` for the equivalence check.
The ``mgn_fft`` check ran twice: first within ``make pnr-fft``, whose job
from reset we stopped after 86 s to free memory for the netlist
simulation, and then as ``tools/pnr_equiv.py --first-mode reset`` with
three threads, which gave the row above. The jobs by hand on ``mgn_fft``
and ``mgn_gpc`` that are named in this document are not in the table.

Flow is the sum of the flow's own step times. Whole run is the wall time
of the make calls from synthesis to the verdict, and the last column is
the peak memory of the largest single process (the equivalence checker on
``mgn_trk``, ``mgn_fft`` and ``mgn_lpa``, the GDS merge on ``mgn_det``
and ``mgn_snap``).

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cores
     - Flow
     - Equivalence jobs
     - Whole run
     - Largest process
   * - ``mgn_ctl``
     - d779523
     - 1
     - 291 s
     - layout 7 s; replace 55 s
     - 529 s
     - 0.7 GB
   * - ``mgn_pk``
     - d779523
     - 1
     - 251 s
     - layout 4 s; replace 85 s
     - 490 s
     - 1.2 GB
   * - ``mgn_cgen``
     - d779523
     - 1
     - 26 s
     - layout 1 s; replace 12 s
     - 164 s
     - 0.4 GB
   * - ``mgn_snap``
     - d779523
     - 1
     - 334 s
     - layout 1 s; replace 12 s
     - 511 s
     - 2.7 GB
   * - ``mgn_icm``
     - 16049c8
     - 1
     - 211 s
     - layout 3 s; replace 44 s
     - 452 s
     - 1.0 GB
   * - ``mgn_gpc``
     - d779523
     - 1
     - 2,074 s
     - layout 24 s; replace 295 s
     - 2,657 s
     - 1.8 GB
   * - ``mgn_wipe``
     - d779523
     - 1
     - 234 s
     - layout 3 s; replace 26 s
     - 411 s
     - 1.3 GB
   * - ``mgn_lpa``
     - 16049c8
     - 2
     - 809 s
     - layout 20 s; replace 163 s
     - 1,228 s
     - 2.7 GB
   * - ``mgn_fe``
     - 16049c8
     - 2
     - 649 s
     - layout 10 s; replace 254 s
     - 1,227 s
     - 2.0 GB
   * - ``mgn_det``
     - d779523
     - 1
     - 1,494 s
     - layout 9 s; replace 212 s
     - 1,954 s
     - 7.0 GB
   * - ``mgn_fft``
     - d779523
     - 1, then 3
     - 1,790 s
     - layout 20 s; replace 1,186 s (exit 2); reset stopped at 86 s; then layout 9 s; reset 397 s (exit 1)
     - 3,916 s
     - 4.6 GB
   * - ``mgn_trk``
     - d779523
     - 2
     - 3,147 s
     - layout 111 s; replace 736 s
     - 4,588 s
     - 6.0 GB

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
