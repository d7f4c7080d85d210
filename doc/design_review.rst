Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second set of cases
came from a later reading of the plan. Each row gives the failing case, its
severity, the fix now in the design (or the reason for none) and the test
or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A long PCND job finds its peak in bin +4; hand-off extrapolates with
       the job's code rate from the pass tick and starts about one sample
       off.
     - serious
     - The report carries a reference tick in the middle of the job and
       each peak's carrier (job carrier plus bin offset).
     - ``test_top_jobs.outer_bin_many_passes`` (reference tick and peak carriers equal the model), ``test_top_trk.handoff_from_outer_bin`` (start within a code period, phase within half a sample)
   * - R2
     - Off-centre bins slide against the resampler (2 chips over 400 ms at
       8 kHz at L1) and smear the peak.
     - serious
     - ``mgn_det`` adds a per-bin code-phase offset that advances every
       pass, rounded to a point.
     - ``test_det.outer_bin_offsets``, ``test_top_jobs.outer_bin_many_passes``
   * - R3
     - Epochs on ticks 0 mod 10 never meet a 2.046 Msps stream whose
       samples sit on ticks 3 mod 10.
     - serious
     - Decimators emit when tick mod ratio = ratio − 1.
     - ``test_fe`` rate tests (decimated samples only on ticks 4 mod 5 and 9 mod 10), ``test_top_trk.epochs_on_both_streams``
   * - R4
     - A tone at +150 kHz with a job carrier of −3.2 kHz is excised at the
       wrong bin.
     - serious
     - Excision bin from (f_tone − f_carrier) × block duration, widened by
       the rate term, only tones of the job's stream.
     - ``test_top_icm.tone_on_spectral_line_excised`` (excised range and report words 24 to 27 equal the model), ``test_top_icm.excision_far_carrier_and_rate`` (tone at +150 kHz, job carrier −3.2 kHz moving at 33 MHz/s, range from the offset and widened); acceptance case 5 on the model (``make acceptance-confirm``)
   * - R5
     - NH sync summed lag products over all passes, which does not depend
       on the overlay phase.
     - serious
     - Lag products kept per residue, history 20, lags 1 to 19, at most
       four candidates.
     - ``test_top_gpc.mcdd_nh20_phases``, ``test_top_gpc.mcdd_nh10_phases`` (right phase at residual carriers of 50 and 250 Hz)
   * - R6
     - Segmented jobs used bin rotation, which cancels odd bins of a CM
       search.
     - serious
     - No rotation in segmented jobs; their bins are carrier offsets.
     - ``test_top_segmented.segmented_cm_structure`` (signal between two carrier bins and at a bin centre, CM period scaled to 1 ms); acceptance case 4 (``make acceptance-l2c``, ``make acceptance-l2c-rtl``); the unit benches of the engine, grid and wipe
   * - R7
     - A CM PCDD job keeping 32,768 cells passed the bins × N × H check but
       needs more words than the stores hold.
     - serious
     - Kept cells counted as bins × window points × planes; segmented jobs
       capped at 16,384; push refuses more.
     - ``test_ctl_jobs.push_limits``, ``test_top_queue.refusals``, ``test_top_segmented.segmented_cell_limits`` (each segmented limit and one past it)
   * - R8
     - PCDD's first pass multiplied by the previous job's data or random
       contents.
     - minor
     - The first PCDD pass of a plane writes only the previous output and
       a zero sum.
     - ``test_det.pcdd_after_coherent``, ``test_det.pcdd_from_random_state``, ``test_top_jobs.pcdd_after_coherent``
   * - R9
     - ``rst_fe_n`` low for 5 µs stops the tick; capture and tracking slip
       with normal status.
     - serious
     - Gap flag on the first sample after a gap, capture restart, job gap
       status.
     - ``test_fe.gap_fe_reset``, ``test_snap.rate_change_and_gap``, ``test_top_reset.front_end_reset_mid_stream``, ``test_top_reset.front_end_reset_mid_job``
   * - R10
     - A rate change mid-capture mapped a window to the wrong word, and a
       window far ahead overtook capture.
     - serious
     - Stall and lapped checks compare 48-bit ticks in the read cycle;
       capture restarts on a rate or IF change; a job whose stream setting
       differs ends at start.
     - ``test_snap.far_ahead_and_lapped``, ``test_snap.rate_change_and_gap``, ``test_snap.live_follow_same_word``, ``test_top_corners.no_data_and_lapped``, the snapshot checker's no-overtake assertion
   * - R11
     - A stale loop-assist dump was applied to a channel just handed off.
     - serious
     - Per-channel generation number.
     - ``test_top_trk.override_and_release``, ``test_top_trk.handoff_from_outer_bin`` (the queued dump is dropped as stale)
   * - R12
     - A core reset alone with four bursts in flight left the AXI slave
       waiting.
     - serious
     - ``rst_core_n`` also resets the APB and AXI peers; the testbench
       resets its peers with it.
     - ``test_ctl_jobs.core_reset_mid_traffic``, ``test_top_reset.core_reset_with_bursts_in_flight``
   * - R13
     - An abort meant for job 7 landed after job 7 ended and killed job 8.
     - minor
     - Abort names the job's sequence number and is ignored otherwise.
     - ``test_ctl_jobs.abort_and_race``, ``test_top_corners.abort_flush_and_late_abort``
   * - R14
     - An AXI error on a report write lost the record of the failure.
     - minor
     - The failed report is held in APB-readable registers.
     - ``test_ctl_jobs.report_errors_held``, ``test_top_queue.report_write_error_is_held``
   * - R15
     - PSNR squared on power statistics doubled every dB figure.
     - serious
     - PSNR = (peak − noise mean) / noise standard deviation, as 10 log10
       of that ratio.
     - ``test_pk.psnr_range``; the loss-factor and sinc-squared runs of ``make stats``
   * - R16
     - A peak scan per pass doubled the pass time.
     - serious
     - ``mgn_pk`` takes the write-back stream; only the peak zone is read
       back at job end.
     - ``test_fft_pass.pass_time``, ``test_top_perf.pass_time_target`` (peak search on)
   * - R17
     - A float layer on unquantized samples sat 0.55 dB above any 2-bit
       capture.
     - serious
     - Both model layers start from the same 2+2-bit samples.
     - ``make stats``, bit-accurate against float layer from the same 2+2-bit samples
   * - R18
     - Grid store size misstated.
     - minor
     - Corrected (now three stores of 1 Mbit, see S1).
     - None needed
   * - R19
     - NH20 needs lags up to 19 but the history held 16.
     - minor
     - NH jobs keep 20 outputs.
     - ``test_top_gpc.mcdd_nh20_phases`` (every NH20 phase in the long run, ``make test-top-confirm-long``)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - PCDD with 1 ms blocks and a signal 250 Hz off a bin centre turns 90°
       per pass, so Re{y · conj(previous y)} is zero and the signal shows
       in no bin.
     - serious
     - PCDD keeps the complex sum of y · conj(previous y) in two 32-bit
       stores and uses its magnitude, as the reference document's PCDD
       statistic does. A third 1 Mbit store keeps 32,768 cells.
     - ``test_det.pcdd_quarter_bin``, ``test_detpk.pcdd_quarter_bin_detected``
   * - S2
     - With several planes, the report held only the last plane's peaks,
       and subtracting a plane 0 peak from plane 1's sums is wrong.
     - serious
     - One job-level peak list over the final pass of every plane, tagged
       by plane, and noise sums over those same passes.
     - ``test_pk.strongest_in_plane_zero``, ``test_detpk.multi_plane_peak_in_plane_zero``, ``test_top_jobs.pcnd_255_512_planes``
   * - S3
     - NH synchronization scores the correct overlay phase last at a 50 Hz
       residual offset.
     - serious
     - Rule for ``mgn_gpc``: for each phase, sum over residues first, then
       a zero-padded FFT across lags, and score by the largest bin.
     - ``test_top_gpc.mcdd_nh20_phases`` and ``test_top_gpc.mcdd_nh10_phases`` (every phase offset at residual carriers of 0, 50 and 250 Hz, bit-exact to the model)
   * - S4
     - A 2 ms folded block cancels a signal 500 Hz off the carrier, and
       rotation cannot step below 1 kHz.
     - serious
     - Carrier sub-offsets (``NSUB``, ``SUB_FREQ``): each sub-offset wipes
       and folds the window again with its own forward frame; rotation
       covers whole FFT bins only.
     - ``test_wipe.test_planes_and_subs``, ``test_top_review``
   * - S5
     - Dropped FIFO entries or a missing valid advance the tick but not the
       snapshot address or the NCOs.
     - serious
     - Any overflow or missing input sample raises the stream's gap flag,
       with all its consequences.
     - ``test_fe.gap_missing_sample``, ``test_fe.overflow_drop_count``, ``test_top_reset.missing_sample_gap``
   * - S6
     - A second failed report write overwrote the first held report.
     - serious
     - A report is issued only when the previous report's responses are
       back and the holding registers are free; firmware frees them.
     - ``test_ctl_jobs.report_errors_held``, ``test_top_queue.report_write_error_is_held``

Review of the tracking and interference results
-----------------------------------------------

A later review of the tracking, loop-assist and interference results found
two faults in behaviour that the earlier tests had accepted.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A data channel moves to 20 ms dumps after bit sync. ``CN0`` was the
       per-dump signal-to-noise ratio in Q8.8 and saturated at 65,535,
       which is 41.1 dB-Hz at 20 ms, so every open-sky satellite read the
       same and ``CN_ON``/``CN_OFF`` meant a different C/N0 for each dump
       length.
     - serious
     - ``CN0`` is the C/N0 estimate in dB-Hz (unsigned Q8.8), taken as a
       difference of two table logarithms plus a dump-length term, with no
       divider. The thresholds are compared in the same unit.
     - ``test_lpa.cn0_in_db_hz``, ``test_top_trk_cn0.cn0_in_db_hz_and_clock``
       (20 ms dumps at 50 dB-Hz, ``CLOCK`` both ways), ``make stats-cn0``
   * - T2
     - A single missing sample, an overflow or a ``CTRL`` write that
       changed nothing emptied the stream's tone table, so its notches let
       a strong tone through for 13 to 52 ms until the next sweep ended.
     - serious
     - The tap carries a flush flag beside the gap flag. Only a reset or a
       change of ``RATE``, ``BAND`` or ``IF_FREQ`` sets it and empties the
       table. A plain gap keeps the table and the engaged notches and only
       restarts a sweep that is still collecting.
     - ``test_fe.flush_causes``, ``test_icm.plain_gap_keeps_table``,
       ``test_top_icm_restart`` (notch output suppressed through a plain
       gap, ``IF_FREQ`` write, gap during a sweep's finish, gap on B)

BOC signals and memory codes
----------------------------

The addition of BOC signals and a code memory changed the architecture, so
its plan was read again by a reviewer who had no part in it, with the
requirements and the whole plan, working concrete cases through it. The
rows below give each failing case and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The acceptance case at 30 dB-Hz per component fills a segmented
       job's 16,384 cells with one bin, so ±500 Hz takes nine jobs and
       147,456 cells. After the straddle, scallop, 2-bit and band-limit
       losses the detection probability is near 0.42 at a 1 % false-alarm
       threshold, so 18 of 20 seeds cannot be reached.
     - serious
     - The case runs at 34 dB-Hz per component, over nine bins with one
       threshold for the whole search. A segmented window keeps at most
       8,192 points, so each bin is searched as two half-code jobs.
     - ``make acceptance-boc`` (model, 20 seeds, threshold from
       noise-only trials), ``make acceptance-boc-rtl`` (one seed on the
       RTL), and the hand-off at 40 dB-Hz with lock on the main peak,
       ``make acceptance-boc-handoff`` (model, 20 seeds) and ``make
       acceptance-boc-handoff-rtl`` (one seed on the RTL)
   * - B2
     - Comparing max(\|VE\|², \|VL\|²) with \|P\|² per dump on a channel
       on the main peak wins 61 % of dumps at 20 dB-Hz (46 % at 25), so an
       up/down count drifts to any threshold and jumps the channel onto a
       side peak.
     - serious
     - The monitor sums \|VE\|², \|VL\|² and \|P\|² over a window of
       dumps and compares each side sum with the prompt sum and a margin
       (:doc:`lpa`, Side-peak monitor).
     - ``side_peak_*`` tests of ``make test-lpa``,
       ``test_top_boc.side_peak_start_corrected`` and
       ``main_peak_no_jump``, ``make stats-spm`` (false-jump rate)
   * - B3
     - A jump written by the loop assist as an extra code frequency
       survives an override that follows the event and is adopted by the
       DLL on reseed. Its size varies from 0.375 to 0.625 chip with the
       queue.
     - serious
     - ``mgn_trk`` owns the jump: it slews the code phase by exactly one
       half-period at sample boundaries, counting the steps itself, and
       never writes ``CODE_FREQ``. Stop, start and hand-off cancel a jump
       that has not begun.
     - ``code_jump``, ``jump_cancelled_by_stop`` and
       ``jump_across_generation_change`` of ``make test-trk``,
       ``test_top_boc.jump_then_override``, ``jump_with_full_queue`` and
       ``stop_cancels_pending_jump``, the jump assertions of the tracking
       checker
   * - B4
     - 24 channels crossing a word on one tick wait about 34 cycles (54
       with seeks) for the code memory, past the 14 first stated. A code of
       length 32q + r issues the wrap's read with r chip steps to spare,
       and a memory code at 2.5 chips a point drains a word every 12.8
       clocks.
     - serious
     - Three words held per generator, so every read has at least 33 chip
       steps. Memory codes are refused above one chip step per point. The
       worst wait per requester is stated (:doc:`boc`, Code memory access)
       and asserted.
     - ``test_top_memcode_load.every_requester_at_once`` (all 24 channels
       crossing a word on one sample, lockstep seeks, two memory-code jobs
       and back-to-back APB traffic, ``MEM_WAIT`` against the bounds),
       ``test_top_memcode_trk.all_channels_in_memory_mode``,
       ``mem_codes`` of ``make test-cgen`` (a
       97-chip code, 32 × 3 + 1), ``test_top_memcode.memory_push_refusals``,
       ``test_top_memcode_trk.channel_start_refusals``, the arbiter proof
       ``cgen_arb`` of ``make formal``, the code memory checker
   * - B5
     - The 20-bit register overlay cannot hold the pilots' secondary codes
       (25 bits for E1-C, 1,800 for L1C and B1C), so pilots are stuck at
       one code period of coherent integration.
     - serious
     - Memory-mode generators take overlays of up to 2,048 bits from the
       code memory.
     - ``test_top_memcode_trk.memory_overlays_across_the_wrap``,
       ``mem_overlays`` of ``make test-cgen``
   * - B6
     - The QMBOC loss was given as 0.41 dB, but the B1C pilot keeps 29/33
       of its power in BOC(1,1), a loss of 0.56 dB.
     - minor
     - Figure corrected (:doc:`boc`).
     - ``make stats-mboc``, ``test_boc`` of ``make model-test``

Review of the RTL for release
-----------------------------

A reading of every file under ``rtl/`` for registers without reset and for
the design rules (:doc:`rtl_review`) gave the rows below. U1 changed the
RTL before the release layouts. U2 to U4 have no effect at power-up or on
function and were changed after the release layouts and the release
netlist, which therefore do not contain them.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - The RAM wrappers' write-pending, forwarding and read-valid bits had
       no reset. Where a unit ties the write enable high, synthesis took
       the held write as a constant, so the netlist wrote from the first
       clock edge while the RTL's first write enable was unknown, and the
       routed ``mgn_fft`` could not be proved equal to its RTL.
     - minor
     - The wrappers take the unit's reset for these three bits.
     - ``test_lib_powerup.ram_powerup`` (from X, reset with no clock edge,
       on the stand-ins and every macro size), the lib checker's
       ``$isunknown`` assertions, ``make pnr-fft``
   * - U2
     - Ten block and code-step counters of the carrier wipe
       (``mgn_wipe_setup``, ``mgn_wipe_fill``) had no reset. Each is
       loaded at job start before any use, and its readers wait on reset
       state, so nothing depended on the power-up value.
     - minor
     - The ten registers take the unit's asynchronous reset to zero. In
       ``mgn_wipe_setup`` they share two blocks with ``blk_pass_period_q``,
       ``blk_plane_period_q``, ``blk_freq32_q`` and ``seg_rot_q``, which
       are reset with them.
     - Unreset-register scan (no control register left without reset),
       ``make test-wipe``
   * - U3
     - The SRAM cell wrappers stopped an unsupported macro size with
       ``$error`` in an initial block, which lint passed. No size of the
       shipped build reaches that branch.
     - minor
     - The unsupported branch instantiates a module that does not exist,
       so lint, synthesis and the simulator all stop at elaboration.
     - A 100 x 32 cell refused by each tool (:doc:`lib`, Macro mapping),
       ``make test-lib`` (every shipped macro size maps)
   * - U4
     - ``mgn_fe_stream.v`` held 651 lines of logic, over the house limit
       of about 600.
     - style
     - The CIC and half-band decimators moved into ``mgn_fe_decim``
       (342 lines of logic), and ``mgn_fe_stream`` keeps 392.
     - ``make equiv-split`` on ``mgn_fe_stream`` (proved equal from reset),
       ``make test-fe``, ``make lint``, ``make elab``
