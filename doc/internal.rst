Internal interfaces
===================

The units of ``mgn_top`` talk over a few kinds of connection: the register
bus from ``mgn_ctl`` to every unit window, the job broadcast, sample and
frame streams, and event pulses to the interrupt controller. This document
fixes their signals and timing. Every unit port carries the prefix of the
unit that drives it, so ``mgn_top`` connects them name for name.

Clocks, resets and conventions
------------------------------

Every unit except the write side of the front end runs on ``clk_core``
with ``core_rst_n``, the output of the core reset synchronizer in
``mgn_top``. The front end also gets ``clk_fe`` and ``fe_rst_n``, the
output of the front-end reset synchronizer. All resets are active low and
asynchronous.

A *pulse* is high for exactly one ``clk_core`` cycle. A *stream* uses
valid and ready: a word moves in a cycle where both are high, valid never
waits for ready, and data holds while valid is high and ready low. Streams
without a ready (marked "no back-pressure") must be taken in the cycle they
are offered.

Register bus
------------

``mgn_ctl`` turns each APB access into one register bus request to the
unit whose window ``paddr[15:12]`` selects. One request is outstanding at a
time.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Dir (unit)
     - Meaning
   * - ``ctl_rb_req``
     - 1
     - in
     - Pulse, request for this unit (``mgn_top`` gives each unit its own)
   * - ``ctl_rb_write``
     - 1
     - in
     - 1 write, 0 read; valid with ``ctl_rb_req``
   * - ``ctl_rb_addr``
     - 12
     - in
     - Byte offset in the window, bits [1:0] zero
   * - ``ctl_rb_wdata``
     - 32
     - in
     - Write data
   * - ``<unit>_rb_ack``
     - 1
     - out
     - Pulse, the request is done, 1 to 16 cycles after ``ctl_rb_req``
   * - ``<unit>_rb_rdata``
     - 32
     - out
     - Read data, valid with ``<unit>_rb_ack``, zero otherwise
   * - ``<unit>_rb_err``
     - 1
     - out
     - With ``<unit>_rb_ack``: unmapped offset or write to a read-only
       register

A unit that gives no ack within 16 cycles is timed out by ``mgn_ctl`` and
the APB access ends with ``pslverr``. A write and a hardware update of the
same register bit in one cycle: the hardware update wins for status bits
(so a W1C never loses a new event) and the write wins for configuration.

Job broadcast
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ctl_job_start``
     - 1
     - Pulse, a job starts; every unit latches the fields it needs from
       ``ctl_job_desc`` in this cycle
   * - ``ctl_job_desc``
     - 1024
     - The running descriptor, word w at bits [32w+31:32w], stable from
       ``ctl_job_start`` to the end of the job
   * - ``ctl_job_seq``
     - 32
     - The running job's sequence number
   * - ``ctl_job_abort``
     - 1
     - Pulse, drop the job: every unit stops issuing, drops what is in
       flight and returns to idle
   * - ``<unit>_idle``
     - 1
     - The unit has nothing of a job in flight. ``mgn_ctl`` starts a job
       only when every chain unit is idle, and an abort is complete when
       they all are.

Front end to consumers
----------------------

For each stream X (``a``, ``b``), at the stream's rate, no back-pressure:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fe_X_out_valid``
     - 1
     - Sample present
   * - ``fe_X_out_i``, ``fe_X_out_q``
     - 8
     - Signed sample
   * - ``fe_X_out_tick``
     - 48
     - Tick of the sample (of its last input sample after decimation)
   * - ``fe_X_out_gap``
     - 1
     - First sample after a gap: front-end reset, missing input sample,
       FIFO overflow, rate or IF change
   * - ``fe_X_rate``, ``fe_X_band``
     - 2
     - The stream's current rate and band settings
   * - ``fe_tick``
     - 48
     - Tick of the newest FIFO entry taken by the core side, to ``mgn_lpa``
       (hand-off targets) and ``mgn_trk`` (silent streams at an epoch)

Events to ``mgn_ctl``: ``fe_evt_gap_a``, ``fe_evt_gap_b``,
``fe_evt_ovf``, ``fe_evt_hist``. Each cycle in which one is high counts as
one event, so two events in a row give a two-cycle pulse.

Snapshot readers
----------------

Reader 0 serves ``mgn_wipe``; reader 1 serves ``mgn_icm`` and has the same
signals with ``icm_rd_`` and ``snap_rd1_``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wipe_rd_req``
     - 1
     - Pulse, replay a window; ignored while the reader is busy
   * - ``wipe_rd_tick``
     - 48
     - Window start: the first captured sample with tick at or after it
   * - ``wipe_rd_len``
     - 24
     - Window length in samples, at least 1
   * - ``wipe_rd_cancel``
     - 1
     - Pulse, end the window now; the reader is idle the next cycle
   * - ``snap_rd0_valid``, ``wipe_rd_ready``
     - 1
     - Sample stream
   * - ``snap_rd0_i``, ``snap_rd0_q``
     - 2
     - Sample, bit 1 sign (1 negative), bit 0 magnitude (1 gives 3, 0 gives
       1)
   * - ``snap_rd0_last``
     - 1
     - With the window's last sample
   * - ``snap_rd0_err``
     - 2
     - Pulse on nonzero: 1 lapped, 2 no data, 3 gap inside the window. The
       window ends with it and no further sample follows.

Code generator, acquisition slice
---------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wipe_gen_load``
     - 1
     - Pulse, load the job's initial states and seek to chip
       ``wipe_gen_chip``
   * - ``wipe_gen_chip``
     - 20
     - Seek target, below the code length
   * - ``wipe_gen_step``
     - 1
     - Pulse, advance one chip; ``cgen_acq_chip`` shows it the next cycle
   * - ``cgen_acq_ready``
     - 1
     - The seek is done and ``cgen_acq_chip`` is valid
   * - ``cgen_acq_chip``
     - 1
     - Current chip, 1 for a code one (maps to −1 in the replica)
   * - ``cgen_acq_ovl``
     - 1
     - Overlay bit of the current code period
   * - ``cgen_acq_slot``
     - 1
     - The current chip is in a CL slot of mode 2 with both codes
   * - ``wipe_gen_mark``
     - 1
     - Pulse, copy the generator state into the bookmark
   * - ``wipe_gen_restore``
     - 1
     - Pulse, copy the bookmark back; ``ready`` as after a load

Code memory
-----------

``mgn_cgen`` holds the code memory and its arbiter (:doc:`boc`, Code
memory access). Each lane slice in ``mgn_trk`` has one read port, with
``L`` the lane number 0 to 7 and the signals packed lane by lane:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``trk_mem_req``
     - 8
     - Lane L has a read waiting. It holds the request and its address
       until the grant.
   * - ``trk_mem_addr``
     - 8 × 13
     - Word address of lane L's read
   * - ``cgen_mem_gnt``
     - 8
     - Pulse, lane L's read is taken this cycle
   * - ``cgen_mem_rvalid``
     - 8
     - Pulse, two cycles after the grant, the data is on
       ``cgen_mem_rdata``
   * - ``cgen_mem_rdata``
     - 32
     - Read data, shared by all lanes
   * - ``trk_mem_seek``
     - 8
     - Lane L's waiting read is a seek fetch, not a channel read
   * - ``trk_mem_age``
     - 8 × 8
     - Cycles since lane L's waiting read was raised, stopping at 255.
       ``MEM_WAIT`` and the bound checker use it.

Inside each ``mgn_trk_lane`` the code generator slice ``mgn_cgen_lane``
offers the memory and subcarrier fields of its three channels, packed slot
by slot (slot s in bit s, or bits [4s+3:4s] for ``BOC_K``). They follow the
channel's ``GEN_CTRL`` and generator words at once, and those change only
while the channel is ``IDLE``.

.. list-table::
   :header-rows: 1

   * - Port of ``mgn_cgen_lane``
     - Width
     - Meaning
   * - ``slot_boc_k``
     - 3 × 4
     - ``BOC_K`` of the channel
   * - ``slot_boc_cos``
     - 3
     - ``BOC_COS`` of the channel
   * - ``slot_mem_range``
     - 3
     - The channel's registers break the ``MEM_RANGE`` rule (:doc:`boc`,
       Checks)
   * - ``slot_mem_ovl``
     - 3
     - The channel's registers break the ``MEM_OVL`` rule
   * - ``mem_req``, ``mem_addr``, ``mem_gnt``, ``mem_rvalid``,
       ``mem_rdata``, ``mem_seek``, ``mem_age``
     - 1, 13, 1, 1, 32, 1, 8
     - The lane's read port above, passed through ``mgn_trk_lane``
       (ports ``mem_*`` of the same names) and ``mgn_trk``

Wipe blocks to the correlation engine
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wipe_blk_ready``
     - 1
     - A complete block waits in the block store
   * - ``wipe_blk_kind``
     - 2
     - 0 code block (the replica), 1 data block
   * - ``wipe_blk_pass``, ``wipe_blk_plane``, ``wipe_blk_sub``
     - 11, 7, 3
     - Pass, plane and carrier sub-offset of a data block
   * - ``wipe_blk_last_pass``
     - 1
     - The block is the last pass of its plane
   * - ``wipe_blk_last``
     - 1
     - The block is the job's last
   * - ``wipe_blk_exp``
     - 6
     - Signed block exponent after normalization
   * - ``wipe_blk_bin``
     - 7
     - Segmented jobs: bin of a data block
   * - ``wipe_blk_seg``
     - 8
     - Segmented jobs: code segment j of a code or data block
   * - ``wipe_blk_row``
     - 8
     - Segmented jobs: row ρ of a data block (its code-phase row)
   * - ``fft_blk_take``
     - 1
     - Pulse, the engine takes the waiting block; the block's N samples
       follow on ``wipe_out_*`` without a gap, the first one 1 to 4 cycles
       later. A code block of a segmented job brings N/2 samples.
   * - ``wipe_out_valid``
     - 1
     - Sample of the block being read, no back-pressure
   * - ``wipe_out_re``, ``wipe_out_im``
     - 16
     - Signed, normalized, natural order

Error pulse to ``mgn_ctl``: ``wipe_job_err`` (2 bits, nonzero for one
cycle, codes as ``snap_rd0_err``).

Correlation engine to grid accumulation
---------------------------------------

One inverse frame is one Doppler bin of one pass, output in bit-reversed
order at one cell per clock, no back-pressure. The engine starts a frame
only while ``det_frame_ready`` is high.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fft_out_valid``
     - 1
     - Output cell
   * - ``fft_out_re``, ``fft_out_im``
     - 16
     - Signed
   * - ``fft_out_idx``
     - 13
     - Natural code-phase index of the cell
   * - ``fft_out_sof``, ``fft_out_eof``
     - 1
     - First and last cell of the frame
   * - ``fft_out_pass``, ``fft_out_plane``, ``fft_out_bin``
     - 11, 7, 7
     - Frame tag
   * - ``fft_out_seg``, ``fft_out_row``
     - 8, 8
     - Segmented jobs: code segment j and row ρ of the frame (zero
       otherwise)
   * - ``fft_out_exp``
     - 6
     - Signed frame exponent: the cell's value is the output times
       2^exponent
   * - ``fft_out_last_pass``
     - 1
     - The frame belongs to the last pass of its plane
   * - ``fft_out_last``
     - 1
     - The job's last frame
   * - ``fft_sat_count``
     - 32
     - Saturations in the running job
   * - ``det_frame_ready``
     - 1
     - The grid can take a whole frame

Grid to peaks and to the dump writer
------------------------------------

Write-back stream, one cell per clock, no back-pressure: ``det_wb_valid``,
``det_wb_value`` (32, unsigned statistic), ``det_wb_point`` (14, the
window index c in segmented jobs and a point below 2^13 otherwise),
``det_wb_bin`` (7), ``det_wb_plane`` (7), ``det_wb_final`` (the cell's plane
is on its last pass), ``det_wb_eof`` (last cell of a frame).

Dump stream to ``mgn_ctl`` with back-pressure: ``det_dump_valid``,
``det_dump_data`` (64), ``det_dump_last``, ``ctl_dump_ready``. The words go
to ``DUMP_ADDR`` + 8 × index in stream order.

Between ``mgn_det`` and ``mgn_pk`` run the end-of-accumulation pulse
``det_acc_done`` with the pass count ``det_passes_done`` (16), and the peak
zone read-back (``pk_zone_req``, ``pk_zone_none``, ``pk_zone_plane``,
``pk_zone_bin``, ``pk_zone_point``, ``det_zone_valid``, ``det_zone_value``),
which :doc:`det` specifies. ``mgn_pk`` keeps 13-bit points, so ``mgn_top``
passes it the low 13 bits of ``det_wb_point`` and a zero top bit on
``pk_zone_point``. This is exact for every job that push accepts, because
push keeps a segmented window within 8,192 cells.

``det_done`` pulses once the job's last frame is accumulated, the dump
stream has delivered its last word and the peak zone has been read back.
``det_sat_count`` (32) counts saturated sums. ``pk_done`` pulses when the
report words are valid. ``mgn_ctl`` reads them with ``ctl_rpt_idx`` (5)
from ``pk_rpt_word`` (64), combinationally; ``mgn_ctl`` fills ``SEQ``,
``TAG`` and ``STATUS`` itself.

Library cells
-------------

Every synchronizer, FIFO and memory goes through these wrappers in
``rtl/lib``. The RAM wrappers hold a simulation model and map to the
SG13G2 SRAM macros when ``MGN_SRAM_MACROS`` is defined; arrays of 4,096
bits or less are built from flops in both cases.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - ``mgn_sync2``
     - ``WIDTH``
     - ``clk``, ``rst_n``, ``d``, ``q``: two flops, reset to zero
   * - ``mgn_rst_sync``
     -
     - ``clk``, ``rst_n_in``, ``rst_n_out``: asserts asynchronously,
       releases on the second rising edge
   * - ``mgn_fifo_sync``
     - ``WIDTH``, ``ADDR_W``
     - ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``,
       ``out_valid``, ``out_ready``, ``out_data``, ``count``
       (``ADDR_W`` + 1 bits); depth 2^ADDR_W, first word falls through
   * - ``mgn_fifo_async``
     - ``WIDTH``, ``ADDR_W``
     - ``wr_clk``, ``wr_rst_n``, ``wr_valid``, ``wr_ready``, ``wr_data``,
       ``rd_clk``, ``rd_rst_n``, ``rd_valid``, ``rd_ready``, ``rd_data``;
       gray pointers, each side held in reset while either reset is
       asserted
   * - ``mgn_ram_1p``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``; a read
       with ``en`` and not ``we`` returns its word on ``rdata`` two cycles
       later (macro, then output register); ``rdata`` holds otherwise
   * - ``mgn_ram_2p``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``,
       ``rd_addr``, ``rd_data``; read latency two cycles; a read of the
       address written in the same cycle returns the old word

Tracking and loop assist
------------------------

``mgn_trk`` takes the two front-end streams (``fe_X_out_*``) directly and
needs no other input to correlate. ``mgn_lpa`` closes the loops through the
connections below. Channel c of a 24-bit-per-field bus sits at bits
[c × width + width − 1 : c × width].

Dumps go from ``mgn_trk`` to the loop-assist queue, at most one per cycle,
no back-pressure. ``mgn_lpa`` handles a dump in at most 2,000 cycles and its
queue holds 32 dumps, so 24 channels dumping every millisecond (61,380
cycles) cannot fill it. A dump that finds the queue full is still dropped
and counted in ``mgn_lpa``, and the channel's next queued dump is marked
as following a lost one. Setting ``HOLD`` in the loop assist's ``CTRL``
register stops the engine, so a full queue can be reached on purpose.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``trk_dump_valid``
     - 1
     - Pulse, one dump
   * - ``trk_dump_ch``
     - 5
     - Channel, 0 to 23
   * - ``trk_dump_gen``
     - 4
     - The channel's generation when the dump's first sample was taken
   * - ``trk_dump_tick``
     - 48
     - Tick of the dump's last sample
   * - ``trk_dump_ms``
     - 5
     - Integration length in ms, 1 to 20: the dump's epochs times the
       channel's ``EPOCH_MS``
   * - ``trk_dump_flags``
     - 5
     - [0] stream gap inside the dump, [1] aligned to the bit edge (always
       set for a channel with ``EPOCH_MS`` above 1, whose epochs are
       symbols), [2] data wipe applied, [3] pilot wipe applied, [4] a code
       jump slewed samples of the dump
   * - ``trk_dump_boc``
     - 1
     - The channel's ``BOC_K`` is nonzero
   * - ``trk_dump_epoch``
     - 5
     - Number of the epoch at which the dump's first sample was taken, 0 to
       19, in the numbering of ``mgn_trk`` (the first epoch after a start is
       1). The first dump after a start carries 1.
   * - ``trk_dump_e_i``, ``trk_dump_e_q``, ``trk_dump_p_i``,
       ``trk_dump_p_q``, ``trk_dump_l_i``, ``trk_dump_l_q``,
       ``trk_dump_ve_i``, ``trk_dump_ve_q``, ``trk_dump_vl_i``,
       ``trk_dump_vl_q``
     - 32
     - Early, prompt, late, very early and very late sums, signed
   * - ``trk_dump_carr_freq``, ``trk_dump_code_freq``
     - 32
     - The channel's carrier and code NCO frequency words at the dump's last
       sample

NCO updates and channel control from ``mgn_lpa``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``lpa_nco_valid``
     - 1
     - Pulse, new NCO frequencies for one channel
   * - ``lpa_nco_ch``, ``lpa_nco_gen``
     - 5, 4
     - Channel and the generation the update was computed for. ``mgn_trk``
       drops an update whose generation is not the channel's current one.
   * - ``lpa_nco_carr_freq``, ``lpa_nco_code_freq``
     - 32
     - Frequency words, as the channel's ``CARR_FREQ`` and ``CODE_FREQ``
       registers. They take effect at the channel's next sample boundary
       and never change a phase.
   * - ``trk_gen``
     - 24 × 4
     - Each channel's current generation
   * - ``lpa_gen_bump``, ``lpa_gen_bump_ch``
     - 1, 5
     - Pulse, increment the channel's generation (override set or
       released). A hand-off needs no bump, because ``mgn_trk`` increments
       the generation when it takes the start.
   * - ``lpa_bitsync_valid``, ``lpa_bitsync_ch``, ``lpa_bitsync_ms``
     - 1, 5, 5
     - Pulse, the bit edge of the channel falls on code epochs whose number
       modulo 20 equals ``lpa_bitsync_ms``, in the numbering of ``mgn_trk``
       (the first epoch after a start is 1). From its next dump on, the
       channel's dumps end on bit edges.

Hand-off load, from ``mgn_lpa`` to ``mgn_trk``. The channel's stream and
generator registers are set by firmware beforehand.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``lpa_ho_valid``
     - 1
     - Pulse, load and start a channel
   * - ``lpa_ho_ch``
     - 5
     - Channel
   * - ``lpa_ho_tick``
     - 48
     - The channel starts with the first sample of its stream whose tick is
       at or after this tick
   * - ``lpa_ho_chip``, ``lpa_ho_code_phase``
     - 20, 32
     - Chip index and chip fraction (× 2^32) of the code at that sample
   * - ``lpa_ho_code_freq``, ``lpa_ho_carr_freq``, ``lpa_ho_carr_phase``
     - 32
     - Code and carrier NCO words, and the carrier phase (cycles × 2^32)
       at that sample
   * - ``trk_ho_ack``, ``trk_ho_err``
     - 1, 3
     - Pulse, the load is taken (0), refused because the channel is busy
       (1), missed its start tick because the seek was too slow (2),
       refused because the channel is set to mode 2 with both codes (3),
       or refused by the channel's memory or BOC settings (4)

Code jumps, from ``mgn_lpa`` to ``mgn_trk``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``lpa_jump_valid``
     - 1
     - Pulse, jump channel ``lpa_jump_ch`` by one subcarrier half-period
   * - ``lpa_jump_ch``, ``lpa_jump_gen``, ``lpa_jump_dir``
     - 5, 4, 1
     - Channel, the generation the request was made for (a stale one is
       dropped), and the side: 0 toward VE, 1 toward VL

Time base. ``mgn_lpa`` keeps the next measurement epoch on
``lpa_epoch_tick`` (48) with ``lpa_epoch_arm`` high. Every running
channel latches its code phase and carrier phase after it has taken the
sample of its stream whose tick equals ``lpa_epoch_tick``, and
``mgn_trk`` pulses ``trk_epoch_done`` once each stream has passed that
tick or has stayed silent until ``fe_tick`` is a fixed number of ticks past
it (:doc:`trk`, Measurement epochs). Epoch ticks are 9 modulo 10, so every stream rate has a sample on
them. The latched phases are read in the tracking window.

Confirmation
------------

The candidate tap of ``mgn_det`` compares every output cell, after the
per-bin offset, with the candidate table and passes the matches to
``mgn_gpc`` through a FIFO, as :doc:`gpc` specifies. ``mgn_gpc`` pulses
``gpc_done`` once a job's confirmation results are final (for a job with
another detector, within four cycles of ``det_done``), and ``mgn_ctl``
waits for both ``pk_done`` and ``gpc_done`` before it writes the report.
Report words 28 to 31 come from ``gpc_rpt_word`` (64) and words 24 to 27
from ``fft_rpt_word`` (64), both combinational on ``ctl_rpt_idx``.
``mgn_gpc`` has its own ``gpc_idle``.

Interference
------------

``mgn_icm`` reads snapshot reader 1 (``icm_rd_*``, ``snap_rd1_*``) and the
notch input of each stream, which ``mgn_fe`` offers as
``fe_X_tap_valid``, ``fe_X_tap_i``, ``fe_X_tap_q``, ``fe_X_tap_tick`` and
``fe_X_tap_gap`` with the meaning of ``fe_X_out_*``, and ``fe_X_tap_flush``,
which marks the gap-flagged tap samples whose restart flushes the stream's
tone table (:doc:`fe`, Gaps and restarts). The tone tables, notch seeds and notch
reports between ``mgn_icm``, ``mgn_fe`` and ``mgn_fft`` are specified in
:doc:`icm`.

Events and reports to control
-----------------------------

``icm_irq``, ``trk_irq`` and ``lpa_irq`` are levels, each the OR of the
unit's own enabled status bits, and appear as ``IRQ_STATUS`` bits
``ICM``, ``TRK`` and ``LPA``. ``mgn_ctl`` offers every report word to
``mgn_lpa`` as it is written: ``ctl_rpt_tap_valid`` (pulse),
``ctl_rpt_tap_idx`` (5) and ``ctl_rpt_tap_word`` (64), words in order 0 to
31, and the record's sequence number in word 0.
