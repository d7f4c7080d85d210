Reference model
===============

The reference model is one Python package, ``dv/model/mgn_model``, written
from the unit documents and the interface document without reference to
the RTL. It has a signal generator, the ranging codes, firmware helpers and
two model layers. The bit-accurate layer reproduces every rounding, width
and saturation the documents fix, so the RTL must match it exactly. The
floating-point layer runs the same acquisition chain in float64 and is held
to theory. Both layers start from the same 2+2-bit snapshot samples, so the
difference between them measures only the block's own arithmetic.

The package needs NumPy and SciPy. Benches find it through ``PYTHONPATH``,
which the simulator include already sets to ``dv/model``.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ``codes``
     - C/A, L2C CM and CL, L5 I5 and Q5, NH10 and NH20, and the 127- and
       255-chip test codes, built from their published definitions
   * - ``gen``
     - Signal generator, 4-bit port quantizer with AGC, sample file writer
       and reader, 2-bit snapshot quantizer
   * - ``firmware``
     - Descriptor field table, ``pack`` and ``unpack``, the ``Job`` class
       that computes the descriptor from physical parameters, report
       decoding
   * - ``cgen``
     - Bit-accurate code generator, and the generator fields firmware
       programs for each code
   * - ``fe``
     - Front-end stream: mode decode, DC removal, mixer, CIC, half-band,
       output ticks and gap flags
   * - ``snap``
     - Snapshot quantizer, word packing, window start, job samples
   * - ``wipe``
     - Code block, sample windows, 48-bit NCO, resampler, folding,
       normalization
   * - ``fft``
     - Radix-2^2 frames, scaling schedules, saturation counts, spectrum
       stores, rotation, product and exponents
   * - ``det``
     - Per-bin offsets, window, detector arithmetic, write-back stream,
       dump words, zone read-back
   * - ``pk``
     - Peak list, noise sums, PSNR with the log2 table, decision, report
       words
   * - ``job``
     - One job from descriptor and snapshot samples to dump words and
       report words
   * - ``floatmodel``
     - The floating-point layer and its PSNR estimate
   * - ``scenario``
     - Ready-made signal and job pairs for tests and statistical runs

Signal generator
----------------

A ``Stream`` holds satellites, tones and a noise switch at a given rate.
The noise is complex Gaussian with unit variance per component, so a
satellite of carrier-to-noise density C/N0 gets the amplitude
sqrt(C/N0 × 2 / rate). The code phase advances with the chip rate and
with the code Doppler that the carrier Doppler and drift imply
(``coupled``), and the data and overlay bits change on code period
boundaries. A tone's power is given in dB relative to the noise power.

``front_end`` turns a stream at 20.46 Msps into port samples. The AGC
measures the standard deviation of the block and picks the uniform step
that is optimal for a Gaussian input of that width (0.9957, 0.5860 and
0.3352 sigma for 2, 3 and 4 bits). A code v is sent as its two's
complement in the low bits of the 4-bit port, with ``mode`` set to the
number of bits minus one, as the front-end document decodes it. Gaps are
given as cycle ranges with ``valid`` low.

Every random quantity is drawn from a ``numpy.random.Generator`` that the
caller seeds, so a test is repeatable from its seed. ``idle`` gives a
stream with no samples for the other half of a sample file.

Sample file
~~~~~~~~~~~

``write_sample_file`` writes the file that the top-level sample player
reads. Each line is one ``clk_fe`` cycle and holds two fields of three hex
digits, stream A first, separated by a space. A field is
``{valid, 0, mode[1:0], q[3:0], i[3:0]}``. For example ``b3e 000`` is a
valid 4-bit sample of stream A with q = 3 and i = -2, and no sample on
stream B.

Codes and generator settings
----------------------------

``codes`` follows *IS-GPS-200*, Section 3.3.2.3 and Table 3-Ia for C/A,
Section 3.3.2.4 and Table 3-IIa for L2C, and *IS-GPS-705*, Section 3.3.2.2
and Table 3-Ia for L5. C/A is built both from the G2 delay and from the
phase selector taps. L2C runs the modular register of the specification
from the tabulated initial states. L5 advances XB from all ones by the
tabulated count. These are independent of the code generator's own
convention.

``cgen`` gives the descriptor fields in the generator's Fibonacci
convention (stage k in bit k − 1, first L chips as the initial state):
``ca_fields``, ``l5_fields``, ``l2c_fields``, ``test127_fields`` and
``test255_fields``. The L2C selection (``L2C_SEL``) is a unit register, so
``Generator`` takes it as a separate argument.

Firmware helpers
----------------

``Job`` takes a job in physical terms and computes the descriptor. The
rate and band give the sample rate and the carrier frequency. The job
carrier sets the code rate, and from it the derived fields follow:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Computed as
   * - ``SPP``
     - periods per block × code length × rate / code rate, Q24.24, rounded
   * - ``POINT_RATE``
     - N × 2^52 / ``SPP``, rounded, from the rounded ``SPP``
   * - ``CHIP_RATE``
     - periods per block × code length × 2^28 / N, rounded
   * - ``CARR_FREQ``, ``SUB_FREQ``
     - Hz / rate × 2^32, rounded, as 32-bit two's complement
   * - ``CARR_RATE``
     - Hz/s / rate² × 2^48, rounded
   * - ``ROT_FREQ``
     - 2^56 / ``SPP``, one rotation bin
   * - ``CODE_SLIP``, ``SUB_SLIP``
     - −(bin frequency / carrier) × P × N × 2^24, rounded

The slips are negative for a positive frequency step. A carrier above the
job's shortens the code period, so the correlation peak moves to lower
points from pass to pass, and the grid stores cell k at k minus the offset.

``SCALE`` defaults to full halving of forward frames and none of inverse
frames. ``det_scale`` and ``scale_word`` pack the other scaling words.
``report_fields`` decodes a 32-word report record, and ``refusal`` gives
the reason code a push gets, applying the controller's checks in their
listed order.

Bit-accurate layer
------------------

``job.run`` takes a descriptor and the snapshot codes from job sample 0
(the first tick at or after ``START_TICK`` on the job's tick phase) and
runs the units in the order of the data. The wipe makes the code block and
the data blocks (p, h, s), the engine takes one forward frame and ``NROT``
inverse frames per data block, each inverse frame goes into the grid in
output order, and every final-pass write-back goes into the peak search.
At the end the strongest peak's zone is read back from the grid and the
report words are formed. The result holds the blocks, the frames (on
request), the write-back stream, the dump words and the report words.
``SEQ``, ``TAG``, ``STATUS`` and ``DUMP_ERR`` belong to the controller and
are left at zero.

The engine model works on whole frames indexed by natural input position
and keeps every intermediate value exact, as the engine document
describes. Its output array is in output position order, and ``natural``
reorders it.

The front-end and snapshot models cover one stream session. They take the
port samples of one stream and give the output samples with their ticks
and gap flags, and the 2-bit codes of a job's window. FIFO overflow,
register writes during a run and the histograms are not modelled.
``scenario.job_from_ports`` chains them: port samples of the job's stream
from a reset, the stream settings and ``THRESH`` give the job's dump and
report words, which is what a top-level test compares with memory.

``job.engine`` and ``job.accumulate`` split a job at the engine output, so
a statistical run can feed the same frames to several detectors. The
engine model transforms blocks in batches, one frame per array row.

Floating-point layer
--------------------

``floatmodel.run`` uses the job's fields but none of its arithmetic
formats. It wipes the carrier with the exact phase, maps samples to points
with the same window and point phase as the wipe, folds P periods, and
correlates each block with the replica by NumPy's FFT after shifting the
spectrum by the rotation. The per-bin offset is rounded as in the grid.
It returns grids for the coherent detector (``abs(sum(y))**2``), PCND
(``sum(abs(y)**2)``), PCDD as the grid computes it
(``abs(sum(y * conj(y_prev)))``) and PCDD on the real part.

``floatmodel.psnr`` gives (peak − noise mean) / noise standard deviation,
in dB as 10·log10 of the ratio, following *New Enhanced Sensitivity
Detection Techniques for GPS L1 C/A and Modernized Signal Acquisition*,
Section 3.6, eq. (3.115). The noise cells are the grid without the peak's
exclusion zone, as in the peak search.

Checks against theory use exact moments for complex Gaussian noise. With
SNR the post-correlation SNR of one block (C/N0 × T × the 2-bit
efficiency, 0.881 or −0.55 dB at a threshold of 0.9957 sigma), the
expected ratios are:

.. list-table::
   :header-rows: 1

   * - Detector
     - Expected ratio
   * - Coherent, one block
     - SNR × sinc²(Δf T)
   * - PCND, Nr passes
     - sqrt(Nr) × SNR
   * - PCDD, real part
     - sqrt(2 (Nr − 1)) × SNR

Their ratio gives the PCND-to-PCDD gain of the reference document,
Section 3.6.4, about 1.5 dB. For these checks the 255-chip test code runs
at a chip rate that puts one period on exactly N samples, so the
resampler adds no straddle loss.

Tests of the model
------------------

``dv/model/tests`` holds the pytest tests of the model itself. Run them
from the repository root with ``python3 -m pytest dv/model/tests``. They
take well under a minute.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Checks
   * - ``test_codes.py``
     - First ten C/A chips of every PRN, L5 XB states, CM and CL end
       states, NH codes, and the generator model against the codes for
       each setting, with the examples of the code generator document
   * - ``test_fft.py``
     - Frames against NumPy at every size, output order, twiddle table,
       saturation counts, code store conjugate, frame maximum, exponents
       and rotation
   * - ``test_wipe.py``
     - The worked example of the wipe document, the NCO closed form
       against a running sum, the code block and normalization
   * - ``test_det_pk.py``
     - The offset example, detector updates, window and dump order, the
       PSNR example and its accuracy, peak list rules
   * - ``test_det_reference.py``
     - The vectorized grid against a cell-by-cell transcription of the
       detector table, in every mode, with saturating terms
   * - ``test_gen.py``
     - Signal and noise levels, code Doppler, data and overlay bits, tone
       power, AGC range, sample file round trip
   * - ``test_fe.py``
     - Mode decode, snapshot quantizer example, the tick phase example,
       and a chain from port samples to a detected peak
   * - ``test_float_theory.py``
     - Coherent PSNR against C/N0 and T, sinc² loss and first null,
       PCND and PCDD loss factors
   * - ``test_bitexact_vs_float.py``
     - Bit-accurate jobs against the floating-point layer: peak cell and
       PSNR within 0.5 dB

Correlation engine bench
------------------------

``dv/tests/fft/test_fft_model.py`` drives ``mgn_fft`` on its block
interface and checks every output cell, the cell order, every tag field,
the exponent and ``fft_sat_count`` against the model. It covers every size
from 256 to 8192 in both directions, random schedules, saturating inputs,
rotations at the wrap and exponent clamps.

Statistical runs
----------------

``dv/model/stats.py`` measures the statistical targets on the bit-accurate
and floating-point layers. It is run by hand, not in CI, and prints one
table per target.

``layers`` runs C/A jobs at 25 dB-Hz with 1 ms blocks and 400 passes under
each drift (0, 25, 50, 100 and 300 Hz/s). One engine run per trial feeds
both a PCND and a PCDD grid, and the floating-point layer works on the
same snapshot samples. It compares the mean PSNR of the two layers and the
PCND-to-PCDD gain with the reference document's factor. ``sinc`` sweeps
the residual offset from 0 to 1.5 kHz in 50 Hz steps for one and two
folded periods of the 255-chip test code, takes the ratio at the signal's
own cell from the bit-accurate grid and its noise sums, and compares it
with sinc² down to 10 dB below the peak and with the first null at 1/T.
We take the signal's own cell because the reported PSNR stops at the
largest noise cell, about 8.4 dB for 2048 cells, and never shows the null.
The test code is used because C/A sidelobes at high C/N0 add to the noise
statistics and compress the PSNR by up to 2 dB near the peak.

Results
-------

These are the runs made so far, with the model as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``python3 -m pytest dv/model/tests``
     - 235 passed, 3 failed (the two noncoherent bit-accurate cases and
       the PCDD magnitude gain, see below)
   * - ``make test-fft`` with ``test_fft_model`` only, seed 1
     - 5 passed, ``sizes_full_scaling`` failed at N = 2048, 4096 and 8192
       (1 LSB in 2, 18 and 47 cells of one frame)
   * - ``stats.py layers --trials 10``
     - Failed. Every bit-accurate PCND and PCDD cell saturates, so the
       layers differ by more than 9 dB under every drift. The float layer
       gives 6.2 to 6.4 dB (PCND) and 8.0 to 8.2 dB (PCDD).
   * - ``stats.py sinc`` (64 trials, 45 dB-Hz)
     - Passed. Worst deviation 0.79 dB (1.001 ms) and 0.41 dB (2.002 ms)
       within 10 dB of the peak, first nulls at 1000 Hz and 500 Hz

The 100-trial ``layers`` run was not made, because it takes over an hour
and the saturation decides its outcome.

The engine difference comes from the twiddle table. Its formula gives
32768 for Qc[1] to Qc[7], which a Q1.15 word cannot hold, and the model
keeps the formula. With 32767 in those entries the model reproduces the
first differing cell of each failing size.

The noncoherent saturation comes from the exponent ranges. A C/A job at
N = 2048 reaches the grid with a frame exponent of about 27 to 31, and the
PCND term is shifted left by 2e − ``REF_EXP``, at least 23 with
``REF_EXP`` at its limit of 31. The coherent detector is not affected.

The PCDD statistic is the magnitude of the complex sum. Its noise floor
is Rayleigh rather than Gaussian, so (peak − mean) / std gives a
PCND-to-PCDD gain of about 2.8 dB at Nr = 50 instead of the reference
document's 1.5 dB, which the real part does reach.
