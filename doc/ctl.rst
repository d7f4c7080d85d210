Control and data movement (mgn_ctl)
===================================

``mgn_ctl`` is the part of the block that firmware talks to. It decodes
APB accesses into the control window and the register bus of the other
units, keeps the 16-entry job queue, starts and ends acquisition jobs one at
a time, writes grid dumps and reports to memory through the AXI4 master, and
raises the interrupt. Everything runs on ``clk_core`` with ``core_rst_n``.

The unit is made of six modules under ``rtl/ctl``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mgn_ctl``
     - Unit top, connects the parts below
   * - ``mgn_ctl_apb``
     - APB4 slave, window decode, register bus master and its timeout
   * - ``mgn_ctl_regs``
     - Control window registers, interrupt status, holding registers
   * - ``mgn_ctl_check``
     - Push-time descriptor checks, pipelined over three cycles
   * - ``mgn_ctl_queue``
     - Job queue RAM, sequence numbers, job sequencing, abort and flush
   * - ``mgn_ctl_axi``
     - AXI4 writer for dumps and reports, burst planning, response tracking

Register access
---------------

An APB access is taken in its access phase (``psel`` and ``penable``
high). ``mgn_ctl_apb`` registers it and holds ``pready`` low until the
answer is back, so every access has at least one wait state. Because
``pready``, ``pslverr`` and ``prdata`` all come from flops that reset to
zero, the slave is silent during reset and takes an access in the first
cycle after ``core_rst_n`` rises.

The window is ``paddr[15:12]``. Window 0 goes to the control registers
(see Control registers in the interface document). Windows 1 to 11 go out as
one register bus request to the unit that owns the window, with
``ctl_rb_addr`` set to ``paddr[11:0]`` and bits [1:0] cleared. Windows 12 to
15 end with ``pslverr`` after one wait state. A write with any ``pstrb`` bit
clear is refused with ``pslverr`` before it reaches any register or unit.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
   * - Control register read or write, or a hole in window 0
     - 2
   * - ``HELD_WORD`` read while ``HELD_STATUS.VALID`` is set
     - 4
   * - ``PUSH`` write with bit 0 set
     - 38 when accepted, 6 when refused
   * - Unit window, answered after d cycles (1 ≤ d ≤ 16)
     - d + 2
   * - Unit window, no answer
     - 18, ends with ``pslverr``
   * - Window 12 to 15, or partial write
     - 1, ends with ``pslverr``

A unit acknowledge is only taken from the unit that was asked, and only
while we wait for it. A late acknowledge after a timeout is ignored. Note
that a unit that answers late breaks its own contract, so the APB side
reports the timeout and the unit's register may or may not have changed.

Job queue and push
------------------

Firmware stages a descriptor in ``DESC0`` to ``DESC31`` and writes one to
``PUSH``. ``mgn_ctl_check`` looks at the staged words over three cycles
(the cell count needs two small multiplies), and the first failing check of
the refusal table decides the reason code. A refused push leaves the queue
alone, sets ``PUSH_RESULT`` to the reason with ``ACCEPTED`` clear and
raises ``REFUSED``. An accepted push gets the next sequence number (from 0
after reset, counting accepted pushes only), which shows in ``LAST_SEQ``,
and the 32 words are copied into the queue RAM before the APB write
completes. Firmware may therefore restage the next descriptor as soon as
the ``PUSH`` write returns.

The memory-code checks (``MEM_RATE``, ``MEM_RANGE`` and ``MEM_OVL``) are
compares and two 16-bit sums, and they are made in the first cycle with
the other field ranges. ``BOC_RATE`` needs ``BOC_K`` × ``CHIP_RATE``, a
36-bit value that we build from four shifted copies of ``CHIP_RATE``
rather than a multiplier. The sum is registered in the first cycle and
compared with 2^27 + 2^16 in the second, next to the bins × points product, so
the check still takes three cycles and the ``PUSH`` wait states are
unchanged. In ``GEN_MODE`` 3 the ``G1_LEN`` and ``G2_LEN`` limits of
``GEN`` are not applied, because those fields do not exist there, but the
``OVL_LEN`` limit is, since the register overlay still works in mode 3.

The queue is a circular buffer of 16 descriptors in one ``mgn_ram_2p`` of
512 words of 32 bits. Entry e occupies words 32e to 32e + 31. Because
sequence numbers are given in push order and jobs leave in the same order,
the sequence number of the head entry is always the next number minus the
count, so we keep no per-entry sequence store.

Job sequencing
--------------

A job leaves the queue when all of these hold:

* the queue is not empty,
* every chain unit is idle (``snap_idle``, ``cgen_idle``, ``wipe_idle``,
  ``fft_idle``, ``det_idle``, ``pk_idle``),
* the writer has finished the previous report,
* the report ring has room and the holding registers are free, with the
  report of the job before already counted.

A job marked by a flush (see below) does not wait for idle units.

The head descriptor is read out of the RAM into ``ctl_job_desc``. Then ``BAND`` and ``RATE`` are compared with the settings of the
job's stream (``fe_a_band`` and ``fe_a_rate``, or the ``fe_b_`` pair). On a
mismatch the job ends at once with status ``CONFIG`` and no unit sees it.
Otherwise ``ctl_job_start`` pulses with ``ctl_job_seq`` set, and the job
runs until both ``pk_done`` and ``gpc_done`` have pulsed, in either order
(a job without confirmation gets ``gpc_done`` two cycles after
``det_done``). ``ctl_job_desc`` does not change until the next job leaves
the queue.

Once both have come we wait until the last dump burst has its write
response, then write the report. Word 0 is built here from ``SEQ``,
``TAG``, ``STATUS`` and ``DUMP_ERR``. Its bits [50:48] come from
``pk_rpt_word`` for a job that ended with ``STATUS`` 0 and are zero for any
other job, because ``mgn_pk`` then holds the words of an earlier job or
of an unfinished one. Words 1 to 31 follow the same rule, with words 24
to 27 from ``fft_rpt_word`` and 28 to 31 from ``gpc_rpt_word``.
``ctl_rpt_idx`` walks 0 to 31 while the report is copied into the writer.

Abort and snapshot errors
~~~~~~~~~~~~~~~~~~~~~~~~~

An ``ABORT`` or ``ABORT_FLUSH`` write is taken only while the named job is
running, that is from ``ctl_job_start`` until both ``pk_done`` and
``gpc_done`` have come. A write that names another number, or that arrives
later, changes nothing. When the last of the two and the abort write meet
in one cycle, the job ends normally. A GPCDD or MCDD job aborted after
``pk_done`` and before ``gpc_done`` therefore ends ``ABORTED``. A taken abort pulses ``ctl_job_abort``, waits until every chain
unit is idle, lets the writer finish the dump words it already holds, and
writes the report with status ``ABORTED``.

The wait for idle units is bounded at 65,536 cycles. If a unit is still
busy then, the report is written anyway, and the next job waits for the unit
as usual, so a stuck unit stalls the queue but never loses a report.

``ABORT_FLUSH`` also marks every job then in the queue. Each marked job
leaves the queue in order, gets its own report with status ``ABORTED`` and
its own ``TAG``, and never starts. A job pushed after the flush was taken
runs normally.

A nonzero ``wipe_job_err`` while a job runs ends it like an abort. The
reader's errors 1 (lapped), 2 (no data) and 3 (gap) give the report
``STATUS`` 2, 3 and 4.

AXI writer
----------

Dump words and report words go through one 32-word FIFO
(``mgn_fifo_sync``) to the W channel. A planner counts the words in the
FIFO that no burst owns yet and issues a burst when it has enough:

* 16 words, or fewer when the next 4 KiB boundary is closer,
* or whatever is left once the stream has ended.

A burst is issued only while fewer than four are in flight. Its W beats
follow once its address has been accepted, so write data never leads its
address. Each burst leaves a tag (dump or report, last of its stream) in a
four-entry queue that the in-order write responses pop.

For example, a dump to ``DUMP_ADDR`` = ``0x80000FC0`` of 40 words goes out
as bursts of 8 (up to the boundary), 16, 16 words.

Dump words are taken on ``det_dump_valid`` while ``ctl_dump_ready`` is
high, which follows the FIFO space. The dump stream ends with
``det_dump_last``. If no last word came, it ends at ``det_done``, at the
end of the job's results or at the end of an abort, and the words already taken are still
written. Dump words offered outside a dumping job are taken and dropped, so a
misbehaving unit cannot hang the writer.

A report is always two 16-beat bursts to ``RING_BASE`` + (``RING_WR`` mod
entries) × 256. While its words enter the FIFO, a copy goes into the
holding RAM (``mgn_ram_1p``, 32 × 64 bits). When both responses are OK,
``RING_WR`` advances and ``REPORT`` is raised. When either is an error,
``RING_WR`` stays, the copy becomes the held report with ``HELD_STATUS``
and ``HELD_SEQ`` set, and ``HELD`` is raised. The next report needs the
holding registers free, so a second failed report cannot overwrite the
first. Firmware reads ``HELD_WORD0`` to ``HELD_WORD63`` and writes
``HELD_ACK``.

Every error response (``SLVERR`` or ``DECERR``) sets ``AXI_ERR`` and raises
``AXI_ERR``. A dump burst with an error also sets ``DUMP_ERR`` in its job's
report.

Interrupts
----------

``IRQ_STATUS`` collects the events below. ``irq`` is a flop, high while
any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` is set, one cycle after the
event.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - ``REPORT``
     - Both report responses OK
   * - ``REFUSED``
     - Refused push
   * - ``AXI_ERR``
     - Any error response
   * - ``HELD``
     - Failed report kept
   * - ``GAP_A``, ``GAP_B``, ``OVF``, ``HIST``
     - ``fe_evt_gap_a``, ``fe_evt_gap_b``, ``fe_evt_ovf``, ``fe_evt_hist``
   * - ``SNAP``
     - ``snap_evt``
   * - ``QUEUE_EMPTY``
     - A report finished (written or held) and the queue is empty

Reset
-----

``core_rst_n`` clears every register, empties the queue and the FIFO, sets
the next sequence number to zero and drops any burst in flight. The AXI
slave and the APB master share this reset, so nothing is owed on either
side afterwards.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk_core``, ``core_rst_n``
     - 1
     - in
     - Core clock and synchronized reset
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``pstrb``, ``pprot``
     - 1, 1, 1, 16, 32, 4, 3
     - in
     - APB4 request (``pprot`` is ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - 32, 1, 1
     - out
     - APB4 response
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     -
     -
     - AXI4 write master, as in the interface document
   * - ``irq``
     - 1
     - out
     - Interrupt
   * - ``ctl_rb_req_fe`` ... ``ctl_rb_req_pk``
     - 1
     - out
     - Register bus request pulse per unit (fe, snap, cgen, wipe, fft, det,
       pk)
   * - ``ctl_rb_write``, ``ctl_rb_addr``, ``ctl_rb_wdata``
     - 1, 12, 32
     - out
     - Shared register bus request fields
   * - ``<unit>_rb_ack``, ``<unit>_rb_rdata``, ``<unit>_rb_err``
     - 1, 32, 1
     - in
     - Register bus answer of each unit
   * - ``ctl_job_start``, ``ctl_job_abort``
     - 1
     - out
     - Job broadcast pulses
   * - ``ctl_job_desc``, ``ctl_job_seq``
     - 1024, 32
     - out
     - Running descriptor and sequence number
   * - ``snap_idle`` ... ``pk_idle``
     - 1
     - in
     - Chain units idle
   * - ``fe_a_rate``, ``fe_a_band``, ``fe_b_rate``, ``fe_b_band``
     - 2
     - in
     - Stream settings
   * - ``wipe_job_err``
     - 2
     - in
     - Snapshot error pulse
   * - ``det_dump_valid``, ``det_dump_data``, ``det_dump_last``
     - 1, 64, 1
     - in
     - Grid dump stream
   * - ``ctl_dump_ready``
     - 1
     - out
     - Dump stream ready
   * - ``det_done``, ``pk_done``, ``gpc_done``
     - 1
     - in
     - Job progress pulses
   * - ``ctl_rpt_idx``, ``pk_rpt_word``, ``fft_rpt_word``, ``gpc_rpt_word``
     - 5, 64
     - out, in
     - Report word read
   * - ``fe_evt_gap_a``, ``fe_evt_gap_b``, ``fe_evt_ovf``, ``fe_evt_hist``,
       ``snap_evt``
     - 1
     - in
     - Interrupt events

Verification
------------

``dv/checkers/mgn_ctl_chk.sv`` is bound into every ``mgn_ctl`` instance.
It checks the APB and AXI handshakes (stable request while waiting, no
``wvalid`` before its address is accepted, ``wlast`` on the last beat,
``bready`` high out of reset, every access done within 48 cycles), at most
four bursts in flight, no burst across a 4 KiB boundary, no report burst
while a dump burst waits for its response, job starts only with idle
units, a job taken or a report started only while the ring has room and
the holding registers are free, and that reports finish in sequence order,
one per accepted push. Its ``mgn_ctl_writer_chk`` gives the writer's word
FIFO checker the abort allowance of :doc:`verification` (Assertions).

The unit testbench in ``dv/tests/ctl`` drives ``mgn_ctl`` alone. An APB
master and a write-only AXI slave with random stalls on all three channels
share ``core_rst_n`` with the DUT, and Python stand-ins play the other units
(register bus answers after 1 to 16 cycles or never, idle flags, dump
stream with random valid, report words, snapshot errors). Expected values
come from the interface document and this one. ``make test-ctl`` runs every
test below on seeds 1 and 2 with the assertions on, the library FIFO
checkers included.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``reset_values``
     - Every control register, staging and held word at its reset value
   * - ``access_types``
     - RW bits, refused writes to RO registers, WO reads, holes, partial
       strobes in every window, windows 12 to 15, ``paddr[1:0]`` ignored
   * - ``unit_windows``
     - Request fields per unit, answers after 1 and 16 cycles, unit
       errors, silent and late units time out, partial writes never leave
   * - ``interrupts``
     - Each event bit, ``irq`` against the enables, W1C with an event in
       the same cycle
   * - ``access_timing``
     - Wait states of the access table above
   * - ``push_limits``
     - Every refusal at its limit and one past it, check order, sequence
       numbers of accepted pushes only. The memory-code and subcarrier
       cases also include ``GEN_MODE`` 3 with ``G1_LEN`` 0, ``BOC_K`` 1,
       2, 12 and 15 at their largest ``CHIP_RATE``, BOC(1,1) at 4.092 Msps
       with ``CHIP_RATE`` 2^26 + 5, and ``CHIP_RATE`` of all ones, and
       their expected reasons are checked against the bench's
       own reading of the refusal table before the pushes.
   * - ``full_queue``
     - 16 jobs queued, ``FULL`` on the next two pushes, all 16 reported
   * - ``dumps_and_reports_in_order``
     - Dumps across 4 KiB boundaries and of 1 to 77 words, report content
   * - ``config_mismatch``
     - ``CONFIG`` on each stream, band and rate mismatch, no start
   * - ``abort_and_race``
     - Abort naming a queued job, abort of a hanging job and in mid-dump,
       abort in the cycle of ``pk_done`` and after it
   * - ``abort_with_flush``
     - One report per flushed job, in order with its own tag, later push runs
   * - ``snapshot_errors``
     - ``LAPPED``, ``NODATA`` and ``GAP``
   * - ``report_errors_held``
     - Two failed reports in a row, second waits for ``HELD_ACK``, held
       words, ``RING_WR`` held back, next report in the same entry
   * - ``dump_error``
     - ``DUMP_ERR`` in the report and ``AXI_ERR`` with a ``DECERR``
       response
   * - ``ring_full``
     - Two-entry ring, writer stalls until ``RING_RD`` moves, nothing lost
   * - ``queue_waits_for_ring_room``
     - One-entry ring, ``CONFIG`` jobs queued behind a full ring, ``RING_RD``
       written while jobs wait, write responses after 0 to 40 cycles: one
       job leaves the queue per freed entry
   * - ``queue_waits_for_held_report``
     - Both bursts of a report answered ``SLVERR`` with a job queued, rings
       of 1, 2 and 4 entries: the job waits for ``HELD_ACK``
   * - ``core_reset_mid_traffic``
     - Core reset with three bursts in flight, access in the first cycle
       after it, sequence numbers from zero, next dump and report land
   * - ``random_traffic``
     - 24 random jobs (dumps, aborts, snapshot errors, mismatches, failed
       dumps and reports) with a firmware-style consumer of ring and held
       reports

All 20 tests pass on both seeds. The slave model gives ``SLVERR`` only, so
the testbench rewrites error responses to ``DECERR`` for ``dump_error``. The
same tests were also run once under Verilator with line coverage (seed 1).
They reached every line of ``rtl/ctl`` except the default arms of the two
state machines, which cannot be reached. The 65,536-cycle bound of the
abort wait is not exercised here. :doc:`formal` proves it, together with
the ordering of jobs, reports and bursts.

Limitations
-----------

Segmented jobs have range checks of their own (see the refusal table).
