Grid accumulation
=================

``mgn_det`` adds the output frames of the correlation engine into the search
grid, one cell per clock, and hands every updated cell to ``mgn_pk``. It
keeps up to 32,768 cells in three stores of 16,384 words of 64 bits, each
built from eight 2048x64 single-port macros:

.. list-table::
   :header-rows: 1

   * - Store
     - Half word (32 bits)
     - Used by
   * - Sum, real part
     - Signed real sum (coherent, PCDD) or unsigned sum (PCND)
     - every mode
   * - Sum, imaginary part
     - Signed imaginary sum
     - coherent, PCDD
   * - Previous output
     - ``{im[15:0], re[15:0]}`` of the previous pass
     - PCDD

Each frame is one Doppler bin of one pass of one plane. The engine sends
it in bit-reversed order, so the cells at stream positions 2m and 2m+1
have natural code-phase indices k and k + N/2. The natural index of every
cell is taken from ``fft_out_idx``. Both cells of such a pair always land
in the same word, so a pair costs one read and one write, and reads and
writes alternate on the single-port macros with no stall inside a frame.

Notation
--------

Frame fields come from the frame's first cell (``fft_out_sof``): exponent
e (``fft_out_exp``, signed), pass p (``fft_out_pass``), plane h, bin b
and the last-pass flag. Job fields are latched at ``ctl_job_start``.
The plane keeps all seven bits of ``fft_out_plane`` through the offset
stage, both accumulation paths, the statistic, the write-back and the
candidate tap, so the grid itself takes every plane count that the 7-bit
``PLANES`` field can hold, in plain and segmented jobs alike. The plane
limits of a job are checked by push only.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - N
     - 2^LOG2N, and H = N/2
   * - NB
     - Bins, NROT × NSUB
   * - WL
     - ``WIN_LEN``, or N when ``WIN_LEN`` is 0
   * - WS
     - ``WIN_START``
   * - r, s
     - Rotation row and sub-offset of bin b = r × NSUB + s
   * - Er, Ev
     - ``REF_EXP`` and ``PREV_EXP`` from ``DET_SCALE``
   * - K
     - ``STAT_SHIFT`` from ``DET_SCALE``
   * - EP, EB
     - Exclusion zone in points and in bins, the two ``EXCL`` fields

All arithmetic below is on unbounded integers unless a width is given.
``floor`` rounds towards minus infinity and ``>>`` is an arithmetic
(flooring) shift.

``DET_SCALE`` (descriptor word 27)
----------------------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - ``REF_EXP``
     - Signed exponent of the least significant bit of every sum, -128 to
       127
   * - [13:8]
     - ``PREV_EXP``
     - Signed exponent at which PCDD stores the previous output
   * - [21:16]
     - ``STAT_SHIFT``
     - Right shift of the coherent statistic, 0 to 63
   * - [31:24]
     - ``SEG_EXP``
     - Segmented jobs: signed exponent of the least significant bit of
       the segment sums and of the detector input

Other bits are ignored.

Scaling range
~~~~~~~~~~~~~

``REF_EXP`` has eight bits because long noncoherent jobs need a sum LSB
far above the cell LSB. We size it with the noise of one inverse output in
true units (samples of 127 times the 2-bit level, chips of +1 and -1, no
1/N in the inverse transform). One component has rms 2^L with::

  L = log2(N × 127 × sqrt(λ × B))

where B is the number of samples in a block (P × ``SPP``) and λ = 3.56 is
the mean square of the 2-bit snapshot level at the usual threshold. A PCND
term then has a noise mean of 2^(2L + 1) per pass, and a PCDD term a noise
rms of about 2^(2L + 0.5). The recommended scaling puts the PCND noise mean
of the whole job near 2^24 and the PCDD noise rms near 2^20, which leaves
eight and eleven bits for the signal::

  PCND:  REF_EXP = round(2L + 1 + log2(PASSES) - 24)
  PCDD:  REF_EXP = round(2L + 0.5 + log2(PASSES - 1) / 2 - 20)
         PREV_EXP = ceil(L) - 11

The table gives the worst cases for 2,000 passes. The largest L is 30.2
(20.46 Msps, N = 8192, P = 20), where a PCND pass adds a noise mean of
2^61.4. With ``REF_EXP`` = 48 that is 2^13.4 per pass and 2^24.4 after
2,000 passes, so the sum stays 7.6 bits below 2^32.

.. list-table::
   :header-rows: 1

   * - Rate (Msps)
     - N
     - P
     - L
     - PCND ``REF_EXP``
     - PCND mean after 2,000 passes
     - PCDD ``REF_EXP``
     - PCDD rms after 2,000 passes
   * - 2.046
     - 256
     - 1
     - 21.4
     - 31
     - 2^23.8
     - 29
     - 2^19.8
   * - 2.046
     - 8192
     - 20
     - 28.6
     - 45
     - 2^24.1
     - 43
     - 2^20.1
   * - 4.092
     - 8192
     - 20
     - 29.1
     - 46
     - 2^24.1
     - 44
     - 2^20.1
   * - 20.46
     - 2048
     - 1
     - 26.1
     - 40
     - 2^24.1
     - 38
     - 2^20.1
   * - 20.46
     - 8192
     - 1
     - 28.1
     - 44
     - 2^24.1
     - 42
     - 2^20.1
   * - 20.46
     - 8192
     - 20
     - 30.2
     - 48
     - 2^24.4
     - 46
     - 2^20.4

Every job the descriptor checks accept therefore needs a ``REF_EXP``
between about 0 and 48, and coherent jobs stay below 20. A 6-bit field
(at most 31) would let a 2048-point PCND job at 20.46 Msps reach 2^32 on
noise after about 950 passes, and an 8192-point one after 60.
``PREV_EXP`` stays below 20 in every case and keeps its six bits.

Code-phase offset and window
----------------------------

A bin away from the job carrier slides against the resampler, so every
bin gets a code-phase offset that advances with the pass. The rotation of
row r is taken as a signed integer, never wrapped modulo N::

  rot_r  = ROT_FIRST + r × ROT_STEP                 (signed 16-bit fields)
  slip_b = rot_r × CODE_SLIP + s × SUB_SLIP         (Q8.24 points per pass)
  off_b(p) = floor((p × slip_b + 2^23) / 2^24) mod N

which is p × slip_b rounded half up to whole points. Only off mod N is
needed, so the hardware keeps every product modulo 2^37 and takes bits
[36:24] of (p × slip_b + 2^23) mod 2^37, then the low LOG2N of them. For
example, with CODE_SLIP = 0x0000_8000 (1/512 point), rot_r = -3 and
p = 171 the exact value is -1.00195 points, so off = N - 1.

A cell with natural index k of a frame of pass p is stored at code-phase
point::

  a = (k - off_b(p)) mod N
  c = (a - WS) mod N

and is kept only when c < WL. Dropped cells are neither stored nor
written back. The bin and plane need no range check. We compute off_b(p)
in a short multiplier pipeline that runs alongside the cell stream, so
there is no divide and no per-frame stall.

Detector arithmetic
-------------------

The helpers below are used throughout::

  rs(x, d)   = x × 2^d                      for d >= 0
             = floor((x + 2^(-d-1)) / 2^-d)  for d < 0   (round half up)
  satS(x, w) = x clipped to [-2^(w-1), 2^(w-1) - 1]
  satU(x, w) = x clipped to [0, 2^w - 1]

The input y = yr + j·yi is the 16-bit cell, worth y × 2^e. Each pass p of
a plane updates the cell as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Mode
     - Term
     - Update
   * - Coherent
     - tr = satS(rs(yr, e - Er), 32), ti likewise with yi
     - p = 0: S = t. p > 0: Sr = satS(Sr + tr, 32), Si likewise
   * - PCND
     - t = satU(rs(yr² + yi², 2e - Er), 32)
     - p = 0: S = t. p > 0: S = satU(S + t, 32)
   * - PCDD
     - z = y × conj(v) with v the stored previous output: zr = yr·vr +
       yi·vi, zi = yi·vr - yr·vi. tr = satS(rs(zr, e + Ev - Er), 32), ti
       likewise.
     - p = 0: S = 0. p = 1: S = t. p > 1: Sr = satS(Sr + tr, 32), Si
       likewise. Every pass then stores v = satS(rs(y, e - Ev), 16) per
       component.

DETECTOR values 3 (GPCDD) and 4 (MCDD) accumulate as PCND in the grid.

Because the first pass of a plane writes instead of adding (in PCDD the
first pass writes only v and a zero sum, and the second pass writes the
sum), the grid is never cleared. Nothing a cell held before, from an
earlier job or from power-up, reaches a result.

A cell update is *saturated* when any clip above changed a value (term,
sum or stored v, either component). ``det_sat_count`` adds one for every
saturated cell update, holds at 2^32 - 1, and is cleared at job start.

The statistic of a cell, sent on the write-back stream and on the zone
read-back, is an unsigned 32-bit value computed from the sums after the
update:

.. list-table::
   :header-rows: 1

   * - Mode
     - Statistic
   * - Coherent
     - satU(floor((Sr² + Si²) / 2^K), 32)
   * - PCND
     - S
   * - PCDD, ``PCDD_REAL`` = 0
     - floor(sqrt(Sr² + Si²)), an exact integer square root (it is below
       2^32, so it never clips)
   * - PCDD, ``PCDD_REAL`` = 1
     - Sr + 2^31, that is Sr with bit 31 inverted

``PCDD_REAL`` is bit [11] of ``CTRL`` and is ignored by the other
detectors. With it set the statistic is the real part of the differential
sum, which is the PCDD statistic of *New Enhanced Sensitivity Detection
Techniques for GPS L1 C/A and Modernized Signal Acquisition*, Section
3.4.3. With it clear the statistic is the magnitude of the complex sum.
The magnitude keeps a signal 250 Hz off a bin centre, which turns by a
quarter cycle per 1 ms pass so that Re{y·conj(previous y)} is zero on
every pass, but its noise floor is not zero-mean and its gain over PCND is
larger than the document's.

The real part is signed, and we add 2^31 so that it reaches ``mgn_pk`` as
an unsigned value in the same order. A negative real part is therefore a
statistic below 2^31, which ranks below every cell with a positive real
part in the peak list and enters the noise sums like any other cell. The offset leaves the PSNR
unchanged, because num = n·v0 - S1 and den = n·S2 - S1² do not depend on
a constant added to every value, and the noise sums of ``mgn_pk`` are wide
enough for it. Reported peak values and ``NOISE_SUM`` carry the offset,
so firmware subtracts 2^31 from a peak value and n × 2^31 from
``NOISE_SUM`` to get the signed figures. The dump words hold Sr and Si
without the offset.

In the first pass of a PCDD plane the sums are zero, so the statistic is
0 with ``PCDD_REAL`` clear and 2^31 with it set.

Segmented jobs
--------------

The grid sums the segments of a long-code job in its own pipeline
(``mgn_det_seg``).

In a segmented job (``SEGMENT`` set) every inverse frame is the
correlation of one code segment j with two data segments, and only its
cells with natural index k < H (H = N/2) are kept (see the correlation
engine). There are no code-phase offsets (off_b = 0), because the wipe
resamples every bin at its own code rate. A frame tagged with row ρ lands
in row q = (ρ - WIN_START / H) mod S of its plane and bin, and cell k of
the frame is cell τ = k of the row. The window index of the cell is
c = q × H + τ, and its code phase is a = (WIN_START + c) mod (S × H).

Each cell keeps a complex segment sum Z besides the detector sums. With
Es = ``SEG_EXP`` and y, e the cell and frame exponent::

  u = satS(rs(y, e - Es), 32)           per component
  j = 0:      Z = u
  0 < j:      Z = satS(Z + u, 32)        per component

After the update of segment j = S - 1 the code period is complete, and
the cell's detector sums are updated as in Detector arithmetic with the
input y' = satS(Z, 16) per component, exponent Es and pass p of the frame.
PCDD keeps satS(rs(y', Es - Ev), 16) as its previous output. Firmware
chooses Es so that the noise of a whole-period sum sits near 2^11, as the
noise of an inverse frame does.

A kept cell of any frame is one cell update for ``det_sat_count``. It is
saturated when a clip changed u or Z, or, in a frame with j = S - 1, y',
the detector term, a detector sum or the stored previous output. The
detector clips follow the rules for other jobs, so the first pass of a
PCDD plane counts only the clips of u, Z, y' and the previous output. For
example, a cell whose u clips in segment 0 and whose y' clips in segment
S - 1 adds two to the count over that period.

Only the updates at j = S - 1 are sent on the write-back stream, with
``det_wb_point`` (14 bits) carrying c and ``det_wb_final`` set in the last
pass. A frame with
j < S - 1 sends ``det_wb_eof`` alone. ``det_passes_done`` counts the frames
with plane ``PLANES`` - 1, bin B - 1, the last kept row and j = S - 1.
The dump sends, per plane and bin, window indices c = 0 to R × H - 1 with
the words of the job's detector. The peak zone of a cell holds the kept
cells of its plane whose bins differ from its own by at most EB and whose
code phases a are within EP points, circularly modulo S × H. The zone
request names the peak by its window index, so ``pk_zone_point`` (14
bits) carries c0, and a cell c is in the zone when
min((c - c0) mod (S × H), (c0 - c) mod (S × H)) <= EP.

Each kept cell is read from all three stores on its op cycle and written
back nine cycles later. Frames are aligned to one clock phase as for
other jobs, so reads and writes never meet. A cell is updated again only
by a later frame, at least N cycles on, so no write has to be forwarded
to a read.

There are at most 16,384 kept cells, half the short-code limit, because
every cell then owns one 64-bit word in each store. Cell
m = ((h × B + b) × R + q) × H + τ uses word m of the three stores: the
real store holds Sr in [31:0] and Zr in [63:32], the imaginary store Si in
[31:0] and Zi in [63:32], and the previous store v in [31:0]. A debug read
of slot 2m returns Sr, Si and v.

Write-back stream
-----------------

Every kept cell of every pass is sent to ``mgn_pk`` after its update, in
the order the cells arrived, at most one per clock and with no
back-pressure. ``det_wb_value`` is the statistic, ``det_wb_point`` is a,
``det_wb_bin`` and ``det_wb_plane`` come from the frame tag and
``det_wb_final`` is the frame's last-pass flag. ``det_wb_eof`` is asserted
with the write-back of the frame's last cell. When that cell is not kept,
``det_wb_eof`` is asserted alone, with ``det_wb_valid`` low.

Grid dump
---------

When ``DUMP`` is set, the grid is read out after the last frame of the job
has been accumulated. Cells go out in the order plane, bin, window index
c = 0 to WL - 1 (point a = (WS + c) mod N), one 64-bit word per cell on
``det_dump_data``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Word
   * - Coherent, PCDD
     - ``{Si[31:0], Sr[31:0]}``
   * - PCND (and DETECTOR 3 and 4)
     - ``{32'b0, S[31:0]}``

There are H × NB × WL words, where H is ``PLANES``, and ``det_dump_last``
marks the final one. The stream follows ``ctl_dump_ready``. The scan
reads ahead into an eight-word FIFO and pauses while it is full.

Peak zone read-back
-------------------

``mgn_pk`` subtracts the strongest peak's zone from its noise sums at job
end, and the zone is read back from the stores because ``mgn_pk`` keeps
no copy of the grid. The handshake below joins the two units and is wired
in ``mgn_top`` like their other ports:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Dir
     - Meaning
   * - ``det_acc_done``
     - 1
     - det to pk
     - Pulse, the job's last frame has been accumulated and every one of
       its write-backs has been sent
   * - ``pk_zone_req``
     - 1
     - pk to det
     - Pulse, read back the zone around the cell given below
   * - ``pk_zone_none``
     - 1
     - pk to det
     - With ``pk_zone_req``: there is no peak, skip the read-back
   * - ``pk_zone_plane``, ``pk_zone_bin``, ``pk_zone_point``
     - 7, 7, 14
     - pk to det
     - The peak cell, valid with ``pk_zone_req``
   * - ``det_zone_valid``
     - 1
     - det to pk
     - A zone cell, no back-pressure
   * - ``det_zone_value``
     - 32
     - det to pk
     - Its statistic, computed as for the write-back stream
   * - ``det_passes_done``
     - 16
     - det to pk
     - Frames accumulated in this job that carry plane ``PLANES`` - 1 and
       bin NB - 1, which is the number of passes done in the last plane

The zone of a peak at plane h0, bin b0, point a0 holds every kept cell of
plane h0 with |b - b0| <= EB and circular distance
min((a - a0) mod N, (a0 - a) mod N) <= EP. This is the same
test that ``mgn_pk`` uses to merge peaks. The scan walks bins
max(0, b0 - EB) to min(NB - 1, b0 + EB) and, in each, window indices 0 to
WL - 1, and sends the cells that pass the test. Order does not matter to
the sums. The request may arrive at any time after ``det_acc_done``, and
every zone cell has been sent before ``det_done`` pulses.

Job sequence and abort
----------------------

A job runs through these steps: accumulate every frame up to the one with
``fft_out_last``, pulse ``det_acc_done``, run the dump scan if ``DUMP`` is
set, wait for ``pk_zone_req``, run the zone read-back unless
``pk_zone_none`` is set, then pulse ``det_done`` and go idle.
``det_frame_ready`` is low from the end of the job's last frame until
``det_done``, while a debug cell read runs and while ``gpc_tap_ready`` is
low, and high otherwise.
``det_idle`` is high when no job, debug read or abort clean-up is in
progress.

``ctl_job_abort`` clears the pipeline, drops the frame in flight, stops a
scan and returns the unit to idle within 32 cycles, with no ``det_done``
and no write-back after the abort cycle. The dump FIFO is emptied
without offering its words. From then until the next ``ctl_job_start``
the unit ignores ``fft_out_valid``. The grid contents of an aborted job are undefined, and
the next job does not depend on them.

Store layout
------------

The layout matters only to the debug read port (see the registers). Kept
cells are numbered row by row, row = h × NB + b, and each row owns WL
consecutive half-word slots starting at base = row × WL. Slot q is half
q mod 2 (0 is bits [31:0]) of word floor(q / 2). Inside a row:

* When WL <= H, no pair has both cells kept, and window index c takes
  slot base + c.
* When WL > H, let D = WL - H and o = base mod 2. Index c < D (and its
  partner c + H) form a full pair in word (base + o) / 2 + c, with c in
  half 0 and c + H in half 1. The single cells c = D to H - 1 are numbered
  j = c - D and take slot base if o = 1 and j = 0, or base + 2D + j
  otherwise.

Two cells from different stream pairs can share a word (for example the
last cell of one row and the first of the next). When two such pairs
follow each other directly, the later read would see the word before the
earlier write, so it takes the word from that write instead and the
shared half is never lost.

Timing
------

A pair is read on one clock phase and written on the other, so reads and
writes never meet on a store. When a frame starts on the wrong phase
(after an odd gap) it passes through one extra register. Inside a frame
the engine must send one cell per clock, as the interface requires.

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - Cell at the input to its store write
     - about 20, one more for a delayed frame
   * - Cell at the input to its write-back
     - about 60, the same in every mode
   * - Abort to idle
     - at most 32
   * - Dump scan
     - one word per clock while ``ctl_dump_ready`` is high
   * - Zone scan
     - one window index per clock over the zone's bins

Verification
------------

The bench in ``dv/tests/det`` (``make test-det``) drives the frame stream
from Python and checks every write-back, dump word, zone cell and counter
against a reference written from this document
(``dv/tests/common/det_ref.py``). It covers the three modes with random
exponents and frame gaps of 0 to 5 cycles, windows shorter and longer than
N/2 with odd row bases, rows that share a store word two cycles apart,
outer-bin offsets at passes up to 1999, saturation, PCDD after a coherent
job and straight after reset with random store contents, a PCDD signal
turning a quarter cycle per pass, dump back-pressure, an abort in the
middle of a frame and the register window. Three job-level tests run
``mgn_pk`` behind the grid and compare the whole report. The bound checker
``dv/checkers/mgn_det_chk.sv`` asserts that reads and writes of the stores
never meet.

``long_job_scaling`` runs ``REF_EXP`` values above 31 at passes up to
1999, and ``pcdd_real_part`` the real-part statistic with signals whose
real sum is positive and negative. ``test_det_long.py`` (its own run in
``make test-det``) sends 2,000 passes of Gaussian noise at the level of
the first row of the scaling table (L = 21.4, 256 points) with the
recommended scaling. The PCND noise mean ends at 2^23.77 against the
predicted 2^23.76, the real PCDD sum has a noise rms of 2^19.68 against
2^19.8, and neither job saturates. The run takes about five minutes.
``test_det_seg.py`` runs segmented jobs against the segment-sum reference
(``dv/tests/common/det_seg_ref.py``): every detector with kept rows that
wrap past the end of the code period, 256- and 512-point frames, random
exponents and frame gaps, clips of u, Z and y', the dump, the zone
read-back, the pass and saturation counters, debug reads of the segment
words, an abort inside a last-segment frame, and a full grid of 16,384
cells with 8192-point frames (about 85 seconds of the bench's run). Segmented jobs have not run behind the real engine and
wipe, and the timing of the unit has only been estimated by a trial
synthesis. The candidate tap of GPCDD and MCDD jobs
(``mgn_det_tap``) is specified in :doc:`gpc` and tested with that unit.
