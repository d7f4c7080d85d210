Confirmation and fine frequency
===============================

A GPCDD or MCDD job runs through the grid like a PCND job: every cell
accumulates the PCND sum, and the peak search and its report behave as
for DETECTOR 1. On top of that, a candidate tap in ``mgn_det`` picks the
outputs of up to 64 candidate cells out of the engine stream, and
``mgn_gpc`` works on them:

* GPCDD (DETECTOR 3) keeps the last outputs of each candidate, accumulates
  the lag products over the passes of the job, and at job end combines the
  M lags with a 16-point DFT. The largest bin gives the candidate's
  combined statistic and its fine frequency, as in *New Enhanced
  Sensitivity Detection Techniques for GPS L1 C/A and Modernized Signal
  Acquisition*, Section 3.5. The grid statistics of the two neighbouring
  coarse bins flag a frequency ambiguity.
* MCDD (DETECTOR 4) synchronizes to the NH10 or NH20 secondary code of an
  L5 signal on up to four candidates (same document, Chapter 6). It keeps
  the lag products per residue of the pass index modulo the overlay
  length, scores every overlay phase at job end and reports the best phase
  with its margin over the next.

``gpc_done`` follows once the results are final, and ``mgn_ctl`` then
writes the report with words 28 to 31 from ``mgn_gpc``.

Notation
--------

The helpers ``rs``, ``satS`` and ``satU`` and the symbols N, NB, WS, WL and
Ev are those of :doc:`det`. All arithmetic is on unbounded integers unless
a width is given. Job fields are latched at ``ctl_job_start``.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - M
     - ``GPC_M`` (descriptor word 3), 2 to 16
   * - NC
     - ``CAND_N`` (word 28), 1 to 64 for GPCDD and 1 to 4 for MCDD
   * - NSUB
     - Sub-offsets per rotation bin (word 1), so bin b ± NSUB is the same
       sub-offset one rotation bin away
   * - L
     - ``OVL_LEN`` (word 16), 10 or 20 for MCDD
   * - nh(i)
     - Bit i of ``OVERLAY`` (word 23), and s(i) = 1 - 2 × nh(i mod L)
   * - G
     - ``LAG_SHIFT`` of the ``CTRL`` register of this window, 0 to 15,
       latched at job start
   * - p
     - Pass index within the plane, the frame's ``fft_out_pass``

Candidates
----------

A candidate is one grid cell: plane h, bin b and code-phase point a, the
point after the per-bin offset (the point the grid stores the cell at).
At job start the tap latches NC candidates into flops:

* ``CAND_SRC`` = 0: entries 0 to NC - 1 of the candidate table, registers
  ``CAND0`` to ``CAND63`` of this window.
* ``CAND_SRC`` = 1: the peak list that ``mgn_pk`` holds at job start, which
  is the list of the previous job (strongest first, at most eight, with
  the grid point of each peak, not the reported reference point).
  Candidate i is peak i for i < min(NC, 8) when that peak is valid. The
  list is empty after reset and partial after an aborted job.

Candidate i is *active* when it was latched from the table, or from a
valid peak. When two active candidates name the same cell, only the lower
index is tapped and the other gets no data.

Planes are kept and compared at their full seven bits everywhere on this
path: in the table, in the peak list, in the latched candidates, in the
tap's compares and in report word 29. A valid peak from any plane of a
code-planes job (0 to 74) is therefore an active candidate. It gets data
only if the confirmation job has that plane, which a job of at most 20
planes does not for plane 20 and above.

Candidate tap
-------------

The tap compares every engine output cell, after the per-bin offset, with
all active candidates in parallel. A cell of frame (p, h, b) with natural
index k is at point a = (k - off_b(p)) mod N and is kept when
(a - WS) mod N < WL, as :doc:`det` defines. A kept cell whose (h, b, a)
equals candidate i is a *centre output* of candidate i. Its value is
scaled to the previous-output reference of the grid::

  v = satS(rs(y, e - Ev), 16)        per component, e = fft_out_exp

so GPCDD and MCDD jobs must set ``PREV_EXP`` in ``DET_SCALE`` even though
the grid runs PCND. Each centre output goes to ``mgn_gpc`` as
(i, p mod 16, v) through the tap FIFO. A candidate outside the window
never gets data.

The tap also watches the write-back stream for the final pass of each
plane (``det_wb_final``). A written-back cell of plane h at point a is the
*centre*, *lower* or *upper* cell of candidate i when its bin is b_i,
b_i - NSUB or b_i + NSUB. Its statistic (the PCND sum after the last
pass) goes to ``mgn_gpc`` for each of the three roles, at most one
candidate per role (the lowest index), and no back-pressure applies.

Tap FIFO and frame issue
~~~~~~~~~~~~~~~~~~~~~~~~~

Each candidate has at most one centre output per frame, so a frame gives
at most 64 FIFO entries. The FIFO holds 512 entries in a two-port RAM. The
engine issues an inverse frame only while ``det_frame_ready`` is high, and
``mgn_det`` holds it low while the FIFO holds more than 192 entries
(``gpc_tap_ready`` low). At most five frames can still put entries in the
FIFO once an inverse frame has been issued: four that hold engine tag
slots and one that has left the engine but not yet the tap. That is at
most 320 entries on top of 192, so the FIFO can never overflow and the
engine is only ever held between frames. In a 2048-point, 16-bin pass
with 64 candidates and M = 16, ``mgn_gpc`` needs about 2,300 cycles per
pass for its lag products, so the FIFO stays far below the limit and the
pass interval does not change.

GPCDD
-----

Lag sums
~~~~~~~~

For every centre output v = y(p) of candidate i, ``mgn_gpc`` adds the lag
products for m = 1 to M and then stores y(p) in the candidate's history of
16 outputs::

  z_m = y(p) × conj(y(p - m))             exact, 33 bits per component
  D_i(m) = satS(D_i(m) + rs(z_m, -G), 32)  per component

The history and the lag sums are cleared when the job starts, so an
output before pass 0 counts as zero and the first M passes add only the
lags they have. After the last pass::

  D_i(m) = sum over p = m .. PASSES-1 of y(p) × conj(y(p - m))

scaled by 2^-G with the rounding of each term. The m = 0 term (the PCND
sum) is already in the grid and is not kept. ``LAG_SAT`` is set when any
clip above changed a value. Firmware sets G so that the largest expected
sum fits: with 16-bit outputs near 2^12 and 400 passes, G = 6 keeps
D below 2^31.

Every lag product is one complex multiply-accumulate, and a pass has at
most 64 × 16 = 1,024 of them. They run on one shared unit at one product
every two cycles, because the lag sums sit in a single-port RAM whose
reads and writes alternate.

Combination and fine frequency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After ``det_done`` and once the FIFO is empty, each active candidate with
data is combined. The M lag sums, zero-padded to 16, go through a 16-point
DFT::

  x(j) = D_i(j + 1)                 j = 0 .. M - 1
  X(k) = sum over j of x(j) × W(2 j k mod 32)      k = 0 .. 15

with the twiddles W(n) = C(n) - i·S(n) of the table below. Real and
imaginary parts are exact::

  Xr(k) = sum of (xr(j) × C(n) + xi(j) × S(n))
  Xi(k) = sum of (xi(j) × C(n) - xr(j) × S(n))       n = 2 j k mod 32
  Ur(k) = satS(rs(Xr(k), -18), 32), Ui likewise
  P(k)  = Ur(k)² + Ui(k)²           unsigned, below 2^63

``DFT_SAT`` is set when a clip changed a value. The candidate's combined
statistic is STAT = max P(k) and K is the smallest k that reaches it. This
is the FFT combining of Section 3.5. Because y(p) × conj(y(p - m)) turns
by 2π·Δf·m·P·T per lag (T the code period, P the fold), the peak sits at
K/16 of the pass rate, so the fine frequency offset from the candidate's
bin carrier is::

  kf = K        for K < 8
     = K - 16   for K >= 8
  Δf = kf / (16 × P × T)

For example, with P = 1 and a 1 ms code, K = 3 means +187.5 Hz and
K = 13 means -187.5 Hz. The DFT is 16 points whatever M is, so the bin
spacing is 62.5 Hz at 1 ms, while the resolution is 1/(M × P × T). The
sign of the rotation is fixed by the conjugate on the older output, so a
signal above the bin carrier gives kf > 0.

The twiddles are C(n) = round(16384 × cos(2πn/32)) and
S(n) = round(16384 × sin(2πn/32)). No value is a tie.

.. list-table::
   :header-rows: 1

   * - n
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - C(n)
     - 16384
     - 16069
     - 15137
     - 13623
     - 11585
     - 9102
     - 6270
     - 3196
     - 0
   * - S(n)
     - 0
     - 3196
     - 6270
     - 9102
     - 11585
     - 13623
     - 15137
     - 16069
     - 16384

For n = 9 to 31 the usual symmetries give the values, for example
C(16 - n) = -C(n) and S(32 - n) = -S(n).

Frequency ambiguity
~~~~~~~~~~~~~~~~~~~

The DFT sees the phase turn per pass only modulo one cycle, so the fine
frequency wraps at the pass rate (1 kHz at P = 1 and 1 ms), the integer
ambiguity of Section 3.5 of the reference document. A signal 600 Hz above
bin b shows K for -400 Hz. The coherent grid power decides which coarse
bin is nearer: the PCND statistics of the candidate's centre, lower and
upper cells are compared at job end::

  AMB_LO = lower seen and centre seen and LOWER > CENTRE
  AMB_HI = upper seen and centre seen and UPPER > CENTRE

With P = 1, firmware takes the fine frequency as Δf - 1/T when AMB_LO is
set and kf > 0, as Δf + 1/T when AMB_HI is set and kf < 0, and as Δf
otherwise. A neighbour outside the grid is never seen and never sets a
flag.

MCDD secondary-code synchronization
-----------------------------------

MCDD jobs take overlay length L and bits from the job's generator fields
and must run P = 1, so each pass is one code period and carries one
overlay bit. The acquisition replica carries no overlay, so the outputs
keep the NH signs. Candidate i (at most four) keeps a history of its last
20 outputs and, for every residue q = p mod L and lag m = 1 to 19, the
sum::

  D_i,q(m) = satS(D_i,q(m) + rs(y(p) × conj(y(p - m)), -G), 32)

for every centre output with p mod L = q, with the history and sums
cleared at job start. That is 19 products per output and at most 76 per
pass. A sum over all passes would not depend on the overlay phase, which
is why the residues are kept apart.

At job end, for each overlay phase φ = 0 to L - 1 the overlay-weighted
lag products are summed over the residues first::

  Cφ(m) = sum over q = 0 .. L-1 of D_i,q(m) × s(q + φ) × s(q + φ - m)
  x(m - 1) = satS(rs(Cφ(m), -4), 32)        m = 1 .. 19

with every index of s taken modulo L (non-negative). A clip of x sets
``DFT_SAT`` like a clip of the DFT outputs. Then a 32-point DFT
across the lags, zero-padded from 19, gives Xφ(k) for k = 0 to 31 with the
twiddles W(j k mod 32) and the same Ur, Ui and P(k) as GPCDD. The phase
score is SCOREφ = max P(k), with Kφ the smallest k reaching it. Taking the
largest bin magnitude rather than the sum of the lag products keeps the
right phase on top at a residual carrier: at 50 Hz the lag products turn
by 18° a lag, and the plain sum favours a wrong phase.

The best phase φ* has the largest score (the lowest φ on a tie). NEXT is
the largest score of the other phases, and MARGIN = SCOREφ* - NEXT. The
phase means that pass 0 of the candidate's plane carries overlay bit
nh(φ*), so the code period of pass p carries bit nh((p + φ*) mod L). For
example, an NH20 signal whose first job period carries bit 7 gives
φ* = 7.

Results
-------

Each active candidate keeps its results until the next job starts. They
are read in the register window by writing the candidate number to
``RES_SEL``.

.. list-table::
   :header-rows: 1

   * - Result
     - GPCDD
     - MCDD
   * - ``DATA``
     - The candidate had at least one centre output
     - as GPCDD
   * - ``STAT``
     - max P(k), 64 bits
     - SCOREφ*
   * - ``NEXT``
     - 0
     - NEXT
   * - ``K``
     - K, 0 to 15
     - Kφ* of the best phase, 0 to 31
   * - ``PHASE``
     - 0
     - φ*
   * - ``CENTRE``, ``LOWER``, ``UPPER``
     - Final-pass grid statistics of the three cells, 0 when not seen
     - as GPCDD
   * - ``AMB_LO``, ``AMB_HI``
     - As above
     - 0

A candidate without data has every result zero, including its grid
statistics and the flags that say which cells were seen.

Report words
~~~~~~~~~~~~

Report words 28 to 31 describe the best candidate, as :doc:`interface`
specifies under Confirmation.

Fine frequency of weak signals
------------------------------

Acceptance case 2 asks for the right cell and the fine frequency of a C/A
signal at 16 dB-Hz over 1 s. We run it as one GPCDD job on the cells that
an earlier search leaves open: the 21 code-phase points within ±10 points
of the expected cell, and a residual carrier within ±400 Hz of the job
carrier. The trials use PRN 11 at 2.046 Msps and N = 2048, with 50 bit/s
data whose first bit edge falls on a random code period.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``P``, ``PASSES``
     - 1, 1,000
   * - ``GPC_M``, ``LAG_SHIFT``
     - 16, 4
   * - ``NROT``, ``ROT_FIRST``
     - 1, 0
   * - ``NSUB``, ``SUB_FREQ``
     - 3, 333.3 Hz, with ``CARR_FREQ`` 333.3 Hz below the expected carrier
   * - Candidates
     - The 21 points in each sub-offset, and one cell of the middle
       sub-offset half a code period away (64 in all)

Firmware takes the fine frequency as the carrier of the best candidate's
sub-offset plus kf × 62.5 Hz. The ambiguity flags stay clear, because the
neighbours b ± NSUB lie outside the grid, and they are not needed, because
each sub-offset's DFT spans ±500 Hz. The resolution is 1/(M × T) =
62.5 Hz, the resolution of Section 3.5 for M = 16 at 1 ms. A trial is a hit
when the best candidate lies within one point of the noise-free peak, in a
sub-offset that holds at least half of the peak power, and its fine
frequency is within 62.5 Hz of the true residual. The case needs 18 hits
in 20 seeds.

Over a fixed second, the amplitude SNR of the statistic at the right DFT
bin is proportional to √P × Σ g(m) / √M, where g(m) = 1 - m × P × T / Tb
is the share of lag-m block pairs inside one data bit (Tb = 20 ms, Section
3.5.1 of the reference document). With the best M for each fold:

.. list-table::
   :header-rows: 1

   * - P
     - Best M
     - √P × Σ g(m) / √M
   * - 1
     - 13 to 16
     - 2.3
   * - 2
     - 6
     - 2.3
   * - 4
     - 3
     - 2.1
   * - 10
     - 2
     - 1.1
   * - 20
     - any
     - 0

Folding therefore buys nothing against data bits. A 20 ms block on a bit
edge is the best block for the PCND grid, but successive blocks carry
independent bits and every lag product gets a random sign. Bit-edge planes
change which blocks are paired, not the share of pairs inside one bit.
Longer blocks would also need finer bins than eight sub-offsets place over
±400 Hz (about 32 for P = 20). A two-step recipe halves the passes of each
job, and the second job can't reread the first job's samples because the
snapshot holds 128 ms at 2.046 Msps. So we keep P = 1 and M = 16 and spend
the 64 candidates where the signal can be. Three rotation bins 1 kHz apart
put 42 candidates where a signal within ±400 Hz can't be, and their 1 ms
PCND sums are too noisy at 16 dB-Hz to set the ambiguity flags reliably.
Three sub-offsets cut the worst residual carrier loss from 2.4 dB (400 Hz
off a 1 ms block) to 0.4 dB (167 Hz off).

At 16 dB-Hz the right cell's statistic has an amplitude SNR of about 2,
after the 2-bit snapshot (0.55 dB), the split of the peak between two
points a chip (about 1 dB on average) and the residual carrier. Among
64 × 16 DFT bins, a 90 % hit rate needs about 3.6, which is 2.6 dB more
C/N0 at these levels. So this job is expected to miss the case at
16 dB-Hz, and none of the other jobs above does better on paper.

The table gives the hits of 20 seeds on the bit-accurate model, run with
``python3 dv/model/confirm_runs.py fine --jobs 2 --recipe NAME --cn0 C``.
The judged recipe (``three-sub-offsets``) is the default, so ``make
acceptance-confirm`` runs it at 16 dB-Hz.

.. list-table::
   :header-rows: 1

   * - Recipe
     - 16 dB-Hz
     - 18 dB-Hz
     - 19 dB-Hz
     - 20 dB-Hz
     - 21 dB-Hz
     - 22 dB-Hz
   * - ``three-sub-offsets``
     - 3
     - 11
     - 15
     - 19
     - 20
     - not run
   * - ``two-sub-offsets``
     - 1
     - not run
     - not run
     - 17
     - 19
     - not run
   * - ``centre-bin`` (one bin, 21 candidates and the far cell)
     - 4
     - 9
     - not run
     - 14
     - 16
     - 19
   * - ``three-bins`` (1 kHz apart, 63 candidates and the far cell)
     - 2
     - not run
     - not run
     - 13
     - not run
     - 18

The case is missed at 16 dB-Hz, and 90 % is first reached at 20 dB-Hz.
Twenty seeds of the judged recipe take about 2 minutes on two workers.

The floating-point layer runs the same candidates on the same snapshot
samples with exact coherent outputs, exact lag sums and the same 16-point
DFT. It gets the same hits as the bit-accurate layer, so the misses are
the algorithm's and not the arithmetic's.

.. list-table::
   :header-rows: 1

   * - ``three-sub-offsets``, 20 seeds
     - 16 dB-Hz
     - 18 dB-Hz
     - 20 dB-Hz
   * - Bit-accurate layer
     - 3
     - 11
     - 19
   * - Floating-point layer
     - 3
     - 10
     - 19
   * - Seeds where both layers agree on the hit
     - 20
     - 19
     - 20

Against the reference document's blind test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference document judges GPCDD on blind data sets at 20, 18 and
16 dB-Hz (*Enhanced Sensitivity Detection Techniques for GPS L1 C/A and
Modernized Signal Acquisition*, Section 3.7.3, Tables 3.5 to 3.8). Its
conditions are M = 10, 1 ms blocks over 1 s, a carrier known to ±500 Hz
and a search over the whole 1,023-chip code, and the strongest cell wins.
We run the same conditions on both model layers. Each seed puts one C/A
satellite (PRN 1 to 32 in turn) with 50 bit/s data, a random bit edge and
a random code phase into the 2-bit snapshot at 2.046 Msps. The job has
one bin with the residual carrier drawn from ±500 Hz, N = 2048 (every
code phase), 1,000 passes, M = 10 and ``LAG_SHIFT`` 4. Both layers form
``STAT`` on every cell of the bin, because the unit itself takes at most
64 candidates. A seed is detected when the strongest cell lies within one
point of the noise-free peak, and its fine frequency is kf × 62.5 Hz of
that cell. The document's columns count its satellites with the right
code phase in Tables 3.6 to 3.8, and its errors are those of Table 3.5
for the same satellites.

.. list-table::
   :header-rows: 1

   * - C/N0
     - Document, detected
     - Document, frequency error (mean, largest)
     - Float layer, detected
     - Bit layer, detected
     - Bit layer, frequency error (mean, largest)
     - Within 31.25 Hz
   * - 20 dB-Hz
     - 8 of 8
     - 7.9 Hz, 27 Hz
     - 51 of 100
     - 52 of 100
     - 44.9 Hz, 975 Hz
     - 43 of 52
   * - 18 dB-Hz
     - 7 of 8
     - 9.9 Hz, 22 Hz
     - 18 of 100
     - 18 of 100
     - 17.6 Hz, 39 Hz
     - 13 of 18
   * - 16 dB-Hz
     - 3 of 7
     - 17.0 Hz, 25 Hz
     - 2 of 100
     - 2 of 100
     - 4.5 Hz, 7.3 Hz
     - 2 of 2

The two layers pick the same cell in 97, 100 and 98 of the 100 seeds, and
no lag sum or DFT output saturated. At 18 and 16 dB-Hz their errors are
identical. At 20 dB-Hz the float layer's mean error is 26.7 Hz (largest
543 Hz), because a few detected cells take a noise bin of the DFT, and a
residual near ±500 Hz can land on the far edge of the DFT. So the block
loses nothing against the algorithm in these conditions.

Our detection rates are far below the document's. With one satellite, a
2-bit snapshot and the peak split between two points, the amplitude SNR
of the right cell at 20 dB-Hz is about 4.2, against about 4.6 for the
largest of the 32,768 noise hypotheses (2,048 cells and 16 DFT bins), so
about half the seeds are expected to win, as seen. The document's data
sets had seven or eight satellites each, a 5 MHz front end and C/N0
levels set by its own simulator, and its frequency estimates are finer
than a 16-point DFT gives, so the two are not the same experiment. The
block's frequency error is bounded by its 62.5 Hz DFT bins (31.25 Hz for
a right bin). The figures come from ``make acceptance-blind
ACCEPT_JOBS=2``, which also ran the recipe table above, in 37 minutes on
a loaded machine.

Each pass has three blocks of 2,046 samples and three pairs of frames,
about 12,300 cycles, so the job keeps up with capture. On the design,
``acceptance_fine_frequency_recipe`` in ``make test-top-gpc-perf`` runs
the first 18 passes of one seed of this job at 20.46 Msps, the bench's
only rate, and compares the report and every candidate's result registers
with the model. It passed on seeds 1 and 2, in 6 to 11 minutes of
simulation each, and ``make test-top-gpc-perf`` with both of its tests took
12 minutes.

Descriptor checks
-----------------

A GPCDD or MCDD descriptor is refused at push with ``BRANCHES``,
``CANDS`` or ``OVERLAY`` when its branch count, candidate count, overlay
length or fold is out of range, as the refusal table of the control
registers lists. An MCDD job must have ``P`` = 1 and ``OVL_LEN`` of 10 or
20. A GPCDD job may have fewer passes than branches, and its lags from
``PASSES`` on then stay zero.

Sequence, abort and timing
--------------------------

A job with another detector leaves the tap off, and ``gpc_done`` follows
``det_done`` by two cycles. A GPCDD or MCDD job runs these steps:

#. At ``ctl_job_start`` the tap latches its candidates and ``mgn_gpc`` its
   fields, then clears all 2,048 lag sums and 1,024 history entries, one
   of each a cycle, while the FIFO collects outputs.
#. Centre outputs are taken from the FIFO in order. A candidate whose
   previous output is still in the multiply-accumulate pipeline waits for
   it.
#. After ``det_done``, with the FIFO empty and the pipeline drained, the
   candidates are combined one after the other (about 300 cycles each for
   GPCDD and 20,000 for MCDD), the best candidate is chosen and
   ``gpc_done`` pulses.

``gpc_idle`` is high outside these steps. ``ctl_job_abort`` empties the
FIFO and the pipelines, stops the combination and returns the unit to idle
within 8 cycles, with no ``gpc_done`` and with the results invalid.

Interface to the grid
---------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``gpc_cand_table``
     - 64 × 27
     - gpc to det
     - Candidate table, entry i at bits [27i+26:27i] as
       {plane[6:0], bin[6:0], point[12:0]}
   * - ``pk_peak_list``
     - 8 × 60
     - pk to det
     - The running peak list, entry i at bits [60i+59:60i] as {valid,
       plane[6:0], bin[6:0], point[12:0], value[31:0]}
   * - ``det_tap_cands``
     - 64 × 27
     - det to gpc
     - The candidates latched at job start, in the table's format
   * - ``det_tap_valid``
     - 1
     - det to gpc
     - A centre output, no back-pressure
   * - ``det_tap_cand``, ``det_tap_pass``
     - 6, 4
     - det to gpc
     - Candidate i and p mod 16
   * - ``det_tap_re``, ``det_tap_im``
     - 16
     - det to gpc
     - The scaled output v
   * - ``det_tap_ctr_valid``, ``det_tap_lo_valid``, ``det_tap_hi_valid``
     - 1
     - det to gpc
     - A final-pass statistic for the centre, lower or upper cell of a
       candidate
   * - ``det_tap_ctr_cand``, ``det_tap_lo_cand``, ``det_tap_hi_cand``
     - 6
     - det to gpc
     - The candidate of each role
   * - ``det_tap_stat``
     - 32
     - det to gpc
     - The statistic, shared by the three roles
   * - ``gpc_tap_ready``
     - 1
     - gpc to det
     - The FIFO holds at most 192 entries; ``det_frame_ready`` is low
       otherwise

Memories
--------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper
   * - Tap FIFO
     - 512 × 42
     - ``mgn_ram_2p``
   * - Output histories (GPCDD 64 × 16, MCDD 4 × 20)
     - 1,024 × 32
     - ``mgn_ram_1p``
   * - Lag sums (GPCDD 64 × 16, MCDD 4 × 20 × 19)
     - 2,048 × 64
     - ``mgn_ram_1p``
   * - Per-candidate results
     - 64 × 144
     - ``mgn_ram_1p``
   * - Grid statistics, three roles
     - 3 × 64 × 32
     - flops
   * - Candidate table (window and tap)
     - 2 × 64 × 27
     - flops

Verification
------------

The bound checker ``dv/checkers/mgn_gpc_chk.sv`` asserts that the FIFO is
never pushed while full, that ``gpc_tap_ready`` is low whenever the FIFO
holds more than 192 entries, that lag-sum reads and writes never meet, that
the combination starts only with the FIFO and the multiply-accumulate
drained, that ``gpc_done`` pulses only in a job and after ``det_done``, and
that the unit is idle within 8 cycles of an abort with no tap output after
it.

The unit bench in ``dv/tests/gpc`` (``make test-gpc``, seeds 1 and 2)
drives the tap outputs and final-pass statistics of ``mgn_gpc`` from
Python and compares every result register and report words 28 to 31 with
``dv/tests/gpc/gpc_ref.py``, a reference written from this document. It
runs a GPCDD job with four candidates (one without data, ambiguous
neighbours, M of 2, 5 or 16, lag sums that saturate at G = 0), MCDD jobs
on NH20 and NH10 with a residual carrier and noise, where the reported
phase must also be the phase that was sent, an abort in mid-job, a PCND
job and the register access rules. The MCDD jobs report a candidate in
plane 66, and the table registers read back all seven ``PLANE`` bits. The bench reference agrees with the
bit-accurate model of the verification environment on 40 random jobs.

The top-level tests in ``dv/tests/top/test_top_gpc.py`` (``make
test-top-gpc``) run GPCDD and MCDD jobs through the whole chain and compare
the report and every result register with the bit-accurate model. They
cover table and previous-peak candidates, two planes with a window, a
repeated cell, M = 2, 10 and 16 on up to 64 candidates, an abort in
mid-job, NH20 and NH10 phases at residual carriers, and blocks that
straddle an NH bit edge. All five pass on seed 1. ``make
test-top-gpc-perf`` runs eight 2048-point, 16-bin passes with M = 16 on 64
candidates. Its worst pass interval was 34,845 cycles, against 36,000,
with ``gpc_tap_ready`` never low.

The grid bench runs one job with a candidate taken from a peak in plane 37
(see :doc:`det`). Table candidates, the neighbour roles and the FIFO limit
of the tap are tested only through the top level. There is no formal proof and no coverage run for this unit yet, and
its timing has not been checked by synthesis.
