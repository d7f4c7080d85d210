Interface
=========

This document specifies everything that can be seen at the ports of
``mgn_top``: the clocks and resets, the two front-end streams, the APB4
register slave, the AXI4 write master and the interrupt. It also gives the
job descriptor and report record layouts, and the outcome wherever two
requests can meet on one address or resource. The register tables of each
unit window are in the sections that follow the common part.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_core``
     - in
     - Core clock, 61.38 MHz. APB, AXI and all processing run on it. It
       must be at least three times ``clk_fe``, with any phase between
       them.
   * - ``rst_core_n``
     - in
     - Core reset, active low, asserted asynchronously, released through a
       reset synchronizer. It is also the reset of the APB master and of the
       AXI slave connected to the block.
   * - ``clk_fe``
     - in
     - Front-end sample clock, 20.46 MHz. Treated as asynchronous to
       ``clk_core``.
   * - ``rst_fe_n``
     - in
     - Front-end reset, active low, asserted asynchronously, released
       through a reset synchronizer.

A reset of one domain alone behaves as follows.

* While ``rst_fe_n`` is low, input samples are dropped and the
  front-end FIFO is held empty on both sides, the core side from a few
  ``clk_core`` cycles after the assertion. The tick advances by one for
  every FIFO entry (one per ``clk_fe`` cycle) and by the drop count after
  an overflow, so it stands still while the front end is in reset and
  goes on from the last entry afterwards, with its residues modulo 5 and
  10 intact. The first sample of each stream after the reset therefore
  carries the gap flag, which sets the stream's sticky gap status and its
  interrupt (see Front end).
* While ``rst_core_n`` is low, the FIFO write side is held in reset too,
  ``pready`` stays low, ``pslverr`` and ``prdata`` are zero, and the AXI
  master drives ``awvalid``, ``wvalid`` low and ``bready`` low. Every
  register returns to its reset value, the job queue is emptied, the job
  sequence number restarts at zero and the tick restarts at zero.
* The core reset is the only asynchronous reset of ``clk_core``
  registers. ``rst_fe_n`` reaches the core domain only through a
  synchronizer on ``clk_core``, so there it asserts as well as releases on
  a ``clk_core`` edge. ``rst_core_n`` also clears the ``clk_fe`` side of the
  FIFO and the capture logic at once, and that side leaves reset through
  synchronizers on ``clk_fe``.

No port accepts a transfer while the logic behind it is in reset. The
first APB access is accepted in the first ``clk_core`` cycle after
``rst_core_n`` has been released through its synchronizer (two cycles
after the rising edge of ``rst_core_n``); an earlier access is held with
``pready`` low until then.

Front-end streams
-----------------

Both streams are sampled on the rising edge of ``clk_fe``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``fe_a_i``, ``fe_b_i``
     - 4
     - In-phase sample, two's complement, significant bits per mode
   * - ``fe_a_q``, ``fe_b_q``
     - 4
     - Quadrature sample, as ``fe_*_i``
   * - ``fe_a_mode``, ``fe_b_mode``
     - 2
     - Number of significant bits minus one (0 gives 1 bit, 3 gives 4)
   * - ``fe_a_valid``, ``fe_b_valid``
     - 1
     - Sample present in this ``clk_fe`` cycle

The front end may hold ``fe_*_valid`` low in any cycle. The block treats
a missing sample as a gap (see Front end), because every stream sample is
tied to a tick of the 20.46 MHz sample clock.

Tick order
----------

Time in the block is the *tick*, the 48-bit count of 20.46 MHz sample
periods that the front end gives every sample (see :doc:`fe`). It counts
modulo 2^48 and wraps from 2^48 − 1 to 0 once every 159 days. Every tick
that firmware writes (``START_TICK``, the tracking ``CMD_TICK``,
``EPOCH_START``, the snapshot's ``RD1_TICK``, the monitor's ``SNAP_TICK``)
and every tick the block reports is such a 48-bit value, and sums and
differences of ticks are taken modulo 2^48.

Wherever the block orders two ticks, it compares them modulo 2^48 by the
sign of their 48-bit difference. Tick a is *at or after* tick b when

    (a − b) mod 2^48 < 2^47,

*after* b when it is at or after b and not equal to it, and *before* b when
it is not at or after b. This is the true order of the two while they lie
less than 2^47 ticks (79 days) apart, on either side of the wrap, and it is
the only order the block uses: "at or after", "before", "reaches" and
"passed" of a tick in this document and in the unit documents mean it.
Firmware therefore keeps every tick it commands within 2^47 ticks of the
current tick. A tick commanded further ahead is taken as already past, and
one further back as still to come. The order applies to

* the first sample of a job or window (the first sample whose tick is at
  or after the start tick) and the replay readers' checks against the held
  ticks (:doc:`snap`),
* the start, stop and measurement epoch of a tracking channel
  (:doc:`trk`),
* the time base's epochs and the hand-off's start tick (:doc:`lpa`).

2^48 is 6 modulo 10. The front end keeps the tick's residues modulo 5 and
10 as those of the 48-bit value, so a stream at 4.092 Msps has its samples
on ticks that are 4 modulo 5 and one at 2.046 Msps on ticks that are 9
modulo 10 on both sides of the wrap, and the step across the wrap is 6 or
16 ticks instead of 5 or 10. The *grid* of ticks that are 9 modulo 10, where
every stream rate has a sample, steps from 2^48 − 7 to 9. Where the block
rounds a tick up to the grid (the time base's first epoch, the hand-off's
start tick), it takes the first grid tick at or after it, so 2^48 − 3
rounds to 9, and a step of the time base along the grid whose sum passes
2^48 moves on by 6 ticks to the grid. At 20.46 Msps the wrap is one tick
like any other, and a snapshot session and a job run across it. At 4.092
and 2.046 Msps the longer step across the wrap starts a new snapshot
session (:doc:`snap`), so a job at these rates does not straddle the wrap.

APB4 slave
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - 1
     - APB4 control
   * - ``paddr``
     - 16
     - Byte address, bits [1:0] ignored
   * - ``pwdata``, ``prdata``
     - 32
     - Write and read data
   * - ``pstrb``
     - 4
     - Byte strobes. Registers take a write only with all four strobes set;
       a partial write is refused with ``pslverr`` and changes nothing.
   * - ``pprot``
     - 3
     - Ignored
   * - ``pready``
     - 1
     - Inserts wait states. An access completes within 48 cycles.
   * - ``pslverr``
     - 1
     - Error on an unmapped address, a write to a read-only register, a
       partial write, or a unit window that did not answer in time

Address map
~~~~~~~~~~~

``paddr[15:12]`` selects a 4 KiB unit window. Windows not listed give
``pslverr`` on every access, and so do holes inside a window.

.. list-table::
   :header-rows: 1

   * - Base
     - Unit
   * - ``0x0000``
     - Control, job queue, reports, interrupts (``mgn_ctl``)
   * - ``0x1000``
     - Front end (``mgn_fe``)
   * - ``0x2000``
     - Snapshot (``mgn_snap``)
   * - ``0x3000``
     - Code generator (``mgn_cgen``)
   * - ``0x4000``
     - Acquisition carrier wipe (``mgn_wipe``)
   * - ``0x5000``
     - Correlation engine (``mgn_fft``)
   * - ``0x6000``
     - Grid accumulation (``mgn_det``)
   * - ``0x7000``
     - Peak search and decision (``mgn_pk``)
   * - ``0x8000``
     - Interference monitor and notches (``mgn_icm``)
   * - ``0x9000``
     - Confirmation and fine frequency (``mgn_gpc``)
   * - ``0xA000``
     - Tracking channels and their code generators (``mgn_trk``)
   * - ``0xB000``
     - Loop assist, time base and hand-off (``mgn_lpa``)

Register access types: RW read and write, RO read only (a write gives
``pslverr``), WO write only (reads return zero), W1C write one to clear,
W1P write one to pulse.

AXI4 write master
-----------------

The block writes reports and grid dumps to memory and never reads. It
uses 64-bit data, 32-bit addresses, one ID (zero), INCR bursts of up to 16
beats that never cross a 4 KiB boundary, full strobes, and keeps at most
four bursts in flight. Write responses return in order because one ID is
used.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``m_axi_awid``
     - 4
     - Always zero
   * - ``m_axi_awaddr``
     - 32
     - Burst start, 8-byte aligned
   * - ``m_axi_awlen``
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize``
     - 3
     - Always 3 (8 bytes)
   * - ``m_axi_awburst``
     - 2
     - Always 1 (INCR)
   * - ``m_axi_awlock``
     - 1
     - Always zero
   * - ``m_axi_awcache``
     - 4
     - Always ``0011``
   * - ``m_axi_awprot``
     - 3
     - Always ``000``
   * - ``m_axi_awqos``
     - 4
     - Always zero
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - 1
     - Address handshake
   * - ``m_axi_wdata``
     - 64
     - Write data, little endian
   * - ``m_axi_wstrb``
     - 8
     - Always all ones
   * - ``m_axi_wlast``
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - 1
     - Data handshake. Write data never leads its address by more than
       the burst in flight.
   * - ``m_axi_bid``
     - 4
     - Ignored
   * - ``m_axi_bresp``
     - 2
     - ``SLVERR`` or ``DECERR`` counts as an error response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - 1
     - Response handshake. ``bready`` is high whenever the master is out of
       reset.

Interrupt
---------

``irq`` is a level output, high while any bit of ``IRQ_STATUS`` AND
``IRQ_ENABLE`` is set. Status bits are sticky and cleared by writing one.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``REPORT``
     - A report has been written and its write response returned
   * - 1
     - ``REFUSED``
     - A descriptor push was refused
   * - 2
     - ``AXI_ERR``
     - A write response carried an error
   * - 3
     - ``HELD``
     - A failed report was copied to the holding registers
   * - 4
     - ``GAP_A``
     - Stream A had a gap (front-end reset, missing sample, FIFO overflow,
       rate or IF change)
   * - 5
     - ``GAP_B``
     - Stream B had a gap
   * - 6
     - ``OVF``
     - The front-end FIFO overflowed
   * - 7
     - ``SNAP``
     - Snapshot capture wrapped in one-shot mode, or a reader stopped with
       an error
   * - 8
     - ``HIST``
     - A level histogram window completed
   * - 9
     - ``QUEUE_EMPTY``
     - The last queued job ended and the queue is empty
   * - 10
     - ``ICM``
     - Read only: an enabled status bit of the interference window is set
       (cleared there)
   * - 11
     - ``TRK``
     - Read only: an enabled status bit of the tracking window is set
   * - 12
     - ``LPA``
     - Read only: an enabled status bit of the loop-assist window is set

Job descriptor
--------------

Firmware writes a descriptor into the staging registers ``DESC0`` to
``DESC31`` of the control window and writes ``PUSH``. The descriptor is
checked before the ``PUSH`` write completes. A refused descriptor never enters the
queue, and ``PUSH_RESULT`` gives the reason. Every unit takes its job
fields at job start, so writes to the staging registers or to unit
registers during a job never change it.

Samples and periods are counted at the job's stream rate. Sample 0 of a
job is the first stream sample whose tick is at or after ``START_TICK``
(see `Tick order`_).
Code period j begins at sample position j × ``SPP``. Block (p, h) of plane
h and pass p covers the ``P`` code periods that begin with period
p × ``P`` + h × ``HOFF``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 68

   * - Word
     - Name
     - Bits
     - Meaning
   * - 0
     - ``CTRL``
     - [0]
     - ``STREAM``: 0 stream A, 1 stream B
   * -
     -
     - [2:1]
     - ``BAND``: 0 L1, 1 L2, 2 L5. Must equal the stream's band, or the job
       ends at start with status ``CONFIG``.
   * -
     -
     - [4:3]
     - ``RATE``: 0 2.046, 1 4.092, 2 20.46 Msps. Must equal the stream's
       rate, or the job ends at start with status ``CONFIG``. 3 is refused.
   * -
     -
     - [7:5]
     - ``DETECTOR``: 0 coherent, 1 PCND, 2 PCDD, 3 GPCDD, 4 MCDD
   * -
     -
     - [8]
     - ``DUMP``: write the grid to ``DUMP_ADDR`` after the last pass
   * -
     -
     - [9]
     - ``EXCISE``: zero the excision bins of the signal spectrum
   * -
     -
     - [10]
     - ``SEGMENT``: long-code job in segments with zero padding (see
       Segmented jobs below)
   * -
     -
     - [11]
     - ``PCDD_REAL``: PCDD statistic is the real part of the sum plus 2^31
       (1) or the magnitude of the complex sum (0); see Grid accumulation
   * -
     -
     - [15:12]
     - ``LOG2N``: FFT size N = 2^LOG2N, 8 to 13
   * -
     -
     - [23:16]
     - ``SEGMENTS``: code segments S per code period, 2 to 255 (segmented
       jobs only)
   * -
     -
     - [31:24]
     - ``TAG``: firmware's own label, copied to the report
   * - 1
     - ``GRID``
     - [7:0]
     - ``NROT``: rotation bins, 1 to 128
   * -
     -
     - [11:8]
     - ``NSUB``: carrier sub-offsets, 1 to 8. Bins = NROT × NSUB, at most
       128. Bin b = r × NSUB + s.
   * -
     -
     - [22:16]
     - ``PLANES``: hypothesis planes H, 1 to 20, or 1 to 75 with
       ``CODE_PLANES`` set
   * -
     -
     - [23]
     - ``CODE_PLANES``: the planes step the code instead of the data
       (segmented jobs only, see Code planes below)
   * -
     -
     - [31:24]
     - ``HOFF``: code periods between successive planes
   * - 2
     - ``ROT``
     - [15:0]
     - ``ROT_FIRST``: rotation of bin r = 0, signed, in FFT bins
   * -
     -
     - [31:16]
     - ``ROT_STEP``: rotation between successive r, signed, in FFT bins.
       Rotation of r is ``ROT_FIRST`` + r × ``ROT_STEP``, modulo N.
   * - 3
     - ``PASS``
     - [15:0]
     - ``PASSES``: passes per plane, 1 to 2000
   * -
     -
     - [20:16]
     - ``P``: code periods folded into one block, 1 to 20
   * -
     -
     - [28:24]
     - ``GPC_M``: GPCDD branches M, 2 to 16 (GPCDD jobs only)
   * - 4
     - ``WINDOW``
     - [15:0]
     - ``WIN_START``: first kept code-phase point, below N
   * -
     -
     - [31:16]
     - ``WIN_LEN``: kept points, 1 to N; 0 means N. Kept cells =
       bins × ``WIN_LEN`` × planes, at most 32,768.
   * - 5, 6
     - ``START_TICK``
     - 48
     - Word 5 bits [31:0], word 6 bits [15:0]: the job's first tick
   * - 7, 8
     - ``SPP``
     - 48
     - Samples per code period, unsigned Q24.24, word 7 bits [31:0], word 8
       bits [15:0]. Firmware derives it from the job carrier's code
       Doppler.
   * - 9
     - ``POINT_RATE``
     - 32
     - Points per sample, unsigned Q4.28: N divided by the ``SPP`` field
       value, rounded to nearest by firmware
   * - 10
     - ``CARR_FREQ``
     - 32
     - Carrier frequency, signed, cycles per sample × 2^32
   * - 11
     - ``CARR_RATE``
     - 32
     - Carrier rate, signed, cycles per sample² × 2^48
   * - 12
     - ``CARR_PHASE``
     - 32
     - Carrier phase at sample 0, cycles × 2^32
   * - 13
     - ``SUB_FREQ``
     - 32
     - Carrier step between sub-offsets, signed, as ``CARR_FREQ``
   * - 14
     - ``ROT_FREQ``
     - 32
     - Frequency of one rotation bin, as ``CARR_FREQ``. N points span one
       code period, so this is 1 / code period (2^56 / ``SPP``) whatever
       ``P`` is. Used for the report's peak carriers.
   * - 15
     - ``CODE_SLIP``
     - 32
     - Code-phase change per pass of the correlation peak of a signal one
       rotation bin above the job carrier, signed Q8.24 points. It is
       negative for a positive ``ROT_FREQ``, because the code of a signal
       above the carrier runs early.
   * - 16
     - ``GEN_CTRL``
     - [1:0]
     - ``GEN_MODE``: 0 G1 XOR G2, 1 G1 alone, 2 CM/CL chip multiplex,
       3 memory code (:doc:`boc`)
   * -
     -
     - [8:4]
     - ``G1_LEN``: stages of G1, 1 to 27
   * -
     -
     - [13:9]
     - ``G2_LEN``: stages of G2, 1 to 27
   * -
     -
     - [18:14]
     - ``OVL_LEN``: overlay bits, 0 to 20
   * -
     -
     - [19]
     - ``OVL_EN``: apply the overlay, one bit per code period, in a
       tracking channel. An acquisition replica never carries the overlay,
       whatever this bit holds.
   * -
     -
     - [21:20]
     - ``SLOT_KEEP``: 0 keep every chip, 1 keep the CM slots and zero the
       CL slots, 2 keep the CL slots and zero the CM slots (``GEN_MODE`` 2
       only, which then runs both codes whatever ``L2C_SEL`` holds)
   * -
     -
     - [22]
     - ``OVL_MEM``: take the overlay from the code memory (``GEN_MODE`` 3
       only)
   * -
     -
     - [27:24]
     - ``BOC_K``: subcarrier half-periods per chip, 0 for none, 1 to 15
   * -
     -
     - [28]
     - ``BOC_COS``: cosine-phased subcarrier
   * - 17
     - ``GEN_LEN``
     - [19:0]
     - Code length in chips minus one
   * - 18
     - ``G1_TAPS``
     - [26:0]
     - G1 feedback taps. In ``GEN_MODE`` 3, [12:0] ``MEM_BASE``, the
       memory word of chips 0 to 31
   * - 19
     - ``G1_INIT``
     - [26:0]
     - G1 initial state
   * - 20
     - ``G2_TAPS``
     - [26:0]
     - G2 feedback taps. In ``GEN_MODE`` 3, [12:0] ``OVL_BASE``, the
       memory word of overlay bits 0 to 31
   * - 21
     - ``G2_INIT``
     - [26:0]
     - G2 initial state
   * - 22
     - ``G1_RESET``
     - [19:0]
     - G1 reloads its initial state after this many chips; 0 never. In
       ``GEN_MODE`` 3, [11:0] ``OVL_MLEN``, the memory overlay length in
       bits, 1 to 2,048
   * - 23
     - ``OVERLAY``
     - [19:0]
     - Overlay bits, bit 0 first
   * - 24
     - ``CHIP_RATE``
     - 32
     - Chips per point of the code frame, unsigned Q4.28
   * - 25
     - ``CODE_PHASE``
     - [19:0]
     - Chip at point 0 of the code frame
   * - 26
     - ``SCALE``
     - 32
     - FFT scaling schedules and their default (see Correlation engine)
   * - 27
     - ``DET_SCALE``
     - 32
     - Grid scaling (see Grid accumulation): [7:0] ``REF_EXP``, [13:8]
       ``PREV_EXP``, [21:16] ``STAT_SHIFT``, [31:24] ``SEG_EXP``
       (segmented jobs)
   * - 28
     - ``THRESH``
     - [15:0]
     - Decision threshold, PSNR in dB, unsigned Q8.8
   * -
     -
     - [22:16]
     - ``CAND_N``: confirmation candidates, 1 to 64 for GPCDD and 1 to 4
       for MCDD (GPCDD and MCDD jobs only)
   * -
     -
     - [23]
     - ``CAND_SRC``: 0 the candidate table of the confirmation window,
       1 the peaks of the previous job, strongest first (at most eight),
       each valid peak whatever its plane
   * - 29
     - ``DUMP_ADDR``
     - 32
     - Grid dump byte address, 8-byte aligned
   * - 30
     - ``EXCL``
     - [12:0]
     - Peak exclusion zone, code-phase distance in points
   * -
     -
     - [23:16]
     - Peak exclusion zone, distance in bins
   * - 31
     - ``SUB_SLIP``
     - 32
     - As ``CODE_SLIP``, for one sub-offset of ``SUB_FREQ``

Segmented jobs
~~~~~~~~~~~~~~

A job with ``SEGMENT`` set searches a code whose period is longer than one
frame. With H = N/2, the code period is S × H points (S = ``SEGMENTS``),
and the grid keeps rows of H points. Some fields change meaning, and some
must hold fixed values.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - In a segmented job
   * - ``NSUB``
     - Must be 1. Bins = ``NROT``, bin b = r.
   * - ``ROT_FIRST``, ``ROT_STEP``
     - rot_r = ``ROT_FIRST`` + r × ``ROT_STEP`` (signed) selects the wipe
       carrier of bin r, ``CARR_FREQ`` + rot_r × ``ROT_FREQ``. The engine
       does not rotate.
   * - ``ROT_FREQ``
     - Carrier step between bins, about 1 / (2 × code period) (25 Hz for
       L2 CM, 500 Hz for L5)
   * - ``P``
     - Must be 1
   * - ``WIN_START``, ``WIN_LEN``
     - Multiples of H. The kept rows are ρ = (``WIN_START`` / H + q) mod S
       for q = 0 to R - 1, R = ``WIN_LEN`` / H, 1 ≤ R ≤ S. ``WIN_START``
       is below S × H, and ``WIN_LEN`` is 1 to 8,192. Kept cells =
       bins × R × H × planes, at most 16,384.
   * - ``SPP``
     - Samples per code segment (H points) of bin 0, unsigned Q24.24. The
       code period is S × ``SPP``.
   * - ``POINT_RATE``
     - H divided by ``SPP``, Q4.28, for bin 0
   * - ``CODE_SLIP``
     - Change of ``SPP`` per unit of rot_r, signed Q8.24 samples per
       segment: SPP_r = ``SPP`` + rot_r × ``CODE_SLIP``
   * - ``SUB_SLIP``
     - Change of ``POINT_RATE`` per unit of rot_r, signed, in units of
       2^-36 points per sample: PR_r = ``POINT_RATE`` +
       floor(rot_r × ``SUB_SLIP`` / 2^8)
   * - ``CHIP_RATE``, ``CODE_PHASE``
     - Chips per point and the chip at point 0 of the whole code period
       (segment 0, point 0)
   * - ``DETECTOR``
     - Coherent, PCND or PCDD. GPCDD and MCDD are refused, because the
       candidate tap does not run in segmented jobs.
   * - ``PLANES``, ``HOFF``
     - As in other jobs, or code planes (below) with ``CODE_PLANES`` set
   * - ``SEG_EXP``
     - ``DET_SCALE`` [31:24], signed exponent of the segment sums (see
       Grid accumulation)

A pass of a plane holds S code frames and S × R × B data frames, and
takes S × (1 + 2 × R × B) × N engine cycles plus about 80 cycles per code
segment (see Correlation engine). The report of a segmented job gives, for
each peak, the window index c = q × H + τ in bits [47:32] of words 8 to
15 instead of the 13-bit point, and the peak's code phase is
(``WIN_START`` + c) mod (S × H) points.

L2C slots
~~~~~~~~~

An L2C job runs the generator in mode 2, where the chips alternate
between CM (slot 0) and CL (slot 1) at 1.023 Mchip/s. ``SLOT_KEEP`` picks
the replica of the job. With 0 every chip enters the code block. With 1
a CL slot enters as zero, which gives the CM replica with the CL slots at
zero for a CM search. With 2 a CM slot enters as zero, for a CL search.
A zeroed chip is the value 0 in place of +16384 or -16384, and the code
block keeps its exponent of -14. A nonzero ``SLOT_KEEP`` runs the
generator with both codes for that job, whatever the ``L2C_SEL``
register holds, and ``CHIP_RATE`` then counts chips of both codes (two
per chip index). ``CODE_PHASE`` is a chip index, so the replica starts
with the CM chip of that index.

Code planes
~~~~~~~~~~~

A CL search follows a CM search. Once the CM phase is known, the CL phase
is one of 75 candidates, one CM period (10,230 chip indices) apart. A
segmented job with ``CODE_PLANES`` set tests them as planes. Every plane
correlates the same data (``HOFF`` must be 0), and plane h uses the
replica that starts h code periods after ``CODE_PHASE``. ``PLANES`` may
then be 1 to 75.

Let G(x) be the generator chip at position x, where a position counts
chips from chip index 0 slot 0. In mode 2 with both codes the position
of chip index i and slot s is 2i + s, and the code is 2 × (``GEN_LEN`` +
1) positions long. In every other case the position is the chip index,
and the code is ``GEN_LEN`` + 1 positions long. Let x0 be the position
of ``CODE_PHASE`` (twice ``CODE_PHASE`` with both codes). Point k of the
code block of segment j, plane h and pass p then holds

  G((x0 + floor(g × ``CHIP_RATE`` / 2^28)) mod code length),
  g = ((p + h) × S + j) × H + k

The replica of plane h + 1 starts exactly where plane h ends, so the
generator runs on from plane to plane, through the end of the code. The
data block of pass p covers code period p of the data as in every
segmented job (j0 = p). Its signal is one code period further along the
long code than in pass p - 1, so the replica of every plane moves by one
code period from pass to pass as well, and a plane keeps one CL
hypothesis for the whole job.

The report gives the peak's plane h and window index c as for other
segmented jobs. With the code point τ = (``WIN_START`` + c) mod (S × H),
the peak says that the replica of plane h begins at data point τ of pass
0, as the code phase of any job does. The signal therefore holds position

  x = (x0 + floor((h × S × H - τ) × ``CHIP_RATE`` / 2^28)) mod code length

at data point 0 of pass 0, where floor rounds toward minus infinity. At a
later data point d it holds position x + floor(d × ``CHIP_RATE`` / 2^28),
again modulo the code length. For an L2C search the CL chip index is
floor(x / 2).

For example, a CL job at 2.046 Msps with N = 256 (H = 128), S = 160,
``CHIP_RATE`` = 268,173,312 (20,460 chips over 20,480 points),
``SLOT_KEEP`` = 2, ``GEN_LEN`` = 767,249, ``CODE_PHASE`` = 4,000,
``WIN_START`` = 12,800, ``WIN_LEN`` = 128 and 75 planes has x0 = 8,000 and
a code length of 1,534,500 positions. Plane h starts at x0 + 20,460 × h,
and plane 74 starts at 1,522,040, so its replica runs through the end of
the CL code 12,460 positions later and goes on from chip index 0. A peak
in plane 74 at c = 37 has τ = 12,837, so h × S × H - τ = 1,502,683 points
and x = (8,000 + 1,501,215) mod 1,534,500 = 1,509,215, which is CL chip
index 754,607. The signal reaches the end of the CL code 25,285 positions
later, at data point 25,310, in the second code period of the job.

Report record
-------------

A report is 32 words of 64 bits (256 bytes), written as one 16-beat burst
pair into the next ring entry. Fields not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ``SEQ``: job sequence number, given at push, from zero after reset
   * -
     - [39:32]
     - ``TAG`` from the descriptor
   * -
     - [47:40]
     - ``STATUS``: 0 OK, 1 aborted, 2 snapshot lapped, 3 no data,
       4 stream gap, 5 configuration mismatch
   * -
     - [48]
     - ``DECISION``: PSNR at or above ``THRESH``
   * -
     - [49]
     - ``FFT_SAT``: an FFT stage saturated
   * -
     - [50]
     - ``GRID_SAT``: a grid sum saturated
   * -
     - [51]
     - ``DUMP_ERR``: a grid dump write got an error response
   * - 1
     - [47:0]
     - ``REF_TICK``: the tick the reported code phases refer to (the middle
       of the job)
   * -
     - [63:48]
     - ``PASSES_DONE``: passes completed in the last plane
   * - 2
     - [15:0]
     - ``PSNR``: signed Q8.8 dB
   * -
     - [19:16]
     - ``PEAKS``: valid peaks, 0 to 8
   * -
     - [63:32]
     - ``NOISE_CELLS``: cells in the noise statistics
   * - 3
     - [63:0]
     - ``NOISE_SUM``: sum of the noise cells
   * - 4, 5
     - 128
     - ``NOISE_SUMSQ``: sum of squares of the noise cells, word 4 low
   * - 6
     - [31:0]
     - ``FFT_SAT_COUNT``
   * -
     - [63:32]
     - ``GRID_SAT_COUNT``
   * - 8 to 15
     - [31:0]
     - Peak i value, strongest first
   * -
     - [44:32]
     - Peak i code-phase point
   * -
     - [54:48]
     - Peak i bin
   * -
     - [62:56]
     - Peak i plane
   * -
     - [63]
     - Peak i valid
   * - 16 to 23
     - [31:0]
     - Peak i carrier: ``CARR_FREQ`` + s × ``SUB_FREQ`` + rotation ×
       ``ROT_FREQ``, modulo 2^32
   * - 24 to 27
     - [12:0]
     - Excision range t: first zeroed bin of the signal spectrum
   * -
     - [28:16]
     - Excision range t: last zeroed bin (the range wraps modulo N)
   * -
     - [31]
     - Excision range t applied
   * -
     - [63:32]
     - Tone t frequency latched at job start, as ``CARR_FREQ``
   * - 28 to 31
     - 64
     - Confirmation results of GPCDD and MCDD jobs (see Confirmation below)

Confirmation
------------

GPCDD and MCDD jobs (DETECTOR 3 and 4) run like PCND jobs in the grid and
add the confirmation results that :doc:`gpc` specifies. ``STAT``, ``K``,
``PHASE``, ``NEXT``, ``MARGIN``, ``CENTRE``, ``LOWER``, ``UPPER`` and the
flags are defined there. The job's best candidate is the one with data
and the largest ``STAT``, the lowest candidate number on a tie.

Report words 28 to 31 describe the best candidate. They are zero for other
detectors, for a GPCDD or MCDD job in which no candidate had data, and
for an aborted job.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 28
     - [63:0]
     - ``STAT`` of the best candidate
   * - 29
     - [12:0]
     - Point a of the best candidate
   * -
     - [22:16]
     - Its bin
   * -
     - [30:24]
     - Its plane
   * -
     - [37:32]
     - Its candidate number
   * -
     - [44:40]
     - ``K``
   * -
     - [52:48]
     - ``PHASE`` (MCDD)
   * -
     - [56]
     - ``VALID``: some candidate had data
   * -
     - [57]
     - ``AMB_LO`` (GPCDD)
   * -
     - [58]
     - ``AMB_HI`` (GPCDD)
   * -
     - [59]
     - ``LAG_SAT``: a lag sum of the job saturated
   * -
     - [60]
     - ``DFT_SAT``: a DFT input or output of the job saturated
   * -
     - [63:61]
     - The job's DETECTOR, 3 or 4
   * - 30
     - [31:0]
     - GPCDD: ``LOWER`` of the best candidate
   * -
     - [63:32]
     - GPCDD: ``UPPER`` of the best candidate
   * -
     - [63:0]
     - MCDD: ``NEXT`` of the best candidate
   * - 31
     - [31:0]
     - GPCDD: ``CENTRE`` of the best candidate
   * -
     - [38:32]
     - GPCDD: candidates with data, 0 to 64
   * -
     - [63:0]
     - MCDD: ``MARGIN`` of the best candidate

Unit registers
--------------

.. include:: regs/ctl.rst
.. include:: regs/fe.rst
.. include:: regs/snap.rst
.. include:: regs/cgen.rst
.. include:: regs/wipe.rst
.. include:: regs/fft.rst
.. include:: regs/det.rst
.. include:: regs/pk.rst
.. include:: regs/trk.rst
.. include:: regs/lpa.rst
.. include:: regs/icm.rst
.. include:: regs/gpc.rst
