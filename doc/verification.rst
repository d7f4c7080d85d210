Verification
============

The top-level bench drives ``mgn_top`` through its ports only. A small
SystemVerilog testbench (``dv/tb/mgn_tb.sv``) holds the block, the two
clocks, the reset and bus drive points and a sample player. The tests are
cocotb modules in ``dv/tests/top``. They act as firmware would: they set up
the front end and the snapshot through APB, push descriptors, and read
reports and grid dumps from an AXI memory model. Expected values come from
the model package (``dv/model/mgn_model``), never from the design.

Bench structure
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Contents
   * - ``dv/tb/mgn_tb.sv``
     - Clocks (61.38 MHz and 20.46 MHz, with a fixed phase offset), reset
       and APB drive points, AXI slave signals, a core cycle counter
   * - ``dv/tb/mgn_tb_player.sv``
     - Sample player. It reads one line per ``clk_fe`` cycle from a text
       file and drives ``fe_a_*`` and ``fe_b_*``, so Python is not in the
       per-sample loop.
   * - ``dv/checkers/mgn_top_chk.sv``
     - Bound port invariants (see Assertions)
   * - ``dv/tests/top/top_env.py``
     - APB master, AXI memory, player control, resets
   * - ``dv/tests/top/top_fw.py``
     - Descriptor packing, push, report ring, held report, refusal table
   * - ``dv/tests/top/top_fe.py``
     - Front-end output and snapshot codes written from the front-end
       document, and the reader 1 signature check
   * - ``dv/tests/top/top_jobs.py``
     - Stream set-up, stimulus files and short-code jobs on the model
   * - ``dv/tests/top/regmap.py``
     - Register map read from the tables in ``doc/regs``

The APB master and the AXI memory are reset with ``rst_core_n``, as the
interface requires. The AXI memory is cocotbext-axi's write RAM, extended
to log every beat and to answer chosen addresses with ``SLVERR``. Its three
channels take random pause generators for back-pressure.

The whole block starts from a random state in every run (the simulator's
two-state random start on ``mgn_top``), so every test also checks that no
result depends on an initial value.

Sample files
~~~~~~~~~~~~

The player reads the sample file format of the model document (one line
per ``clk_fe`` cycle, stream A then stream B), which
``gen.write_sample_file`` writes.

Every file starts with 64 lines where both valids are low. The first valid
line then starts a new run in the front end and, with capture armed, a new
snapshot session, so snapshot sample n is the output for line 64 + n. The
bench reads ``SESSION_TICK`` to place jobs.

How a job test checks the design
--------------------------------

A job test plays a generated stream on stream A at 20.46 Msps with DC
removal off and no IF. The front-end output and the 2-bit snapshot codes
follow from the front-end and snapshot documents (``top_fe.py``). Before
any job, reader 1 replays the first 4,096 captured samples into its sink
and the bench compares ``RD1_COUNT`` and ``RD1_SIG`` with the signature of
the expected codes, so the captured data are known to be right. The job
is then run in the bit-accurate model (``mgn_model.job.run``) on the same
codes, and the design's report (all 32 words, with ``SEQ``, ``TAG`` and
``STATUS`` added) and grid dump (every word) must equal the model's.

We use 2-bit input, which the front end maps to the output levels 16 and
48 (with a small cross term from the mixer table), and a snapshot
threshold of 32, so the snapshot keeps both levels apart.

Tests
-----

``make test-top`` runs every module below on seed 1. Tests marked long
run only with ``MGN_LONG=1`` in the environment.

Registers (``test_top_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``reset_values``
     - Every register of every window in ``doc/regs`` reads its reset
       value, WO and W1P registers read zero. The front end is held in
       reset, so no counter moves. A window without a register table fails.
     - Interface, registers
   * - ``access_types``
     - RW registers hold exactly their documented bits, RO registers refuse
       writes with ``pslverr`` and keep their value, W1C registers clear
       nothing at rest and keep the read-only fields beside their W1C
       fields (tracking ``STATUS``), WO registers read zero. The tracking
       ``CMD`` refuses a write of zero, as its table says.
     - Interface, access types
   * - ``holes_and_windows``
     - Every unlisted offset of every documented window gives ``pslverr``
       on read (and on write in the control window and at 32 random
       offsets of the others), windows 12 to 15 give ``pslverr``
     - Address map
   * - ``partial_strobes_and_byte_address``
     - Writes with any strobe clear are refused and change nothing,
       ``paddr[1:0]`` is ignored
     - ``pstrb``, ``paddr``
   * - ``c_header_matches``
     - ``sw/include/mgn_regs.h`` names every documented register at its
       documented address, any value it gives is the documented reset
       value, and the design reads that value there
     - Register header

Resets (``test_top_reset``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``apb_held_until_core_reset_ends``
     - An access started right at the release of ``rst_core_n`` is held
       and completes after the synchronizer, with the right data
     - Interface, resets
   * - ``apb_in_first_cycle_after_core_reset``
     - In every window, an access whose setup phase is the first cycle
       after the synchronizer releases completes with no extra wait state
     - Interface, resets
   * - ``apb_across_front_end_reset``
     - APB works while ``rst_fe_n`` alone is low, and in the first cycle
       after it rises, in the control and front-end windows
     - COVER_R9
   * - ``quiet_ports_in_core_reset``
     - While ``rst_core_n`` is low, ``pready``, ``pslverr``, ``prdata``,
       ``awvalid``, ``wvalid`` and ``bready`` stay low under a pending access
     - Interface, resets
   * - ``front_end_reset_mid_stream``
     - A front-end reset with both streams running raises ``GAP_A`` and
       ``GAP_B`` (interrupt status and front-end status and counters),
       capture restarts with the next ``TAG`` and the tick stands still
       during the reset
     - COVER_R9
   * - ``front_end_reset_mid_job``
     - A job following live capture across a front-end reset ends with
       status ``GAP``
     - COVER_R9, COVER_R10
   * - ``core_reset_with_bursts_in_flight``
     - ``rst_core_n`` alone during a grid dump under back-pressure; after
       it every control register is back at reset, the next push gets
       ``SEQ`` 0, and its dump and report land in order
     - COVER_R12

Queue, ring and writer (``test_top_queue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most jobs here carry ``BAND`` = L5 on stream A, which carries L1 after
reset, so they end at start with status ``CONFIG``. They still get their
reports, which exercises the queue, the ring and the writer without the
acquisition chain.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``refusals``
     - Every refusal code at its limit and one past it, the table order
       when several checks fail, ``REFUSED`` raised, ``LAST_SEQ``
       unchanged; edge values are accepted and reported in order
     - COVER_R7, refusals
   * - ``random_descriptors``
     - 40 random descriptors on a fixed seed, each valid or broken in one or
       two fields, against the refusal table
       written in ``top_fw.expected_refusal``; accepted ones are reported
       in ``SEQ`` order with their ``TAG``
     - Refusals
   * - ``full_ring_and_full_queue``
     - A two-entry ring fills, 16 jobs wait in the queue, the 17th push is
       refused ``FULL``, consuming releases the reports in order
     - Full ring, full queue
   * - ``report_write_error_is_held``
     - ``SLVERR`` on a report: the record is held with its ``SEQ``,
       ``RING_WR`` stays, ``HELD``, ``AXI_ERR`` and the ``AXI_ERR``
       register are set, the next report waits for ``HELD_ACK`` and goes
       to the same entry, ``QUEUE_EMPTY`` follows the last report
     - COVER_R14, COVER_S6
   * - ``one_entry_ring_holds_the_next_job``
     - A one-entry ring and three ``CONFIG`` jobs pushed back to back, with
       write responses delayed by up to 0, 3, 17 and 40 cycles. After each
       report and ``RING_RD`` write, ``QUEUE_STATUS`` shows one job less
       and ``SEQ_VALID`` clear, and the late report lands in the right
       entry
     - Queue start against a full ring
   * - ``held_report_holds_the_next_job``
     - Rings of 1, 2 and 4 entries, job 0's report answered ``SLVERR`` and
       job 1 pushed before the responses return. Once the report is held,
       job 1 stays queued (``COUNT`` 1, ``SEQ_VALID`` clear) until
       ``HELD_ACK``, then its report goes to entry 0
     - Queue start against a held report
   * - ``back_pressure_on_reports``
     - 12 reports under random stalls on AW, W and B (70 % busy) arrive in
       order and intact
     - AXI back-pressure
   * - ``irq_follows_status_and_enable``
     - ``irq`` is high exactly while ``IRQ_STATUS`` and ``IRQ_ENABLE``
       share a bit
     - Interrupt

Acquisition jobs (``test_top_jobs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every job here is compared word for word with the model (report and grid
dump).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Job
     - Covers
   * - ``coherent_127_256``
     - Coherent, 127 chips, 256 points, four rotation bins, two passes
     - Coherent mode
   * - ``pcnd_255_512_planes``
     - PCND, 255 chips, 512 points, eight rotations by two sub-offsets
       (500 Hz), two planes, ``HOFF`` 1, three passes, a 200-point window
     - COVER_S2, COVER_S4
   * - ``pcdd_after_coherent``
     - A coherent job, then PCDD with the signal 250 Hz off the carrier
       over five passes, from a random start state
     - COVER_R8, COVER_S1
   * - ``outer_bin_many_passes``
     - PCND, 127 chips, 16 rotation bins with the signal near bin +7, 16
       passes, so the per-bin code-phase offsets advance
     - COVER_R1, COVER_R2
   * - ``prefilter_orders``
     - Pre-filter orders P = 2 and 3
     - Pre-filter
   * - ``random_jobs``
     - One random valid 127-chip job on a fixed seed (three when long, 30
       in the coverage run, set by ``MGN_RANDOM_JOBS``): detector, FFT
       size, bins, sub-offsets, planes, ``HOFF``, P, window, exclusion
       zone, scaling, start offset
     - Random descriptors

Corner cases (``test_top_corners``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``data_bit_edge_in_coherent_block``
     - Data bits every three code periods inside P = 4 blocks, coherent
       and PCDD, bit-exact
     - Data-bit transition
   * - ``no_data_and_lapped``
     - A job with no capture ends ``NODATA``. Long: after a full lap, a
       job on the session's first samples ends ``LAPPED``.
     - COVER_R10
   * - ``abort_mid_fft``
     - An ``ABORT`` naming another ``SEQ`` is ignored; the right one ends
       the job ``ABORTED`` with words 1 to 31 zero; the next job is
       bit-exact. Long: the capture wraps during the job.
     - Abort while the snapshot wraps, COVER_R13
   * - ``abort_in_stalled_dump``
     - A PCND job with a grid dump runs with the W channel stalled. Once
       the writer's second dump address is taken, its 32-word FIFO is
       full and the grid offers the next word, and ``ABORT`` follows a few
       cycles later. The report says ``ABORTED`` with words 1 to 31 zero,
       exactly the 32 held words are written, at the first 32 addresses and
       equal to the model's dump, and the next job is bit-exact.
     - Abort in a stalled dump
   * - ``abort_flush_and_late_abort``
     - ``ABORT_FLUSH`` reports the running job and every queued one as
       ``ABORTED`` in order with their tags; an abort after a job ended
       changes nothing for the next
     - COVER_R13
   * - ``dump_write_errors_and_back_pressure``
     - ``SLVERR`` on dump bursts under back-pressure sets ``DUMP_ERR`` and
       ``AXI_ERR.DUMP``, the report is still written and the ring
       advances; the next job is clean and bit-exact
     - AXI errors on dumps
   * - ``config_mismatch_with_running_chain``
     - A job whose rate differs from the stream's ends ``CONFIG``, and the
       next normal job is bit-exact
     - Configuration status

Targets (``test_top_perf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``pass_time_target``
     - A job of eight 1 ms, 2048-point, 16-bin passes of a 1023-chip code
       at 20.46 Msps from the snapshot, started once 4 ms are captured
       (capture then stays ahead of every pass). Every interval between successive
       pass completions must be under 36,000 core cycles. The single-pass
       latency (push to completion of a one-pass job) is logged beside it
       and written to ``pass_time.txt`` in the run folder. The eight-pass
       report must also equal the model's, which checks the chain at full
       C/A length.
     - Pass-time target, COVER_R16
   * - ``acceptance_cold_search_25dbhz`` (long)
     - Acceptance case 1 on the design. The descriptor of the model's cold
       search (``dv/model/acceptance.py``, see the model document) runs its
       first four passes (``MGN_ACCEPT_PASSES``) on the signal of the
       search's first seed, following live capture. The report and the
       whole grid dump must equal the model's. Detection is left to the
       model's run, because four passes at 25 dB-Hz cannot show it, and the
       test only logs where the peak lands.
     - Acceptance case 1

A pass is complete once the grid unit's ``FRAMES`` register, which
restarts with every job, has counted that pass's last bin. The bench first
waits for the control unit to show the job running, then polls ``FRAMES``
every 64 core cycles, so each interval carries that much uncertainty.

Decimated streams (``test_top_frontend``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These jobs run stream A at 2.046 or 4.092 Msps with an IF and DC removal
on, and take their expected values through the model's front end
(``mgn_model.fe``) rather than ``top_fe.py``. The decimators keep the tick
phase, so the model needs the tick of the first input sample. Stream B is
played at 20.46 Msps with its first valid sample on the same line as
stream A's, and a capture of stream B gives that tick as its
``SESSION_TICK``. Capture is then armed again on stream A, and the job
starts at the new session's first sample. The snapshot threshold is
``SNAP_THRESHOLD`` times the rms of the model's output.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``job_2m_if_dc``
     - 4-bit samples at an IF of 1.25 MHz with a DC offset as strong as the
       noise, ``DC_CTRL`` shift 8, 2.046 Msps: the first 512 captured
       samples (reader 1 signature), a PCND job on the 255-chip code with
       512 points and four bins (report and dump), and ``A_DC_I`` and
       ``A_DC_Q`` after the last sample all equal the model
     - Mode decode, DC removal, mixer, CIC, half-band
   * - ``job_4m_if_dc``
     - The same with 3-bit samples, an IF of −830 kHz, a DC offset 3 dB
       below the noise, shift 6, 4.092 Msps and 1024 points
     - CIC alone
   * - ``job_pushed_between_rearm_and_first_sample``
     - After one capture session, capture is armed again with the player
       quiet and a job starting in the coming session is pushed. It waits
       for the new session's first sample and is bit-exact, instead of
       ending with the old session's gap status.
     - Snapshot re-arm
   * - ``reader1_waits_after_rearm_in_gap``
     - A reader 1 window ends with the no-data error with samples left,
       capture is armed again inside a gap and a 24-sample window of the
       coming session is requested. ``RD1_STATUS`` shows ``BUSY``,
       ``WAIT`` and ``REMAIN`` 24 while it waits, and the window then
       delivers the model's 24 samples without an error
     - Reader status
   * - ``reader1_waits_for_first_session``
     - The same for a window requested after the first arming, before any
       sample
     - Reader status

Error responses (``test_top_errors``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory answers ``SLVERR`` at chosen addresses, and this module turns
each error response into ``DECERR`` on the B channel.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``dump_decerr``
     - ``DECERR`` on one dump burst of a PCND job: the report lands in the
       ring with ``DUMP_ERR`` set and its other bits and words equal to the
       model's, ``AXI_ERR`` reads ``DUMP`` and ``DECERR`` only,
       ``IRQ_STATUS`` has ``AXI_ERR`` and ``REPORT``, ``irq`` is high, and
       every dump word outside the failed beat equals the model's
     - ``DECERR`` on a dump
   * - ``report_decerr_held``
     - ``DECERR`` on the second burst of a report: the held record equals
       the model's report word for word with its ``SEQ``, ``AXI_ERR`` reads
       ``REPORT`` and ``DECERR``, ``RING_WR`` stays, and after ``HELD_ACK``
       the next job's report takes the same ring entry
     - ``DECERR`` on a report

Scaling (``test_top_scaling``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``fft_sat_clear_on_default_schedule``
     - PCND at 48 dB-Hz with the default schedules: ``FFT_SAT`` clear and
       ``FFT_SAT_COUNT`` zero, bit-exact
     - Wipe headroom
   * - ``fft_sat_clear_at_55dbhz_on_default_schedule``
     - A 255-chip code at 55 dB-Hz on N = 2048 points, one capture, PCND
       jobs of one pass at P = 1 and at P = 20 (the largest fold) on the
       default schedules, ``REF_EXP`` six above its default so that the
       grid does not clip: ``FFT_SAT`` clear and ``FFT_SAT_COUNT`` zero,
       the peak within one point of the signal in the centre bin, report
       and dump bit-exact. With the inverse stages unhalved the model
       saturates at P = 20 and the peak moves.
     - Strong signals
   * - ``fft_sat_set_on_weak_schedule``
     - The same job with the two first forward stages unhalved: ``FFT_SAT``
       set, count and every other word as the model's
     - Weak schedule
   * - ``pcdd_real_and_magnitude``
     - PCDD on the same capture with ``PCDD_REAL`` set and clear, both
       bit-exact, and the real-part peak value above 2^31
     - PCDD statistic choice

Segmented jobs (``test_top_segmented``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take their expected values from ``mgn_model.segment``. Every
job compares all 32 report words and the whole dump with the model. The
module runs in ``make test-top`` and the coverage run with trimmed sizes
(two rows instead of all four, one or two passes, captures of 2 to 3.2 ms),
because capture alone costs three core cycles per sample at 20.46 Msps.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``segmented_detectors``
     - The 1023-chip C/A code of PRN 3 at 20.46 Msps searched with
       512-point frames (S = 4) on the two rows that hold its phase, three
       500 Hz carrier bins with the signal at 480 Hz: coherent (one pass),
       PCND and PCDD (two passes) bit-exact, the PCDD peak in the signal's
       bin
     - Segmented detectors
   * - ``segmented_cell_limits``
     - Push results at the 16,384-cell limit and one step past it at 256,
       512 and 8192 points, against the model's refusal table
     - Cell limit (R7)
   * - ``segmented_cm_structure``
     - CM-structured jobs: S = 20 segments of 128 points per code period
       and bins 1 / (2 × period) apart, with no rotation. The period is
       C/A's 1 ms instead of CM's 20 ms, because 20 ms of capture takes
       over a million core cycles here. One satellite sits at the centre of
       the odd bin 1 and must peak there, another halfway between bins 1
       and 2 must peak where the model does. Report and PSNR bit-exact.
     - No rotation in segmented jobs (R6)

The longer segmented tests are in ``test_top_segmented_long`` and run by
hand in the simulator (``make test-top-segmented-long``, about 30
minutes).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``segmented_windows_and_planes``
     - A window of two rows that wraps the code period, and two planes
       with ``HOFF`` 1 on the two rows of the signal's phase
     - Windows, planes
   * - ``segmented_random``
     - Three random segmented descriptors on a fixed seed (256 or 512
       points, rows, window start, planes, bins, detector, passes, start
       offset)
     - Random descriptors
   * - ``segmented_abort_while_wrapping``
     - A segmented job on live capture is aborted mid-pass after the
       snapshot has wrapped, and the next segmented job is bit-exact
     - Abort while the snapshot wraps

Pass intervals of long segmented jobs (``test_top_segmented_gaps``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass of a segmented job is S × (1 + 2RB) frames of N cycles. The gaps
between frames must total under 3.4 % of these cycles, so every interval
between two pass completions must be below 1.034 × S × (1 + 2RB) × N. The
test reads ``PASS_COUNT``, ``PASS_FIRST``, ``PASS_LAST`` and ``PASS_MAX``
of the engine while the job runs, asserts the bound on ``PASS_MAX`` and
checks that ``PASS_MAX`` is the largest ``PASS_LAST`` seen. Both jobs run
on stream B, start 12 (CM) or 15 (L5) segments behind capture and never
wait for samples. It runs by hand under Verilator
(``make test-top-segmented-gaps``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Job
   * - ``cm_like_pass_interval``
     - N = 2048, S = 20, R = 8, B = 2, four PCND passes, both L2C codes at
       2.046 Msps (2,046 samples a segment), 1,351,680 frame cycles a pass
   * - ``l5_like_pass_interval``
     - N = 8192, S = 5, R = 2, B = 2, five PCND passes, L5 I5 at
       20.46 Msps (4,092 samples a segment), 368,640 frame cycles a pass

L2C jobs (``test_top_l2c``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These jobs use the slot selection and the code planes of the interface
document, with expected values from ``mgn_model.segment`` and
``mgn_model.cgen``. The rollover test runs in ``make test-top`` and the
coverage run. The acceptance test is registered only with
``MGN_L2C_RTL=1``, which ``make acceptance-l2c-rtl`` sets.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``cl_planes_across_code_end``
     - Stream B at 20.46 Msps in band L2. A CL job (``SLOT_KEEP`` 2) of
       three code planes of 256 positions, one position a point, two
       passes, on L2C cut to 1,024 chip indices (``GEN_LEN`` 1023, so the
       load's seek stays short). The planes start 600 positions before the
       end of the code, so plane 2 runs through the end in pass 0 and on
       from chip index 0. The signal is in plane 2 at point 100. Report
       and dump bit-exact, and the peak in plane 2.
     - CL rollover
   * - ``gpcdd_candidate_from_plane_above_31``
     - Four ``CANDn`` words with planes 33, 37, 74 and 127 read back
       whole. A CL-type code-planes job of 38 planes on L2C cut to 6,144
       chip indices (no two planes alike) puts its peak in plane 37. A
       GPCDD job of 16 planes (``HOFF`` 1, M = 4) then takes the eight
       peaks with ``CAND_SRC`` = 1. Both reports, the dump and every
       result register bit-exact, candidate 0 (plane 37) active and
       without data, and the lower-plane peaks with data. A plane cut to
       five bits would give candidate 0 the data of plane 5.
     - Seven-bit planes on the candidate path
   * - ``acceptance_l2c_first_passes`` (``MGN_LONG=1``,
       ``make acceptance-l2c-rtl``)
     - Acceptance case 4 on the design: the signal of seed 0 of the model
       run at 2.046 Msps through the decimating front end (its own noise),
       the CM job whose rows hold the signal for its first passes, then the
       CL job of 75 planes for its first pass, both with the grid scaling
       of their full pass counts, bit-exact. In pass 0 the replica of
       plane 74 runs through the end of the whole CL code.
     - Acceptance case 4

Acceptance case 4 on the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make acceptance-l2c`` runs ``dv/model/accept_l2c.py``. Each seed draws a
PRN from 1 to 32, an L2 Doppler within ±2 kHz and a carrier estimate
within ±85 Hz of it (as a prior L1 acquisition gives), a long-code
position and CNAV symbols (the rate 1/2, K = 7 code of random bits, one
symbol per CM period on the CM chips only). The signal is CM and CL
multiplexed at 1.023 Mchip/s, and 128 ms of it are frozen in the snapshot
at 2.046 Msps. The total C/N0 is 30 dB-Hz, so each code sees 27 dB-Hz.
The requirements give no figure for this case. We chose 30 dB-Hz as a
weak, attenuated signal, well below open-sky levels, at which the five or
six 20 ms passes that 128 ms hold should still lift the CM peak above the
noise of the 163,840 cells searched.

The CM search runs ten PCND jobs of two rows each (N = 2048, S = 20, CM
replica with the CL slots at zero, eight bins of 25 Hz), each with the
passes that the snapshot holds (five or six). The strongest peak of the
ten is taken. It is right when it lies within one point of the signal's
CM phase, in the bin nearest the Doppler or its neighbour when the Doppler
is within 2.5 Hz of the bin edge. The CL job then puts ``CODE_PHASE`` so
that the CM phase falls on point 64 of a one-row window (N = 256,
S = 160), with 75 code planes, one bin at the CM peak's carrier and six
passes. It is right when its strongest peak is in the signal's plane
within one point. Seed 0 puts the end of the CL code 40 to 60 ms into the
snapshot, and it must be found there. The case passes when at least nine
of ten seeds find both codes.

The decision here is the strongest cell of each search, with no
threshold. ``--noise-only`` runs the same searches on noise alone, and
``--cn0`` sets another C/N0. Eight noise-only trials (seeds 1000 to 1007)
gave strongest-cell PSNRs of 8.30 to 9.42 dB for the CM search and 6.98
to 7.96 dB for the CL job. So at 30 dB-Hz the CM peak is the strongest
cell in every seed, but a threshold just above the highest noise PSNR
seen would declare it in only five of ten seeds, and the CL peak in nine.
Eight trials are far too few to set a threshold for a low false-alarm
rate, and none was set. At 33 dB-Hz (``--cn0 33``, same seeds) both codes
are found in 10 of 10 seeds with CM PSNRs of 11.7 to 15.0 dB and CL PSNRs
of 10.5 to 15.6 dB, all above every noise-only PSNR seen.

Long runs under Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

Two modules are too long for the simulator and run by hand under Verilator
through ``dv/tests/top/long_run.py``, which builds the bench without
coverage but with the bound checkers' assertions, as every other run has
them. ``--no-assert`` leaves them out, and no make target uses it. They
are not in CI.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``pcnd_near_2000_passes``, ``pcdd_near_2000_passes``
       (``make test-top-long``)
     - 1,990 passes of the 127-chip code at 2.046 Mcps on a 4.092 Msps
       stream with 2048 points, the default scaling (``REF_EXP`` 34 for
       PCND and 32 for PCDD, above the old 6-bit limit), a 40 dB-Hz signal:
       report and dump bit-exact, no grid or FFT saturation, and the noise
       of the sums within one bit of 2^24 (PCND mean) or 2^20 (PCDD)
     - Scaling range
   * - ``cold_search_full_length`` (``make acceptance-rtl``)
     - Acceptance case 1 at full length: the model's cold search
       descriptor (PCDD, P = 2, 16 bins, 2048 points, 1,000 passes) on
       2 s of PRN 7 at 25 dB-Hz (seed 0), live capture at 20.46 Msps. The
       report and all 32,768 dump words must equal the model's, and the
       strongest peak must be the signal's code phase and bin. The
       stimulus and the snapshot codes are made first by
       ``accept_rtl.py prepare``, and the model runs beside the
       simulation once the start tick is known.
     - Acceptance case 1

Review cases (``test_top_review``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``half_bin_signal_needs_sub_offsets``
     - A 52 dB-Hz signal of the 127-chip code half a rotation bin (4,028 Hz)
       above the carrier, PCND, 256 points, P = 2, four rotations, three
       passes. With ``NSUB`` = 2 and ``SUB_FREQ`` at half a rotation bin the
       strongest peak must be in the bin of rotation 0 and s = 1, within one
       point of the signal. With ``NSUB`` = 1 the signal's cells in the two
       rotation bins around it must stay within five noise deviations of the
       noise mean (from the report's noise sums), which documents the
       failing case. Both reports and dumps are bit-exact to the model.
     - COVER_S4

The 127-chip code has a rotation bin of 8,055 Hz, so this is the 500 Hz
C/A case of the review scaled by the code period.

Confirmation (``test_top_gpc``, ``test_top_mcdd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests sit in two modules that run side by side: ``test_top_mcdd``
holds ``mcdd_nh20_phases`` and ``mcdd_nh_transition_mid_block``, and
``test_top_gpc`` the others. ``make test-top-gpcdd`` and ``make
test-top-mcdd`` run one module each, ``make test-top-gpc`` both.

Every job here plays the 127-chip code at 20.46 Msps, 256 points, and
compares all 32 report words and, for every candidate, the result
registers (``RES_INFO``, ``STAT``, ``NEXT``, the three grid statistics) and
``STATUS`` and ``TAPPED`` with ``gpc.run``. Candidates are picked from the
model's own PCND peaks of the same capture, so the signal cell, its bin
neighbours and cells beside it are always among them.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``gpcdd_table_jobs``
     - GPCDD from the candidate table with M = 2 on 1 candidate, M = 10 on
       17 (two planes, a code-phase window with one candidate outside it,
       a repeated cell, ``LAG_SHIFT`` 2) and M = 16 on 64 (``LAG_SHIFT``
       3). The signal sits 0.6 of a rotation bin above a bin, so the fine
       frequency wraps and ``AMB_HI`` is exercised.
     - GPCDD, ambiguity
   * - ``gpcdd_previous_peaks_and_abort``
     - A PCND job, then GPCDD with ``CAND_SRC`` = 1 on its eight peaks, and
       again on the peaks of that GPCDD job. A GPCDD job on 64 candidates is
       aborted after 24 frames: the report is ``ABORTED`` with words 28 to
       31 zero, the unit is idle and shows no valid result, and the next
       GPCDD job is bit-exact.
     - ``CAND_SRC``, abort
   * - ``mcdd_nh20_phases``, ``mcdd_nh10_phases``
     - MCDD jobs of 30 passes that start on successive code periods of one
       capture, so that each sees another overlay phase. NH20 at a 50 Hz
       residual carrier on phases 1 and 14, NH10 at 250 Hz on phase 9. The
       model's phase must be the signal's. ``MGN_LONG=1`` runs every phase
       of both codes at 0, 50 and 250 Hz.
     - COVER_R5, COVER_R19
   * - ``mcdd_nh_transition_mid_block``
     - The job starts half a code period late, so every block straddles an
       NH20 bit edge. Bit-exact only, the phase is logged.
     - NH transition mid-integration
   * - ``gpcdd_pass_time_target`` (``test_top_gpc_perf``, by hand)
     - The pass-time job of ``test_top_perf`` as GPCDD with M = 16 on 64
       candidates: every pass interval under 36,000 cycles, the report
       bit-exact, ``STALLS`` logged.
     - Pass-time target with confirmation
   * - ``acceptance_fine_frequency_16dbhz`` (``test_top_gpc_perf``, long)
     - The first 18 passes of acceptance case 2 (GPCDD, M = 16, the case's
       64 candidates, PRN 11 at 16 dB-Hz with data bits) at 20.46 Msps,
       bit-exact. Detection is judged by the model's run.
     - Acceptance case 2

Interference (``test_top_icm``, ``test_top_icm_tones``, ``test_top_icm_restart``, ``test_top_icm_gaps``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests sit in four modules that run side by side:
``test_top_icm_tones`` holds ``tone_appears_and_vanishes`` and the three
excision tests, ``test_top_icm`` the snapshot and tap sweeps and the
gap test, ``test_top_icm_restart`` the four tests of plain and flush
restarts of tap sweeps, and ``test_top_icm_gaps`` the gaps in snapshot
sweeps and the plain gap at 4.092 and 2.046 Msps. ``make
test-top-icm-sweeps``, ``make test-top-icm-tones``, ``make
test-top-icm-restart`` and ``make test-top-icm-gaps`` run one module each,
and ``make test-top-icm`` the first two.

Sweeps use ``LOG2K`` = 10 (67,584 samples, 3.3 ms at 20.46 Msps). A
snapshot sweep is compared in full: ``SWEEP_INFO`` (shift, peaks, source),
the four tone entries (frequency, power, age, bin, valid) and the window
reader 1 delivered (``RD1_COUNT`` and ``RD1_SIG`` against the samples the
model used). Snapshot samples are small (±1 and ±3), so these sweeps run
with ``THRESH`` at 2^18.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``snapshot_sweeps_two_and_four_tones``
     - Two tones for the first sweep, four of different powers for the
       second (the table matches the first two and fills two entries).
     - Tones at several frequencies and powers
   * - ``tap_sweep_and_notch_tracking``
     - A sweep of the live notch input of stream A, started before the
       first sample is played, bit-exact. The tone enters the table, its
       notch is seeded and engaged, and while the tone drifts at 5 MHz/s
       ``A_NOTCH_FREQ0`` must stay within 2 kHz of it and follow at least
       half its movement.
     - Notch tracking
   * - ``tone_appears_and_vanishes``
     - Three snapshot sweeps with ``AGE_MAX`` = 0: a steady tone, one that
       starts during the second sweep and one that stops during the first.
       Tables and the ``NEW_A`` and ``LOST_A`` bits after every sweep.
     - Table updates
   * - ``tone_on_spectral_line_excised``
     - A tone on the 31st line of the 127-chip code. A sweep finds it, a
       PCND job with ``EXCISE`` is bit-exact (report words 24 to 27
       included), an applied range covers the tone's bin, and the peak is
       the cell the model finds on the same samples without the tone.
     - COVER_R4, tone on a spectral line
   * - ``gap_mid_sweep_empties_table_and_restarts``
     - A tap sweep of stream A puts a tone in the table, and a missing
       sample falls 20,000 samples into the next sweep. The missing sample
       is a plain gap, so right after it the A entries must read as the
       model keeps them (valid, fields unchanged), with ``LOST_A`` clear
       and ``SWEEP_COUNT`` unchanged. The next sweep to
       count must end no earlier than a sweep that starts at the gap
       sample, and its ``SWEEP_INFO``, table and ``NEW_A`` and ``LOST_A``
       bits must equal the model's sweep from that sample, which differs
       from a sweep started one sample later. The test name predates the
       plain gap.
     - Gap rule of :doc:`icm`
   * - ``plain_gap_keeps_notch_engaged`` (``test_top_icm_restart``)
     - A tone of +6 dB at bin 125 on stream A, the notch engaged by the
       first sweep, and a missing sample 20,000 samples into the second.
       After the gap the table must equal the model's kept table, with
       ``NEW_A``, ``LOST_A`` and ``SWEEP_COUNT`` unchanged and notch 0
       within 2 kHz of the tone. The stream output is captured in the
       snapshot and read back through reader 1 in four windows of 8,192
       samples: before the seed, ending 6,000 samples before the gap,
       starting at the gap sample and starting 12,000 samples after it.
       Each ``RD1_SIG`` must equal the model's notch chain (the seed sample
       is the one within 12 samples of the interrupt whose chain gives the
       design's signature in the window before the gap). The tone in the
       snapshot codes of the last three windows must be at least 20 dB
       below the window before the seed.
     - Notch through a plain gap
   * - ``flush_only_on_changed_if`` (``test_top_icm_restart``)
     - After a sweep fills the A table, an ``A_IF_FREQ`` write of the held
       value, an ``A_CTRL`` write of the held value and an ``ENABLE``
       toggle must each give a gap (``A_GAP_COUNT``) and keep the table with
       no ``NEW_A`` or ``LOST_A``. A write of a new IF (300 kHz) must empty
       the table with ``LOST_A`` and the fields kept, and the stream output
       from 2,000 samples after the new run's first sample must equal the
       model's tap of that run without any notch (``RD1_SIG``).
     - Flush causes of a register write
   * - ``plain_gap_after_last_sample_lets_sweep_update``
       (``test_top_icm_restart``)
     - A missing sample 3,000 samples after the last sample of the first
       sweep, in its spectrum phase. The sweep must still end with the
       model's ``SWEEP_INFO`` and table, ``NEW_A`` and ``SWEEP`` without
       ``LOST_A``, and a ``SWEEP_COUNT`` of 1, after the gap sample reached
       the monitor.
     - Plain gap in a finishing sweep
   * - ``gap_on_b_leaves_a_alone`` (``test_top_icm_restart``)
     - Tones on both streams. A sweep of B from its first sample, then
       two sweeps of A after a ``CTRL`` write, with a missing B sample
       25,000 samples into the second. After the B gap both tables must be
       the model's (B kept, A as after its first sweep) with no ``LOST``
       bit. The second A sweep must end before a sweep restarted at the B
       gap could, and its table must equal the model's sweep from a start
       within 12 samples of the interrupt.
     - Plain gap on the other stream
   * - ``plain_gap_restarts_snapshot_sweep`` (``test_top_icm_gaps``)
     - Streams A and B carry the same tone (+6 dB, bin 125) and noise, and
       capture runs on B, so a gap on A leaves the snapshot session alone.
       A snapshot sweep with ``SNAP_STREAM`` = 0 fills the A table and
       engages notch 0. A second sweep of a window 4,096 samples later is
       started, and a missing A sample follows 4,000 samples after it.
       Right after the gap both tables, ``STATUS``, ``SWEEP_COUNT``,
       ``CTRL.ENABLE`` and ``SWEEP_INFO.BUSY`` must be as
       ``icm.SnapshotSweeps`` keeps them. The sweep must then count with
       the model's ``SWEEP_INFO``, table and status, and reader 1 must
       have delivered part of the window and then the whole window
       (``RD1_COUNT`` and ``RD1_SIG``). Capture is then armed on A, and an
       output window of 8,192 samples must equal the model's notch chain
       through the gap, with the tone 20 dB down.
     - Plain gap in a snapshot sweep
   * - ``flush_gap_restarts_snapshot_sweep`` (``test_top_icm_gaps``)
     - As above, with an ``A_IF_FREQ`` write of a new value (300 kHz) in
       place of the missing sample. The A table must then be empty with
       its fields kept and ``LOST_A`` set, and the repeated sweep must read
       the window again and refill the table with ``NEW_A``.
     - Flush gap in a snapshot sweep
   * - ``plain_gap_on_captured_stream_ends_snapshot_sweep``
       (``test_top_icm_gaps``)
     - As the first, with capture on A. The gap also restarts the capture
       session, so the repeated request finds its window gone
       (:doc:`snap`, Readers). The sweep must end with ``SNAP_ERR``,
       ``RD1_ERR`` and error code 3, ``ENABLE`` clear, no count and the
       table kept, and an output window from 2,000 samples after the gap
       must equal the model's notch chain.
     - Plain gap on the captured stream
   * - ``plain_gap_keeps_notch_at_4m``, ``plain_gap_keeps_notch_at_2m``
       (``test_top_icm_gaps``)
     - Stream A at 4.092 or 2.046 Msps with a tone at bin 125 of its rate,
       set 7 or 10 dB lower than at 20.46 Msps so that it stands as high
       above the decimated noise, and stream B at 20.46 Msps with a tone at
       bin 125 of that rate. A snapshot sweep of B for the A table seeds and
       engages notch 0 of A. The front-end model gives A's samples from the
       tick of B's first sample. A tap sweep of A is then started and
       capture armed on A. Output windows of 2,048 samples, one ending
       before a missing A sample and two from the gap-flagged sample on,
       must equal the model's notch chain, with the tone 20 dB down. After
       the gap the tables, ``STATUS``, ``SWEEP_COUNT``, ``BUSY``,
       ``A_GAP_COUNT`` and the tick of the capture restart must be the
       model's, and notch 0 within 1/4096 of the rate of the tone. The tap
       sweep restarted at the gap is not run to its end.
     - Notch through a plain gap at 4.092 and 2.046 Msps
   * - ``excision_far_carrier_and_rate``
     - A tone at +150 kHz and a job carrier of −3.2 kHz that moves at
       33 MHz/s, with the satellite on the same carrier. A sweep finds the
       tone, and a PCND job with ``EXCISE`` on the 127-chip code (N = 256,
       three passes) is bit-exact in its report (words 24 to 27 included)
       and grid dump. An applied range covers bin 19, which is
       (f_tone − f_carrier) × block duration with a block of 124.1 µs, and
       the peak is the cell the model finds without the tone. The rate is
       chosen so that the range of the model starts one bin lower than
       without the rate term and one bin higher than with a zero carrier,
       so a design that drops either term fails the report.
     - R4 of the review
   * - ``acceptance_tone_excision_ca`` (long)
     - Acceptance case 5 at full C/A length on the design: a sweep finds a
       tone of the noise power at 150 kHz beside PRN 3, and a two-pass PCND
       job with ``EXCISE`` (``HALF`` 12 bins, ``MAX`` 32) is bit-exact in its
       report and whole grid dump.
     - Acceptance case 5
   * - ``detection_time_at_largest_block`` (``test_top_icm_time``)
     - Back-to-back tap sweeps of stream A at K = 8192 and 20.46 Msps, with
       three bin-centred tones switched on at points placed on the model's
       sweep starts: just after sweep 1 begins, in the middle of sweep 2 and
       in the last two groups of sweep 3. Each tone must enter the table
       (``NEW_A``, taken from the interrupt line) after the sweep in which
       the model's sweep first finds it, within 2,400 cycles of the model's
       time, and its notch must report the entry's frequency. Onset to table
       and onset to notch must stay within the 52 ms of :doc:`icm`.
     - Detection time
   * - ``sweep_beside_job_keeps_pass_time`` (``test_top_icm_time``)
     - The same eight-pass C/A job (1 ms, 2048 points, 16 bins) without the
       monitor, beside back-to-back tap sweeps and beside snapshot sweeps of
       reader 1 restarted while the job runs. Each report is bit-exact, at
       least one sweep completes during each job, and ``PASS_MAX`` with the
       monitor sweeping is not above the run without it.
     - Pass time beside the monitor

Tracking and loop assist (``test_top_trk``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests play test-code signals from the tracking generator of the model
(``trksig``) on both streams, run the front-end model on the played port
samples, and start channels through the tracking window. The bench reads
every dump page over APB and, once the loop assist has answered a dump, the
channel's ``CARR_FREQ``, ``CODE_FREQ`` and ``FREQ_TICK``. It sleeps on
``irq`` in between, with the tracking unit's ``DUMP`` enable and its
summary bit in the control unit's ``IRQ_ENABLE`` set. After each wake it
clears ``DUMP`` before it reads ``DUMP_READY``, so a dump that closes
meanwhile raises ``irq`` again, and it reads the words 350 cycles after
the dump. Python therefore runs a few times per dump rather than every 40
cycles. From these the
model chain is rebuilt: the tracking model runs the stream with the words
in force from each ``FREQ_TICK``, and the loop-assist model, fed the
design's dumps in order, must send exactly the words that were read back.
Loop coefficients come from ``trkloop`` for loop bandwidths given as
B × T, so a 127-chip dump of a few tens of microseconds behaves like a 1 ms
dump of C/A.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``closed_loops_bit_exact``
     - Four channels, two per stream at 20.46 Msps, start 80 to 150 Hz off
       the signal's carrier with the loops closed. About 370 dumps and 370
       loop words equal the model chain, every channel ends in phase lock
       with its carrier within 150 Hz of the signal's, and no dump is
       overwritten.
     - pull-in and lock
   * - ``epochs_on_both_streams``
     - The time base raises an epoch every 400 ticks. Two channels on
       stream A (20.46 Msps) and two on stream B (4.092 Msps with seed 1,
       2.046 Msps with seed 2) run under ``OVERRIDE`` while firmware moves
       their words at random samples. After every epoch the latches of all
       four channels equal the model's integral of the words at
       ``EPOCH_LAST``, which is 9 modulo 10.
     - R3
   * - ``override_and_release``
     - A locked channel is put under ``OVERRIDE`` for 200 dumps, firmware
       moves its carrier word by 40 Hz, and the override is released. No loop
       word reaches the channel under override, at most one dump per change
       is stale, the dumps and words equal the model chain through both
       generation changes, and the first update after the release differs
       from the firmware's word by no more than one dump's filter terms.
     - R11
   * - ``handoff_from_outer_bin``
     - A PCND job (eight passes, 16 rotations) finds the 127-chip code in
       rotation −7 with a carrier rate word of exactly −2^16. Twelve
       channels and the target channel track a 255-chip code, so their
       dumps close together; the target is stopped right after its dump
       closed and handed off. The loaded words equal the hand-off model, the
       start follows the command by 1,005 ticks (a code period is 2,540),
       the loaded phase is within half a sample of the reported phase
       carried forward at the signal's code rate, the queued dump is dropped
       as stale, and the new run is bit-exact.
     - R1, R11
   * - ``lock_loss_and_bit_sync``
     - One channel loses phase lock and C/N0 lock when its signal is cut
       (events and interrupt status). The other carries data whose sign
       changes fall at the starts of dumps 25, 31, 37, 45 and 65, which the
       channel numbers as epochs 6, 12, 18, 6 and 6 (modulo 20), so that
       with ``BS_MIN`` = 2 the histogram ties at dump 45 and decides on
       epoch 6 at dump 65. The decision, ``BS_MS`` and the tracking
       channel's bit edge follow the model, and both channels are
       bit-exact.
     - loss of lock, bit sync
   * - ``latches_stay_valid_until_read``
     - Three channels on both streams (20.46 and 4.092 Msps) latch at eight
       epochs 3,000 ticks apart, and firmware reads the latches a third of a
       period after each epoch. ``LATCH_VALID`` shows every running channel
       then, and a channel's bit clears exactly when its ``LATCH_CARR`` is
       read. Channel 19 is read only at every other epoch, so the next latch
       sets its bit again. Channel 11 is stopped with its latch unread. Its
       bit survives the stop and is cleared at the end of the next epoch,
       which it does not latch. Every latch read equals the model's
       integral of the words.
     - ``LATCH_VALID``
   * - ``epochs_with_stream_b_disabled``
     - Stream A at 20.46 Msps with one channel under ``OVERRIDE``, stream B
       with ``B_CTRL.ENABLE`` clear, epochs every 300 ticks. Each epoch
       raises ``EPOCH_COUNT`` by one, moves ``EPOCH_LAST`` by 300 ticks
       and sets the ``EPOCH`` status, only the channel on stream A shows in
       ``LATCH_VALID``, and its latches equal the model's
     - Time base with one stream
   * - ``epochs_with_stream_b_without_samples``
     - The same with stream B enabled and ``fe_b_valid`` held low
     - Time base with one stream
   * - ``queue_overflow_under_hold``
     - One channel with closed loops. ``HOLD`` is set with the queue empty,
       40 dumps arrive, and ``HOLD`` is cleared, so the last 8 are dropped.
       While the engine drains the queue the bench polls the words every
       15 cycles or so, so it sees every update. ``DROP_COUNT`` and the
       ``DROP`` status equal the queue model. The data change sign at the
       starts of dumps 25, 45, 65 (dropped) and 85, all on epoch 6, and at
       dump 70, the lost-marked dump on epoch 11, which must not count.
       With ``BS_MIN`` = 3 the model decides on epoch 6 at dump 85 and the
       design must agree. Every dump and loop word equals the model chain.
     - lost dumps, ``HOLD``, bit-sync epoch from the dump
   * - ``handoff_into_each_mode``
     - A short PCND job on a 127-chip code at 2.046 Msps, then hand-offs of
       its peak into seven channels: ``GEN_MODE`` 0, 1 and 3, and mode 2
       with ``L2C_SEL`` 1, 0, 2 and 3. Every one is taken with the model's
       words and starts, except mode 2 with both codes (``L2C_SEL`` 0). That
       one ends with ``RESULT`` = ``MODE`` and ``HO_ERR``, and the channel
       stays ``IDLE`` with its words and generation and its ``REFUSED``
       status set. The hand-offs after it are taken as before.
     - hand-off modes
   * - ``cn0_in_db_hz_and_clock`` (module ``test_top_trk_cn0``)
     - One channel tracks the 255-chip code at 20.46 Msps in epochs of 17
       chips with ``DUMP_MS`` = 20, so every dump carries an MS field of 20
       and CN0 takes it as 20 ms. The signal's C/N0 gives each dump the SNR
       of a 20 ms dump at 50 dB-Hz, and its carrier is 2 to 3 kHz off so
       that the 4-bit quantization error does not stand still. The model
       chain is run before the simulation to predict the four windows of 32
       dumps. ``CN_CFG`` must read ``0x1E002100`` after reset. For the later
       windows it is set half a dB around the predicted CN0, so that
       ``CLOCK`` is set at the reset thresholds, held between ``CN_OFF``
       and ``CN_ON``, cleared with the channel's ``CNLOSS_EVT`` bit and the
       ``CN_LOSS`` status, and set again. Each window's CN0 and ``CLOCK``,
       read after the next window's first dump, equal the model fed the
       design's dumps, and every dump and loop word equals the model chain.
       No window may read 65,535, and the mean of the windows that begin
       after phase lock must be within 1 dB of the C/N0 at the correlators
       of a 20-window run of the model chain on the same signal. Three
       windows scatter by about half a dB, so this last check can miss for
       other seeds, and the limit itself is measured by ``make stats-cn0``.
     - C/N0 in dB-Hz, ``CLOCK``

Acceptance case 6 runs at full C/A length under Verilator by hand
(``make acceptance-trk``). An L1 C/A signal at 45 dB-Hz with a 20 Hz/s
drift is played at 2.046 Msps. A 4-pass PCND job over 16 rotations finds
it in rotation +6, and a 10-pass refine job on that rotation with three
sub-offsets a third of a bin apart narrows the carrier. The hand-off
starts channel 0 on the refine job's peak, and 1 ms dumps follow until
the channel has phase lock and bit sync and 70 ms more have passed, or for
at most 600 ms. The test checks the hand-off words and the R1 limits, the
model chain through the loops, phase lock, the C/N0 estimate within 2 dB,
``PLOCK``, ``CLOCK`` and CN0 of the final ``CH_STATUS`` against the model
(read just after the last dump's loop word), the bit-sync decision against the data and that the aligned dumps begin on
data bit edges. It reports the time of each decision.

The refine job is there because the FLL cannot pull in a cold-search bin.
Its angle is folded into a half turn, so at 1 ms it sees at most ±250 Hz,
while a bin of the cold search is 1 kHz wide. From the cold job's peak
alone (370 Hz off in the run before the refine job was added) the loops
settle 500 Hz off the signal. That is half a cycle per dump, which the
Costas discriminator and the folded FLL cannot tell from data bits. The
lock detector then declares phase lock on the wrong frequency, the prompt
loses 3.9 dB to the frequency error, and the data signs alternate every
dump, so bit sync never decides. The refine job leaves at most 167 Hz.

Tick wrap (``test_top_tick_wrap``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tick wraps after 2^48 sample periods (159 days), which no other test
reaches. Right after reset the bench deposits the front end's core-side
tick counter (``u_fe.u_tick.tick_next_q`` and its modulo-10 phase
``tick_next_phase_q``) with cocotb's ``Deposit``, 41,000 ticks (2 ms) below
2^48. This is a backdoor of the bench only: the block has no register or
switch for it, and the coverage build makes these two registers public
besides the testbench. From there the test runs like the tracking tests
(``top_trk.py``), whose helpers order ticks with the model's
``tickorder``, with both streams at 20.46 Msps, all loops under
``OVERRIDE`` and every expected value from the model
(:doc:`interface`, Tick order):

* the snapshot captures stream A in one session across the wrap, and a
  PCND job (127-chip code at 4.092 Mcps, 256 points, four rotations, two
  passes, dump on) pushed before capture reaches its start replays a window
  from 700 ticks below 2^48 over the wrap; report and dump equal the model,
* channel 2 (stream A, 255-chip code) starts 2 ms before the wrap and
  tracks across it,
* 2,000 ticks before the wrap, channel 5 (stream B) gets a stop for 500
  ticks after it and channel 9 (stream B) a start for 700 ticks after it;
  300 ticks before the wrap channel 5 still runs and channel 9 has not
  started, and afterwards each changed state at its tick,
* the time base, armed for 3,003 ticks below 2^48 with a period of 400
  ticks, gives epochs on both sides of the wrap; their ticks equal the
  model's grid (9 modulo 10, the step across the wrap 406 ticks), and every
  latch of the three channels equals the model's integral,
* the job's peak is handed off into channel 20 after the wrap. The report's
  reference tick lies before the wrap and the start tick after it; the
  loaded words equal the model of the hand-off arithmetic,
* every dump of the four runs read back equals the model, channel 5's up
  to its stop with the generation its stop command moved.

The module is registered as the group ``tick-wrap`` (``make
test-top-tick-wrap``, and the coverage run). The snapshot bench's
``windows_across_the_tick_wrap`` checks the readers alone across the wrap
(:doc:`snap`), and ``dv/model/tests/test_tickorder.py`` checks that a
tracking run, a closed loop and the snapshot window start of the model give
across the wrap what they give away from it. The runs below were made on a
machine shared with other simulations, seed 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-tick-wrap`` on the RTL before the tick order (the
       ``rtl/`` of commit ``0c51d74``, with this bench, model and checkers)
     - Fails as it must. 300 ticks before the wrap ``RUNNING`` reads
       ``0x4``: channel 5 has already stopped, its stop tick 500 after the
       wrap taken as passed, and channel 9 does not run, its start tick 700
       after the wrap taken as passed while its seek still ran, so the start
       was missed. With those two checks taken out of a scratch copy, the
       epochs after the wrap run away (``EPOCH_COUNT`` went from 8 to 31
       between two polls, and ``mgn_lpa_chk`` flagged the epoch ticks 8,603,
       9,003 and 9,403 as not 9 modulo 10). With the epoch checks also out,
       the job ends with status ``LAPPED``: its reader took the words after
       the wrap as older than the oldest held tick.
   * - ``make test-snap-seed1 TESTCASES=windows_across_the_tick_wrap`` on
       the RTL before
     - Fails: the window requested ahead of capture stalls after 33 of its
       600 samples at the word that straddles the wrap (issue tick
       2^48 − 7, taken as after ``LAST_TICK``).
   * - ``make test-top-tick-wrap``
     - Passes in 62 s of wall time for 2.4 ms of simulated time. The first
       sample is 40,928 ticks below 2^48. The job from 700 ticks below the
       wrap gives a report (reference tick 2^48 − 65) and 1,024 dump words
       equal to the model. 15 epochs from 2^48 − 2,997 to 2,609 and their
       29 latches, 83, 110, 33 and 7 dumps of channels 2, 5, 9 and 20, and
       the hand-off words with the start at tick 2,939 equal the model.
   * - The same module under Verilator with every bound checker
       (``coverage.py --modules test_top_tick_wrap``, its own build)
     - Passes, with the same figures (first sample 40,927 ticks below
       2^48), in 25 s of simulation after a build of 2.7 minutes in all.
   * - ``make test-snap``, ``test-fe``, ``test-trk``, ``test-lpa``,
       ``test-ctl`` and ``test-top-trk``
     - All pass: snapshot 10 of 10 on seeds 1 and 2, front end 16 of 16
       on seeds 1 and 2, tracking 13 of 13, loop assist 10 of 10, control 18
       of 18 on seeds 1 and 2, and the nine tracking top-level tests with
       the figures of the earlier runs, in 298 s of wall time.
   * - ``make model-test``
     - All 407 tests pass, the eight of ``test_tickorder.py`` among them.

BOC tracking (``test_top_boc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests use the tracking bench above with BOC(1,1) memory codes of 255
random chips, loaded through ``MEM_ADDR`` and ``MEM_DATA``, at 0.2 chips
a sample on 20.46 Msps, so a dump is 1,275 samples. ``SPACING.V`` is
half a chip. After every few hundred ticks the bench reads ``JUMP_TICK``,
and a new value, with the side that ``SPM_STATUS.DIR`` shows, becomes a
jump request of the model channel. The model chain then rebuilds every
dump with the design's words and jump ticks, and the loop-assist model,
fed the design's dumps, must give the same loop words, the same jump
requests and the same ``SPM_STATUS``. The jump must begin within the
latency the documents add up to: 24 cycles to the queue, 3 to the engine,
31 to the request and 4 to the sample, so at most 22 ticks after the
window's last sample.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``side_peak_start_corrected``
     - A channel started half a chip off at 62 dB-Hz with a window of 4
       dumps and ``MARGIN`` 64 gets exactly one jump, toward the side
       that holds the main peak, and ends there. Dumps, loop words,
       the jump's first sample and ``SPM_STATUS`` equal the model chain.
     - B2
   * - ``main_peak_no_jump``
     - A channel on the main peak for 20 windows of 16 dumps at 51 dB-Hz
       and ``MARGIN`` 64. A window then holds the signal energy of 400 ms
       at 25 dB-Hz, the recommended window of 100 dumps of 4 ms. No event,
       no jump, and the monitor model, fed the same dumps, raises none
       either.
     - B2
   * - ``jump_then_override``
     - Firmware sets ``OVERRIDE`` as soon as it sees ``SIDE_PEAK``. The
       jump still slews one half-period, ``CODE_FREQ`` does not move
       afterwards, and the dumps equal the model's.
     - B3
   * - ``jump_with_full_queue``
     - ``HOLD`` keeps a side-peak start's dumps in the queue until it is
       full. After the release the jumps the design makes, the dumps and
       the event count equal the model chain fed the same dumps in queue
       order, and the channel must end on the main peak.
     - B3
   * - ``jump_dump_dropped``
     - A channel one chip off with a window of one dump and two channels
       without the monitor, whose dumps close a third and two thirds of a
       period later. ``HOLD`` keeps 31 dumps, a pulse of ``HOLD`` lets the
       engine take the first (the window that asks for the jump), the
       other channels fill the queue, and the dump that holds the jump is
       the 33rd and is dropped. After the release the channel's next dump
       must carry the ``JUMP`` flag and the lost mark and end the wait, and
       the dump after it must close the window that asks for the second
       jump. Every dump, both jumps, the last loop words, ``QUEUE``,
       ``DROP_COUNT``, the ``DROP`` status and ``SPM_STATUS`` equal the
       model's queue and loop assist fed the dumps in arrival order.
     - B3
   * - ``stop_cancels_pending_jump``
     - On a 2.046 Msps channel without a subcarrier, a jump to an
       ``IDLE`` channel is refused with reason ``JUMP``, a jump followed at
       once by a stop never begins (``JUMP_TICK`` keeps its value), the
       restarted run equals the model without a jump, and a second jump
       during a jump is refused.
     - cancel rules
   * - ``symbol_dumps_4_and_10_ms``
     - Two channels whose 255-chip code periods last 4 and 10 ms, with
       ``EPOCH_MS`` 4 and 10 and ``CN_LOG2W`` 2. Every dump is one epoch
       with the aligned flag and equals the model, ``BITSYNC`` is set
       with ``BS_MS`` 0 and the design's CN0 equals the model's. The mean
       of each channel's windows of 4 dumps must lie within three
       standard deviations (2.73 dB over the root of the window count)
       of the C/N0 at the correlators plus the window's bias of
       +2.01 dB, both from the loop-assist document (C/N0). The C/N0 at
       the correlators comes from twelve model runs of 0.35 s of the
       same signals with fresh noise, as the power of each run's mean
       prompt over the prompt's complex spread (the channels run open
       loop on exact words), and the model's windows of 32 dumps
       on those runs must be within 1 dB of it, the limit that document
       gives. The distance of the mean from 45 dB-Hz, which the first
       form of the test held to 2 dB, is logged only.
     - symbol-length dumps

The stop test must place the stop between the jump's request and the
sample the jump would begin at, 30 cycles apart at 2.046 Msps. It first
writes four one-chip jumps at different phases of the sample period and
bounds, from their ``JUMP_TICK`` values, the latency from the player's
cycle of a tick to the cycle the channel takes that sample. It then
writes the jump and the stop inside one gap between samples and fails if
the bound is too loose for that. The first version wrote both commands at
an arbitrary cycle, and in its only run ``JUMP_TICK`` moved to the sample
taken about when the stop was written, which tells a race from a fault
in neither direction.

These tests ran in the simulator, one at a time with ``make test-top-boc
TESTCASES=<test>`` and seed 1, on the RTL of the tracking and
loop-assist changes before the monitor's wait (commit ``65406ea`` has the
same RTL). The results after the wait are given further down.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``side_peak_start_corrected``
     - Passes (33 s). 27 dumps and 27 loop words equal the model chain,
       one jump toward VL, ``SPM_STATUS`` 0x101.
   * - ``main_peak_no_jump``
     - Passes (382 s). 320 dumps without an event in the design or the
       model.
   * - ``jump_then_override``
     - Passes (25 s). 20 dumps equal the model, one jump toward VL,
       ``CODE_FREQ`` unchanged after the override.
   * - ``jump_with_full_queue``
     - Fails on its last check, as expected from the loop-assist document.
       With zero loop gains and ``JUMP_TICK`` read every 40 ticks, every
       dump, every jump and ``SPM_STATUS`` equal the model chain. The 39
       dumps held under ``HOLD`` (32 kept) gave eight windows after the
       release, each asked for a jump toward VL, and the design made all
       eight, 165 ticks apart. Three later windows then jumped back toward
       VE (``SPM_STATUS`` 0x00B, 11 events), and the channel did not end on
       the main peak. Earlier runs failed on the bench: read every 400
       ticks it missed jumps, and with the loops closed the drain's loop
       words came faster than it could read them back.
   * - ``stop_cancels_pending_jump``
     - Passes (with the latency bound). The latency came to 35 to 47
       cycles, the stop was written 9 cycles before the next sample could
       be taken, ``JUMP_TICK`` kept its value, the 6 dumps after the
       restart equal the model, and ``REFUSE`` read 0x206 (two refusals,
       reason ``JUMP``). The first version failed on the race above.
   * - ``symbol_dumps_4_and_10_ms``
     - Fails on the 4 ms channel's C/N0. The first run, with 100 ms of
       signal, stopped at its watchdog. The last one, 55 ms of signal and
       both channels checked before the range, took about 18 minutes. All
       12 dumps of the 4 ms channel and all 4 of the 10 ms
       channel equal the model, each with one epoch and the aligned flag,
       ``BITSYNC`` is set with ``BS_MS`` 0 on both, and the design's CN0
       equals the model's. The 10 ms channel's window read 44.55 dB-Hz for
       a 45 dB-Hz signal. The 4 ms channel's three 4-dump windows read
       41.6, 42.4 and 39.2 dB-Hz, a mean 3.9 dB low. The accuracy that the
       loop-assist document gives is for windows of 32 dumps or more, and
       the test's 2 dB with 4-dump windows has no figure behind it. The
       same kind of channel on the model alone, with 12 windows of 4 dumps
       from the model's port samples and front end, read a mean of
       47.1 dB-Hz with windows from 42.8 to 54.4 dB-Hz, so the low windows
       of the bench are not explained yet. The design and the model agree
       on them.

Memory codes and BOC (``test_top_memcode``, ``test_top_memcode_trk``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests load seeded random memory codes (``CodeSet`` in
``top_memcode``) through ``MEM_ADDR`` and ``MEM_DATA``, one ``MEM_ADDR`` write
per run of words, and play signals with the matching BOC subcarrier from
``gen`` or ``trksig``. Every job compares all report words and the whole
grid dump with the model given the same memory image, and every tracking
test compares each dump the bench reads. When a job's report differs, the
test also runs the model without the subcarrier and with the other
phasing and says which of them the report equals, which tells a missing
subcarrier from a wrong one.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``boc11_memory_code_4m``
     - BOC(1,1) on a 1,023-chip memory code at 4.092 Msps, one
       unsegmented 4,096-point PCND pass over two bins, captured after a
       20.46 Msps capture of stream B gives the decimators' tick. Report
       and 8,192 dump words bit-exact, a valid peak.
     - Memory code, sine subcarrier, decimated stream
   * - ``cosine_boc_memory_code``
     - Cosine BOC(1,1) on a 255-chip memory code at 20.46 Msps, 1,024
       points, two passes, three bins, bit-exact
     - Cosine phasing
   * - ``e1_like_segmented_stream_a``, ``e1_like_segmented_stream_b``
     - A 4,092-chip BOC(1,1) memory code at 4.092 Msps in one segmented
       pass (S = 32 segments of 512 points, four points per chip), one
       bin and the row that holds the signal, on each stream. Report and
       dump bit-exact, a valid peak in the row.
     - Segmented memory codes, stream B
   * - ``memory_push_refusals``
     - Push codes 21 to 24 at each limit and one step past it (``CHIP_RATE``
       2^28, the last memory word for a code and for a 2,048-bit overlay,
       ``OVL_MLEN`` 0, 1 and 2,049, ``OVL_MEM`` outside mode 3,
       ``BOC_K`` × ``CHIP_RATE`` 2^27 + 2^16 at K = 2 and 15), a BOC(1,1)
       job at 4.092 Msps with ``CHIP_RATE`` 2^26 + 5 (a positive code
       Doppler), mode 3 with zero register lengths, and the order of 21
       before 24, against ``firmware.refusal``
     - Refusals 21 to 24
   * - ``boc11_closed_loops``
     - BOC(1,1) memory codes of 97 and 161 chips on both streams with the
       loops closed (E and L 1/8 chip out, VE and VL half a chip). Every
       dump and loop word equals the model chain, and the prompt stands
       1.5 times above VE and VL.
     - BOC taps, loops
   * - ``memory_overlays_across_the_wrap``
     - Pilots with the pilot wipe on and the loops out: a 25-bit memory
       overlay on a 97-chip code with ``EPOCH_MS`` 4 and ``DUMP_MS`` 5, and
       an 1,800-bit overlay on a 33-chip code started at period 1,790, so
       it wraps ten periods in. Dumps bit-exact, the prompt keeps one sign
       through both wraps.
     - Memory overlays, 11-bit periods
   * - ``memory_access_while_generators_read``
     - Two memory-mode channels and a memory-code job run while APB
       writes 64 free words and reads them back and reads 32 code words.
       Read-back equal, job and dumps bit-exact (so the writes changed
       nothing else), ``MEM_DATA`` answered within 13 cycles (12 wait
       states), ``MEM_WAIT`` within its bounds after the loads and starts
       and again at the end.
     - APB port beside generators
   * - ``all_channels_in_memory_mode``
     - All 24 channels in memory mode started on one tick, with a
       memory-code job and 128 APB loads. ``MEM_WAIT`` is read after the
       loads and starts, cleared, and read again at the end. Both readings
       must be at most 24, 72, 72 and 11 cycles (acquisition, lane channel
       reads, seek fetches, APB), the last must show lane reads, and every
       dump and the job are bit-exact.
     - Arbiter bounds (B4)
   * - ``memory_starts_missed_while_seeking``
     - 18 memory-code channels with 25-bit memory overlays are programmed
       and started one after another for one tick 800 ticks ahead. After
       that tick every channel is either running or ``IDLE`` with
       ``MISSED``, and at least one has missed. The missed ones are
       started again 1,500 ticks ahead, and every channel's dumps equal
       the model.
     - Missed start during a memory seek
   * - ``channel_start_refusals``
     - Channel starts at each ``MEM_RANGE``, ``MEM_OVL`` and ``BOC_RATE``
       limit and one step past it (``BOC_K`` × ``CODE_FREQ`` 2^31 + 2^20
       at K = 2 and 15), and a BOC(1,1) start at ``CODE_FREQ`` 2^30 + 5.
       A refused start sets ``REFUSED``, its reason and count and stays
       ``IDLE``; an accepted one leaves ``IDLE`` and is stopped.
     - Channel refusals

The memory-code tests ran in the simulator on the code memory, push check
and wipe RTL that is now on main (commit ``65406ea`` has the same RTL of
those units), each with ``make test-top-memcode TESTCASES=<test>``. ``boc11_memory_code_4m``
(36 s), ``cosine_boc_memory_code`` (17 s) and ``memory_push_refusals``
passed. Before the wipe subcarrier arrived, both unsegmented jobs differed
from the model, and their reports equalled the model without a subcarrier,
which showed that the memory chips were already read in the right order.
``e1_like_segmented_stream_a`` and ``e1_like_segmented_stream_b`` passed
too (about 140 s each, most of it the 4 ms of capture): report and 512
dump words bit-exact, peak at window index 146 of the kept row.

After the BOC rate limits moved to 2^27 + 2^16 and 2^31 + 2^20, both
memory-code modules ran again under Verilator with every bound checker
(``make coverage-top-run-test_top_memcode`` and ``make
coverage-top-run-test_top_memcode_trk``, seed 1). All ten tests passed,
among them ``memory_push_refusals`` and ``channel_start_refusals`` with
their cases at the new limits. The simulator runs were not repeated.

The tracking tests ran at commit ``26f3636`` under Verilator with every
bound checker (``coverage.py --modules test_top_memcode_trk``, as a worker
of ``make coverage-top`` runs it) and in the simulator with ``make
test-top-memcode-trk``, seed 1, and again under Verilator at commit ``6a14346``, which adds a wipe
checker property and changes no RTL.
As they were written, ``boc11_closed_loops`` and ``channel_start_refusals``
pass and the other three fail with 139, 122 and 305 mismatching dumps
whose generation is 2 in the design and 1 in the model. The tests were
wrong. They write ``OVERRIDE`` before the start, and that change bumps
the channel's generation (Loop-assist registers, ``OVERRIDE``), so the
start brings it to 2 (Tracking channels, Channel states). The tests now
give the model generation 2, as ``test_top_boc`` does. Nothing else
differed, since with the fix every dump equals the model. The APB check
of the two memory traffic tests also allowed only 11 wait states on
``MEM_DATA``, while the code generator registers give 13 cycles from the
request, which the check took as 12 wait states. It allowed 12 until the
load test (``test_top_memcode_load``) saw 15. The control document's
register access table charges d + 2 wait states for a unit answer after d
cycles, so 13 cycles allow 15, and the check now allows 15.

With both fixes all five tests pass in all three runs, with the same
figures.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Outcome
   * - ``boc11_closed_loops``
     - Passes. 134 dumps and 134 loop words equal the model.
   * - ``memory_overlays_across_the_wrap``
     - Passes. 16 and 123 dumps equal the model across both wraps.
   * - ``memory_access_while_generators_read``
     - Passes. ``MEM_WAIT`` after the loads and starts 0, 0, 2 and 2
       cycles, at the end 4, 3, 0 and 3. The longest ``MEM_DATA`` answer
       took 7 wait states.
   * - ``all_channels_in_memory_mode``
     - Passes. ``MEM_WAIT`` after the loads and starts 0, 0, 2 and 2
       cycles, at the end 4, 5, 0 and 3, against bounds of 24, 72, 72 and
       11. The longest ``MEM_DATA`` answer took 7 wait states.
   * - ``channel_start_refusals``
     - Passes. Seven refusals and four starts as the model gives them
       (five starts since the BOC(1,1) start at ``CODE_FREQ`` 2^30 + 5
       was added).
   * - Whole module
     - 85 to 95 s of simulation under Verilator (1.6 minutes of wall time
       on a shared machine after a 1.8-minute build), 197 s in the
       simulator.

Note that these waits are far below the bounds. The channels step 0.2 to
0.24 chips per sample, so each one asks for a code word only every few
hundred cycles, and the 24 seeks ran on an idle memory. The test shows the
bounds at this load only, and the bound checkers assert them at every
access of every run.

Code memory under load and refused hand-offs (``test_top_memcode_load``, ``test_top_handoff_refusals``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_top_memcode_load`` makes the code memory's requesters collide on
purpose. All 24 channels track one 97-chip memory code (32 × 3 + 1) with a
65-bit memory overlay, with the same code word (0.97 chip steps a sample)
and the same start words and tick. Every channel therefore leaves a word
on the same sample, the three channels of a lane raise their reads in
three consecutive cycles, and at the code wrap each channel raises two
reads one sample apart (it enters the one-chip last word and then word 0).
Every lane then holds six reads at once, which is the most that three
running channels can queue. The bench writes the start words once and the
24 ``START`` commands back to back, so the lanes' seek engines also run
together.

The slot-2 channels (one per lane) are held under ``OVERRIDE`` and are
stopped and restarted together nine times. The restart words put them
back in lockstep with the others. Each restart falls on a code wrap at
which the overlay also enters a new word (overlay periods 0, 32 and 64),
so the lane's two running channels raise two code reads each and, once
those are back, an overlay read each. A seek fetch raised at the start of
that burst waits for all six, which is the pattern that makes it wait
longest. The restarts sweep the ``START`` commands from 120 cycles before
the wrap to 40 cycles after it in steps of 20 cycles, because the bench
knows the wrap only to within the front end's latency. The other 16 channels run their carrier loops with
the code loop gains at zero, so their code words stay exact and they keep
in lockstep too. Two memory-code jobs run beside them, each on a 97-chip
code with 42 periods in a 4,096-point code block (0.995 chip steps a
point), so the acquisition generator reads every 32 points and twice in a
row at each of its 42 wraps. A bench task reads the 11 code words back to
back through ``MEM_DATA`` and loads eight free words, over and over, from
the channel start to the last restart. ``MEM_WAIT`` is read and cleared
after the 24 starts, after a steady stretch with the first job, after each
restart and at the end.

``test_top_handoff_refusals`` takes a report of a PCND job on stream A at
20.46 Msps and hands its peak off into channels whose page fails the start
checks of the tracking document (Start checks and refusals). The model
(``trk.refusal`` on the hand-off's code word from ``lpa.handoff``) gives
the expected reason of the memory and subcarrier checks, and the tracking
document gives reasons 1 and 2.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``every_requester_at_once``
     - All 24 channels, nine restarts, two jobs and the ``MEM_DATA``
       task as above. Every dump of every run and every loop word equal
       the model chain (restarted runs are told apart by generation and
       tick), both job reports and grid dumps equal the model, every word
       read back is the word loaded, every ``MEM_WAIT`` reading is within
       24, 72, 72 and 11 cycles and every field is nonzero somewhere, and
       every ``MEM_DATA`` answer takes at most 15 wait states (the unit
       answers within 13 cycles of the register bus request, and the APB
       side adds two to every unit answer, as the control unit document
       gives under Register access). A read of the code generator's
       ``STATUS`` must take 3 wait states, which anchors that sum.
     - Arbiter bounds at full load (B4), 32q + 1 codes in channels and a
       job
   * - ``handoffs_refused_by_memory_and_subcarrier``
     - Eight refused hand-offs. A channel in mode 2 with both L2C codes
       and a memory overlay ends with ``RESULT`` ``MODE`` and reason 2
       (``BOTH_CODES``), which comes ahead of the memory checks. The others
       are ``MEM_RANGE`` one word past word 8,191,
       ``MEM_RANGE`` ahead of ``BOC_RATE``, ``MEM_OVL`` outside mode 3,
       ``OVL_MLEN`` 0 and 2,049, a 2,048-bit overlay one word past word
       8,191, and ``BOC_RATE`` at ``BOC_K`` 15 with a ``CODE_FREQ`` register
       at the start limit, floor((2^31 + 2^20) / 15), which a firmware
       start would pass. Each ends with ``RESULT``
       ``CH_CONFIG`` for the right channel, ``HO_ERR`` without
       ``HO_DONE``, hand-off words equal to the model, and past the start
       tick the channel is ``IDLE``, not running, without a dump, with its
       generation and frequency words, ``REFUSED`` in its status and the
       unit's interrupt status, the model's ``REFUSE`` reason and one more
       refusal count. The next hand-off, into the channel refused last with
       its code in the memory's top four words, a 25-bit memory overlay and
       ``BOC_K`` 9 (a firmware start with its ``CODE_FREQ`` register one
       step past the limit, floor((2^31 + 2^20) / 9) + 1, would be
       refused), is taken and leaves ``REFUSE`` as it was.
       One more hand-off into it while it runs ends with ``BUSY_CH`` and
       reason 1, keeps the channel running with its generation, and every
       dump of the run equals the model.
     - Hand-off refusals 1 to 5, ``RESULT`` 2, 7 and 8

Both modules ran under Verilator with every bound checker, as workers of
``make coverage-top`` (``make coverage-top-run-<module>``), seed 1, and
passed with the figures below. They also passed in the simulator with
``make test-top-memcode-load`` (55 s of CPU time) and ``make
test-top-handoff-refusals`` (30 s), with the same ``MEM_WAIT`` and
``MEM_DATA`` figures.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Outcome
   * - ``every_requester_at_once``
     - Passes. 304 dumps and 304 loop words of the 16 looped channels, 104
       dumps of the ten runs of the restarted channels, both jobs and
       1,024 loaded words equal. Highest ``MEM_WAIT`` 21, 53, 54 and 11
       cycles (acquisition, lane channel reads, seek fetches, APB) against
       bounds of 24, 72, 72 and 11. The longest of 4,978 ``MEM_DATA``
       answers took 15 wait states. The first job read during the steady
       stretch and the second during the fifth restart. 2.2 ms of
       simulation in 30 s of CPU time.
   * - ``handoffs_refused_by_memory_and_subcarrier``
     - Passes. Eight refusals with reasons 2, 3, 3, 4, 4, 4, 4 and 5, the
       taken hand-off, the ``BUSY`` refusal and five dumps equal. 1.66 ms
       of simulation in 17 s of CPU time.

With its ``CODE_FREQ`` registers moved to the new start limit,
``handoffs_refused_by_memory_and_subcarrier`` ran again under Verilator
with every bound checker (``make
coverage-top-run-test_top_handoff_refusals``, seed 1) and passed with the
same eight reasons. The simulator run was not repeated.

The APB field reaches its bound. The other fields stay below theirs for
reasons that follow from the arbiter. Their bounds assume that every one
of the ten requesters asks in every cycle, but the acquisition generator
has a read out only around its word changes and the APB port is idle in
the setup cycle of each access, so in the collisions a lane is granted
about every nine cycles instead of ten (53 cycles for the sixth read of a
lane). The acquisition's 21 cycles
are one short of the 22 that the code generator document derives for a
read behind another of its own, and the bound of 24 keeps two cycles
more. The lane channel bound counts six reads ahead of a read, but three
running channels queue six code reads in all, five ahead of the last one,
and a seek fetch can only be ahead of them when one of the three channels
is seeking and raises no reads. About 57 cycles is the most a channel read
can wait here (six grants ten cycles apart and the data, less the five
cycles between the first read and the last), and 53 were seen. A seek
fetch waits for six reads, at most about 62 cycles at ten cycles a grant,
and 54 were seen at three of the nine offsets (between 120 and 20 cycles
before the wrap). Restarts at plain code wraps, where the running channels raise
no overlay reads, gave at most 38 cycles in an earlier form of the test.

BOC tracking and the side-peak monitor (``test_top_boc``, ``test_top_boc_long``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests track BOC(1,1) memory codes through the top with the
side-peak monitor on, and compare every dump, loop word, jump and
``SPM_STATUS`` with the model chain. The monitor waits for its own jump
(Loop assist, Side-peak monitor, Window), so the model ignores the dumps of
the request's generation until one carries the ``JUMP`` flag. Two tests
need more than the 900,000 core cycles a coverage module may take and run
by hand under Verilator with every bound checker in
``test_top_boc_long`` (``make test-top-boc-long``): ``main_peak_no_jump``
and ``symbol_dumps_4_and_10_ms``.

The loop-assist bench stands in for ``mgn_trk`` after each jump request.
The first dump of the channel sent after the request pulse carries the
``JUMP`` flag, unless the request was dropped for its generation, and
dumps sent before the pulse (a burst) do not. ``side_peak_wins`` runs 54
rounds so that each winning channel still closes six windows, and
``side_peak_margin_limit`` and ``side_peak_window_restarts`` send the
jump's own dump after each request. ``side_peak_waits_for_jump`` checks
the wait itself: a burst of six dumps asks for one jump, a flagged dump or
a new generation ends the wait, and under ``OVERRIDE`` every second dump
of a burst closes a window.
``side_peak_jump_dump_dropped`` checks the wait when the queue drops the
jump's dump. After a request it sets ``HOLD``, fills the queue with 32
dumps of other channels, sends the flagged dump, which is dropped, and
releases the queue. The channel's next dump must be written into the
queue with the ``JUMP`` flag and the lost mark (the bench reads the
queue's write port), end the wait without being counted, and let the dump
after it close a window with the request and ``SPM_STATUS`` that the
model gives. The model's queue carries the flag as Loop assist, Dump queue
states it. On a copy of the queue that does not carry the flag, the test
fails on the flag of the queued dump, and without that check on the
missing second request.

The wait and a guard that makes the engine take the next dump only while
the monitor is free were then run together, seed 1:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Outcome
   * - ``make test-lpa``
     - All 17 pass. ``side_peak_waits_for_jump`` first failed on its last
       check (``SPM_STATUS`` 0x305 against 0x306 from the model). A trace
       of the monitor showed the cause in the bench: the engine takes
       about 90 cycles a dump under ``OVERRIDE`` too, so a burst of six
       dumps needs about 560 cycles, and the bench read the status after
       400. The bench now waits 150 cycles a dump after a burst.
   * - ``test_top_boc`` under Verilator with every checker
       (``make coverage-top-run-test_top_boc``)
     - All four pass: ``side_peak_start_corrected``,
       ``jump_then_override``, ``jump_with_full_queue`` (the channel ends
       on the main peak, dumps and jumps equal the model) and
       ``stop_cancels_pending_jump``. The earlier failures of the last two
       came from older forms of the tests (``JUMP_TICK`` read every 400
       ticks, and a stop that raced the next sample).
   * - ``test_top_boc`` under Verilator with every checker, after the
       queue began to carry a dropped dump's ``JUMP`` flag
       (``make coverage-top-run-test_top_boc``)
     - Four of five pass. ``jump_dump_dropped`` fails in the queue
       checker (``mgn_lpa_queue_chk``, ``pop_in_order``) when the dump
       that carries the dropped jump's flag leaves the queue. The
       checker's own copy of each queued dump takes the lost mark but not
       the carried ``JUMP`` flag, while the model chain and the carry
       rules of the loop-assist checker agree with the design. With the
       queue checker given a jump flag per channel, in a copy outside the
       repository, all five pass, and ``jump_dump_dropped`` finds 65
       dumps equal to the model, ``DROP_COUNT`` 2 (the jump's dump and
       one other), the carried flag ending the wait and the second jump.
       The module took 122 s of run time and the new test 16 s. Seed 4,
       whose jumps go toward VE, also passes with that copy.
   * - The same, after the queue checker took a jump flag per channel
       (commit ``36c5e2b``)
     - All five pass (107 s of run time under Verilator, seed 1).
   * - ``make test-top-boc-long``
     - ``main_peak_no_jump`` passes (20.1 ms of simulated time).
       ``symbol_dumps_4_and_10_ms`` fails on its C/N0 check alone: every
       dump of both channels, the aligned flag and the bit-sync decision
       (``BS_MS`` 0) equal the model, and the 10 ms channel reads
       44.55 dB-Hz for 45, but the 4 ms channel's three windows of 4 dumps
       read 41.18, 42.15 and 39.36 dB-Hz, a mean 4.1 dB below 45 against
       the test's 2 dB. The design and the model agree on these values.
       Run by hand on commit ``d6ce310`` (67 s of build, 590 s of run).

The low C/N0 of the 4 ms channel comes from the stimulus and the test's
expectation, not from the estimator. ``make stats-cn0-symbol
STATS_ARGS="--runs 6 --seconds 0.7"`` (two processes, 13 minutes) replays
the test's signals on the model for seeds 1 to 6 and measures the C/N0 at
the correlators over six runs of 0.7 s with fresh noise, with both signals
on the stream, with each alone, and with each alone and its start taken
behind the decimation filters' group delay (31 ticks at 2.046 Msps). The
test's own 55 ms of seed 1, replayed with the first tick at 0, give the
windows of the first run to the tenth (41.6, 42.4 and 39.2 dB-Hz). For
seed 1 the reading splits as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Cause
     - Seed 1, 4 ms
     - Seeds 1 to 6, 4 ms (10 ms)
   * - 4-bit ports, front end and rounding
     - +0.01 dB
     - −0.08 dB (−0.16 dB)
   * - Start on the code ahead of the filters' delay (0.097 chip at
       63.75 kchip/s, 0.039 chip at 25.5 kchip/s)
     - −0.85 dB
     - −0.74 dB (−0.25 dB)
   * - Cross-correlation of the other channel's 255-chip code
     - −3.18 dB
     - −1.94 dB (−2.01 dB)
   * - C/N0 at the correlators against 45 dB-Hz
     - −4.02 dB
     - −2.76 dB (−2.42 dB)
   * - Bias of a window of 4 dumps (theory; model runs)
     - +2.01 dB; +1.94 dB
     - +2.01 dB; +1.94 to +2.76 dB (+1.48 to +2.13 dB)
   * - Three windows against their expectation (1.58 dB standard
       deviation)
     - −1.94 dB
     - −2.47 to +1.84 dB (one window, −4.90 to +1.43 dB)

The two codes are random 255-chip codes at 63.75 and 25.5 kchip/s on one
stream, so each one's cross-correlation with the other's replica is about
as strong as the noise of a dump. Real E1-B and L1C data codes have 4,092
and 10,230 chips at 1.023 Mcps, so their cross-correlation stays far below
the noise. The remaining candidates take nothing from this test. Both
channels run under ``OVERRIDE`` on exact carrier and code words, so no
loop settles and no carrier error turns I into Q. The codes carry no data,
so the sign of S3 never changes. Each signal has one component, and
neither has a subcarrier, so the decimation filters' BOC loss (BOC signals
and memory codes, Loss in the decimation filters) does not apply. In the
replay no prompt value of the test's windows saturates at the window's
shift, because every window starts with a prompt I above 32,767 (shift 2).
The model runs do saturate in 145 to 294 prompt values of the 4 ms channel
per seed, when a window starts below 32,768, and the clipped values raise
the reading rather than lower it. The windows of 32 dumps read +0.02 to
+0.35 dB above the C/N0 at the correlators with both signals and +0.07 to
+0.42 dB with each alone, on every seed and channel, within the
loop-assist document's ±1 dB. The test now judges against the C/N0 at the
correlators (see the test table above), and its old limit of 2 dB around
45 dB-Hz, which had no figure behind it, is only logged.

``make test-top-boc-long`` then ran by hand on commit ``5c77283`` (59 s of
build, 443 s of run), and both tests pass. ``main_peak_no_jump`` gave 320
dumps without an event, as before. In ``symbol_dumps_4_and_10_ms`` every
dump again equals the model, and the windows read as in the last run
(41.18, 42.15 and 39.36 dB-Hz at 4 ms, 44.55 dB-Hz at 10 ms). The model put
the C/N0 at the correlators at 40.91 and 43.69 dB-Hz, so the 4 ms mean of
40.89 dB-Hz lies 2.03 dB under its expected 42.92 ± 4.73 dB and the 10 ms
window 1.15 dB under 45.70 ± 8.19 dB. The model's windows of 32 dumps read
41.32 dB-Hz (24 windows) and 43.85 dB-Hz (12 windows), within 1 dB.
It ran again on commit ``712a656``, after the RTL changes of the shared
includes, the one-chip seek, the queue's ``JUMP`` carry, the BOC rate
margin and the segmented hand-off (25 s of build, 481 s of run), and both
tests pass with the same figures.

MBOC signals and fast code jumps (``test_top_mboc``, ``test_top_jump``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MBOC tests play their signals at 20.46 Msps. A BOC(6,1) half-period
is a twelfth of a chip, 1.67 samples at that rate, and the 4.092 Msps
decimation filter takes away the BOC(6,1) lobes at ±6.1 MHz before any
replica sees them. Every job and channel uses a BOC(1,1) replica
(``BOC_K`` 2) on a seeded memory code. The CBOC codes have 255 chips. The
TMBOC code has 231, seven groups of 33, so that the BOC(6,1) chips (0, 4,
6 and 29 of each group) keep their places from one period to the next
and a 1,024-point job stays within the four points per chip that
``BOC_RATE`` allows.

Where a loss can be compared, the test builds the stream a second time
from the same noise draw with BOC(1,1) in place of the MBOC waveform and
runs the model on it. In tracking, the model channel follows the design's
start and loop words on both streams, so both prompts see the same code
and carrier phases and the same noise. The loss is the ratio of the mean
prompt powers after the pull-in, and it must lie within 0.1 dB of the
model's figure for the same words without noise. Because the noise is
common, it moves the figure only through its cross term with the signal
and its power, about 0.01 dB at 57 dB-Hz over 18 dumps, and the rest of
the tolerance covers the 4-bit port quantizer, which acts on two
different signals. In a job the loss is taken from the peak cell above
the mean noise cell, for TMBOC only, within the 0.3 dB that ``make
stats-mboc`` allows. A TMBOC pilot loses its BOC(6,1) chips whatever the
code phase, while the CBOC correlation is narrower than that of BOC(1,1),
so a CBOC cell's loss depends on where the signal falls in its quarter
chip.

The jump tests run a channel without a subcarrier with the loops out and
ask for each jump through ``CMD`` (``OP`` 3). After each request the
bench reads ``JUMP_TICK``, arms a single measurement epoch past the
jump's last sample and reads the latch. The model channel takes the
design's words and jump ticks. Every dump must equal it, ``JUMP`` flag
included, and every dump that holds a slewed sample must carry the flag.
Each latch must equal the model's and also the plain sum of the start
phase, every word over its samples and one whole chip step per jump. The
model's slewed-sample count must equal ceil(2^32 / s) with s the slice
bound of the BOC document (Side-peak monitor and code jump) for the word
in force. ``CODE_FREQ`` is 32 bits, below one chip step per sample, so
the tests run between 0.96 and 0.999 chip steps per sample. The model
already held the third bound of the VE slice, and ``test_jump_rate.py``
(``make model-test``) now checks it against a plain sample-by-sample
reading of the rule, at the bound, one step past it, at 0.98, 0.995 and
2^32 − 1, toward VL, and with a word change inside a jump (8 tests, all
pass).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Checks
     - Covers
   * - ``cboc_e1_like_jobs``
     - An E1-like CBOC signal at 55 dB-Hz per component: a data component
       (plus sign, a data bit per period) and a pilot (minus sign, a
       25-bit overlay) on their own codes. One job per code, 1,024
       points, two passes over three bins. Report and grid dump
       bit-exact, valid peaks, and both codes peak on the same point.
     - CBOC through a BOC(1,1) job
   * - ``tmboc_l1c_like_job``
     - An L1C-like TMBOC pilot at 60 dB-Hz with an overlay bit per
       period, one job of four passes over three bins. Report and grid
       dump bit-exact, the peak on the same cell as the model's job on a
       BOC(1,1) pilot of the same C/N0 and noise, and the peak cell
       1.12 dB (``make stats-mboc``) below it within 0.3 dB.
     - TMBOC through a BOC(1,1) job, loss
   * - ``mboc_closed_loops``
     - A channel on the pilot of an E1-like CBOC signal (57 dB-Hz per
       component) on stream A, and one on the pilot of an L1C-like
       signal on stream B (TMBOC pilot at 58.75 dB-Hz, BOC(1,1) data at
       a quarter of the power in quadrature), each started 60 Hz off
       with the loops closed, E and L 1/8 chip out, VE and VL half a
       chip. Every dump and loop word equals the model chain, and each
       prompt-power loss against its BOC(1,1) stream lies within 0.1 dB
       of the model's noise-free figure.
     - CBOC and TMBOC tracking, loss
   * - ``jumps_near_one_step_20m``
     - At 20.46 Msps: toward VE and VL at 0.98 chip steps per sample
       (51 and 32 samples), toward VE at ``CODE_FREQ`` 2^32 − 2^27 and
       2^32 − 2^27 + 1 (32 and 33 samples), toward VE at 0.995 with
       ``CODE_FREQ`` written to 0.9 ninety samples in, and toward VL at
       0.9. The new word must land inside the jump.
     - Third slice bound, word change in a jump
   * - ``jumps_near_one_step_2m``
     - At 2.046 Msps: toward VE at 0.96 (32 samples, below the bound),
       0.99 (100) and 0.999 (1,001, across four dumps), toward VL at
       0.999 (32).
     - Long jumps, decimated stream

Both modules ran with seed 1 under Verilator with every bound checker
(``coverage.py --modules <module> --skip-build --worker``, as ``make
coverage-top`` runs each module) and in the simulator (``make
test-top-mboc``, ``make test-top-jump``). An earlier form of
``mboc_closed_loops`` with the CBOC channel alone (commit ``0527b40``)
passed in both, with a loss of 0.401 dB against 0.424 dB from the model.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Outcome
   * - ``test_top_mboc`` under Verilator
     - All three pass. Both CBOC jobs peak on point 832 of bin 1 (PSNR
       10.45 dB on the pilot, 14.42 dB on the data code). The TMBOC job
       peaks on point 294 with a PSNR of 19.94 dB, against 20.82 dB for
       the BOC(1,1) pilot, and its peak cell stands 1.047 dB below. In
       closed loops 50 dumps and 50 loop words equal the model. After the
       pull-in the CBOC prompt power stands 0.413 dB below the BOC(1,1)
       stream's over 18 dumps, against 0.422 dB from the model without
       noise, and the TMBOC one 1.085 dB over 20 dumps, against
       1.118 dB. 9.57 ms of simulated time (588,000 core cycles), 87 s of
       processor time.
   * - ``test_top_jump`` under Verilator
     - Both pass. At 20.46 Msps 14 dumps (7 flagged) and 6 latches equal
       the model, with jumps of 51, 32, 32, 33, 114 and 32 samples. At
       2.046 Msps 13 dumps (9 flagged) and 4 latches equal the model,
       with jumps of 32, 100, 1,001 and 32 samples. 2.06 ms of simulated
       time, 23 s of processor time.
   * - ``make test-top-jump``, ``make test-top-mboc``
     - Both pass with the same figures.

Confirmation and interference results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These two groups were run with ``make test-top-gpc`` and ``make
test-top-icm`` (seed 1) on a machine loaded with other simulations, and
``make test-top-gpc-perf`` by hand.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``gpcdd_table_jobs``
     - Passes. Before the fix of the lag-16 history read, the M = 16 job
       reported larger ``STAT`` values than the lag-sum definition while
       M = 2 and M = 10 were exact.
   * - ``gpcdd_previous_peaks_and_abort``
     - Passes
   * - ``mcdd_nh20_phases``, ``mcdd_nh10_phases``
     - Pass. The phase is right at every offset tried.
   * - ``mcdd_nh_transition_mid_block``
     - Passes. With every block across the bit edge the design and the
       model decide phase 5 with a margin about 40 times smaller than on
       aligned blocks.
   * - ``gpcdd_pass_time_target``
     - Passes. Intervals between pass completions of 34,776 to 34,845
       cycles over 17 intervals (the last, with no forward frame after it,
       32,775), so the worst is 34,845 against the 36,000 target.
       ``STALLS`` read 0, so the tap never held the engine. The report
       equals the model's.
   * - ``snapshot_sweeps_two_and_four_tones``, ``tone_appears_and_vanishes``
     - Pass. The first runs failed only on the bench's own reader 1 check,
       which compared the running ``RD1_COUNT`` and ``RD1_SIG`` with one
       sweep's window; the check now continues from their values before
       the sweep.
   * - ``tap_sweep_and_notch_tracking``
     - Passes. The notch stayed within 1.4 kHz of the drifting tone over
       eight readings 0.6 ms apart (largest error 1,312 Hz).
   * - ``tone_on_spectral_line_excised``
     - Passes
   * - ``gap_mid_sweep_empties_table_and_restarts``
     - Passes with the plain-gap expectation on the design with the tap
       flush flag, alone (``make test-top-icm-sweeps`` with
       ``COCOTB_TEST_FILTER`` set to the test), 8.4 ms of simulated time in
       415 s. On the earlier design the same test fails with ``LOST_A``
       set, the entry cleared and ``NEW_A`` after the restarted sweep. The
       rest of ``test_top_icm`` was not run again after that change. The model's own gap tests in ``dv/model/tests`` pass with
       the rest of ``make model-test`` (364 tests). A gap on the snapshot
       source was not run at the top then (see ``test_top_icm_gaps``).
   * - ``plain_gap_keeps_notch_engaged``
     - Passes. The notch seed landed on tap sample 75,475, two samples
       before the estimate from the interrupt, and all four output windows
       equal the model (table below). The earlier design, without the
       flush flag, failed: the missing sample set ``LOST_A`` and cleared
       the entry, and the windows at and after the gap equal the stream
       without its notch.
   * - ``flush_only_on_changed_if``
     - Passes. The earlier design failed at the first step, where the
       ``A_IF_FREQ`` write of the held value set ``LOST_A`` and cleared the
       entry.
   * - ``plain_gap_after_last_sample_lets_sweep_update``
     - Passes. The gap sample was tap sample 70,584 and the sweep
       interrupt came at sample 75,481, so the sweep took 7,897 samples
       (about 23,700 cycles) for its spectrum and table after its last
       sample. The gap therefore fell in the spectrum phase, and a gap
       inside the 6-cycle table update itself was not run. The earlier
       design discarded the sweep and gave no interrupt in 88,439 samples.
   * - ``gap_on_b_leaves_a_alone``
     - Passes. Both A sweeps started on the sample estimated from the
       ``CTRL`` write and the interrupt (75,509 and 150,986). The earlier
       design failed with ``LOST_B`` set and the B entry cleared at the B
       gap.
   * - ``plain_gap_restarts_snapshot_sweep``
     - Passes. Reader 1 gave 5,959 samples of the second window before the
       gap and then the whole window, and the repeated sweep matched the
       kept entry without a seed. The notch seed landed on tap sample
       75,491, three samples before the estimate, and the tone in the
       window after the sweep was 50.5 dB below the disengaged stream.
   * - ``flush_gap_restarts_snapshot_sweep``
     - Passes. Reader 1 gave 5,956 samples before the IF write.
   * - ``plain_gap_on_captured_stream_ends_snapshot_sweep``
     - Passes. The repeated request ended with the gap error, and the tone
       in the window after the gap was 53.1 dB below the disengaged stream.
   * - ``plain_gap_keeps_notch_at_4m``, ``plain_gap_keeps_notch_at_2m``
     - Pass. Every window equals the model's notch chain, with the seed one
       sample before the estimate. The tone depths are in the table below.
   * - ``acceptance_tone_excision_ca``
     - Passes under Verilator with ``make test-top-icm-excision``, which
       runs it alone. The report and the whole grid dump equal the model's,
       and the tone gives one applied range, bins 148 to 171. 7.0 ms of
       simulated time took 122 s after a build of 159 s (4 min 44 s in
       all), and 101 s after a build of 167 s in a second run from a clean
       build folder.
   * - ``detection_time_at_largest_block``
     - Passes under Verilator with ``make test-top-icm-time``. Onset to
       table took 26.11 ms for a tone that starts just after a sweep begins,
       13.25 ms for one that starts mid-sweep and 27.30 ms for one that
       starts in the last two groups, each within 0.01 ms of the model's
       time and under the 52 ms bound. The figures are listed in
       :doc:`icm` (Detection time). 130.6 ms of simulated time (8.0 million
       core cycles) took 857 s on the release RTL (commit ``309b5ce``, on
       the build of the long runs), which gave the same figures as the
       runs before it.
   * - ``sweep_beside_job_keeps_pass_time``
     - Passes in the same run. Without the monitor, beside tap sweeps and
       beside snapshot sweeps the job read the same ``PASS_FIRST`` (63,566
       cycles), ``PASS_LAST`` (32,768) and ``PASS_MAX`` (34,818), with one
       sweep completed during the job in both monitor runs. Every report
       equals the model's. 27.2 ms of simulated time took 208 s on the
       release RTL.

The five tests of ``test_top_icm_gaps`` (seed 1) passed under Verilator
in the coverage build, each alone and then as one module in a coverage
worker, which took 338 s of CPU time (471 s of wall time at a load average
of about 20). Alone they took 87, 74, 54, 65 and 79 s of CPU time in the
order of the table. ``make test-top-icm-gaps`` then passed all five in the
simulator in 1,334 s of wall time (1,105 s of CPU time), with the same
results but for the 2.046 Msps depths before and at the gap (−38.6 and
−27.6 dB), whose snapshot threshold follows the seed estimate from the
interrupt, one sample earlier there. A tap sweep at 2.046 Msps would take 33 ms (2 million
cycles), so the decimated tests fill the A table from a 20.46 Msps window
of stream B and do not wait for the restarted tap sweep of A to end. The
tone in the snapshot codes of their 2,048-sample windows, against the
model's stream without its notch over the same samples, was

.. list-table::
   :header-rows: 1

   * - Window of 2,048 samples
     - 4.092 Msps
     - 2.046 Msps
   * - Ending before the gap
     - −43.4 dB
     - −36.7 dB
   * - Starting at the gap sample
     - −25.9 dB
     - −28.0 dB
   * - Starting 2,048 samples after the gap
     - −39.3 dB
     - −40.7 dB

The window at the gap is shorter than at 20.46 Msps (8,192 samples), so
the filter restart weighs more in it.

The four restart tests ran as one simulation with ``make
test-top-icm-sweeps top_MODULES=test_top_icm_restart`` (seed 1) on the
design with the front-end checker's pending-flush assertion, and all four
passed in 25.1 ms of simulated time and 1,011 s, on a machine at a load
average of about 17. ``gap_on_b_leaves_a_alone`` is the longest with
11.1 ms. The same run before that checker change took 1,544 s with the
same results. ``plain_gap_keeps_notch_engaged`` and
``flush_only_on_changed_if`` also passed with seed 2 before the checker
change, run by hand with the same simulator command. ``gap_mid_sweep_empties_table_and_restarts`` passed
again on that design. The earlier runs on the design without the flush
flag used the same tests.

The notch depth below was measured in ``plain_gap_keeps_notch_engaged``
with the notch at ``SHIFT`` = 6 and ``STEP`` = 12 on a bin-centred tone 6
dB above the noise at 20.46 Msps. In every window the design's ``RD1_SIG``
equals the signature of the model's notch chain. The signature is a
rotate-and-XOR over 32 bits, so it is a strong check of the codes but not
a proof. The tone power was computed on the model's codes of each window
and compared with the same measure on the codes before the seed (snapshot
``THRESH`` 12). The 8-bit column is the model's stream output against its
tap over the same samples. The front-end document gives no figure for the
notch depth, so the test asks for 20 dB in the codes, a limit of its own.

.. list-table::
   :header-rows: 1

   * - Window of 8,192 samples
     - Tone in the snapshot codes
     - Tone at the 8-bit output (model)
   * - Ending 6,000 samples before the gap
     - −46.4 dB
     - −61.8 dB
   * - Starting at the gap sample
     - −38.6 dB
     - −41.8 dB
   * - Starting 12,000 samples after the gap
     - −45.3 dB
     - −51.6 dB

The window that starts at the gap holds the filter's restart (v cleared,
ω and φ kept), so the tone leaks for about 2^6 samples, and that sets its
smaller depth.

With seed 2 the codes gave −47.8, −40.7 and −46.4 dB in the same three
windows.

The runs above shared the machine with other simulations (load average
about 12 on 8 cores). ``make test-top-confirm-long`` has never finished as
a whole. It was started again on the design with seven-bit planes and the
default inverse schedule, with ``CONFIRM_LONG_ARGS="--jobs 2"`` (two
modules side by side on one build, two compile jobs). With the load
average near 20 every simulation got about a fifth of a core, and the run
was stopped after 25 minutes of simulation so that the case 3 and
pass-interval runs could finish. By then ``gpcdd_table_jobs`` and
``gpcdd_previous_peaks_and_abort`` had passed with ``MGN_LONG=1``, as had
``snapshot_sweeps_two_and_four_tones`` and
``tap_sweep_and_notch_tracking``. The MCDD tests over every phase, the
rest of ``test_top_icm`` (acceptance case 5 among them) and
``test_top_gpc_perf`` did not run, so the time the group needs is still
unknown.

``mcdd_nh20_phases`` and ``mcdd_nh10_phases`` also passed with 40 passes
on phases 1, 7 and 14 and on phases 4 and 9. That first run of the whole
group reached the 3,000 s limit of the bench in its fifth test on the
loaded machine, so the default run now has 30 passes and three phases, and
its three MCDD tests took 18 minutes of wall time for 25.4 ms of simulated
time. In all, ``test-top-gpc`` simulates about 36 ms (2.2 million core
cycles) and ``test-top-icm`` 33 ms (2.0 million), which took 40 minutes of
wall time on that machine.

Assertions
----------

``dv/tb/tb.f`` also lists every unit checker, so all bound assertions of
the units run in the top-level tests as well. ``mgn_top_chk`` is bound into
``mgn_top`` and checks at the ports:

* AW and W hold their payload until accepted, fixed AW fields, at most 16
  beats, 8-byte aligned, no burst across 4 KiB, full strobes,
* at most four bursts in flight, ``wlast`` on the last beat, write data at
  most one burst ahead of its address, ``bready`` high out of reset,
* every APB access complete within 48 cycles, quiet ports in core reset,
* reports and dumps: a report is two 16-beat bursts to the next ring entry
  (``RING_BASE``, ``RING_SIZE`` and ``RING_RD`` are taken from the APB
  writes), the ``SEQ`` of successive reports counts up from zero after
  reset, no report goes into a full ring or ahead of the dump's last
  response, and the bursts of one dump are contiguous.

Its cover points are ``cover_four_in_flight``, ``cover_aw_stall``,
``cover_w_stall``, ``cover_report_written``, ``cover_dump_then_report``
and ``cover_error_response``. They are counted in the Verilator coverage
run.

Two rules of the unit checkers would forbid what the design is specified to
do, so each has one allowance and holds in every other case. Where the
grid's dump meets the writer, an abort drains the grid's dump FIFO
(:doc:`ctl`, Abort and snapshot errors), and the word that the writer could
not take yet disappears. In a tracking lane, a seek cancelled while memory
fetches are out keeps the seek engine busy until they are back
(:doc:`cgen`, Memory codes), while its channel is already ``IDLE`` after a
missed start or a stop.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Property
     - Rule
   * - ``mgn_fifo_sync_chk.in_stable``
     - A word offered while the FIFO is not ready is offered again,
       unchanged, in the next cycle. On the writer's word FIFO
       (``u_axi.u_word_fifo`` of ``mgn_ctl``) it may instead be withdrawn
       in the cycle after ``ctl_job_abort``. The checker's ``in_withdraw``
       net carries the allowance. ``mgn_ctl_writer_chk`` drives it from
       ``ctl_job_abort`` on that FIFO alone, and it floats on every other
       FIFO.
   * - ``mgn_trk_lane_chk.seek_for_seeking_channel``
     - While the seek engine is busy, the channel it works for is in
       ``SEEK``, except while the engine drains the fetches of a cancelled
       seek (``MEM_DRAIN`` of ``mgn_cgen_seek``).
   * - ``mgn_trk_lane_chk.seek_loads_seeking_channel``
     - A finished seek loads only a channel in ``SEEK``.
   * - ``mgn_trk_lane_chk.drain_loads_nothing``
     - The engine finishes no seek while it drains.

Coverage
--------

``dv/tests/top/coverage.mk`` defines ``make coverage-top``. It builds the
same testbench and cocotb tests under Verilator with line, branch and user
coverage, runs ``top_COVER_MODULES`` (all modules, with 30 random jobs set
by ``COVERAGE_RANDOM_JOBS``), each module as a make job of its own on the
one build (``make -j6 coverage-top`` runs six at a time), and reports
line and branch coverage of every file under ``rtl/`` with
``verilator_coverage`` (``build/coverage/top/coverage.txt``, and an
annotated copy of the sources). It fails below ``COVERAGE_MIN`` percent
(90 by default) or when any test fails under Verilator. The constant
tables (``mgn_fft_twiddle_rom``, ``mgn_pk_log2_rom``, ``mgn_fe_sine_rom``,
``mgn_fe_notch_rom``, ``mgn_icm_twiddle_rom``, ``mgn_wipe_cos`` and
``mgn_trk_sin``) are left out of the totals, because they have a line per
entry and a test reaches only the entries that its values select. The
build has ``--assert``, so every bound checker runs in this run as well.
Under Verilator cocotb drives the two clocks, because values read at an
edge made by a delay loop in the testbench there already show that edge's
updates.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What runs
   * - ``make test-top``
     - Every test module on seed 1
   * - ``MGN_LONG=1 make test-top``
     - Also the acceptance case, the lapped job, the abort across a
       snapshot wrap and two more random jobs
   * - ``make -j6 coverage-top``
     - The same tests under Verilator with coverage, with 30 random jobs
   * - ``make test-top-long``
     - The two 1,990-pass jobs under Verilator
   * - ``make acceptance-rtl``
     - Acceptance case 1 at full length under Verilator
   * - ``make test-top-gpc-perf``
     - The GPCDD pass-time run, by hand (about 1.2 million core cycles)
   * - ``make test-top-confirm-long``
     - The confirmation and interference groups and the GPCDD pass-time
       run with ``MGN_LONG=1`` under Verilator: every NH phase at three
       residual carriers, and acceptance cases 2 and 5 on the design
   * - ``make test-top-segmented-long``
     - The longer segmented tests, by hand
   * - ``make test-top-segmented-gaps``
     - Pass intervals of the CM-like and L5-like segmented jobs under
       Verilator (about 8 million core cycles)
   * - ``make acceptance-l2c``
     - Acceptance case 4 on the bit-accurate model, ten seeds
   * - ``make acceptance-l2c-rtl``
     - The first passes of acceptance case 4's CM and CL jobs under
       Verilator

CI time
-------

``make ci`` runs lint and the elaboration check, and then one parallel
make for everything else: the coverage build and the coverage modules, the
unit benches, the top-level register and reset modules in the simulator,
the mutant rows and the proofs. ``.ci/run`` gives make as many jobs as
``nproc`` reports, which honours a CPU set given by ``taskset``, and no
pool inside CI keeps a count of its own. The Verilator build compiles with
``nproc`` jobs, and each mutant row is a make job of its own. The coverage
build comes first because every coverage module waits for it, and the
modules are listed longest first, so that no long run starts late and
holds the end.

Each top-level test module runs once in CI, in the coverage run under
Verilator. That build has ``--assert``, so every bound checker of
``dv/tb/tb.f`` checks its properties there, and a failed assertion stops
the module's run and fails it. Verilator accepts the sequence operators
``or``, ``within`` and ``[->N]`` but does not check them. No checker in
``dv/checkers`` uses them (a search for the three finds only signal names
and messages), so nothing of the checkers is lost. The simulator keeps
the unit benches on their seeds and the register and reset modules of the
top level (``make test-top-seed1``), and ``make test-top`` still runs
every top-level module in it by hand. Before, every top-level module ran
twice, once in each simulator, and the mutants against top-level groups
ran whole groups in the simulator.

Two things differ between the two simulators, and only the register and
reset modules now see the simulator's side of them in CI. Under Verilator
cocotb drives both clocks from time zero, so every third core edge meets a
sample-clock edge, while the simulator's testbench delays the sample clock
by 3.217 ns. And Verilator starts every register of the bench from a
random value (``--x-initial unique``), while the simulator randomizes
``mgn_top`` and keeps the testbench four-state.

The coverage build leaves out the ``--public-flat-rw`` that the cocotb
runner adds, and ``dv/tests/top/coverage_public.vlt`` makes only the
testbench and the sample player public, which is all the tests touch.
With every signal of the design public and writable, the model evaluated
most of its logic again on each write from cocotb (each clock edge among
them). The build now takes 8.5 CPU minutes instead of 21.4, the
interference modules run 3.8 times as fast, and the same 8,787 lines and
3,411 branches are counted. The run of all 17 modules gave the coverage of
the results table again (97.8 % of lines and 95.3 % of branches), and all
67 of its tests passed.

Each mutant row now names the tests that kill it, for example
``test-cgen-seed1 TESTCASES=seeks``, and runs only those on its copy
(``dv/mutants/README.rst``). Every selection was run twice, killed with
its fault in place and passing on the unchanged tree. M28 and M32 moved
from the top-level confirmation groups to the confirmation unit bench,
and M31 from the top-level tracking group to the loop-assist bench, which
kill them in seconds. The six equivalence proofs run as before. Only the
second run of each top-level module, the one in the simulator, left CI.
No test, seed, size, mutant row or proof did.

The mutant table now has 38 rows. M33 to M40 come from the lines added for the
memory codes, BOC, code jumps, symbol-length dumps and the tick order
(``dv/mutants/README.rst``, Draws). Five of them are killed by one test
of a unit bench each (``push_limits`` of the controller, ``mem_codes`` of
the code generator for M35 and M36, ``time_base`` of the loop assist and
``boc_taps`` of tracking), and every one of those selections also passed
on the unchanged tree. M38 and M40 are proved equivalent. M34 survived
all of ``test-wipe-seed1``, and the equivalence checker cannot prove it at
the level of ``mgn_wipe``, where it fails on the unchanged module too. The
wipe checker's ``position_reset`` property (review row U2: the block
position reads zero from reset until the first job) now kills it in
``test_code_block_127``, which passes on the unchanged tree. With the 30
older rows as last recorded (they were not run again here), that makes 28
killed, 8 proved equivalent and 2 waived. M42, drawn later from the
side-peak monitor, is killed by ``side_peak_wins`` of the loop-assist
bench (which passes on the unchanged tree), so the table now has 39 rows:
29 killed, 8 proved equivalent and 2 waived. The eight new rows took 694 s
of CPU time and 4.9 minutes of wall time in one run, and the proof of
M40 alone took 667 s of CPU time in a run of its own. They are not in the
CI times below.

The table gives the CPU time (user plus system) and the wall time of each
CI piece, each measured once in this work tree with ``/usr/bin/time`` or a
make shell that timed every recipe. The machine was shared, and the load
average on its 8 cores is given for each run, so the wall times are long
and only the CPU times count. The builds ran with two compile jobs.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 12 28

   * - Make target
     - CPU min
     - Wall min
     - Load
     - Note
   * - ``make coverage-top-build``, before
     - 21.4
     - 33.0
     - 17 to 28
     - every signal public
   * - ``make coverage-top-run-test_top_icm``, before
     - 13.9
     - 37.9
     - 20 to 28
     - on that build
   * - ``make coverage-top-run-test_top_icm_tones``, before
     - 14.7
     - 40.2
     - 20 to 28
     - on that build
   * - ``make lint``
     - 0.3
     - 0.4
     - 17
     -
   * - ``make elab``
     - 0.1
     - 0.1
     - 17
     -
   * - ``make coverage-top-build``
     - 8.5
     - 10.0
     - 20
     - testbench public only
   * - ``make coverage-top-run-<module>``, all 17 and the report
     - 36.1
     - 57.8
     - 15 to 20
     - two modules at a time, wall times added. ``test_top_jobs`` 6.6
       (30 random jobs),
       ``test_top_icm_tones`` 3.9, ``test_top_icm`` 3.6,
       ``test_top_segmented`` 3.4, ``test_top_trk`` and ``test_top_l2c``
       2.8 each, the others 2.3 or less
   * - ``make test``
     - 59.0
     - 109.8
     - 15 to 28
     - one job at a time. ``test-det`` 17.6 (``test-det-long`` 12.8 of
       it), ``test-fft`` 9.7, ``test-icm`` 5.7, ``test-cgen`` 4.6,
       ``test-top-seed1`` 3.6, ``test-trk`` 5.8, ``test-wipe`` 3.2,
       ``model-test`` 1.3, the others 2 or less
   * - ``make mutants``
     - 13.5
     - 15.0
     - 17 to 28
     - one row at a time. The equivalence proofs take 8.5 of it (M05 3.9,
       M14 4.1), the 22 killed rows 5.0 together
   * - ``make formal``
     - 9.7
     - 11.2
     - 15
     - one job at a time, every job with its expected result

The figures add up to about 127 CPU minutes for ``.ci/run`` on the
final tree, with about one more for the parsing of the makefiles in every
recursive make and mutant copy. A build with eight compile jobs, as an
8-core CI machine runs it, splits the C++ into more files and will take
somewhat more CPU time than the two-job build above. That was not
measured. The new top-level modules for the loop-assist C/N0 and the
monitor restart are expected to add about 10 CPU minutes and the new
proofs about 20, which gives about 158. On two cores that is about 80
minutes of work per core. On eight idle cores it is about 20 minutes per
core, and the longest single job is ``test-det-long`` (12.8 minutes), so
the run should end in 20 to 25 minutes.

A clean clone of an earlier tree ran ``time bash .ci/run`` on two cores
(``taskset -c 0,1``, with every other process of the machine held on the
other six cores, an empty ``HOME`` and ``CI=true``). It passed in 64.8
minutes of wall time with 129.4 CPU minutes (7,663 s user and 100 s
system), 361 test results passing. make chose two jobs from ``nproc``.

The release tree (commit ``5f03d77``) adds the interference gap module,
the power-up runs of the RAM wrappers, the register checks of the tracking
window and the audit's stricter judging. A clean clone of it ran
``/usr/bin/time bash .ci/run`` on the idle machine with all 8 cores, an
empty ``HOME`` and no other environment than ``PATH``, ``PDK_ROOT`` and
``FLOW_HOME``. It passed in 23.0 minutes of wall time with 152.1 CPU
minutes (9,005 s user and 122 s system): 380 test results passing, the 30
mutant rows as 22 killed, 6 proved equivalent and 2 waived, the 63 proof
jobs with their expected results, and coverage of 97.6 % of lines (8,753
of 8,964) and 95.3 % of branches (3,262 of 3,422). The release tree was
not run on two cores. By its CPU time that is about 76 minutes of work per
core, inside the 100 minutes the budget allows. A first run of the release
tree, on six of the cores, stopped at a test of the FFT bench that a merge
had left without its frame check import, which was then put back.

The tree with the BOC addition and the tick order (commit ``2122e03``)
ran ``/usr/bin/time bash .ci/run`` from a clean clone with an empty
``HOME``, ``CI=true`` and only ``PATH``, ``PDK_ROOT``, ``PDK``,
``FLOW_HOME`` and ``PYTHON_EXE`` in its environment, on six cores
(``taskset -c 2-7``) while the two other cores ran the two-core run below
and a long Verilator run shared the six. It passed in 29.1 minutes of wall
time with 139.9 CPU minutes (8,285 s user and 107 s system): 424 test
results passing, the 39 mutant rows passing (29 killed, 8 proved
equivalent, 2 waived), the 67 proof jobs with their expected results, and
coverage of 97.5 % of lines (9,506 of 9,750) and 95.3 % of branches (3,644
of 3,825). The long BOC tests and the test of symbol-length dumps run by
hand (``make test-top-boc-long``), so they are not in these figures.

The same tree, at commit ``c0ea887`` (which differs from ``2122e03`` only
in documents), ran the same way on two cores (``taskset -c 0,1``), with
every other process of the machine held on the other six cores. It passed
in 63.6 minutes of wall time with 126.2 CPU minutes (7,476 s user and 97 s
system), with the same 424 test results, mutant outcomes, proofs and
coverage. make chose two jobs from ``nproc``. That is within the 120-minute
CI limit and the 180 CPU minutes of the budget. A first two-core run of an
earlier tree (commit ``65406ea``) stopped after 16 minutes at the
loop-assist bench, whose monitor tests then expected the monitor without
its wait.

The tree that closes the BOC addition (commit ``0e49bd9``), with the
code memory load test, the refused hand-offs, MBOC, the fast jumps, the
dropped jump dump, the new lpa and lane bench tests and the jump, monitor
and queue proofs, ran ``/usr/bin/time .ci/run`` from a clean clone under
``env -i`` with only ``PATH``, ``HOME`` (an empty folder) and ``TERM``, on
all 8 cores while a long Verilator run, a netlist synthesis and an
equivalence job shared the machine (load average 10 to 15). It passed in
22.1 minutes of wall time with 123.3 CPU minutes (7,303 s user and 95 s
system): 441 test results passing, the 39 mutant rows passing (29 killed,
8 proved equivalent, 2 waived), the 75 proof jobs with their expected
results, and coverage of 97.5 % of lines (9,536 of 9,781) and 95.2 % of
branches (3,658 of 3,841). It was not run on two cores. Its CPU time is
below that of the two-core run above (126.2 minutes), which ended in
63.6 minutes, so a two-core run should end well inside the 120-minute
limit, but that was not measured.

The tree of the repairs (commit ``8e58e3b``), with the queue start, time
base, front-end reset and reader status tests at the top level and in
the ctl, trk, fe, lib and snap benches, and the two corrected checkers with
their tests, ran the same way on all 8 cores while a netlist simulation
and a long Verilator run shared the machine (load average 10 to 13). It
passed in 20.9 minutes of wall time with 121.3 CPU minutes (7,192 s user
and 89 s system): 463 test results passing, the 39 mutant rows passing
(29 killed, 8 proved equivalent, 2 waived), the 75 proof jobs with their
expected results, and coverage of 97.6 % of lines (9,559 of 9,795) and
95.3 % of branches (3,670 of 3,851). An earlier run of the same RTL and
checkers (commit ``7db0976``, before two tests shared their checks) gave
the same counts in 22.6 minutes and 131.7 CPU minutes. Neither was run on
two cores.

The tree before these changes took 444 CPU minutes. Of that, the coverage
build took about 21 and the coverage modules about 137 (36 minutes scaled
by the 3.8 measured on the interference modules), and the pieces that did
not change (lint, elaboration, ``make test`` without the top-level groups,
and the proofs) about 69. The rest, about 215 CPU minutes, was the
top-level groups in the simulator and the mutant rows that ran whole
benches and groups. These two were not measured on their own.

The interference and confirmation tests are split over two modules each
(``test_top_icm`` and ``test_top_icm_tones``, ``test_top_gpc`` and
``test_top_mcdd``). Tests were moved between files unchanged, at split
points taken from the wall time of each test in the coverage run. New
top-level modules go into ``TOP_GROUPS`` of ``dv/tests/top/bench.mk``,
which sets both the coverage list and the simulator groups.


Known limits of the bench
-------------------------

* Most job tests run at 20.46 Msps with DC removal off and no IF. Only
  ``test_top_frontend`` runs the decimating rates, DC removal and the
  mixer at the top level.
* A segmented data frame at 20.46 Msps takes wipe about 10,000 cycles, so
  the segmented tests of ``make test-top`` are one or two passes on two
  rows, and the CM-structured test scales CM's 20 ms period down to 1 ms.
  The full CM period runs only in the pass-interval test and in
  acceptance case 4 under Verilator.
* COVER_R15 and COVER_R17 are statistical targets of the model. The
  top-level tests check PSNR bit-exact against the model only.

Results
-------

The runs below were made on the design with the 8-bit ``REF_EXP``, the
``PCDD_REAL`` statistic, the wipe normalizing to bit 13, the snapshot
re-arm rule and the engine's segmented frames, on a machine shared with
other runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make -j4 test-top``
     - All 41 tests of the nine groups pass in the simulator, in 914
       seconds of wall time
   * - ``make coverage-top``
     - All 40 tests pass under Verilator, 30 random jobs among them. 96.8 %
       of lines (4,222 of 4,363) and 92.2 % of branches (1,610 of 1,746)
       over the files that count. 822 seconds of wall time: about 170 for
       the build and 653 for the tests, of which 213 for the 30 random jobs.
   * - ``make test-top-frontend``, ``make test-top-errors``,
       ``make test-top-scaling``, ``make test-top-jobs``
     - Every test passes in the simulator. The front-end and error groups
       ran before the grid, wipe and snapshot changes, the job and scaling
       groups after them, and the re-arm test on the current design. All of
       them pass again in the coverage run above on the current design.
   * - ``make test-top-scaling``
     - All four tests pass on the design with seven-bit planes and the
       default inverse schedule (``0x000F``), in 25 minutes of wall time on
       a heavily loaded machine (1,484 s of simulation). At 55 dB-Hz the
       P = 1 job peaks at point 1887 in bin 1 with PSNR 17.61 dB and the
       P = 20 job at the same cell with 20.00 dB, the signal at point
       1887.4, both with ``FFT_SAT_COUNT`` 0 and no grid clip. The weak
       schedule still sets ``FFT_SAT``. The same four tests also passed on
       the design before the plane change.
   * - ``make test-top-long``
     - Both tests pass, in 25 minutes of wall time (184 seconds of build,
       828 and 501 seconds of simulation for 134 ms of simulated time
       each). The 1,990-pass PCND job (``REF_EXP`` 34) ends with its noise
       mean at 2^24.8 and a PSNR of 13.6 dB, the PCDD job (``REF_EXP`` 32)
       with its noise deviation at 2^20.2 and 15.4 dB. Reports and dumps
       are bit-exact, and no grid sum or FFT stage saturated.
   * - The steps of ``make acceptance-rtl`` with
       ``ACCEPT_RTL_ARGS="--passes 500"``
     - The acceptance descriptor with 500 passes (1 s of signal, its own
       default scaling, ``THRESH`` 8.0 dB), seed 0, run beside the full
       one on the same build. Passes in 62 minutes of wall time (61.5
       million core cycles from push to report). The report and all
       32,768 dump words equal the model's. The strongest peak is at
       point 1494 in the 1,250 Hz bin with the signal at point 1494.4 and
       1,096 Hz, PSNR 10.89 dB, no grid or FFT saturation.
   * - ``make acceptance-rtl``
     - Acceptance case 1 at full length, 1,000 passes on seed 0 with
       ``THRESH`` 8.0 dB (set before the threshold study). Passes, in
       8,000 seconds of wall time on a shared machine (123.0 million core
       cycles from push to report, 2.004 s of simulated time). The report
       and the dump equal the model's. The strongest peak is at point 1494
       in the 1,250 Hz bin with the signal at point 1493.9 and 1,096 Hz,
       PSNR 11.98 dB, above both the 8.0 dB threshold of the run and the
       8.13 dB of the threshold study, with no grid or FFT saturation.

Segmented and L2C runs
~~~~~~~~~~~~~~~~~~~~~~

These runs were made with seed 1 on a machine shared with other runs. The
Verilator runs of the pass intervals used the design before the L2C slot
selection and code planes. Every other run used the design with them. The
coverage run has not been repeated since ``test_top_segmented`` and
``test_top_l2c`` joined its module list, and the segmented modules have not
run under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-segmented``
     - All three tests pass in 359 seconds of wall time (354 seconds of
       simulation). With the earlier sizes (three bins, five detector
       passes) the same tests passed in 572 seconds.
   * - ``make test-top-segmented-long``
     - All three tests pass in 29 minutes of wall time (1,753 seconds of
       simulation): ``segmented_windows_and_planes`` (473 s),
       ``segmented_random`` (755 s, three jobs of 512 and 256 points with
       four, one and one rows, all with two planes) and
       ``segmented_abort_while_wrapping`` (524 s). No design failure was
       found.
   * - ``make test-top-l2c``
     - Both tests pass on the design with seven-bit planes and the default
       inverse schedule, in 30 minutes of wall time on a heavily loaded
       machine (351 s and 1,459 s of simulation). ``cl_planes_across_code_end``
       puts its peak in plane 2 at point 100, bin 0, PSNR 16.87 dB.
       ``gpcdd_candidate_from_plane_above_31`` puts the code-planes peak in
       plane 37 at point 100 (PSNR 14.63 dB). The GPCDD job's eight
       candidates from it are plane 37 without data, three candidates of
       planes 7, 8 and 15 with data and four of planes 16 to 27 without
       (``TAPPED`` 9), all bit-exact. On the design before the plane
       change the same test failed on the table alone (planes 33, 37, 74
       and 127 read back as 1, 5, 10 and 31), and its ``CAND_SRC`` = 1 job
       was bit-exact there too, as the specification expects for a job of
       at most 20 planes.
   * - ``make test-top-segmented-gaps``
     - Both tests pass (440 seconds of build, 3,052 of simulation), on the
       design before the L2C slot and code-plane changes. A re-run on the
       design with seven-bit planes and the default inverse schedule was
       stopped unfinished after 80 minutes (24 minutes of CPU on the loaded
       machine), before the CM-like job's end. The
       CM-like job completes a pass every 1,384,360 cycles against
       1,351,680 frame cycles, 2.42 % of gaps, and its first pass 1,393,184
       cycles after start. The L5-like job completes a pass every 369,060
       cycles against 368,640, 0.11 % of gaps, and its first pass 383,501
       cycles after start. The limit is 3.4 % (1,397,637 and 381,174
       cycles). ``PASS_MAX`` equals every ``PASS_LAST`` read.
   * - ``make acceptance-l2c``
     - Passes: CM and CL found in 10 of 10 seeds at 30 dB-Hz, in 647
       seconds on one process. CM peaks lie within one point of the
       signal with PSNR 8.3 to 12.5 dB over five or six passes. CL peaks
       are in the signal's plane within one point with PSNR 7.9 to
       13.1 dB. The CL code ends inside the job in seeds 0 and 4, and both
       are found.
   * - ``make acceptance-l2c-rtl MGN_L2C_CM_PASSES=1``
     - Passes, in 73 minutes of wall time (343 seconds of build, 4,037 of
       simulation, 249 ms of simulated time). The first pass of the CM job
       (rows 18 and 19, seed 0's signal at point 20,141.5) and the first
       pass of the 75-plane CL job give reports and dumps equal to the
       model's. After one pass the strongest cells are noise (CM point
       20,343 at 9.93 dB, CL plane 10 at 8.83 dB), which this run does not
       judge. The CM job ran one pass instead of the target's default of
       two, to leave time for the CL job. This run predates the generator's
       last slot-output fix and the segmented ``REF_TICK`` fix. The
       target's default run (two CM passes) was started again on the
       design with seven-bit planes and the default inverse schedule, got
       about a fifth of a core on the loaded machine, and was stopped
       unfinished after 48 minutes, before its first report.
   * - ``python3 dv/model/accept_l2c.py --noise-only --seeds 8
       --first-seed 1000 --jobs 1`` and ``--cn0 33 --jobs 1``
     - Noise alone: strongest PSNRs of 8.30 to 9.42 dB (CM search) and
       6.98 to 7.96 dB (CL job). At 33 dB-Hz: 10 of 10 seeds, in 475
       seconds.

The earlier default run was made on the full ``mgn_top`` with seed 1. It took 12
minutes of wall time on a machine shared with other runs (8.6 minutes of
CPU time). Every test passes except the ones below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``reset_values``
     - Fails. ``wipe.FILL_POS`` reads ``0x80000000`` after reset, the
       register table gives 0. All other registers read their reset values.
   * - ``c_header_matches``
     - Fails. The header holds the control window only and gives a reset
       value for ``ID`` alone, so every register of the other seven windows
       is missing from it.
   * - ``pass_time_target``
     - Fails. The intervals between pass completions were 98,463, then
       34,845, 34,776, 34,845, 34,776, 34,845 and 32,775 cycles. The steady
       intervals meet the 36,000-cycle target, the first does not. The
       single-pass latency from push was 61,623 cycles. The eight-pass
       report equals the model's.
   * - (simulator exit)
     - The grid unit's checker (``frame_without_gaps``) fires at the aborts
       in ``abort_mid_fft`` and ``abort_flush_and_late_abort``, so the run
       ends with a nonzero exit code although both tests pass.

The acceptance case and the review case were run on their own afterwards
(``MGN_LONG=1 COCOTB_TEST_FILTER=acceptance make test-top-perf`` and
``make test-top-review``), with the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``acceptance_cold_search_25dbhz``
     - Passes, in 174 seconds of wall time (168 seconds of simulation for
       9.7 ms of simulated time, most of it the live capture that four 2 ms
       passes need). The report and all 32,768 dump words equal the model's.
       After four passes the strongest peak is a noise cell (point 646,
       8.63 dB) and the signal is at point 1495.0, as expected. The full
       search is met on the model (``make acceptance``, see the model
       document), where the strongest peak is the right cell for all ten
       seeds after 1,000 passes.
   * - ``half_bin_signal_needs_sub_offsets``
     - Passes, in 31 seconds of simulation (40 to 88 seconds of wall time
       on a loaded machine). With ``NSUB`` = 2 the peak is in bin 5 at point
       181 with the signal at 181.0, PSNR 16.3 dB. With ``NSUB`` = 1 the
       strongest peak is a noise cell (bin 0, point 30, 6.6 dB) and the
       signal's cells reach at most 2.1 noise deviations above the noise
       mean. Both jobs are bit-exact to the model.

The tracking tests were run on their own with seed 1, with every bound
checker in, on a machine shared with other runs. The tracking bench also
runs under Verilator with every assertion on (``make test-trk-verilator``).
There the tracking checker's ``phase_held`` property once failed for
channel slots 1 and 2 of a lane as soon as slot 0 started. The RTL moved no
phase. Verilator 5.052 takes ``$stable`` of a net declared inside a generate
block from the block's first copy, so each slot compared its phase with
slot 0's. The property now indexes module-level arrays and runs in both
simulators, and a phase stepped without a sample, on slot 0 or on slot 2
alone, fires it under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-trk``
     - All six tests pass, in 267 seconds of simulation (11.7 ms of
       simulated time). ``closed_loops_bit_exact`` compared 369 dumps and
       368 loop words. ``epochs_on_both_streams`` compared 52 epochs of four
       channels through 494 firmware changes of both words.
       ``override_and_release`` stepped the carrier by 959.1 Hz at the
       release, against a bound of 960.1 Hz for the proportional and
       integral terms of one dump. ``handoff_from_outer_bin`` started the
       channel 1,005 ticks after the command, with the loaded phase 0.00005
       chips from the reported one and 0.265 chips from the signal (the
       grid's point is half a chip wide). Run again after the
       ``LATCH_VALID``, epoch field, lost-dump and hand-off mode changes
       with the same figures, in 288 seconds of simulation, and after the
       C/N0 change (with the model not yet changed) in 273 seconds.
   * - ``make test-trk``
     - All twenty-one unit tests pass after the subcarrier, start check,
       code jump and symbol-length changes, in 228 seconds of simulation,
       and again with seed 2 (``make test-trk trk_SEEDS=2``).
   * - ``make test-trk-verilator``
     - All twenty-one unit tests pass with every assertion on, in 53
       seconds of simulation after a 52-second build (run after the same
       changes).
   * - ``make test-lpa``
     - All nine unit tests pass, in 44 seconds of simulation (run after the
       epoch field, lost-dump, ``HOLD``, hand-off mode and C/N0 changes).
   * - ``make acceptance-trk`` (100 passes, 600 ms of tracking, before the
       refine job and the interrupt wait)
     - Stopped unfinished after 42 minutes, at 112 ms of the 740 ms of
       simulated time the case then needed. The report (PSNR 19.5 dB, bin
       14) and the hand-off (loaded phase 0.012 chips from the reported one,
       carrier 368 Hz off) were right.
   * - ``make acceptance-trk MGN_ACCEPT6_PASSES=4 MGN_ACCEPT6_MS=260``
       (before the refine job)
     - Fails on the C/N0 estimate. All 295 dumps and loop words equal the
       model chain, and the channel, started 370 Hz and about 0.31 chips
       off, showed phase lock 294 ms after the start. The C/N0 estimate was
       38.5 dB-Hz for a 45 dB-Hz signal, and no bit-sync decision was made
       in 295 dumps. It ran for 86 minutes after a 195-second build.

The next runs were made with the bench that sleeps on ``irq`` and with the
loop-assist checker added to ``dv/tests/top/long.f``, so every long run now
has all the bound checkers of ``dv/tb/tb.f``. The machine was shared with
other simulations and syntheses throughout (load average 18 to 33 on 8
cores), so the Verilator process got about half a core.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-trk`` on the RTL before the ``LATCH_VALID``, epoch
       field, lost-dump and hand-off mode changes, with the three new tests
     - The six earlier tests pass with the interrupt wait. The three new
       ones fail as they must: ``latches_stay_valid_until_read`` reads
       ``LATCH_VALID`` = 0 a third of a period after every epoch,
       ``queue_overflow_under_hold`` gets ``pslverr`` on the ``CTRL``
       write, and ``handoff_into_each_mode`` sees mode 2 with both codes
       taken (``RESULT`` 1). 696 seconds of wall time. The overflow test was
       changed after this run (words in force fed to the queue model, dump
       pages read in pieces during the drain), after its failing write.
   * - ``make test-top-trk`` on the RTL with those changes and the S3 term
       of the C/N0 estimator
     - All nine tests pass, in 551 seconds of wall time (15.6 ms of
       simulated time). ``closed_loops_bit_exact`` compared 369 dumps and
       368 loop words, ``epochs_on_both_streams`` 52 epochs through 462
       word changes, ``override_and_release`` 271 dumps (release step
       959.8 Hz against a bound of 960.8 Hz), and ``handoff_from_outer_bin``
       started 1,005 ticks after the command with the phase 0.00005 chips
       from the reported one. ``latches_stay_valid_until_read`` read 16
       latches, all valid and exact. ``queue_overflow_under_hold`` dropped 8
       dumps, and 129 loop words and 138 dumps equal the model, with bit
       sync on epoch 6. ``handoff_into_each_mode`` took six hand-offs and
       refused mode 2 with both codes with ``MODE``. The overflow test alone
       had failed once before on this RTL, on bench faults: the queue model
       got NCO words of zero, a word read could straddle an update (the
       bench now reads ``FREQ_TICK`` before and after the words), and reading
       a whole dump page during the drain took long enough to miss two
       updates.
   * - ``make acceptance-trk ACCEPT6_ARGS=--skip-build`` with 20 passes and
       three sub-offsets in the cold job
     - Refused at push with reason 3 (cells): 16 rotations × 3 sub-offsets
       × 2,048 points is over 32,768. This is why the sub-offsets moved to
       a refine job on one rotation.
   * - ``make acceptance-trk MGN_ACCEPT6_MS=450 ACCEPT6_ARGS=--skip-build``
       (4 + 10 passes), on the RTL before the changes
     - Stopped 10 ms into tracking to free the machine for the changed RTL.
       The cold job put the peak in rotation +6 (bin 14, PSNR 11.1 dB,
       370 Hz from the signal) and the refine job in its first sub-offset
       (PSNR 16.5 dB, 36 Hz from the signal). The hand-off started 1,009
       ticks after the command (a code period is 20,460), with the loaded
       phase 0.0001 chips from the reported one and 1.77 chips behind the
       signal at the antenna, which is 0.22 chips from the code the channel
       sees after the 1.55-chip filter delay. The simulation ran at 3.0 to
       3.5 ms of simulated time per minute in both the job and the tracking
       phase, so the interrupt wait leaves the design's own evaluation as
       the cost.
   * - ``make acceptance-trk MGN_ACCEPT6_REFINE=4 MGN_ACCEPT6_MS=400
       MGN_ACCEPT6_BS_MIN=4`` on the changed RTL (the tracking and
       loop-assist RTL as merged, before the later ``LATCH_VALID``
       read-order and ``GEN_CTRL`` race fixes in the tracking register
       window)
     - Passes. The cold job put the peak in rotation +6 (bin 14, PSNR
       13.5 dB, 370 Hz from the signal) and the refine job in its first
       sub-offset (PSNR 13.9 dB, 36 Hz from the signal). The hand-off started
       1,009 ticks after the command (a code period is 20,460 ticks), with
       the loaded phase 0.0001 chips from the reported one, 1.76 chips behind
       the signal at the antenna and so about 0.21 chips from the code the
       channel sees, and the carrier 36.4 Hz off. All 199 dumps and 199 loop
       words equal the model chain. Phase lock came at dump 123, 124 ms after
       the start. The C/N0 windows read 26.2, 40.3, 40.9, 41.0, 45.0 and
       43.3 dB-Hz, the last two after the lock, against 45 dB-Hz. Bit sync
       decided at dump 148 on epoch 9, the data edge, and the aligned dumps
       begin on data bit edges. Tracking ended 200 ms after the start. The
       build took 470 seconds and the run 4,542 seconds for 211 ms of
       simulated time (2.8 ms a minute).

Every run above predates the C/N0 estimate in dB-Hz. After that change the
tracking tests were run again with seed 1 and every bound checker in, on a
machine shared with other simulations. ``test_top_trk_cn0`` has no group
in the bench yet, so it ran as ``make test-top-trk
top_MODULES=test_top_trk_cn0``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-trk top_MODULES=test_top_trk_cn0`` on the RTL before
       the change, with the model already changed
     - Fails as it must. ``CN_CFG`` reads ``0x01000200`` after reset, and
       all four windows read 65,535 where the model gives 12,105 to 12,914
       (47.3 to 50.4 dB-Hz), so ``CLOCK`` never clears. The 129 dumps and
       128 loop words equal the model chain. 304 seconds of wall time.
   * - ``make test-top-trk top_MODULES=test_top_trk_cn0`` after the change
     - Passes. The windows read 47.29, 50.44, 50.45 and 49.74 dB-Hz, equal
       to the model fed the design's dumps, and ``CLOCK`` was set, held,
       cleared with the ``CNLOSS_EVT`` bit and the ``CN_LOSS`` status, and
       set again. Phase lock came at dump 16. The three windows after it
       average 50.21 dB-Hz against 49.86 dB-Hz at the correlators. All 129
       dumps and 128 loop words equal the model chain. 372 seconds of wall
       time.
   * - ``make test-top-trk`` after the change
     - All nine tests pass, in 961 seconds of wall time (15.6 ms of
       simulated time), with the same 369 dumps and 368 loop words, 52
       epochs through 462 word changes, release step (959.8 Hz against
       960.8 Hz), hand-off figures and queue figures as before it.
   * - ``make model-test`` after the change
     - All 374 tests pass in 143 seconds, the C/N0 tables, formula and
       thresholds of ``dv/model/tests/test_lpa_cn0.py`` among them.
   * - ``make acceptance-trk MGN_ACCEPT6_PASSES=4 MGN_ACCEPT6_REFINE=0
       MGN_ACCEPT6_MS=40`` after the change, a short check of the harness
     - Fails on phase lock, as a start from the cold job alone must (the
       carrier was 370 Hz off at the hand-off and settled 500 Hz off). The
       final status was read after the last loop word, and all 81 dumps and
       81 loop words, and ``PLOCK``, ``CLOCK`` and CN0 (31.3 dB-Hz), equal
       the model. The C/N0 windows read 27.8 and 31.3 dB-Hz. The build and
       run took 48 minutes. The full case was not run here.

Long runs on the final RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made on the release RTL (commit ``1c1fb5e``, whose
``rtl/`` is that of the release) under Verilator with every bound checker
(``dv/tests/top/long.f``), from one build shared by the first four
(``long_run.py --obj-dir``, 128 s). The build makes only the testbench
public, as the coverage build does. ``make test-top-confirm-long`` makes
its own coverage build and ran its five modules side by side on it
(``CONFIRM_LONG_ARGS=--jobs 5``). The machine was shared with the twelve
unit layouts, the full synthesis and the netlist simulation (load 3 to 30
on 8 cores), so the wall times are long against the processor times.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make acceptance-trk`` (4 cold passes, 10 refine passes,
       ``BS_MIN`` 8, at most 600 ms of tracking)
     - Passes. The cold job put the peak in bin 14 (PSNR 12.2 dB, 370 Hz
       from the signal) and the refine job in its first sub-offset (PSNR
       16.5 dB, 36 Hz from the signal). The hand-off started 1,007 ticks
       after the command, with the loaded phase 0.0001 chips from the
       reported one and the carrier 36.3 Hz off. All 330 dumps and 330 loop
       words equal the model chain. Phase lock came at dump 165 (166 ms
       after the start) and bit sync at dump 322 on epoch 3, the data edge,
       so the reset ``BS_MIN`` decides within the 340 to 360 dumps that the
       model chain gave before. The C/N0 read 44.1 dB-Hz at the end for
       45 dB-Hz, and the windows after the lock 41.5, 42.2, 43.2 and 44.1.
       5,437 s of wall time (2,187 s of processor time) for 348 ms of
       simulated time.
   * - ``make acceptance-l5-rtl`` (model seed 0, the whole snapshot, 11
       cold passes, a 10-pass PCND job on live capture, 40 NH passes on
       each of I5 and Q5, 40 dB-Hz)
     - Passes. Cold-search peak at point 14,955 (signal at 14,954.2, PSNR
       11.4 dB), live refine peak at 8,191 (signal at 8,191.35), NH10 phase
       3 on I5 and NH20 phase 15 on Q5 as played, every report and dump
       bit-exact to the model. 3,823 s (1,118 s of processor time).
   * - ``make test-top-segmented-gaps``
     - Passes. CM-like job 1,384,360 cycles a pass against 1,351,680 frame
       cycles (2.42 %), L5-like job 369,060 against 368,640 (0.11 %).
       2,877 s (845 s).
   * - ``make acceptance-l2c-rtl`` (two CM passes, one CL pass of 75
       planes)
     - Passes. Both CM passes (rows 18 and 19) and the CL pass are
       bit-exact to the model. After two passes at 30 dB-Hz the CM peak is
       not yet on the signal, and detection is not judged here. 5,010 s
       (1,883 s).
   * - ``make test-top-confirm-long`` (``MGN_LONG=1``, coverage build,
       ``CONFIRM_LONG_ARGS=--jobs 5``)
     - Every test passes: ``test_top_gpc`` 3 of 3 in 1,409 s (every NH10
       phase at three residual carriers), ``test_top_mcdd`` 2 of 2 in
       2,518 s, ``test_top_icm`` 3 of 3 in 569 s, ``test_top_icm_tones`` 4
       of 4 in 754 s (acceptance case 5 at full C/A length, report and dump
       equal to the model) and ``test_top_gpc_perf`` 3 of 3 in 1,193 s
       (GPCDD pass intervals 34,776 to 34,845 cycles, no tap stall, and the
       first 18 passes of the case 2 recipes bit-exact). 3,497 s of wall
       time for the target (4,534 s of processor time).

The model runs of acceptance cases 3, 4 and 5 were made again on the
current model with the default inverse schedule: ``make acceptance-l5``
(cell 20 of 20, NH10 19 of 20, NH20 20 of 20), ``make acceptance-l2c`` (CM
and CL in 10 of 10 seeds, two with the CL code's end inside the job) and
``python3 dv/model/confirm_runs.py tones`` (10 of 10 seeds, mean loss
0.85 dB). Their figures equal those before the schedule change.

The cost of the bound checkers was measured once on two tracking tests
(``test_top_trk``: ``closed_loops_bit_exact`` and ``override_and_release``)
with the shared build and with a build of the same files less
``dv/checkers`` (``long_run.py --no-checkers``), run side by side on an
otherwise quiet machine. They took 52.7 s and 44.7 s of processor time,
so the checkers add about 18 %.
The loss of lock at full C/A length is run on the model only
(``dv/model/tests/test_trk_model.py``).

One coverage run was made with the register, reset, queue, job and corner
modules. The grid unit's checker stopped it at the first abort (Verilator
stops on a failed assertion), so the last four corner tests did not run.
The 26 tests before it gave the same results as in the simulator.
Over the files that count, it reached 95.0 % of lines (4,081 of 4,297) and
91.0 % of branches (1,562 of 1,717). The lowest were the RAM wrappers
(about 30 %), ``mgn_fft_delay`` (67 % of lines) and ``mgn_cgen_core`` (78 %
of lines and 59 % of branches, since the modules of that run use
single-register codes only).

Acceptance case 3: L5 with NH synchronization
---------------------------------------------

The case follows the L5 flow of the design. A cold search runs as
segmented jobs on a frozen snapshot. Then, on live capture, a short PCND
job finds the code phase again, and one MCDD job on I5 and one on Q5
follow, each starting on a code-period boundary that firmware
extrapolates from the peak before it. The signal is PRN 5 on stream B at
20.46 Msps, band L5, with both components at equal power from the model's
signal generator: I5 with NH10 and random 100 sps data symbols, and Q5
with NH20 in quadrature. The requirements give no C/N0 for this case. We
use 40 dB-Hz on each component, because open-sky L5 signals usually
arrive at 45 dB-Hz or more per component and we want a partly shadowed
start.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Jobs
   * - Cold search
     - 20 segmented PCND jobs on the 262,144 samples of a one-shot
       snapshot, N = 8192 and S = 5 (20,480 points a code period). Each
       job keeps one row of 4,096 points over four carrier bins 500 Hz
       apart, and together they cover the code period over 16 bins from
       −3,750 to +3,750 Hz. Every job runs 11 passes, the most that the
       snapshot holds for the last row. Firmware keeps the job with the
       highest PSNR. The snapshot and the 20 jobs take 1.33 s.
   * - Refine job
     - PCND on live capture from 1.35 s on, N = 8192 over one code period,
       10 passes, at the found bin's carrier, over a window of 128 points
       around the extrapolated code phase. A 500 Hz bin leaves up to
       2.6 chip/s of code-rate error, which is 3.5 chips after 1.35 s, more
       than four candidates can span.
   * - NH job on I5
     - MCDD on live capture right after the refine job, N = 8192, 40
       passes, at the found bin's carrier, so the residual carrier is what
       the cold search leaves (up to 250 Hz plus the bin-edge error). Four
       table candidates sit at the predicted point −1 to +2, ``LAG_SHIFT``
       is 4, and the generator fields carry NH10 with ``OVL_EN`` 0.
   * - NH job on Q5
     - As on I5 from 1.45 s on, with the Q5 code and NH20

The cold search is right when its strongest peak lies within one point of
the signal's code phase at ``REF_TICK`` and its bin carrier within 300 Hz
(half a bin plus 50 Hz) of the signal's Doppler. An NH job is right when
the reported phase is the overlay bit index of the code period that fills
the job's first block. The Doppler is drawn from ±3,750 Hz and the code
phase from the whole period. Seed k starts the live jobs k mod 10 ms (I5)
and k mod 20 ms (Q5) later than seed 0, so that the seeds meet many
overlay phases. The case passes when each of the three decisions is right
in at least 90 % of the seeds.

Model results
~~~~~~~~~~~~~

``make acceptance-l5`` runs the case on the bit-accurate model and prints
its wall time. It was run with ``ACCEPT_L5_JOBS=1`` on seeds 0 to 19. The
script checks first that the generator fields give the published I5 and
Q5 codes and that every descriptor is accepted at push.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Decision
     - Outcome
   * - Cold search
     - Right cell in 20 of 20 seeds, strongest-peak PSNR 11.5 to 15.2 dB,
       no grid saturation
   * - Refine job
     - Peak within 0.87 points of the signal in every seed
   * - NH10 phase on I5
     - Right in 19 of 20, over nine of the ten phases (phase 5 did not
       occur). Seed 9 decides phase 4 for 2.
   * - NH20 phase on Q5
     - Right in 20 of 20, every phase once
   * - Whole run
     - Passes, 612 s of wall time on one process (23 to 36 s a seed)

Two earlier runs of the same seeds had no refine job. With the NH jobs at
0.5 s and 0.6 s, before the cold search could have ended, the I5 phase
was right in 18 of 20 (seeds 12 and 18 wrong) and the Q5 phase in 20.
Run again with the data symbols left out of the signal, seeds 12 and 18
decide the right phase with margins 50 to 230 times larger, so those
misses come from data transitions at NH10 period boundaries. With the NH
jobs at 1.35 s and 1.45 s (``--no-refine``) the run fails: I5 right in 17
and Q5 in 18. Seeds 14 and 16, with the signal 268 and 248 Hz from its
bin centre, lose both phases because the extrapolated code phase is more
than two points off, beyond the four candidates.

Design results
~~~~~~~~~~~~~~

``test_top_l5`` runs the cold-search job whose cells hold the signal,
then the refine job and the I5 and Q5 NH jobs, each pushed while its
start tick is still ahead of capture so that the snapshot reader waits for
capture. It compares each report, the cold-search dump and every
confirmation result register with the model, and checks that each live
report arrived only after capture had passed the job's last sample.
``make test-top-l5`` runs a short form in the simulator (two cold-search
passes, two refine passes and three NH passes at 45 dB-Hz, the signal in
row 0 at 1,027 Hz). ``make acceptance-l5-rtl`` runs the full form under
Verilator on the signal of the model's seed 0 (the whole snapshot, 11
cold-search passes, ten refine passes and 40 NH passes at 40 dB-Hz).
Neither is in CI. The live jobs start as soon as capture is re-armed after
the single cold-search job, about 0.1 s after the snapshot.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-top-l5``
     - Fails on ``REF_TICK`` alone. The cold-search report and its 16,384
       dump words equal the model's, and the peak is at point 1,460 in the
       1,250 Hz bin with the signal at point 1,460.4 and 1,027 Hz (PSNR
       14.0 dB). The refine job and both NH jobs were pushed 22,558, 9,027
       and 15,615 samples ahead of capture, and their reports and result
       registers equal the model's. The refine peak is at point 0 with the
       signal at 8,191.6. ``REF_TICK`` of the cold-search job lies one code
       segment (4,092 samples) after the start, where the signal is 4,096
       points from the reported peak, so the test fails as the interface
       defines ``REF_TICK`` and goes on from the middle pass's period
       start. With three passes the NH phases are not judged. 1.85 million
       core cycles in 564 s of wall time. A run before the refine job was
       added gave the same result.
   * - ``make acceptance-l5-rtl`` (seed 0)
     - Passes. This run was made before the refine job was added, so the
       NH jobs started from the cold search's peak. The signal (1,027 Hz,
       both components at 40 dB-Hz) sits in row 3 and the bins from
       250 Hz. The cold-search job with 11 passes on the full one-shot
       snapshot gives a report and dump equal to the model's, with the
       peak at point 14,955 in the 1,250 Hz bin, the signal at point
       14,954.2, and PSNR 12.9 dB. Its ``REF_TICK`` falls five segments
       (one whole period) after the start, so it agrees with the code
       phase. The I5 job, pushed 20,996 samples ahead of capture, reports
       NH10 phase 1 and the Q5 job, 15,731 samples ahead, NH20 phase 3,
       both the signal's phases and both on the candidate at point 8191
       (the signal at 8,191.4 and 8,191.5). Reports and result registers
       equal the model's, with no grid or FFT saturation. 10.1 million core
       cycles (165 ms of simulated time) in 2,556 s of wall time, of which
       4.9 million from the wait for the full snapshot to the cold-search
       report.
   * - ``make acceptance-l5-rtl ACCEPT_L5_RTL_ARGS="--skip-build --env MGN_L5_SEED=1"``
     - Passes, also without the refine job. The signal of seed 1
       (88.7 Hz) sits in row 0 and the bins from 250 Hz. The cold-search
       report and dump equal the model's, with the peak at point 1,014 in
       the 250 Hz bin and the signal at point 1,014.0 (PSNR 14.3 dB). The
       I5 job, 8,406 samples ahead of capture, reports NH10 phase 1 and
       the Q5 job, 15,830 samples ahead, NH20 phase 3, both right and both
       on the candidate at point 0 (the signal at 8,191.7 and 8,191.6),
       with reports and result registers equal to the model's and no grid
       or FFT saturation. 10.1 million core cycles (164 ms of simulated
       time) in 2,736 s of wall time.

The full form with the refine job was started under Verilator (``make
acceptance-l5-rtl``, seed 0) on the design with seven-bit planes and the
default inverse schedule. On a machine with a load average near 20 on 8
cores it got about a third of a core, and after 80 minutes of wall time
(24 minutes of CPU) it had not yet reached the cold-search report, so it
was stopped unfinished. The full form has therefore still not run on the
design, and the two runs above predate the refine job, the segmented
``REF_TICK`` fix, the plane change and the default inverse schedule. The
other 19 cold-search jobs of a full search and the other seeds were run on
the model only.

BOC acceptance case
-------------------

The case is defined in the model document (BOC acceptance case). On the
model, ``make acceptance-boc`` passes: the right cell and bin above the
noise-only threshold in 20 of 20 seeds (18 needed), threshold 8.531 dB
from 100 noise-only searches, 1,895 s on one process.

The architecture asks for nine single-bin jobs of 16,384 cells, one for
each bin. The interface document limits a segmented ``WIN_LEN`` to 8,192
points (and the push check refuses more, reason 8), so the case runs as
18 jobs, two half-code windows for each bin, with the same 147,456 cells
and the same threshold over the whole search.

``make acceptance-boc-rtl`` runs one seed (3 by default) through the top
under Verilator: stream A at 4.092 Msps captured one-shot after a
20.46 Msps capture of stream B gives the tick of the first sample, the
snapshot threshold from the model's output level, the pilot code loaded
into the code memory, and all 18 jobs with every report and grid dump
compared with the model. The test takes the signal's code phase at the
job start behind the decimation filter's group delay (6 ticks at
4.092 Msps, front-end document), and judges the strongest job right when
its point lies within a quarter chip of that phase and its carrier within
75 Hz of the signal.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - Seed 0 at commit ``0c36a58``, the RTL of this tree
     - Passes. All 18 reports and grid dumps equal the model's. The
       strongest job is the second half-code job of the +125 Hz bin (PSNR
       12.32 dB, point 11,953, the signal at 11,952.7 and +137 Hz, 0.30
       point away), as on ``d3cd804``. 4,538 s of simulation after a
       164 s build, on a machine shared with a netlist simulation and CI
       (``make acceptance-boc-rtl MGN_BOC_SEED=0``).
   * - Seed 3 at commit ``6b1ecc0`` (the RTL before the repairs)
     - Fails its bin check. All 18 reports and grid dumps equal the
       model's. The strongest job is the second half-code job of the
       −500 Hz bin (PSNR 11.87 dB, point 12,493, the signal at 12,492.99),
       while the signal lies at −414.4 Hz, 85.6 Hz from that bin. The
       −375 Hz bin gives 11.57 dB at the same point. 4,229 s of simulation
       after the build.
   * - Seed 0 at commit ``d3cd804`` with the group delay in the test
     - Passes. All 18 reports and grid dumps equal the model's. The
       strongest job is the second half-code job of the +125 Hz bin (PSNR
       12.32 dB, point 11,953, the signal at 11,952.7 and +137 Hz).
       3,861 s of simulation. This RTL predates the closing changes.
   * - Seed 0 at commit ``65406ea``, without the group delay in the test
     - Failed its cell check with the same reports: the test put the
       signal at point 11,951.5, 1.5 points from the strongest cell,
       because it took the code phase of the signal at the ports. The
       model script, which plays its signal straight at 4.092 Msps, judged
       the same cells right.

The hand-off step at 40 dB-Hz is defined and measured in the BOC document
(Hand-off in the acceptance case). ``make acceptance-boc-handoff`` runs it
on the model and ``make acceptance-boc-handoff-rtl`` runs one seed through
the top under Verilator. The top runs only the two jobs of the bin that the
model's whole search picks on the same snapshot, and checks that the
stronger of them is the model's strongest job, because the model run above
and the acceptance runs show the whole search right. The strongest report
is handed off through ``HO_CTRL`` with its sequence number as it stands,
and the channel tracks with the BOC document's set-up.
``MGN_BOC_HO_RECENTRE=1`` searches a second-half peak again in a
first-half window first, as the earlier runs below did. The RTL run takes
seed 0 by default. Its signal (+137 Hz) lies in a second-half window of
the +125 Hz bin, so the one run covers both the hand-off's use of
``WIN_START`` and a code rate above 1.023 Mchip/s, which the start check
refused before its margin. Every report, grid dump, hand-off word, tracking
dump, loop word, jump, ``SPM_STATUS``, ``CH_STATUS`` and epoch latch is
compared with the model. The test passes on phase lock, a mean carrier
within 5 Hz of the signal over the last 100 dumps and a latched code phase
within 0.15 chip of the signal. A short run with 20 ms of tracking went at
0.2 ms of simulated time per second of wall time, so the tracking time is
350 ms, which with the time before the hand-off fits in about 35 minutes.
The bench sleeps until a dump raises ``irq`` and reads ``JUMP_TICK`` and,
until the lock, ``CH_STATUS`` once per dump.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make acceptance-boc-handoff``
     - Passes, 20 of 20 seeds. The right cell and bin above the threshold
       of the 4-pass search in 20 of 20, ten strongest reports in a
       second-half window handed off as they stand, and no hand-off
       refused (BOC document, Results). 562 s on one process. Before
       the two changes it passed 9 of 20, with the hand-off refused
       (``BOC_RATE``) in the 11 seeds from +67 Hz up.
   * - ``make acceptance-boc-handoff-rtl`` (seed 0, 4 passes, 350 ms of
       tracking)
     - Passes. The model's search picks the second-half job of the
       +125 Hz bin (PSNR 14.57 dB, point 11,953, the signal at 11,952.7),
       and both jobs of that bin give reports and dumps equal to the
       model's. The second-half report, handed off as it stands, loads
       words equal to the model's, ``CODE_FREQ`` 0x40000056 included, and
       the start is taken at 30.4 ms of the play, 0.075 chip late and
       12.0 Hz off. ``PLOCK`` is set 43 ms after the start and never lost,
       and the monitor makes no jump. All 350 dumps and loop words,
       ``SPM_STATUS`` (no event), ``CH_STATUS`` (C/N0 38.9 dB-Hz) and the
       latch equal the model. At the end the latched code phase is 0.026
       chip from the signal and the mean carrier 0.19 Hz from it. 381 ms
       of simulated time in 1,904 s of wall time after a 63 s build.
   * - ``make acceptance-boc-handoff-rtl`` with one pass and 20 ms of
       tracking, seed 0, on the design before the hand-off took
       ``WIN_START``
     - Fails at the hand-off, as it should. Both jobs' reports and dumps
       equal the model's, and the design loads ``HO_CHIP`` 1,291 where the
       model gives 3,337, 2,046 chips (half the code) away, with every
       other hand-off word equal.
   * - ``make acceptance-boc-handoff-rtl`` (seed 3 with
       ``MGN_BOC_HO_RECENTRE=1``, 4 passes, 350 ms of tracking), on the
       design before the hand-off took ``WIN_START``
     - Passes. The model's search picks the second-half job of the
       −375 Hz bin (PSNR 15.23 dB, point 12,493, the signal at 12,493.0),
       and both jobs of that bin and the re-centred job give reports and
       dumps equal to the model's. The second-half report handed off as it
       stands loads words equal to the model's, 2,045.75 chips from the
       signal, and that channel is stopped. The re-centred report starts
       channel 0 at 41.9 ms of the play, 0.300 chip late and 39.4 Hz off.
       The monitor's first window jumps toward VE 100 ms after the start,
       and ``PLOCK`` is set at 154 ms and never lost. All 350 dumps and
       loop words, the jump, ``SPM_STATUS`` (one event), ``CH_STATUS``
       (C/N0 38.1 dB-Hz) and the latch equal the model. At the end the
       latched code phase is 0.049 chip from the signal and the mean
       carrier 0.32 Hz from it. 392 ms of simulated time in 1,910 s of
       wall time on a shared machine.
   * - ``make acceptance-boc-handoff-rtl`` with one pass and 20 to 25 ms of
       tracking, seeds 0 and 3, before the rate check's margin (short runs
       while the test was written)
     - Reports and dumps equal the model's. The top refuses the hand-off
       of a report from the +125 Hz bin (seed 0) and from the +250 Hz bin
       (seed 3, whose one-pass search picks the wrong bin) with result
       ``CH_CONFIG`` and ``REFUSE`` reason 5, as the model does.

Faults found while closing the BOC addition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The closing work found five faults. Each is mended, and each has a test
or proof that fails without the mend.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault
     - Mend
     - Shown by
   * - A side-peak monitor waiting for its own jump ignored the channel
       for good when the full queue dropped the dump that held the jump
     - The queue carries a dropped dump's ``JUMP`` flag to the channel's
       next queued dump (loop-assist document, Dump queue)
     - ``lpa_wait`` and ``lpa_queue`` proofs, ``side_peak_jump_dump_dropped``
       of the lpa bench, ``jump_dump_dropped`` of ``test_top_boc``
   * - The BOC rate checks refused every BOC(1,1) job, start or hand-off
       at 4.092 Msps with a positive code Doppler, because that rate sits
       exactly at two samples per half-period
     - Both limits sit 2^-11 above two points or samples per half-period
       (BOC document, Checks)
     - ``make acceptance-boc-handoff`` (9 of 20 before, 20 of 20 after),
       the limit cases of the ctl, trk and top-level benches
   * - The hand-off read a segmented report's window index as the code
       point, so a peak in a window that does not start at 0 was handed
       off half a code away
     - The hand-off keeps ``WIN_START`` and the segment fields and takes
       p = (``WIN_START`` + c) mod (S × H) (loop-assist document, Hand-off)
     - ``handoff_segmented`` of the lpa bench, ``make
       acceptance-boc-handoff-rtl`` seed 0
   * - The lane seek misplaced a code of one chip, whose prompt lies two
       code periods after the walk's start
     - The seek starts two periods early for such a code
     - the lane bench (``make test-cgen_lane``)
   * - The RTL acceptance test took the code phase of the signal at the
       job start without the decimation filter's group delay (6 ticks at
       4.092 Msps), and judged a right cell 1.5 points off
     - The front-end document states the delay, the model gives it
       (``GROUP_DELAY_TICKS``) and the test subtracts it
     - ``make acceptance-boc-rtl``

Netlist checks
--------------

``make gls`` synthesizes the whole design as ``make synth`` does (slow
corner, SRAM macros, ``build/synth/mgn_top.v``) and then runs two tests of
the top-level bench on that netlist in the simulator. ``make gls-sim``
runs the same tests on the netlist already in ``build/synth``, and
``GLS_MODULES`` picks one of them. Neither is in CI. The simulation is
four-state with no random start, so every flop and every macro word starts
at X. It is also zero-delay, because the cell models' timing is switched
off. The tests and the simulator's results land in ``build/gls``.
``make gls-rtl`` runs the same test modules on the RTL from X with every
unit checker bound, which takes seconds and is the first check of a new
netlist test.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Part
     - Contents
   * - ``build/synth/mgn_top.v``
     - The flat netlist in place of ``rtl/mgn_top.f``, with the kit's
       standard-cell Verilog models
   * - ``dv/tests/gls/sram_models.sv``
     - A stand-in for every SRAM macro that the RAM wrappers can select,
       built on the library bench's stand-ins
       (``dv/tests/lib/sram_models.sv``). A two-port read that meets a
       write to its address returns inverted data. The stand-ins ignore an
       access whose enable is X, where silicon would corrupt a word, so a
       checker in each of them fails the run on an X enable, or an X
       address with the enable set, once ``rst_core_n`` is high.
   * - ``dv/tests/gls/mgn_gls_flop_probe.sv``
     - Bound into every flop and latch cell. It prints every one whose
       output is still X 16 core cycles after the first release of
       ``rst_core_n``, and ``dv/tests/gls/flops_unknown.py`` sums them up
       by unit and register in ``build/gls/flops_unknown.txt``. A run
       without a single such line fails, because then the probe did not
       run.
   * - ``dv/checkers/mgn_top_chk.sv``
     - The port checker, as in the RTL bench. The unit checkers are left
       out, because they bind to RTL modules that the flat netlist no
       longer has.
   * - ``dv/tb/mgn_tb.sv``, ``dv/tests/top``
     - The testbench, sample player and cocotb helpers of the top-level
       bench, unchanged

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_gls_reset.control_outputs_known_after_reset``
     - Runs first, from X. Both resets are held low for 10 core cycles
       with the clocks running and released together at a falling edge of
       ``clk_core``. The front end is then put back into reset so that its
       counters hold, every register of ``doc/regs`` is read, the front
       end is released and the block idles for 200 cycles. From the first
       rising edge of ``clk_core`` on, ``pready``, ``pslverr``,
       ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``irq``
       must be 0 or 1 in every cycle. While ``rst_core_n`` is low,
       ``pready``, ``pslverr``, ``prdata``, ``awvalid``, ``wvalid`` and
       ``bready`` must be 0, and out of reset the fixed AXI fields
       (``awid``, ``awsize``, ``awburst``, ``awlock``, ``awcache``,
       ``awprot``, ``awqos``, ``wstrb``) must hold their values. Every
       register must read its reset value (WO and W1P registers read
       zero), and ``bready`` must be high at the end. Cycles in which
       ``prdata``, ``awaddr``, ``awlen``, ``wdata`` or ``wlast`` has X
       bits are only counted in the log.
   * - ``test_gls_job.coherent_127_256_one_bin_netlist``
     - The shortest job that still runs the whole chain. The 127-chip test
       code runs at 127/256 × 20.46 Mchip/s, so one code period spans
       exactly 256 samples at 20.46 Msps. A coherent job with 256 points,
       one rotation bin, one pass and a grid dump reads those 256 samples
       (``SPP`` = 256), which capture takes in 768 core cycles. The player
       starts after 8 quiet lines, the bench polls the snapshot tag until
       the session starts, reads its first tick and pushes the job while
       capture goes on, and it polls ``RING_WR`` every 32 cycles. The
       report (all 32 words) and the 256 dump words must equal the
       model's, and the port checks of the reset test hold in every
       cycle. On the RTL the report is in the ring 2,812 core cycles
       after the start.
   * - ``test_gls_job_long.coherent_127_256_four_bins_netlist``
     - The earlier job, kept for a faster machine: four rotation bins and
       one pass of the code at 1.023 Mchip/s (2,540 samples) on 2,640
       captured samples, with 1,024 dump words. It needs 12,704 core
       cycles and runs only when ``GLS_MODULES`` names it.

Results
~~~~~~~

The release netlist came from commit ``1c1fb5e``, whose ``rtl/`` is
that of the release. It has 1,065,062 cells and 158,187 registers, and
synthesis estimates its worst setup slack at +3.21 ns (a notch stage of
``mgn_fe``). The machine was shared with the unit layouts and the long
simulations, at a load average of 3 to 30 on its 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make synth SYNTH_THREADS=1``
     - 56 minutes on the shared machine
   * - ``make gls-sim GLS_MODULES=test_gls_reset``, ``GLS_THREADS=1``
     - Passes. Every control output is known from the first cycle and
       stays known, the in-reset values and the fixed AXI fields are right,
       and all 548 registers read their reset values. ``wdata`` and
       ``wlast`` had X bits in all 3,409 sampled cycles (no write was
       made), ``prdata``, ``awaddr`` and ``awlen`` in none. The register
       reads took 3,210 core cycles, and the simulation 2,736 s at 1.3
       cycles a second, 7.4 GB at most.
   * - ``make gls-sim GLS_MODULES=test_gls_reset``, ``GLS_THREADS=2``, on
       the netlist of commit ``6b1ecc0`` (``make synth``: 1,257,860 cells)
     - Passes. Every control output is known from the first cycle and
       stays known, and all 1,476 registers of the grown register map
       read their reset values, in 9,655 core cycles. 2,934 s of
       simulation at 3.4 cycles a second.
   * - ``make gls-sim GLS_MODULES=test_gls_job``, ``GLS_THREADS=1``, on the
       same netlist
     - Passes. Report and 256 dump words equal to the model, 2,812
       cycles, 949 s of simulation.
   * - ``make gls-sim GLS_MODULES=test_gls_job``, ``GLS_THREADS=1``
     - The four-bin job, now ``test_gls_job_long``. Not finished. The
       first 500 of the 12,704 core cycles took 618 s (0.81 cycles a
       second), and the next 500 had not finished 11 minutes later, so the
       run would have needed four hours or more. It was stopped after
       1,300 s with no port fault in the log, and the job report and dump
       were not compared. The simulator held 11.2 GB.

A third netlist was synthesized for the one-bin job from commit
``0c51d74``, whose ``rtl/`` and ``syn/`` equal those of ``1c1fb5e``. It
has the same 1,065,062 cells, 158,187 registers and +3.21 ns of worst setup
slack. It does not contain the changes of rows U2 to U4 of
:doc:`design_review`, which came later. The load average was below 1
during synthesis and 7 to 33 during the simulations.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make synth SYNTH_THREADS=4``
     - 4 minutes
   * - ``make gls-sim GLS_MODULES=test_gls_job GLS_TIMEOUT=480`` with
       ``GLS_THREADS`` 1, 2 and 4, one after the other
     - Eight minutes each, cut off by the time-out, to pick the thread
       count. One thread reached 1,100 core cycles in 428 s of simulation
       (2.6 cycles a second, load 1 to 3). Two threads reached 900 in
       443 s (2.0 cycles a second, load 3 to 10). Four threads passed reset
       but had not reached 100 cycles after six minutes (load 10 to 28)
       and got 44 % of a core. The load rose during the trials, so the
       figures compare roughly, but more threads never helped. Each held
       10.7 to 12.2 GB.
   * - ``make gls-sim GLS_MODULES=test_gls_job GLS_THREADS=1
       GLS_TIMEOUT=7200``
     - Passes. The report (all 32 words, eight valid peaks) and all 256
       dump words equal the model's, and no port fault was seen in the
       2,812 core cycles. The session started at core cycle 148 and the
       report was in the ring at cycle 2,812. Simulation took 1,137 s
       (2.47 cycles a second) and the whole target 1,171 s with the build,
       at 12.5 GB at most. ``wdata`` and ``wlast`` had X bits in 2,065 and
       2,082 of the 2,812 sampled cycles, which the test only counts. The
       probe again found 54,878 flops still X 16 cycles after reset, 132
       of them with a reset, as on the release netlist.

The netlist of this tree came from commit ``6c1f79d``, whose ``rtl/`` and
``syn/`` are those of this tree. It has 1,263,239 cells and 178,672
registers, and synthesis estimates its worst setup slack at +2.90 ns (a
notch stage of ``mgn_fe``). The machine was shared with the unit layouts,
two CI runs and a long Verilator run (load average 4 to 20).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make synth SYNTH_THREADS=2``
     - 5 minutes
   * - ``make gls-sim GLS_MODULES=test_gls_reset GLS_THREADS=2``
     - Passes. Every control output is known from the first cycle and
       stays known, and all 1,476 registers read their reset values, in
       9,655 core cycles. ``wdata`` and ``wlast`` had X bits in all 9,854
       sampled cycles (no write was made). 3,903 s of simulation at 2.5
       cycles a second. The probe found 59,966 flops still X 16 cycles after
       reset, 212 of them with a reset (the release netlist had 54,878 and
       132), all of them data or pipeline tags that no register read or
       control output showed.
   * - ``make gls-sim GLS_MODULES=test_gls_job GLS_THREADS=1``
     - Passes. The report (eight valid peaks) and all 256 dump words equal
       the model's, and no port fault was seen in 2,818 core cycles. The
       capture session started at core cycle 154 (148 before the repairs)
       and the report followed 2,664 cycles later, as before. 890 s of
       simulation.

Earlier netlists, before the tracking, loop-assist, C/N0 and restart
changes, passed the same reset test (547 registers then) at 2.2 cycles a
second, and the job test was stopped unfinished on them as well. Both
test modules passed on the RTL of that time in the simulator from X
(15.5 s), but they were not run on the RTL of this release.

The probe found 54,878 flops of the release netlist still X 16 cycles
after reset, 132 of them in registers with an asynchronous reset.
Every unit except the code generator and the tracking channels has some.
54,746 of them have no reset: memories built from flops (the writer's
word FIFO, the queue RAM's output stage), pipeline data and the first and
last flags that travel beside it, job fields copied at job start, and the
row select of each macro-tiled RAM.

The other 132 have a reset but are loaded in every cycle from unreset data,
so the reset value lasts one cycle. They are the candidate tap's payload
(``det_tap_re``, ``det_tap_im``, ``det_tap_stat``, ``det_tap_pass`` and
``wb_value_1`` in ``u_det.u_tap``) and the high halves of the noise sums
(``sum_high_addend`` and ``sumsq_high_addend`` in ``u_pk.u_noise``). The
valid flags beside them (``det_tap_valid``, ``wb_valid_1``,
``sumsq_high_valid``) are reset.

On the earlier netlist we screened the names of all 2,104 registers for
state, valid, count, pointer, enable and request registers, and read the
RTL of those that looked like control. The notch stages' ``s1_engaged`` to ``s6_engaged``
and the grid's ``first_cell_q`` and ``left_full_q`` are data beside a
reset valid flag. The fill unit's ``pending_steps_q`` is read only by the
later blocks of a job, after the job's first block has written it. The
screen found no control register left X, so no case is raised, but it
went by names and did not open the RTL of every register. The RTL review
(:doc:`rtl_review`) then classified every register without reset from the
RTL itself and found ten control registers of the carrier wipe among them,
each loaded at job start before any use (row U2 of :doc:`design_review`).
They have a reset now, but the netlists above were synthesized before that.

Synthesis reports 1,832 register bits that it turned into constants, and it
takes an unreset one among them to power up at its constant. Those flops
are never X in the netlist, although the RTL starts them at X, so the
reset test cannot see them.

Limits of the netlist checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The simulation is zero-delay, with no SDF and no timing checks, so it
  shows logic and X behaviour only. Timing is known only from the synthesis
  estimate.
* The macros are the project's stand-ins, not the kit's models.
* One job has run on a netlist to the end, the one-bin coherent job of
  ``test_gls_job``. It covers a single bin, pass and detector, and the
  four-bin job of ``test_gls_job_long`` (12,704 cycles, about 90 minutes
  at 2.5 cycles a second) has not been run to the end. The reset test was
  not run again on the third netlist. Each netlist run holds 11 to 13 GB.
* Verilator was tried on the netlist as a faster stand-in for the job test
  and gave no result (see ``tools/README.rst``).
