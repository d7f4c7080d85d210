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
       output ticks, gap and flush flags
   * - ``notch``
     - The four adaptive notches of a stream, from the tap to the stream
       output, with seeds, engage changes and restarts on gap flags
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
   * - ``segment``
     - Segmented long-code jobs: code segments, per-bin data blocks,
       zero-padded frames, segment sums, descriptor fields
   * - ``floatmodel``
     - The floating-point layer and its PSNR estimate
   * - ``trksig``
     - Tracking signals (L1 C/A with data, L2C CM and CL multiplexed chip by
       chip, L5 I5 and Q5 with NH10 and NH20, test codes) on both streams at
       every rate, as 8-bit stream samples or 4-bit port samples
   * - ``trk``
     - Bit-accurate tracking channel: NCOs, carrier wipe, taps, epochs,
       dumps, data and pilot wipe, latches, start words for a signal
   * - ``lpa``
     - Bit-accurate loop assist: normalization, CORDIC, discriminators, loop
       filters, lock detectors, C/N0, bit sync, time base, hand-off, the
       side-peak monitor and the dump queue
   * - ``trkloop``
     - A channel and the loop assist in a closed loop, and loop
       coefficients from loop bandwidths
   * - ``jump``
     - The code jump of a tracking channel: half-period, slew per sample,
       requests begun and refused
   * - ``gpc``
     - Candidate tap, GPCDD lag sums and DFT combining, ambiguity flags,
       MCDD overlay phase scoring and report words 28 to 31, in both layers
   * - ``icm``
     - Interference sweeps (lag sums, normalization, spectrum, peaks), tone
       tables and excision ranges, in both layers
   * - ``scenario``
     - Ready-made signal and job pairs for tests and statistical runs
   * - ``tickorder``
     - The tick order of the interface document: 48-bit wrap, at or after
       by the sign of the difference, distances, the 9-modulo-10 grid. The
       front end gives 48-bit ticks, and ``snap``, ``wipe``, ``trk``,
       ``trkloop`` and ``lpa`` compare and round ticks only through it, so
       every model run may cross the wrap at 2^48
   * - ``boc``
     - Code memory image and chip packing, subcarrier signs in both layers,
       MBOC waveforms, seeded stand-ins for memory codes and overlays, the
       memory and subcarrier checks of a push and of a channel start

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

Memory codes and subcarriers
----------------------------

No memory code ships with the block, so the model and the benches use
seeded random chips of the standard lengths instead (``boc.e1_like`` for
4,092 chips, ``boc.l1c_like`` for 10,230, ``boc.overlay_like`` for the
25- and 1,800-bit overlays). ``boc.Memory`` holds the 8,192 words of the
code memory, and ``Memory.load`` packs a chip sequence from a base word on
with chip i in bit (i mod 32) of word base + i / 32, the last word padded
with zeros. It returns the words it wrote as an ``{address: word}`` image,
which the top bench writes through ``MEM_ADDR`` and ``MEM_DATA``.
``pack_chips`` and ``unpack_words`` do the packing alone.

``cgen.Generator`` takes the memory as a third argument (a ``Memory``, a
dict of words or an array of 8,192 words). In mode 3 it reads the code from
``MEM_BASE`` (``G1_TAPS`` [12:0]) and runs it as G1 alone. With ``OVL_EN``
and ``OVL_MEM`` set, the overlay bit of period p is read from ``OVL_BASE``
(``G2_TAPS`` [12:0]) modulo ``OVL_MLEN`` (``G1_RESET`` [11:0]), and
``overlay_length`` gives the period count the overlay repeats after, so
the tracking channel's overlay period runs over 11 bits. With ``OVL_MEM``
clear the register overlay applies as in the other modes.
``boc.memory_fields`` gives the generator fields of a memory code with an
optional memory overlay and subcarrier.

The subcarrier sign of a replica point is the bit rule of the BOC
document: bit 8 of φ × ``BOC_K`` (plus 128 for cosine phasing) gives −1
(``boc.subcarrier_sign``). The code block multiplies each point by the
sign at φ = bits [27:20] of (g × ``CHIP_RATE``) mod 2^28, in plain and in
segmented jobs. Each tracking tap multiplies its replica value by the sign
at ((f >> 24) + δ_t) mod 256 (``Channel.tap_replica``). The
floating-point layer uses the same square wave on the true chip fraction
(``boc.subcarrier``).

The signal generators take ``boc_k`` and ``boc_cos`` per satellite
(``gen.Satellite``) or component (``trksig.Component``), or an MBOC kind
in ``mboc``. ``cboc`` is the Galileo E1 waveform with the BOC(1,1) and
BOC(6,1) parts weighted by √(10/11) and √(1/11), added on E1-B and
subtracted on E1-C (*Galileo OS SIS ICD*, Section 2.3.3). ``tmboc`` puts
BOC(6,1) on chips 0, 4, 6 and 29 of every 33 and BOC(1,1) on the others
(*IS-GPS-800*, L1C pilot modulation). ``qmboc`` puts √(29/33) of BOC(1,1)
in phase and √(4/33) of BOC(6,1) in quadrature (*BDS-SIS-ICD-B1C*, B1C
pilot modulation). ``trksig.memory_code`` and ``trksig.mboc_signal`` build
whole signals. ``floatmodel.mboc_loss_db`` gives the power a pilot loses
in a BOC(1,1) replica. It returns 0.41 dB for CBOC, 1.12 dB for TMBOC and
0.56 dB for QMBOC, the shares of 10/11, (29/33)² and 29/33.

``firmware.refusal`` gives ``GEN_MODE`` 3 no ``GEN`` refusal and applies
codes 21 to 24 after the others (``boc.push_refusal``).
``trk.refusal`` gives the ``REFUSE`` reason of a channel start
(``MEM_RANGE`` 3, ``MEM_OVL`` 4 and ``BOC_RATE`` 5, in that order).
The two subcarrier rate limits are ``boc.PUSH_BOC_RATE_MAX`` (2^27 + 2^16)
and ``boc.CHANNEL_BOC_RATE_MAX`` (2^31 + 2^20), and the benches take
their limit cases from these.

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
     - N × 2^52 / ``SPP``, rounded to nearest in integers, from the
       ``SPP`` field value
   * - ``CHIP_RATE``
     - periods per block × code length × 2^28 / N, rounded
   * - ``CARR_FREQ``, ``SUB_FREQ``
     - Hz / rate × 2^32, rounded, as 32-bit two's complement
   * - ``CARR_RATE``
     - Hz/s / rate² × 2^48, rounded
   * - ``ROT_FREQ``
     - 2^56 / ``SPP``, rounded to nearest, one rotation bin
   * - ``CODE_SLIP``, ``SUB_SLIP``
     - −(bin frequency / carrier) × P × N × 2^24, rounded

The slips are negative for a positive frequency step. A carrier above the
job's shortens the code period, so the correlation peak moves to lower
points from pass to pass, and the grid stores cell k at k minus the offset.

``SCALE`` defaults to the specification's default schedules, every
forward stage halved and inverse stages 3 to 0 halved (``0x000F07FF`` for
N = 2048), for every N, P and rate. With the inverse stages unhalved the
inverse frames of a strong signal clip at the peak, from about 49 dB-Hz
at P = 1. ``det_scale`` and ``scale_word`` pack the scaling words.

``DET_SCALE`` defaults to a value computed from the expected noise, so
the grid needs no tuning for the usual jobs. The noise of one output
component has the rms 127 × sqrt(P_2) × sqrt(M) × N in the units the
exponents stand for, where P_2 = 3.55 is the mean power of the 2-bit
levels, M is the number of samples in a block (P × ``SPP``) and N comes
from the inverse transform, which has no 1/N. The code block stands for
chips of +1 and -1, so no factor of 2^14 enters. For a C/A job at
2.046 Msps and 2048 points this is 2^24.4, and at 20.46 Msps 2^26.1.
``REF_EXP`` and ``PREV_EXP`` are then chosen to put the noise at these
levels, with ``REF_EXP`` clamped to its 8-bit range and ``PREV_EXP`` to
its 6-bit range:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Detector
     - Noise level of the sums
   * - Coherent
     - rms 2^16 per component after all passes, and ``STAT_SHIFT`` puts the
       noise power of the statistic near 2^12
   * - PCND
     - mean 2^24
   * - PCDD
     - rms 2^20 per component, with the stored previous output at an rms
       of 2^10 to 2^11

These are the grid document's recommended formulas, and the model test
``test_det_scaling.py`` checks them against its table of worst cases.
Long jobs need a ``REF_EXP`` well above 31. The acceptance job of 1,000
PCDD passes at 20.46 Msps gets 39, and a 2,000-pass PCND job of 8192
points at P = 20 gets 48. ``Job`` also takes ``pcdd_real``, which sets
``PCDD_REAL`` (``CTRL`` bit 11) for the real-part PCDD statistic.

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

The wipe normalizes each data block so that its largest part has its
leading one in bit 13, and halves (rounding half up) a block whose largest
stored part reaches 2^14. The grid takes ``REF_EXP`` as an 8-bit signed
field. With ``PCDD_REAL`` set the PCDD statistic is the real part of the
sum plus 2^31, so a first pass gives 2^31, and the dump words keep the
plain sums.

``job.engine`` and ``job.accumulate`` split a job at the engine output, so
a statistical run can feed the same frames to several detectors. The
engine model transforms blocks in batches, one frame per array row.

Segmented jobs
~~~~~~~~~~~~~~

``segment.run`` follows the segmented sections of the wipe, engine and
grid documents. For every pass and plane it takes the code segments j in
order, each as H replica points followed by H zeros, and after each one
the data blocks of every kept row and bin, rows outer. A data block holds
data segments j + ρ and j + ρ + 1 of the pass's code period, wiped with
its bin's carrier and resampled with its bin's ``SPP`` and
``POINT_RATE``. Every data block gives one inverse frame without
rotation, and only its outputs with a natural index below H are kept. The
grid model adds them into the complex segment sums at ``SEG_EXP`` and,
after segment S − 1, feeds the sum clipped to 16 bits into the detector
arithmetic of the other jobs at exponent ``SEG_EXP``. Write-backs, the
peak list, the zone and the dump use the window index c = q × H + τ, and
distances are taken modulo the code period of S × H points.

``segment.fields`` turns a ``Job`` whose code period spans S segments
into the descriptor. It sets ``SEGMENT``, ``SEGMENTS``, ``NSUB`` and ``P``
to 1, ``SPP`` per segment, ``POINT_RATE`` = H / ``SPP``, ``ROT_FREQ`` to
the bin step, and ``CODE_SLIP`` and ``SUB_SLIP`` to the change of ``SPP``
and ``POINT_RATE`` per bin that the bin's code Doppler implies. The
default ``SEG_EXP`` puts the noise of a whole-period sum near 2^11, and
the default ``DET_SCALE`` treats that sum as the detector input of a block
of S × ``SPP`` samples.

Three points are not fixed by the documents yet, and the model takes the
simplest reading. A cell update counts once in ``det_sat_count`` however
many of u, Z, y' and the sums clipped. ``REF_TICK`` uses the formula of
the peak document unchanged, with ``SPP`` per segment. The peak list
excludes neighbours by code-phase distance modulo S × H, as the zone
does. The L2 CM replica with its CL slots at zero and CL plane seeks are
not in the code generator document, so the model has no CM or CL job yet.

BOC tracking
~~~~~~~~~~~~

The tracking model takes code jumps as a list of requests, each a tick and
a side. The jump begins at the first sample of the run at or after that
tick, which is the sample whose tick the design shows in ``JUMP_TICK``, so
a top-level test passes the design's ``JUMP_TICK`` and the model does the
rest. ``jump.JumpState.plan`` gives, for a piece of samples at one code
word F, the signed slew s(n) that sample n adds after itself, and the
channel adds its running sum to the code phase of every later sample. A
jump toward VE slews min(R, 2^27) a sample and one toward VL min(R, 2^27,
F), so the prompt never moves back. J is ``round(2^32 / BOC_K)``, or 2^32
without a subcarrier. Everything else (epoch starts, overlay periods, tap
positions and the subcarrier phase of each tap) follows from the slewed
phase as it does from the unslewed one. A dump that holds a slewed sample
carries ``jump``, which is flag [4] on the bus and ``DUMP_SEQ`` [29].

A request whose first sample falls inside a jump under way is refused, and
so is one before the start tick or at or after the stop tick, where the
channel is out of ``RUN``. The refused requests are kept in
``jump.refused``. A stop ends a jump under way with the run, and the jump
is not carried into a later start, because every start builds a new
channel.

``ChannelConfig.epoch_ms`` is ``CTRL.EPOCH_MS``. A dump's ``ms`` stays the
number of epochs (the ``MS`` field of ``DUMP_SEQ``), and ``bus_ms`` is
the length that ``trk_dump_ms`` carries, the epochs times ``EPOCH_MS``,
kept to five bits. Every dump of a channel with ``EPOCH_MS`` above 1 has
the aligned flag, in ``DUMP_SEQ`` as on the bus. ``BusDump.from_sums``
takes ``epoch_ms`` and the channel's BOC setting, so a test can turn a
dump read from the design into what the loop assist receives.

In the loop assist, ``SidePeakMonitor`` holds each channel's window as
the loop-assist document's side-peak monitor section gives it: the shift
of the window's first dump over the six side and prompt sums, the powers
clipped to 15 bits, and the comparison with ``MARGIN``. ``side_wins`` is
the comparison alone. ``LoopAssist.handle`` runs the monitor on every
dump before the stale check and returns its event, if any, in
``side_peak``, with the jump request (channel, generation, side) unless
the channel is under ``OVERRIDE``. The bit-sync step takes a dump with the
aligned flag, from a channel without a decision, as the decision with
``BS_MS`` 0 and no ``lpa_bitsync_valid``. ``trkloop.close_loop`` passes
every jump request to the channel 20 ticks after the dump that closed the
window, which stands in for the latency of the design.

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
   * - PCDD, magnitude (strong signal)
     - (sqrt(2 (Nr − 1)) × SNR − sqrt(π/2)) / sqrt(2 − π/2)

The PCND and real-part ratios give the PCND-to-PCDD gain of the reference
document, sqrt(2 (Nr − 1) / Nr), about 1.5 dB. The document's own loss
factors, sqrt(2 Nr) for PCND and Nr / sqrt(Nr − 1) for PCDD (*New
Enhanced Sensitivity Detection Techniques for GPS L1 C/A and Modernized
Signal Acquisition*, Section 3.6.3 and 3.6.4), are each sqrt(2) (1.5 dB)
above the exact ones, because its noise variances, eqs. (3.114) and
(3.120), are twice those of complex Gaussian noise. The factor is common
to both detectors and drops out of the gain. The magnitude of the PCDD sum
has a Rayleigh noise floor (mean s·sqrt(π/2), standard deviation
s·sqrt(2 − π/2) for a component standard deviation s), so it reads higher
than the real part, and its gain over PCND is not the document's.

For these checks the 255-chip test code runs at a chip rate that puts one
period on exactly N samples, so the resampler adds no straddle loss.

Confirmation and interference layers
------------------------------------

``gpc.run`` runs a GPCDD or MCDD job as ``job.run`` does and adds the
confirmation unit. The tap takes the centre outputs of the latched
candidates from the engine frames, scaled to the previous-output
reference, and the lag sums, histories, DFT, flags and results follow the
confirmation document step by step. Report words 28 to 31 come from the
best candidate. The unit class takes any number of candidates, so the
statistical runs can apply the unit's arithmetic to every cell of a grid.
``gpc.descriptor`` fills ``GPC_M``, ``CAND_N`` and ``CAND_SRC``, and
``gpc.det_scale`` sets ``PREV_EXP`` so that the tap outputs have a noise
rms near 2^11.

The floating-point GPCDD layer takes the coherent outputs of each cell per
pass (``gpc.cell_outputs``), forms D(m) = Σ y(r)·conj(y(r − m)) for m = 1
to M and combines them with a 16-point DFT across the branches, following
*New Enhanced Sensitivity Detection Techniques for GPS L1 C/A and
Modernized Signal Acquisition*, Section 3.5. The NH layer keeps the lag
products per residue of the pass index, weights them with the overlay for
every phase, sums over the residues and takes the largest bin of a
zero-padded DFT across the lags (Chapter 6 of the same document).

``icm.sweep`` is the monitor's sweep on integer samples: exact lag sums
per group of 16 lags, the normalization shift, the in-place radix-2 FFT
with its table and rounding, the power scan and the four-entry peak list.
``icm.ToneTable`` applies the match, fill, replace and age rules, and
``icm.excised_job`` computes the excision ranges of a descriptor and runs
the job with those bins of every forward frame zeroed. ``icm.TapSweeps``
runs back-to-back tap sweeps with the gap rule. A gap with the flush flag
empties the table, and a plain gap keeps it. Either kind restarts a sweep
that is still taking samples, and only a flush gap ends one that has all
its samples. The time a sweep spends on its spectrum is estimated, so the
start of a sweep that follows a completed one is approximate.

``icm.SnapshotSweeps`` runs the snapshot sweeps of one window with the gap
and ``CTRL`` rules. It has no clock, so the caller gives every gap or write
with the phase of the sweep that it meets: reading (asking for, waiting for
or taking the window, and the lag engine finishing), spectrum, or the table
update in the last six cycles. A plain gap on the sweep's stream restarts
the sweep with a new request of the same window, unless it meets the
update, which then finishes and counts. A flush gap empties the table and
restarts the sweep in every phase. For one that meets the update, the caller
says how many peaks the update had already written, and their seeds and
``NEW`` bit stay. A reader error ends the sweep with ``SNAP_ERR``. The
monitor document does not fix the drain of an FFT stage or the reader's
latency, so the model cannot tell in which cycle the update of a sweep
falls.

The floating-point
layer forms Ω(m) for m = 1 to 1022 and its FFT over the lag (Chapter 5 of
the same document).

Tests of the model
------------------

``dv/model/tests`` holds the pytest tests of the model itself. Run them
from the repository root with ``make model-test`` (from
``dv/model/model.mk``) or ``python3 -m pytest dv/model/tests``. They take
about 30 seconds on an idle machine.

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
       against a running sum, the code block, normalization to bit 13 and
       the halving of a block that reaches bit 14
   * - ``test_segment.py``
     - A zero-padded frame against the partial correlation it stands for,
       and a 1023-chip code searched with 512-point frames (S = 4) in
       coherent, PCND and PCDD jobs over three bins, and with a window of
       two rows: peak at the signal's code phase and bin, no saturation,
       pass count and dump size
   * - ``test_det_scaling.py``
     - The recommended ``REF_EXP`` of the grid document's scaling table
       at 2,000 passes, the 8-bit field, and the ``PCDD_REAL`` statistic,
       first pass and dump words
   * - ``test_det_pk.py``
     - The offset example, detector updates, window and dump order, the
       PSNR example and its accuracy, peak list rules
   * - ``test_det_reference.py``
     - The vectorized grid against a cell-by-cell transcription of the
       detector table, in every mode, with saturating terms
   * - ``test_boc.py``
     - The BOC(1,1) sine and cosine signs on both sides of every sign
       change, the bit rule against the half-period rule for K = 0 to 15,
       code block phases, chip packing, memory chips and overlay bits across
       the wrap of a code and an overlay of 32q + 1, the register overlay in
       mode 3, an 1,800-bit channel overlay, the subcarrier in the code
       block and in each tap, a BOC(1,1) channel whose VE and VL sit on the
       side lobes, push and channel refusals at each limit and one past,
       and the MBOC losses within 0.01 dB
   * - ``test_gen.py``
     - Signal and noise levels, code Doppler, data and overlay bits, tone
       power, AGC range, sample file round trip
   * - ``test_fe.py``
     - Mode decode, snapshot quantizer example, the tick phase example,
       and a chain from port samples to a detected peak
   * - ``test_float_theory.py``
     - Coherent PSNR against C/N0 and T, sinc² loss and first null,
       PCND and PCDD loss factors, and PCDD magnitude against its
       Rayleigh noise floor
   * - ``test_bitexact_vs_float.py``
     - Bit-accurate jobs against the floating-point layer: peak cell and
       PSNR within 0.5 dB
   * - ``test_gpc_icm_float.py``
     - Floating-point GPCDD fine frequency and its wrap, the GPCDD gain over
       PCND against the loss factors, NH phase at every offset of NH10 and
       NH20 at 0, 50 and 250 Hz, tone frequencies from the lag spectrum
   * - ``test_gpc_bit.py``
     - Twiddle table, lag sums with rounding and saturation, DFT against
       NumPy, every DFT bin, ambiguity flags and repeated cells, NH phases,
       report words, and a GPCDD job against the floating-point layer
   * - ``test_icm_bit.py``
     - Sweep length and groups, normalization, the FFT against NumPy, tone
       bins, the four-peak list, the tone table rules, the excision example
       of the engine document, rate and sub-offset widening, and a tone on a
       C/A line excised
   * - ``test_icm_gaps.py``
     - Plain and flush gaps in back-to-back tap sweeps: restarts, a sweep
       that has all its samples, an empty table, a gap on the other stream
   * - ``test_boc_tracking.py``
     - J for every ``BOC_K``, the slewed code phase against a plain
       sample-by-sample reading of the jump rule (both sides, a slow code
       word, BOC(6,1) and no subcarrier), dump sums of a jump across a dump
       boundary against plain sums, the ``JUMP`` flag, refusals before the
       start, after the stop and inside a jump, symbol-length dumps of 4
       and 10 ms, the monitor's margin example, shift and clipping, window
       restarts on every cause, events under override, the 255 limit, and
       C/N0 and bit sync of 4 ms dumps in the loop assist
   * - ``test_icm_snapshot_gaps.py``
     - Snapshot sweeps: a plain gap while reading, in the spectrum and in
       the table update, a flush gap while reading and in the update (with
       and without peaks already written), a gap on the other stream and
       after the sweep, ``CTRL`` writes, a reader error after a restart
   * - ``test_boc_tracking.py``
     - Code jumps against a sample-by-sample reading of the BOC document,
       symbol-length dumps, and the side-peak monitor: the margin test,
       window shift and powers, window restarts, the wait for its own jump
       (queued dumps of the request's generation ignored, a flagged dump or
       a new generation ending it, no wait under override) and the event
       count stopping at 255

Side-peak monitor
-----------------

``lpa.SidePeakMonitor`` keeps, per channel, the open window and the
generation of the last jump request it sent. While that generation is set,
every dump of the channel with that generation and without the ``JUMP``
flag empties the window and returns no event. The first dump with the flag
or with another generation clears it and then goes through the usual
steps, so a stale dump of an older generation also ends the wait. A window
that wins under ``OVERRIDE`` sends no request and starts no wait.
``LoopAssist.handle`` feeds every dump to the monitor before its own stale
test, and ``trkloop.close_loop`` turns each request into a jump of the
model channel, so the wait needs no help from the callers. A new monitor
stands for a core reset.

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
layer. ``make stats`` (from ``dv/model/model.mk``) runs all of them on
eight processes and exits non-zero when a target is missed. It is run by
hand, not in CI.

Layers and gain
~~~~~~~~~~~~~~~

Every trial is a C/A job (PRN 1) at 2.046 Msps with 2048 points, 1 ms
blocks, 400 passes and the default scaling words, on a 25 dB-Hz signal at
zero Doppler without data bits. Seeds 0 to 99 run under each drift (0,
25, 50, 100 and 300 Hz/s). The job's carrier rate stays zero, so the
drift is not removed. We compute three rotation bins (−1, 0 and +1 kHz)
rather than the sixteen of a full search. They hold the peak and its
exclusion zone (one bin and three points each way) and leave 6,123 noise
cells, which is plenty for the noise mean and deviation, and the other
thirteen bins would only add frames. One engine run per trial feeds a
PCND and a PCDD grid, and the floating-point layer works on the same
snapshot samples.

The layers are compared on the PSNR each gives at its largest cell. For
the bit-accurate layer this is the report's ``PSNR`` field, and for the
floating-point layer (peak − noise mean) / noise std of its grid. The mean
over trials is taken in dB. PCND and both PCDD statistics of the grid are
judged: the magnitude of the complex sum (``PCDD_REAL`` clear) and the
real part (``PCDD_REAL`` set), each from its own report.

The PCND-to-PCDD gain is taken from the drift-free trials at the signal's
own cell, with the reference document's PCDD statistic, the real part of
the complex differential sum, which the grid reports with ``PCDD_REAL``
set. It is read from the grid's own statistics of that job. With no
residual carrier the signal's differential phase is zero, so the real
part lies along it and its noise has zero mean. The ratio (cell − noise
mean) / noise std is averaged over trials as a linear value, as eq.
(3.115) of the document compares expectations, and the gain is the
difference of the PCDD and PCND averages in dB. The 2^31 offset of the
real-part statistic drops out of that ratio. The C/A peak straddles two
points by a share that changes from trial to trial, so the signal's cell
is taken from a noise-free copy of the same signal. The magnitude
statistic's gain and both gains at the largest cell are printed beside it.
``make stats-gain`` runs the drift-free trials alone, which is all the
gain needs.

Offset sweep
~~~~~~~~~~~~

Every trial is one coherent pass of the 255-chip test code, at a chip
rate that puts one period on exactly 2048 samples at 2.046 Msps, so the
resampler adds no straddle loss. The block folds one period (T = 1.001 ms)
or two (T = 2.002 ms). The signal is at 47 dB-Hz, the residual offset runs
from 0 to 1.5 kHz in 50 Hz steps, and every offset gets 200 trials. The
sweep halves four inverse stages (``SCALE`` = ``0x00AA07FF``) so that the
peak stays below full scale. We keep to 47 dB-Hz because the 2-bit
snapshot of a stronger signal lifts the noise of the other bins and
compresses the PSNR near the peak (by about 1.2 dB at 2 ms and 50 dB-Hz),
which would bend the curve.

Across the null the PSNR is taken at the signal's own cell. It is
(cell − noise mean) / noise std of the bit-accurate coherent statistic,
with the noise from every kept cell outside the signal's zone, averaged
over trials as a linear value and then put in dB. We do not use the
reported PSNR here, because it is taken at the largest cell. Near the null
that is a noise cell, so the reported value levels off at about 9 dB and
never shows the null. The average is linear because the expected excess
of the signal's cell is SNR × sinc²(Δf T), which is zero at the null, and
single trials there are negative as often as positive. An average at or
below zero shows as minus infinity in the printed table.

The curve is compared with sinc² scaled to the measured value at zero
offset, at every offset where sinc² is within 10 dB of the peak. Next to
the null the averages are a small fraction of their spread, so the lowest
offset alone would be picked by noise. We locate the null by fitting
c × sinc²(f / f0), with c and f0 free, to the averages within 0.25 / T
of the lowest one, and require f0 within 25 Hz (half a step) of 1/T.

Results
-------

These runs were made with the model as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``make model-test``
     - 253 passed
   * - ``make test-fft-seed1 fft_MODULES=test_fft_model``
     - 6 passed, so the engine matches the model bit for bit at every size
       with the clamped twiddle table
   * - ``make stats``
     - Every target met (tables below), in 19 minutes on eight processes
       of a shared machine, with the wipe normalizing to bit 14 and
       ``REF_EXP`` limited to six bits
   * - ``make stats-gain MODEL_JOBS=3``
     - Gain target met with the wipe normalizing to bit 13 and the 8-bit
       ``REF_EXP``, 100 drift-free trials in 7 minutes. The layers agree
       to 0.01 dB on PCND and on both PCDD statistics, and no FFT frame
       or grid sum saturated.
   * - ``python3 dv/model/stats.py layers --jobs 4`` and
       ``python3 dv/model/stats.py sinc --jobs 4``, the two parts of
       ``make stats``
     - Every target met again after the changes, in 463 and 102 seconds.
       The sweep gives the same figures as before, with no FFT or grid
       saturation.
   * - ``make acceptance``
     - Acceptance case 1 met, right cell in 20 of 20 seeds (see Acceptance
       case 1)

The statistical targets, as measured by ``make stats`` with the
parameters above (100 trials per drift, 200 per offset) after the wipe
and grid changes:

.. list-table::
   :header-rows: 1
   :widths: 34 22 30 14

   * - Target
     - Requirement
     - Measured
     - Outcome
   * - Bit-accurate against floating-point mean PSNR, PCND, every drift
     - within 0.5 dB
     - largest difference below 0.01 dB
     - met
   * - The same for PCDD, magnitude and real part
     - within 0.5 dB
     - largest difference 0.01 dB
     - met
   * - PSNR against offset, T = 1.001 ms
     - sinc² within 1 dB down to 10 dB below the peak
     - largest deviation 0.27 dB over 15 offsets
     - met
   * - First null, T = 1.001 ms
     - at 1/T = 999 Hz
     - 1001 Hz (lowest offset 1000 Hz)
     - met
   * - PSNR against offset, T = 2.002 ms
     - sinc² within 1 dB down to 10 dB below the peak
     - largest deviation 0.55 dB over 8 offsets
     - met
   * - First null, T = 2.002 ms
     - at 1/T = 499.5 Hz
     - 501 Hz (lowest offset 500 Hz)
     - met
   * - PCND-to-PCDD gain, the document's statistic as the grid reports it
       (``PCDD_REAL`` set, signal cell), ``make stats-gain``
     - 1.50 dB ± 0.5 dB
     - 1.50 dB
     - met
   * - PCND-to-PCDD gain, magnitude statistic (``PCDD_REAL`` clear,
       signal cell), ``make stats-gain``
     - not a target
     - 2.42 dB
     - reported

The GPCDD figures come from ``make stats-confirm`` (see Confirmation and
tone runs).

The mean PSNR of each layer, in dB at the largest cell, from
``make stats`` run as ``stats.py layers`` after the wipe and grid changes
(463 seconds on four processes):

.. list-table::
   :header-rows: 1

   * - Drift (Hz/s)
     - PCND float
     - PCND bit
     - PCDD magnitude float
     - PCDD magnitude bit
     - PCDD real part float
     - PCDD real part bit
   * - 0
     - 6.67
     - 6.66
     - 8.77
     - 8.76
     - 7.80
     - 7.79
   * - 25
     - 6.68
     - 6.67
     - 8.76
     - 8.76
     - 7.81
     - 7.81
   * - 50
     - 6.72
     - 6.71
     - 8.84
     - 8.84
     - 7.88
     - 7.88
   * - 100
     - 6.64
     - 6.64
     - 8.63
     - 8.63
     - 7.69
     - 7.68
   * - 300
     - 6.64
     - 6.64
     - 8.57
     - 8.57
     - 7.38
     - 7.37

The largest difference between the layers is 0.01 dB for every statistic
and drift, and no FFT stage or grid sum saturated in any trial.

Taken at the largest cell instead of the signal's, the gains are 1.13 dB
(real part) and 2.10 dB (magnitude), because the largest cell is often a
noise cell at these levels. The floating-point layer gives the same gains
to 0.01 dB. No grid sum saturated in any run.

Acceptance case 1
-----------------

Acceptance case 1 asks that a weak-signal L1 C/A cold search reports the
right code phase and Doppler bin at 25 dB-Hz. ``dv/model/acceptance.py``
runs the search on the bit-accurate layer over seeded trials, and
``make acceptance`` (from ``dv/model/acceptance.mk``) runs it on eight
processes and exits non-zero on a miss. ``make acceptance-rtl`` runs the
same descriptor once at full length through ``mgn_top`` under Verilator
(see the verification document). Both are run by hand, not in CI.

1 ms blocks are not enough at this level. PCND reaches a mean PSNR of 6.7
dB after 400 passes (see Layers and gain), which is about where the
largest noise cell of a 32,768-cell grid sits, and PCDD on 1 ms blocks
still missed after 1,000 passes. We therefore fold two code periods into
each block (P = 2), which doubles the coherent SNR. The fold also puts a
comb null half a rotation bin from every rotation, so each rotation gets
two carrier sub-offsets 500 Hz apart. Eight rotations by two sub-offsets
give 16 bins of 500 Hz, and 16 bins of 2048 points fill the grid exactly.

The job
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``CTRL``
     - Stream A, L1, 20.46 Msps, PCDD (magnitude statistic), ``LOG2N`` 11
       (2048 points)
   * - ``NROT``, ``NSUB``
     - 8 and 2, so 16 bins
   * - ``ROT_FIRST``, ``ROT_STEP``
     - −4 and 1
   * - ``CARR_FREQ``
     - +250 Hz. The bins then sit at −3.75 to +3.75 kHz in 500 Hz steps and
       cover ±4 kHz.
   * - ``SUB_FREQ``
     - 500 Hz
   * - ``P``
     - 2
   * - ``PASSES``
     - 1,000 (2 s of signal)
   * - ``PLANES``, window
     - One plane, all 2048 points (32,768 cells)
   * - ``DET_SCALE``
     - ``0x1027`` (``REF_EXP`` 39, ``PREV_EXP`` 16), the firmware default
   * - ``THRESH``
     - 8.13 (``0x0821``) dB, set from the noise-only trials (see Threshold)
   * - ``EXCL``
     - 3 points, 1 bin
   * - Code fields
     - PRN 7 from ``cgen.ca_fields``, every other field from ``Job``

The signal is PRN 7 at 25 dB-Hz with navigation data bits (random, 20 ms)
and no drift. Each seed draws its Doppler uniformly from ±4 kHz and its
code phase and carrier phase uniformly. The snapshot codes come straight
from the generator's 2-bit quantizer, as in the statistical runs. Signal
trials use seeds from 0 up and noise-only trials seeds from 1000 up.

A seed counts as found when the report's strongest peak lies within one
point of the signal's code phase at ``REF_TICK`` and in the bin nearest
its Doppler. The peak's carrier (report words 16 to 23) must therefore be
within 250 Hz of the Doppler, and within 300 Hz when the signal sits less
than 50 Hz from the edge between two bins. The signal's point is
−c × 2048 / 1023 − 1/2, modulo 2048, where c is its chip at
``REF_TICK``. The half point comes from the wipe, because a point sums
the samples from its own start to the next point while the replica takes
the chip at the point's start. The case is met when 90 % of the seeds are
found. A search is declared when, in addition, its PSNR reaches
``THRESH``.

Threshold
~~~~~~~~~

``THRESH`` is chosen for a false-alarm rate of 1 % per search: the
noise-only trials give the PSNR of their strongest cell, and ``THRESH`` is
the lowest Q8.8 value that at most 1 % of them reach. ``acceptance.py``
prints it with ``--false-alarm`` (0.01 by default) and counts the signal
seeds found at or above it.

We ran 100 noise-only trials (seeds 1000 to 1099). Their strongest cells
reached 6.40 to 8.27 dB, 7.12 dB on average, and the two largest were
8.27 and 8.13 dB. The lowest threshold that at most one of them reaches is
therefore 8.13 dB (``0x0821``), which one trial of the 100 reaches (1 %).
The former threshold of 8.0 dB was reached by two (2 %). The trials do
not pin the rate down more finely than this, and a rate of 0.1 % would
need about ten times as many.

Results
~~~~~~~

The trials were run as two invocations of ``acceptance.py`` on three to
four processes of a shared machine: signal seeds 0 to 19 with noise seeds
1000 to 1003, and then noise seeds 1004 to 1099 (``--seeds 0
--noise-trials 96 --noise-base 1004``, 1,835 seconds). Together they are
the trials of ``make acceptance ACCEPT_ARGS="--seeds 20
--noise-trials 100"``, because every trial depends on its seed alone.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Result
   * - Right cell, strongest peak
     - 20 of 20 signal seeds
   * - Right cell and PSNR at or above 8.13 dB (detection rate at a 1 %
       false-alarm rate)
     - 20 of 20 seeds
   * - Lowest signal PSNR
     - 9.06 dB (seed 11), then 9.61 dB (seed 7, within 1 Hz of a bin edge)
   * - Noise-only trials at or above 8.13 dB
     - 1 of 100
   * - Grid saturation
     - none in the noise-only trials (the first invocation was stopped
       after its trials, before it printed the saturation counts of the
       signal seeds)

With ``REF_EXP`` at 39 instead of 31 the sums have eight more bits of
room. Seeds 0 and 8, which saturated 29 and 4 updates before, now reach
11.99 and 11.53 dB, against 11.62 and 11.49 dB then.

The run on the design at full length is described in the verification
document (``make acceptance-rtl``).

Confirmation and tone runs
--------------------------

``dv/model/confirm_runs.py`` measures the GPCDD targets and judges
acceptance cases 2 and 5 on the bit-accurate layer. ``make stats-confirm``
(from ``dv/model/model.mk``) runs the layer comparison and the loss, and
``make acceptance-confirm`` (from ``dv/model/acceptance.mk``) the two
cases. Both are run by hand and exit non-zero on a miss. ``make
acceptance-blind`` runs the reference document's blind data test and the
case 2 recipe on both layers, and only prints its figures.

GPCDD layers and loss
~~~~~~~~~~~~~~~~~~~~~

The trials are those of the PCND and PCDD runs (C/A PRN 1, 2.046 Msps,
2048 points, 1 ms blocks, 400 passes, three 1 kHz bins, 25 dB-Hz, seeds 0
to 99 under each drift of 0, 25, 50, 100 and 300 Hz/s), run as GPCDD jobs
with M = 10 and ``LAG_SHIFT`` 2. The confirmation unit only takes 64
cells, so the run applies its arithmetic (tap scaling, lag sums, 16-point
DFT, ``STAT``) to every cell of the three bins, and the PSNR is that of
the ``STAT`` grid at its largest cell. The floating-point layer forms the
same statistic, max |F(k)|², from the exact coherent outputs.

The loss is taken from the drift-free trials at the signal's cell with the
reference document's statistic, the real part of F(0) = Σ D(m), against
the PCND sum of the same trials, both averaged as linear ratios. The
document's loss factors, sqrt(2 Nr) for PCND and
Nr / sqrt(M (Nr − (M + 1)/2)) for GPCDD (*New Enhanced Sensitivity
Detection Techniques for GPS L1 C/A and Modernized Signal Acquisition*,
Sections 3.6.3 and 3.6.6), share the factor sqrt(2) discussed above, so we
compare the measured GPCDD loss (PCND's factor less the measured gain)
with the GPCDD factor, 8.04 dB at M = 10 and Nr = 400.

``make stats-confirm MODEL_JOBS=2`` met both targets on the model with
the 8-bit ``REF_EXP``, the wipe headroom and the default inverse schedule
(``0x000F``). It took 109 minutes on two processes of a heavily loaded
machine. No lag sum or DFT output saturated in any trial.

.. list-table::
   :header-rows: 1

   * - Drift (Hz/s)
     - GPCDD float (dB)
     - GPCDD bit (dB)
     - Difference (dB)
   * - 0
     - 20.42
     - 20.39
     - −0.03
   * - 25
     - 20.37
     - 20.36
     - −0.01
   * - 50
     - 20.26
     - 20.25
     - −0.00
   * - 100
     - 18.83
     - 18.82
     - −0.00
   * - 300
     - 13.80
     - 13.80
     - −0.00

The measured gain of GPCDD over PCND at the signal's cell is 6.45 dB on
the bit-accurate layer and 6.46 dB on the floating-point layer, so the
measured GPCDD loss is 14.52 − 6.45 = 8.06 dB against the document's
8.04 dB, within the 0.5 dB target. The drop of about 7 dB
at 300 Hz/s is also in the document's Table 3.9, which was taken at the
same C/N0, observation time and drifts (Section 3.7.4).

Acceptance case 2
~~~~~~~~~~~~~~~~~

Case 2 asks for GPCDD fine frequency at 16 dB-Hz over 1 s. Each seed puts
C/A PRN 11 with 20 ms data bits at a random code phase and carrier phase,
with a residual carrier drawn from ±400 Hz, and runs the judged recipe of
the confirmation document (one GPCDD job, M = 16, 1,000 passes of 1 ms,
three carrier sub-offsets and 64 candidates). A seed counts when the best
candidate is the signal's cell and the fine frequency is within
1/(M T) = 62.5 Hz of the residual, and the case needs 18 of 20 seeds.

It is not met. The recipe, the hits of each recipe tried from 16 to
22 dB-Hz, and the comparison with the reference document's own blind
data test on both layers are in :doc:`gpc` (Fine frequency of weak
signals). The design runs the first 18 passes of the recipe at
20.46 Msps (``acceptance_fine_frequency_recipe`` in
``test_top_gpc_perf``), bit-exact against this layer.

Acceptance case 5
~~~~~~~~~~~~~~~~~

Case 5 asks that tone detection and excision restore the tone-free peak.
Each seed puts C/A PRN 3 at 38 dB-Hz (2.046 Msps, Doppler within ±300 Hz)
and one tone of the noise power on a C/A spectral line (150, −230, 310, 75
or −402 kHz). One sweep with K = 2^11 on the snapshot samples fills the
tone table (``THRESH`` 2^18, because snapshot levels are small). A PCND
job of 20 passes over three bins with ``EXCISE`` then runs on the same
samples, and the same job runs on samples made from the same noise without
the tone. A seed counts when the tone is in the table, an applied range
covers its bin, and the excised job's strongest peak is the tone-free
job's cell. The mean PSNR with the tone excised must stay within 1.5 dB of
the tone-free PSNR, because the 2-bit snapshot loses SNR to a tone of the
noise power before any excision.

``make acceptance-confirm`` met the case in all 10 seeds: every tone was
found and excised, every excised peak was the tone-free cell, and the mean
PSNR loss was 0.85 dB (largest 1.60 dB, seed 1). Without excision the
strongest peak was another cell in 5 of the 10 seeds.

The design runs a full-length job with excision after a sweep at
20.46 Msps (``acceptance_tone_excision_ca`` in ``test_top_icm``, with
``MGN_LONG=1``), bit-exact against this layer. At that rate a table entry
is only good to a monitor bin of 20 kHz, 20 bins of a C/A block, so that
job widens the ranges (``HALF`` 12 bins, ``MAX`` 32). The default
``EXC_CFG`` suits 2.046 Msps, where a monitor bin is 2 kHz.

BOC runs
--------

``dv/model/boc_stats.py`` holds the BOC tracking runs and
``dv/model/accept_boc.py`` the BOC acceptance case.

Side-peak monitor
~~~~~~~~~~~~~~~~~

``make stats-spm`` runs an E1-like BOC(1,1) channel (4,092-chip memory
code, ``EPOCH_MS`` 4, one code period a dump, VE and VL half a chip out)
at 4.092 Msps on the main peak, open loop with exact words, and feeds
every dump to 16 monitors at once, ``WINDOW`` 10, 25, 50 and 100 against
``MARGIN`` 32, 64, 128 and 192. It ran four seeds of 150 s at 20 and at
25 dB-Hz on two processes in 1,391 s. ``make stats-spm-side`` runs the
same with the channel half a chip early, on a side peak, and counts the
windows that the main peak's side wins (two seeds of 30 s, 236 s). The
figures and the setting we recommend are in the BOC document (Monitor
settings). The mean of \|VE\|² over \|P\|² on the main peak read 0.785
at 20 dB-Hz and 0.580 at 25 dB-Hz. On the side peak \|VL\|² over \|P\|²
read 1.27 and 1.73, which is why a margin of 128 or more misses most side
peaks at 20 dB-Hz.

The runs hold the channel on the signal without loops, so they leave out
the code jitter of a real DLL at these C/N0. The jitter spreads prompt
power into the side taps and can only raise the false-jump rate.

MBOC through a BOC(1,1) replica
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make stats-mboc`` tracks a noise-free pilot of each MBOC kind and a
BOC(1,1) pilot of the same power and code at 20.46 Msps with a BOC(1,1)
replica, channel on the signal, four dumps of one code period (4,092
chips for CBOC, 10,230 for TMBOC and QMBOC), and takes the loss from the
mean prompt power. Each loss must lie within 0.3 dB of the figure of the
architecture.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Signal
     - Measured
     - Expected
     - Verdict
   * - CBOC(6,1,1/11)
     - 0.356 dB
     - 0.41 dB
     - within 0.3 dB
   * - TMBOC(6,1,4/33)
     - 1.121 dB
     - 1.12 dB
     - within 0.3 dB
   * - QMBOC(6,1,4/33)
     - 0.537 dB
     - 0.56 dB
     - within 0.3 dB

The CBOC figure is 0.05 dB below the ideal one, a difference we have not
traced (the BOC(6,1) part has fewer than two samples per half-period at
20.46 Msps). The floating-point layer's own test of the same losses
(``test_boc.py``) gives the ideal figures to 0.01 dB.

BOC acceptance case
~~~~~~~~~~~~~~~~~~~

``make acceptance-boc`` runs the BOC acceptance case of the architecture
on the bit-accurate model. Each seed draws an E1-like signal, a BOC(1,1)
data component on a 4,092-chip memory code with one data bit per code
period and a BOC(1,1) pilot on its own code with a 25-bit overlay, both at
34 dB-Hz, a Doppler in ±500 Hz and a code phase over the whole code. The
snapshot holds 262,144 samples at 4.092 Msps (64 ms) as 2-bit codes. The
search looks for the pilot code with segmented PCND jobs (N = 8,192,
S = 4, so 16,384 points for one 4 ms period and four points a chip,
15 passes, peak exclusion of five points, which covers the side peaks).
A segmented window holds at most 8,192 points (``WIN_LEN``), so each of
the nine bins from −500 to +500 Hz, 125 Hz apart, takes two jobs of two
rows, 18 jobs and 147,456 cells in all. The firmware keeps the job with
the highest PSNR. A seed counts when that job's bin is within 62.5 Hz
(plus 12.5 Hz at a bin edge) of the Doppler and its peak within a quarter
chip (one point) of the signal's code phase at the job start. The
threshold is the lowest PSNR that at most 1 % of 100 noise-only searches
reach, and a seed also needs its PSNR at or above it.

The code phase is judged at the job start, because the cells hold the
code phase at the job's first sample and whole periods after it, while
the model's ``REF_TICK`` lies 0.8 samples past such a start for these jobs
(see the segmented jobs above).

The run took 1,895 s on one process. The threshold came to 8.531 dB,
which one noise-only search of 100 reached (their strongest cells read
7.32 to 8.95 dB). All 20 seeds found the right cell and bin above it, with
PSNRs from 10.91 to 15.12 dB, so the case passes (20 of 20, 18 needed).

Findings
--------

Two findings of the earlier runs are settled by the wipe and grid
changes. The forward frames of a noisy block used to clip about once per
frame (43,189 clamps in the 40,000 forward frames of the drift-free C/A
trials), because the wipe put the largest part of a block in bit 14 and a
twiddle stage could turn a sample with both parts near that size onto an
axis. With the leading one in bit 13 no frame clipped in the 100
drift-free trials of ``make stats-gain``, and at the top level
``FFT_SAT`` stays clear on the default schedule and is set on a weak one.
A 20.46 Msps C/A PCND job of more than about 940 passes used to saturate
on noise, because ``REF_EXP`` stopped at 31. The 8-bit field now takes
the recommended 40, and the 1,990-pass jobs of ``make test-top-long``
hold their noise where the scaling puts it.
