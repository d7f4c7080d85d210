Loop assist, time base and hand-off
===================================

``mgn_lpa`` closes the carrier and code loops of all 24 tracking channels
with one time-multiplexed engine. Every dump that ``mgn_trk`` produces goes
into a 32-entry queue, and the engine takes the dumps out one at a time. For
each dump it runs the discriminators, the loop filters, the lock detectors
and the bit-sync histogram of that dump's channel, and writes new NCO
frequency words back to ``mgn_trk`` unless firmware has taken the channel
over. Beside the engine sit the receiver time base, which schedules the
measurement epochs, and the hand-off unit, which turns a peak of an
acquisition report into a channel start.

All arithmetic below is on integers. ``>>`` is a shift towards minus
infinity (floor) for signed values, ``mod`` is the non-negative remainder,
and a product is exact before any shift is applied. A result written into
a field of w bits keeps its low w bits unless the text says it saturates.

Dump queue
----------

``trk_dump_valid`` writes the dump (channel, generation, length, the five
flags, the BOC bit, epoch number, the ten very early, early, prompt, late
and very late sums and the two NCO words) into the queue in the same cycle.
The queue holds 32 dumps of 410 bits in a two-port RAM. A dump that finds the queue full is dropped and counted in
``DROP_COUNT``, and the ``DROP`` interrupt status is set. The engine needs
at most 400 cycles per dump (see Throughput), so 24 channels with 1 ms
dumps (24 dumps in 61,380 cycles) use less than a sixth of its time and the
queue never fills in normal operation.

The queue also keeps a *lost* flag per channel. A dropped dump sets its
channel's flag. The next dump of that channel that enters the queue carries
a lost mark in its entry and clears the flag (if it is dropped too, the flag
just stays set). We mark the next dump that enters rather than the next one
the engine takes, because dumps of the channel queued before the drop are
still ahead of the gap. Core reset clears the flags. A dropped dump with
the ``JUMP`` flag (flag [4]) also passes that flag on to the same next dump,
for the side-peak monitor (see Side-peak monitor).

Setting ``HOLD`` in ``CTRL`` stops the engine from taking dumps, and a dump
already taken is finished. The dumps then pile up, 32 fit and the 33rd is
dropped. Clearing ``HOLD`` lets the engine drain the queue at its usual
pace. ``HOLD`` exists so that tests and firmware can reach a full queue on
purpose.

Handling a dump
---------------

The engine handles the dump at the head of the queue in these steps. The
channel's generation held by ``mgn_trk`` is ``trk_gen`` for that channel,
read when the dump leaves the queue.

1. **Stale check.** A dump whose generation differs from ``trk_gen`` is
   dropped and counted in ``STALE_COUNT``. Nothing else changes.
2. **Reseed.** If the channel has not been seen since reset, or its last
   generation differs from the dump's, its state restarts from the dump:
   the carrier integrator becomes ``trk_dump_carr_freq`` × 2^24 and the code
   integrator ``trk_dump_code_freq`` × 2^24 (both modulo 2^56), the FLL has
   no previous prompt, the lock average is 16,384, both lock flags are
   clear, the C/N0 window is empty and the C/N0 value is 0. The bit-sync
   histogram is cleared with its decision, except in a generation that an
   ``OVERRIDE`` change began (see Bit sync), which keeps both. No event is
   raised by this clearing. The dump's generation becomes the channel's.
3. **Lost mark.** A dump with the lost mark follows a dump that the queue
   dropped, so the FLL has no previous prompt for it. The rest of the
   sequence runs as usual.
4. **Gap.** A dump with flag [0] (stream gap inside the dump) is counted in
   ``GAP_COUNT`` and used for nothing else. The FLL loses its previous
   prompt.
5. **Discriminators**, below.
6. **Filters and NCO write**, unless the channel's ``OVERRIDE`` bit is set.
7. **Phase lock.**
8. **C/N0 estimate.**
9. **Bit sync.**
10. **History.** The normalized prompt (In, Qn), the dump length and the
    sign of the prompt I sum are kept for the next dump, and the FLL then
    has a previous prompt.

The side-peak monitor sees the same dumps as they leave the queue and runs
beside these steps (see Side-peak monitor).

Because a generation change always reseeds the filters from the NCO words
of the new generation's first dump, firmware can take a channel over, move
its NCOs and release it without a step, and a hand-off never inherits the
filter state of the signal the channel tracked before.

Normalization
~~~~~~~~~~~~~

The discriminators work on 15-bit values. For a set of signed 32-bit sums
the normalization shift s is the smallest s in 0 to 17 for which every sum
>> s lies in [-16,384, 16,383]. The prompt pair (``p_i``, ``p_q``) has its
own shift sP and gives In = p_i >> sP and Qn = p_q >> sP. The early and
late sums share one shift sEL over all four values, giving (Ei, Eq) and
(Li, Lq).

CORDIC
~~~~~~

Angles and magnitudes come from one sequential CORDIC in vectoring mode. It
takes a pair (x0, y0) of 15-bit values and gives an angle θ in units of
2^-16 cycle (65,536 is a full turn) and a magnitude m:

* If x0 = 0 and y0 = 0, θ = 0 and m = 0.
* Otherwise, if x0 < 0, both are negated (x = -x0, y = -y0), else x = x0,
  y = y0. This folds the angle into a half turn, which makes both the PLL
  and the FLL insensitive to data bits. z = 0.
* For i = 0 to 13 (14 iterations, one per cycle), with x, y held as 18-bit
  signed values: if y >= 0, x' = x + (y >> i), y' = y - (x >> i),
  z' = z + a(i); otherwise x' = x - (y >> i), y' = y + (x >> i),
  z' = z - a(i).
* θ = z (a 16-bit signed value) and m = x (17 bits, about 1.6468 times the
  true magnitude).

The angle table a(i) = round(atan(2^-i) / 2π × 65,536) is:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
   * - a(i)
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

Discriminators
~~~~~~~~~~~~~~

**PLL (Costas).** eP = θ of (In, Qn), in [-18,181, 18,181], so a phase
error of ±1/4 cycle reads ±16,384.

**FLL.** The FLL needs the previous prompt of the same generation, with the
same dump length, and neither dump may have the gap flag. When it has one,
(Ip, Qp), it forms::

  cross = Ip × Qn - Qp × In
  dot   = Ip × In + Qp × Qn

normalizes (dot, cross) with one shift as above, and eF = θ of
(dot, cross), the phase advance over one dump interval in 2^-16 cycle.
Otherwise eF = 0.

**DLL.** mE and mL are the CORDIC magnitudes of (Ei, Eq) and (Li, Lq). The
normalized early-minus-late envelope is::

  q  = min(floor(|mE - mL| × 2^15 / (mE + mL)), 32,767)
  eD = q with the sign of mE - mL          (0 when mE + mL = 0)

so eD is a signed Q1.15 value. The quotient comes from the sequential
divider (a restoring divider, one quotient bit per cycle).

Loop filters
~~~~~~~~~~~~

Each channel has a carrier filter (FLL-aided second-order PLL) and a code
filter (second-order DLL). Both work in NCO word units: the carrier word is
cycles per sample × 2^32 and the code word chips per sample × 2^32, at the
channel's stream rate, so firmware folds the sample rate and the dump length
into the coefficients. Each integrator is a 56-bit value in units of
2^-24 NCO word (Q32.24) and wraps modulo 2^56.

The coefficients are 16-bit signed, and each filter has a left shift G (0 to
15) applied to every product. Every product is one 16 × 16 signed multiply::

  wC  = wC + ((eP × CK2) << CG) + ((eF × CKF) << CG)
  carr_word = (wC + ((eP × CK1) << CG) + 2^23) >> 24,   mod 2^32

  wD  = wD + ((eD × DK2) << DG)
  code_word = (wD + ((eD × DK1) << DG) + 2^23) >> 24,   mod 2^32

The integrators are updated first, and the words use the updated values.
The engine then sends ``lpa_nco_valid`` with the channel, the dump's
generation and both words. ``mgn_trk`` drops the update if the channel's
generation has moved on in the meantime.

As a guide, take a carrier loop of noise bandwidth 15 Hz and damping 0.707
with 1 ms dumps at 2.046 Msps. Then ω0 = 15 / 0.53 = 28.3 rad/s, the
proportional gain 2ζω0 is 40 Hz per cycle of phase error and the integral
gain ω0²T is 0.80 Hz per cycle per dump. One error unit is 2^-16 cycle and
1 Hz is 2^32 / 2.046e6 = 2,099 NCO units, so the proportional term is 40 ×
2,099 × 2^24 / 2^16 = 2.15e7 integrator units per error unit, which is
CK1 = 21,000 with CG = 10, and the integral term gives CK2 = 420.
Signs are the firmware's to choose: positive coefficients raise the
frequency for a positive error.

Override
~~~~~~~~

When the channel's bit in ``OVERRIDE`` is set, firmware owns its NCOs. The
engine still runs the discriminators, the lock detectors and bit sync, but
the integrators stay as they are and no NCO update is sent. Setting or
clearing an ``OVERRIDE`` bit increments the channel's generation
(``lpa_gen_bump``), so dumps taken under the old setting are dropped as
stale, and the first dump after the change reseeds the filters from the
NCO words that firmware left. The loop therefore resumes without a
frequency step.

Lock detectors
--------------

**Phase lock.** Each dump updates the lock average A (15 bits)::

  A = A + ((|eP| - A) >> PL_SHIFT)

The channel gains phase lock (``PLOCK`` set, its bit in ``LOCK_EVT`` set and
the ``LOCK`` interrupt status set) when it is not locked and A < ``PL_ON``,
and loses it (``PLOCK`` cleared, ``LOSS_EVT`` bit and ``LOSS`` status
set) when it is locked and A > ``PL_OFF``. Noise alone gives A near 8,192
(1/8 cycle), and a locked channel stays well under 2,000.

**C/N0.** The estimate is the signal-to-noise variance ratio of the prompt
over a window of W = 2^``CN_LOG2W`` dumps (W from 4 to 256). The first dump
of a window fixes the window's shift sW = sP of that dump. Every dump of the
window adds::

  Iw = sat(p_i >> sW),   Qw = sat(p_q >> sW)      (sat to [-16,384, 16,383])
  S1 = S1 + |Iw|
  S2 = S2 + Iw² + Qw²
  S3 = S3 + Qw     if Iw >= 0
  S3 = S3 - Qw     otherwise

S3 is the quadrature sum taken with the sign of the in-phase sum, so that
data bits cancel. Its square removes the mean of Q from the noise, so a
static phase error does not count as noise. After the dump that brings the
window to W dumps or more (W as ``CN_LOG2W`` gives it at that dump) the
unit forms, with two sequential multipliers::

  num = S1²
  den = S2 × W - S1² - S3²

S3 is cleared with S1 and S2 when a window restarts and at a reseed. It
is held exactly as a 24-bit signed value (the magnitude of S3 is at most
256 × 16,384 = 2^22).

num / den is the signal-to-noise ratio of one dump. We take it to dB-Hz in
the log domain, so the estimate needs no divider. For an integer x > 0, e
is the position of the leading one (e = floor(log2 x)) and m holds the six
bits that follow it, zero-padded when e < 6 (m = floor(x × 64 / 2^e) -
64). Then::

  L(x)         = 4096 × e + LOG2_FRAC[m]
  LOG2_FRAC[m] = round(4096 × log2(1 + (m + 0.5) / 64))     m = 0 to 63
  CN_T[T]      = round(2560 × log10(1000 / T))               T = 1 to 20

  D   = L(num) - L(den)                                      (signed)
  R   = (D × 12,330 + 32,768) >> 16
  CN0 = 65,535                                  if den <= 0
  CN0 = 0                                       if den > 0 and num = 0
  CN0 = min(max(R + CN_T[T], 0), 65,535)        otherwise

Both tables round half away from zero. T is the length in ms of the dump
that closes the window (its MS field). ``mgn_trk`` only sends 1 to 20, and
an MS field of 0 or above 20 is taken as T = 20. L(x) is log2 x in units of
2^-12, and 12,330 / 65,536 turns that into dB in units of 1/256 dB (it is
10·log10(2) × 256 / 4096 to within 0.002 %). CN_T[T] adds the dump
bandwidth, 10·log10(1000 / T) dB, in the same unit, so T = 1 gives 7,680
and T = 20 gives 4,349. LOG2_FRAC takes the middle of each step of m, which
keeps the error of one logarithm below 0.034 dB and that of CN0 below
0.07 dB plus the final rounding.

CN0 is therefore the C/N0 estimate in dB-Hz as unsigned Q8.8 (1/256 dB per
LSB). For example, a window with num = 1,000,000 and den = 10,000 (an SNR
of 100 per dump) closed by a 1 ms dump gives L(num) = 81,660, L(den) =
54,455, D = 27,205, R = 5,118 and CN0 = 12,798, which is 49.99 dB-Hz. The
window then restarts. ``CLOCK`` is set when CN0 >= ``CN_ON``, and
otherwise cleared when CN0 < ``CN_OFF``, each time a window closes.
Clearing it sets the channel's ``CNLOSS_EVT`` bit and the ``CN_LOSS``
status.

With the channel in phase lock and its loops settled, the mean of the CN0
estimates over successive windows of 32 dumps or more is within ±1 dB of the
C/N0 at the correlators from 30 to 55 dB-Hz with 1 ms dumps and from 25 to
55 dB-Hz with 20 ms dumps. For dump lengths in between, the range starts at
30 dB-Hz from 1 to 4 ms and at 25 dB-Hz from 5 ms on. Below 30 dB-Hz at
1 ms the estimate reads high, by up to +3 dB at 25 dB-Hz. CN0 does not
saturate anywhere from 25 to 55 dB-Hz at any dump length from 1 to 20 ms.

The C/N0 at the correlators lies below the C/N0 of the signal by the
losses ahead of the correlators, which are the decimation filters' (see
:doc:`boc`, Loss in the decimation filters), the quantization's and those
of the replica's code and carrier errors. Other signals on the stream add
their cross-correlation with the replica to the prompt, which the estimate
counts as noise, so it lowers the C/N0 at the correlators as noise does.

Shorter windows read high and scatter more, because the noise term of the
ratio has only 2(W − 1) degrees of freedom. With Gaussian noise at a high
SNR per dump, a window reads on average 10 × log10(W / (W − 1)) + 4.34 ×
(ln(W − 1) − ψ(W − 1)) dB above the C/N0 at the correlators, with a
standard deviation of 4.34 × √ψ′(W − 1) dB (ψ is the digamma function).
That is +2.01 dB and 2.73 dB for W = 4, and +0.21 dB and 0.79 dB for
W = 32.

Bit sync
--------

Each channel has 20 eight-bit bins and an eight-bit total. A dump counts
for bit sync when it is 1 ms long, its flags show no gap and no bit
alignment, the FLL has a previous prompt of 1 ms (so not after a gap, a
reseed or a lost dump), and the channel has no bit-sync decision yet. If the
sign of ``p_i`` (0 counts as positive) differs from the previous dump's, a
data bit changed at the epoch where this dump started, whose number E is
the dump's ``trk_dump_epoch``. Then bin E and the total go up by one.

The decision follows at once: when bin E >= ``BS_MIN`` and 2 × bin E >
total, the bit edge is at epochs whose count modulo 20 is E. The unit pulses
``lpa_bitsync_valid`` with ``lpa_bitsync_ch`` and ``lpa_bitsync_ms`` = E,
sets the channel's ``BITSYNC`` flag, ``BS_MS`` field and ``BITSYNC_EVT``
bit and the ``BITSYNC`` status, and stops counting. If the total reaches
255 without a decision, all bins and the total are cleared and counting goes
on.

E comes with every dump from ``mgn_trk``, which numbers the first epoch
after a start 1 and counts modulo 20, so ``lpa_bitsync_ms`` means the same
epoch to both units. The loop assist keeps no epoch count of its own. A
stale dump, a gap or a dump lost to a full queue therefore cannot shift the
numbering, and the channel carries on without a restart. For example, if
the queue drops the dumps of epochs 8 to 11 of a channel, its next dump
arrives with E = 12 and the lost mark. That dump is not counted (it has no
previous prompt), and the one after it, with E = 13, is compared with it as
usual.

An ``OVERRIDE`` change starts a new generation, but ``mgn_trk`` does not
restart its numbering then, so such a generation keeps the histogram and
the decision. To know which generations these are, the unit notes, for
each ``OVERRIDE`` bump of a channel, the generation it leads to: the noted
generation plus one if one is already noted, otherwise ``trk_gen`` plus one
(modulo 16), in the cycle of the bump. A taken hand-off of the channel
clears the note, and so does the channel's next reseed. A reseed keeps bit
sync exactly when the channel has been seen before and its noted
generation equals the dump's.

A start that
``mgn_trk`` takes between an ``OVERRIDE`` bump and the channel's next dump
is not seen as a start, which firmware avoids by not changing ``OVERRIDE``
and restarting a channel at the same time.

Symbol-length dumps
-------------------

The dump length that the engine uses everywhere is ``trk_dump_ms``, the
true length in ms (epochs in the dump times the channel's ``EPOCH_MS``). A
4 ms E1-B dump therefore reads 4 and a 10 ms L1C data dump reads 10, never
1. The length enters the engine in three places:

* The C/N0 term CN_T[T] takes T from the dump that closes the window, so a
  window of 4 ms dumps adds 6,139 (24.0 dB) and one of 10 ms dumps adds
  5,120 (20.0 dB).
* The FLL needs a previous prompt of the same length, so it runs between
  two 4 ms dumps as between two 1 ms ones. Its eF is then the phase advance
  over 4 ms, and the fold limits its range to ±62.5 Hz at 4 ms and ±25 Hz
  at 10 ms. The loop filters themselves do not change, because firmware
  folds the dump length into the coefficients.
* Bit-sync counting needs 1 ms dumps, so symbol-length dumps never count.

A channel whose epochs are symbols needs no bit-sync search, because
``mgn_trk`` already dumps on its code periods, which are its symbol edges,
and sets the aligned flag on every dump. The bit-sync step therefore takes
a dump with the aligned flag, from a channel without a decision, as the
decision itself. It sets ``BITSYNC`` with ``BS_MS`` 0, the channel's
``BITSYNC_EVT`` bit and the ``BITSYNC`` status, and it sends no
``lpa_bitsync_valid``, because the bit edge of ``mgn_trk`` must stay as it
is for such a channel. The histogram is left alone. A reseed that clears
the decision is followed at once by a new one from the same dump, so the
event comes again with every start or hand-off of the channel. With 1 ms
epochs the aligned flag only appears after ``mgn_trk`` has taken this
unit's own decision, which is then already set, so the rule changes
nothing for those channels. A gap dump takes no part in bit sync, so it
does not set the decision either.

:doc:`boc` (Symbol-length dumps) gives the tracking settings for these
codes.

Side-peak monitor
-----------------

Each BOC channel with ``ON`` set in its ``SPM_CFG`` register has a monitor
that compares the power of its very early and very late taps with the
prompt, summed over a window of dumps. Tracking a side peak of BOC(1,1)
leaves the prompt at half the main peak's amplitude and puts one of the
side taps on the main peak, so that side sum reads about four times the
prompt sum. On the main peak both side sums read about a quarter of it.

Window
~~~~~~

The monitor looks at every dump as it leaves the queue, with c its channel.
Its window is either empty or open with a generation, a shift sW, a dump
count N and three sums S_VE, S_VL and S_P. Core reset empties every
window. A dump is handled in this order:

1. A stale dump (the same test as the engine's) empties the window of c.
2. A dump with ``ON`` clear, with ``trk_dump_boc`` clear, or with flag [0]
   (gap) or flag [4] (``JUMP``) set empties the window and is not counted.
   So does a dump that arrives while c waits for its jump (below), that is
   a dump of the request's generation without the ``JUMP`` flag.
3. Every other dump is counted. If the window is empty, or its generation
   differs from the dump's, or the dump carries the lost mark, a new window
   opens with this dump first: N = 0, all three sums 0, the generation of
   the dump, and sW from this dump.
4. The dump's powers are added to the sums and N goes up by one.
5. If N >= ``WINDOW`` (``WINDOW`` as the register holds it at this dump, 0
   read as 1), the window closes: the comparison below runs and the window
   is empty again.

A start or hand-off of the channel and every ``OVERRIDE`` change bring a
new generation, so they restart the window through step 3, and a dump that
the queue dropped restarts it through the lost mark on the next one. A
jump restarts it through the ``JUMP`` flag of the dumps that hold slewed
samples.

After it sends a jump request for c, the monitor waits for the jump: every
dump of c that carries the request's generation and no ``JUMP`` flag is
ignored as in step 2. The first dump of c with the ``JUMP`` flag, or of
another generation, ends the wait and is then handled by the steps above.
Without the wait, dumps that were queued before the jump began (under
``HOLD``, or in a burst) would still see the side peak and ask for one jump
after another. A request that ``mgn_trk`` drops or refuses ends the wait
through the generation that the stop, start or hand-off behind it brings.
Core reset ends every wait.

The wait ends in the cycle after the dump that ends it leaves the queue,
so its bound is counted in dumps, not cycles. A dump that the queue drops
would take its ``JUMP`` flag with it, and a monitor waiting for that jump
would then ignore the channel until a stop, start, hand-off or
``OVERRIDE`` change. So the queue keeps a *jump* flag per channel beside
the lost flag. A dropped dump with the ``JUMP`` flag sets it, and the next
dump of that channel that enters the queue carries the ``JUMP`` flag as
well as the lost mark, and clears it. That dump was made after the dropped
one, so it comes after the jump began, and the wait ends there. Core reset
clears the jump flags.

Powers
~~~~~~

The window shift sW is the smallest s in 0 to 19 for which all six sums of
the window's first dump (``ve_i``, ``ve_q``, ``vl_i``, ``vl_q``, ``p_i``,
``p_q``) lie in [-4,096, 4,095] after >> s. This leaves two bits of
headroom, so later dumps of the window can grow by a factor of four before
they saturate. For every counted dump and every sum x::

  v(x) = min(max(x >> sW, -16,384), 16,383)
  PVE  = v(ve_i)² + v(ve_q)²
  PVL  = v(vl_i)² + v(vl_q)²
  PP   = v(p_i)² + v(p_q)²
  S_VE = S_VE + PVE,   S_VL = S_VL + PVL,   S_P = S_P + PP

Each power is at most 2^29. A window holds at most 255 dumps (N reaches
``WINDOW`` first), so each sum stays below 255 × 2^29 + 1 and is held
exactly as a 37-bit unsigned value. The sums cannot wrap and need no
saturation. N is 8 bits.

Comparison and jump
~~~~~~~~~~~~~~~~~~~

When the window closes, with M = ``MARGIN`` (0 to 255), a side wins when::

  256 × S_VE > (256 + M) × S_P       (VE wins)
  256 × S_VL > (256 + M) × S_P       (VL wins)

Both sides of each test are exact integers below 2^46. If both sides win,
the one with the larger sum is taken, and VE when the sums are equal. A
margin of 128, for example, asks for a side sum above 1.5 times the prompt
sum. With S_P = 1,000,000 and M = 128 a side sum of 1,500,000 gives
384,000,000 on both sides and does not win, while 1,500,001 wins.

When a side wins, the monitor raises an event for c:

* ``EVENTS`` in ``SPM_STATUS`` goes up by one and stops at 255, ``DIR``
  takes the side (0 VE, 1 VL), and ``OVERRIDE`` takes the channel's
  ``OVERRIDE`` bit at that moment.
* The ``SIDE_PEAK`` interrupt status is set.
* If the channel's ``OVERRIDE`` bit is clear, the monitor pulses
  ``lpa_jump_valid`` with ``lpa_jump_ch`` = c, ``lpa_jump_gen`` = the
  window's generation (that of the dump that closed it) and
  ``lpa_jump_dir`` = the side. Under override it sends nothing.

A window that closes with no winner changes nothing but the window.
``mgn_trk`` drops a request whose generation is stale and refuses one that
finds the channel out of ``RUN`` or in a jump. The monitor does not check
the outcome, but it waits for the jump as the Window section says.

The margin and the window are firmware's choice. On the main peak the side
sums carry the same noise as the prompt sum and only the signal separates
them, so a longer window lets a smaller margin hold against false jumps.

Timing and state
~~~~~~~~~~~~~~~~

The monitor is ``mgn_lpa_spm``, beside the engine. It takes the dump in the
cycle it leaves the queue, reads the channel's window word (128 bits) from
the single-port RAM wrapper, squares the six values on its own 16x16
multiplier (one square a cycle, each added two cycles later), forms
(256 + M) × S_P by eight shift-and-add steps and writes the window back. A
request leaves 20 cycles after the dump left the queue, and a dump that
closes no window is done after 12. The monitor therefore holds the engine
(``engine_hold``) for at most 20 cycles after each dump it counts. The engine needs about 90 cycles for
every dump, under ``OVERRIDE`` too, so the monitor is free long before the
next dump leaves the queue. The engine also takes the next dump only while
the monitor is free, which guards the monitor's count if that margin ever
shrinks and costs nothing while it holds. Stale and uncounted dumps need no
monitor pass.

The window words go through the RAM wrapper rather than into hand-written
flops because they are touched once per dump, through one read and one
write port. At 24 × 128 bits the wrapper builds them from flops in every
build, below its macro threshold, so the choice costs no area against plain
flops and would take a macro unchanged if the words grew. The window-open
flags (24 bits) are separate flops, so a stale or uncounted dump empties a
window in one cycle without a RAM write. ``SPM_STATUS`` also sits in flops,
which the registers read directly.

Time base
---------

Writing ``EPOCH_CTRL.EN`` from 0 to 1 arms the time base. The unit rounds
``EPOCH_START`` up to the first tick t at or after ``EPOCH_START`` with
t mod 10 = 9 (a sequential remainder, 48 cycles) and offers it on
``lpa_epoch_tick`` with ``lpa_epoch_arm`` high. When ``trk_epoch_done``
pulses, that tick becomes ``EPOCH_LAST``, ``EPOCH_COUNT`` goes up by one,
the ``EPOCH`` status is set, and the next epoch is 10 × ``EPOCH_PERIOD``
ticks later. ``EPOCH_PERIOD`` counts in units of 10 ticks, so every epoch
falls on a tick that is 9 modulo 10, where every stream rate has a sample,
and all channels latch at the same instant. Both steps follow the tick
order and its grid (interface document, Tick order): ``EPOCH_START`` from
2^48 − 6 to 2^48 − 1 rounds to 9, and a step whose sum passes 2^48 moves
on by 6 ticks, so the epoch after 2^48 − 7 with a period of 1 is 9.
Clearing ``EN`` drops ``lpa_epoch_arm`` and leaves ``EPOCH_COUNT`` as it
is. Firmware must choose ``EPOCH_START`` ahead of the current tick, and
less than 2^47 ticks ahead, and a period of 0 is treated as 1.

A pulse on ``fe_evt_gap_a`` or ``fe_evt_gap_b`` means the tick has lost
samples of that stream, so latched phases no longer follow from the
commanded rates. It sets the sticky ``BROKEN`` flag in ``EPOCH_STATUS``
and the ``BROKEN`` interrupt status. Epochs go on, and ``BROKEN`` stays set
until firmware writes 1 to it.

Hand-off
--------

Report and job capture
~~~~~~~~~~~~~~~~~~~~~~

At every ``ctl_job_start`` the unit keeps, in a two-entry table by
``ctl_job_seq``, the job fields it needs from ``ctl_job_desc``:
``START_TICK``, ``RATE``, ``CARR_FREQ``, ``CARR_RATE``, ``POINT_RATE``,
``CHIP_RATE``, ``GEN_LEN``, and for the code phase of a segmented job
``SEGMENT``, ``SEGMENTS``, ``LOG2N`` and ``WIN_START``. From the report tap it keeps the four most
recent reports: ``SEQ`` (word 0), ``REF_TICK`` (word 1), and for each peak
i its point, valid bit (words 8 to 15) and carrier (words 16 to 23). When
word 0 of a report arrives, the job entry with the same sequence number is
copied beside it. A report whose job is not in the table is kept but marked
unusable. A report being received replaces the oldest one, which is not
usable until the report's word 31 has arrived.

Command
~~~~~~~

Firmware sets the channel's stream (at the job's rate) and generator
registers in the tracking window, writes ``HO_SEQ``, and writes ``HO_CTRL``
with the channel, the peak index and ``GO``. A ``GO`` while ``HO_STATUS.BUSY``
is set is ignored. Otherwise ``BUSY`` is set and t_cmd is ``fe_tick`` in
the cycle of the write. The command ends with result ``NO_REPORT`` if no
usable kept report has that sequence number, and with ``NO_PEAK`` if the
peak is not valid. Otherwise the unit computes the start, as follows, with
a sequential 32 × 32 multiplier (one bit a cycle) and the sequential
divider. Every quantity is at the job's sample rate, with R = 10, 5 or 1
ticks per sample for ``RATE`` 0, 1 or 2, and L = ``GEN_LEN`` + 1::

  T_start = the first tick t at or after (t_cmd + HO_MARGIN) mod 2^48
            with t mod 10 = 9, in tick order
  S_ref   = floor(((REF_TICK - START_TICK) mod 2^48) / R)
  S_fwd   = floor(((T_start - REF_TICK) mod 2^48) / R)

  f_ref   = (f_pk + ((CARR_RATE × S_ref) >> 16))   mod 2^32
  f_start = (f_ref + ((CARR_RATE × S_fwd) >> 16))  mod 2^32
  c_job   = ((POINT_RATE × CHIP_RATE) >> 24)       mod 2^32
  c_ref   = (c_job + ((HO_RATIO × (f_ref - CARR_FREQ)) >> 32))   mod 2^32
  c_start = (c_job + ((HO_RATIO × (f_start - CARR_FREQ)) >> 32)) mod 2^32
  c_mid   = floor((c_ref + c_start) / 2)

  X       = (2p + 1) × CHIP_RATE × 8
  Xr      = X mod (L × 2^32)
  Ar      = (c_mid × S_fwd) mod (L × 2^32)
  phase   = (Ar - Xr) mod (L × 2^32)

T_start is rounded up on the grid of the interface document's Tick order,
so a sum t_cmd + ``HO_MARGIN`` from 2^48 − 6 to 2^48 − 1 gives 9, and the
two differences count the samples across the wrap. Here f_pk is the peak's
carrier and p its code-phase point. For an ordinary job p is the point of
the report. For a job with ``SEGMENT`` set the report gives the window
index c instead (interface document, Segmented jobs), and the unit takes
p = (``WIN_START`` + c) mod (S × H) with S = ``SEGMENTS`` and H = N/2, a
sum and one conditional subtraction, because ``WIN_START`` is below S × H
and c below ``WIN_LEN``. So a peak in the second half of an E1 period
(``WIN_START`` 8,192 of 16,384 points) is handed off at its true phase. ``CARR_FREQ``,
``CARR_RATE``, f_pk, f_ref and f_start are signed, and the differences
f - ``CARR_FREQ`` are taken as signed 32-bit values. ``HO_RATIO`` is the
code chips per carrier cycle, unsigned × 2^32 (1/1540 at L1, 1/1200 at L2,
1/115 at L5). The peak's point p means that the code chip at ``REF_TICK``
is -(p + 1/2) × ``CHIP_RATE`` / 2^28, which X holds in units of 2^-32 chip,
and the code then advances at the mean rate c_mid over the S_fwd samples
to the start. If S_ref or S_fwd is 2^32 or more the command ends with
``RANGE``.

The unit then pulses ``lpa_ho_valid`` with::

  lpa_ho_tick       = T_start
  lpa_ho_chip       = phase >> 32
  lpa_ho_code_phase = phase mod 2^32
  lpa_ho_code_freq  = c_start
  lpa_ho_carr_freq  = f_start
  lpa_ho_carr_phase = 0

and copies them into ``HO_TICK``, ``HO_CHIP``, ``HO_CODE_PHASE``,
``HO_CODE_FREQ`` and ``HO_CARR_FREQ``. ``mgn_trk`` answers on
``trk_ho_ack`` when the channel starts at ``T_start``, or at once if it
refuses the load. Error 0 ends the command with ``TAKEN``. The start itself
increments the channel's generation in ``mgn_trk``, so the loops start from
the hand-off words with the channel's first dump, and the unit sends no
bump of its own for a hand-off. Error 1 ends
it with ``BUSY_CH`` (the channel was running), error 2 with ``LATE``
(the seek did not finish before ``T_start``), error 3 with ``MODE`` (the
channel is set to mode 2 with both codes, which a hand-off does not start)
and error 4 with ``CH_CONFIG`` (the channel's memory or BOC settings refuse
a start, and its ``REFUSE`` register gives the reason).
In every case ``BUSY`` clears, ``RESULT`` holds the outcome, and
``HO_DONE`` (for ``TAKEN``) or ``HO_ERR`` (for any other result) status is
set.

A hand-off starts every other channel mode: ``GEN_MODE`` 0, 1 and 3, and
``GEN_MODE`` 2 with CM only or CL only. For an L2C channel, firmware
therefore hands off in CM-only mode and moves to both codes by its own stop
and start.

The computation takes 492 cycles from the command to ``lpa_ho_valid``
(164 ticks), and the start
is at most ``HO_MARGIN`` + 9 ticks after the command. The default
``HO_MARGIN`` of 1,000 ticks (49 µs) leaves ``mgn_trk`` over 2,000 cycles to
seek, and puts the start well within one code period of the command even
for a 127-chip code (124 µs). For long codes, firmware raises ``HO_MARGIN``
to cover the seek.

The test compares what ``mgn_trk`` loads with the formulas above, using
the ``HO_TICK`` that the unit reports, because t_cmd depends on the cycle of
the APB write. The review's case of a peak in an outer bin after a long job
is met because the code rate comes from the peak's own carrier at the
reference tick and at the start, not from the job's code rate.

Loops after a hand-off
----------------------

The top-level tracking tests and acceptance case 6 program the loops of a
handed-off channel from bandwidths, with damping 0.707. Acceptance case 6
tracks L1 C/A at 2.046 Msps with 1 ms dumps and uses:

.. list-table::
   :header-rows: 1

   * - Loop
     - Noise bandwidth
     - Coefficients
     - Gain
   * - PLL
     - 15 Hz
     - ``CK1`` 21,002, ``CK2`` 420, ``CG`` 10
     - 40.0 Hz per cycle of phase error, and 0.80 Hz per cycle per dump
       into the integrator (2ζω0 and ω0²T with ω0 = 28.3 rad/s)
   * - FLL
     - 10 Hz
     - ``CKF`` 20,992
     - 40.0 Hz per cycle of eF per dump, so each dump removes 4 % of the
       frequency error
   * - DLL
     - 1 Hz
     - ``DK1`` 16,794, ``DK2`` 0, ``DG`` 7
     - first order, 4.0 s⁻¹

The short top-level tests use dumps of one 127-chip code period and give
the bandwidths as B × T: 0.02 for the PLL, 0.01 for the FLL and 0.002 for
the DLL.

There is no switch from FLL to PLL. Both terms act on the carrier
integrator from the first dump that has a previous prompt (the second dump
after the hand-off), and the tests keep ``CKF`` as programmed for the whole
run. Firmware may clear ``CKF`` once ``PLOCK`` is set. A coefficient write
takes effect with the next dump and does not change the generation.

Standard loop theory gives the pull-in for these figures as follows. Because
the FLL angle is folded into a half turn, eF is unambiguous only while the
carrier error stays within ±1/(4T), that is ±250 Hz with 1 ms dumps.

* Inside that range the FLL is a first-order loop with time constant
  1/(4 × 10 Hz) = 25 ms. It brings an error Δf0 down to the PLL's lock-in
  range (2ζω0 / 2π = 6.4 Hz) in t_F = 25 ms × ln(Δf0 / 6.4 Hz), which is
  51 ms from 50 Hz, 67 ms from 100 Hz and 91 ms from 240 Hz.
* The PLL then settles with time constant 1/(ζω0) = 50 ms. From the largest
  Costas error (1/4 cycle) to the ``PL_ON`` level of 2,048 (1/32 cycle)
  takes ln 8 × 50 ms = 104 ms, and the lock average (``PL_SHIFT`` 3) needs
  about 16 more dumps to fall from 16,384 below 2,048.
* ``PLOCK`` is therefore expected t_F + 120 ms after the hand-off: about
  171 ms from 50 Hz, 187 ms from 100 Hz and 211 ms from 240 Hz. These are
  sums of first-order estimates, so a measurement agrees with them when it
  is within 1.5 times the figure.
* From outside ±250 Hz the FLL pulls the wrong way. At 370 Hz (the error
  after the hand-off in the earlier acceptance case 6 run) the FLL reads
  0.37 cycle per dump as −0.13 cycle and drives the error up to 1/(2T) =
  500 Hz. There the prompt turns half a cycle per dump, which the fold
  hides from both discriminators, so the loops hold a false lock 500 Hz off
  the signal. Theory predicts ``PLOCK`` set, a C/N0 estimate lowered by the
  sinc² loss of 3.9 dB, and no bit-sync decision, because every dump
  changes sign and no bin stands out. A true lock with 1 ms dumps needs the
  hand-off to deliver the carrier within ±250 Hz.

Generation bumps
----------------

Every change of an ``OVERRIDE`` bit puts the channel into a 24-bit pending
vector. Each cycle the lowest pending channel is sent on
``lpa_gen_bump`` and ``lpa_gen_bump_ch`` and leaves the vector, so a write
that changes many ``OVERRIDE`` bits bumps them over as many cycles. A
channel bumped twice before it is sent is bumped once.

Throughput and latency
----------------------

The engine handles one dump at a time in a fixed sequence, so its timing
does not depend on the data. A dump that arrives at an empty queue is taken
3 cycles later (unless ``HOLD`` is set), its NCO update leaves 120 cycles after its arrival (97
when the FLL has no previous prompt), and the engine is free again after
128 cycles, or 158 when the dump closes a C/N0 window. A stale dump takes
one cycle. Most of the 30 extra cycles of a window close are the two
sequential multipliers (23 cycles, side by side). The leading-one
detection, the table, the difference, the scaling and the sum with the clamp
then take one cycle each. The checker asserts the bounds of 300 cycles for
the NCO update and 400 cycles per dump, which leave room for the 24 dumps
per millisecond many times over. The side-peak monitor runs beside the
engine and adds no cycles to a dump.

Per-channel state
-----------------

The integrators, the FLL history and the C/N0 sums of the 24 channels
(248 bits each, 5,952 bits in all) are held in a single-port RAM. They are
read when a dump leaves the queue and written back when it is done. The
lock flags, lock average, CN0 value, bit-sync histogram, the generation last
seen and the noted ``OVERRIDE`` generations sit in flops, which the
registers read directly. The queue's lost flags sit beside the queue, and
the side-peak windows have their own RAM (see Side-peak monitor).

Structure
---------

The engine is split by purpose into three modules, and the side-peak
monitor has its own. The sequence state of
``mgn_lpa_engine`` steps the other two, so a dump takes the same cycles as
in one module.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mgn_lpa_engine``
     - The sequence, the dump in hand, the state word and its RAM, the shared
       multiplier, the loop filters and the NCO write, and the lock and
       bit-sync instances.
   * - ``mgn_lpa_disc``
     - Normalization, the CORDIC for the phase, FLL angle and early and late
       magnitudes, the FLL cross and dot products (on the engine's
       multiplier) and the DLL division.
   * - ``mgn_lpa_chan``
     - The channels seen and their generations, the generations that
       ``OVERRIDE`` changes began, and the reseed and carry decisions.
   * - ``mgn_lpa_spm``
     - The side-peak monitor beside the engine, with its window RAM, its
       multiplier, ``SPM_STATUS`` and the jump requests.

Synthesis
---------

Synthesized alone for SG13G2 at the slow corner (1.08 V, 125 °C), after
the C/N0 change to dB-Hz, the unit meets the 16.29 ns clock with 6.93 ns of
slack by the synthesis estimate, which includes no layout. That path runs
from the ``fe_tick`` port, which carries a quarter-period input delay, into
the hand-off unit's start tick. The estimate puts the period of the unit at
6.21 ns (from the engine's channel register to the carrier NCO word), so
every step of the C/N0 pipeline is shorter than that. It came to 87,926
cells, 15,429 of them registers, with four single-port 64x64 macros for the
state words (248 bits a channel) and nine two-port 64x32 macros for the
queue (then 280 bits a dump, now 410, which takes 13). Before the change the same run gave 86,927 cells
and 7.07 ns of slack. The run used the synthesis script of ``make synth`` on
the unit bench's file list (``dv/tests/lpa/lpa.f``), by hand. No layout was
run, and synthesis has not been run again since the side-peak monitor and
the wider queue were added, nor since the hand-off took a segmented job's
code point from ``WIN_START``. That change adds about 230 registers (29
bits to each of the two kept jobs and four kept reports, and the command's
copies of the fields, its code point and a wider X), a 21-bit sum and
subtraction and a shift of ``SEGMENTS``, and no cycle to the command.

Verification
------------

The unit bench (``dv/tests/lpa``) drives ``mgn_lpa`` alone and compares
every NCO update, bit-sync decision, lock status, counter and hand-off word
with the bit-accurate model: random dumps on several channels with stale,
gap and long dumps, bit sync, an override held for 200 dumps, a burst that
fills the queue, every hand-off result, the time base and a core reset with
dumps queued. Its expected values come from the model's engine and dump
queue (``dv/model/mgn_model/lpa.py``). Every dump carries the epoch number that ``mgn_trk`` would
give it. ``lost_dumps_keep_bit_sync`` holds the queue with ``HOLD`` while 40
dumps of two channels arrive, checks ``QUEUE``, ``DUMP_COUNT``,
``DROP_COUNT`` and the ``DROP`` status, releases it and then runs on until
bit sync decides. It checks every NCO update (the dumps after the loss have
no FLL term) and that the decision lands on the edge the stimulus put at
epoch 7. The hand-off test answers with every error code, 3 and 4 included, and
checks ``RESULT`` and both interrupt bits. ``handoff_segmented`` hands off
every peak of six reports: E1-like jobs (S = 4, N = 8,192) with
``WIN_START`` 0, 8,192 and 12,288, where the last wraps past the end of
the period, jobs of 255 segments with H = 256 (wrapping) and H = 4,096
(p up to 69,631), and an ordinary job whose ``WIN_START`` and
``SEGMENTS`` the hand-off must ignore. Its reference, the model's hand-off,
is checked in the test against an ordinary job at the point
(``WIN_START`` + c) mod (S × H), and the test measures the command's time
against the figure in Command. The top-level tracking tests close the loops through
``mgn_trk`` and check the epochs on both streams, the override and release,
the hand-off from an outer rotation bin against the review's half-sample
limit, and lock, loss and bit sync. The bound checker
(``dv/checkers/mgn_lpa_chk.sv``) holds the queue conservation, the
one-dump-at-a-time rule, the cycle bounds above and the epoch alignment in
every bench that contains the unit. It also holds that no dump leaves the
queue while ``HOLD`` is set, that a dropped dump sets its channel's lost
flag, that the channel's next queued dump carries the flag into its entry
and clears it, that only a drop sets a flag, that a marked dump gets no FLL
products and no bit-sync count, and that every incoming epoch number is
below 20. A bound checker on ``mgn_lpa_disc`` holds that the CORDIC and DLL
results arrive only while the sequence waits for them. The one on
``mgn_lpa_lock`` holds that a window close reaches its result within 40
cycles with its steps in order, that a positive den stays below 2^46 (the
width of the leading-one search), that both leading ones are found where
they are, that den <= 0 reads 65,535 and num = 0 reads 0, that no other
window reads full scale, and that a channel's CN0 changes only when a
window closes or the channel is reseeded.

``cn0_in_db_hz`` checks closed windows against its own implementation of the
C/N0 definition, written from this document rather than taken from the
model: den = 0, num = 0, an estimate clamped at 0, logarithms with e < 6, 1,
2, 5 and 20 ms dumps, MS fields of 0 and 25, a window of large values with
their shift and saturation, ten random windows and a 256-dump window with
num near 2^44. It also reads ``CLOCK`` against the reset thresholds and
measures the engine's time for every dump against the figures in
Throughput and latency.

Eight tests cover the side-peak monitor and symbol-length dumps, with every
jump request and ``SPM_STATUS`` word compared with the model's monitor.
``side_peak_wins`` runs windows of eight noisy dumps where VE wins, where VL
wins and where the prompt holds. ``side_peak_under_override`` checks that a
win under override records the event with no request, and that the request
after the release carries the new generation. ``side_peak_margin_limit``
places side sums exactly on the margin and one unit past it, in windows of
one and three dumps, takes both sides winning, and measures the 20 cycles
from the queue to the request. ``side_peak_window_restarts`` checks that a
generation change, the ``JUMP`` flag, a gap, a stale dump, a non-BOC dump
and ``ON`` cleared each restart the window. ``side_peak_waits_for_jump``
checks that dumps queued behind a request are ignored until one carries
the ``JUMP`` flag or a new generation. ``side_peak_jump_dump_dropped``
lets the queue drop the dump that holds the jump under ``HOLD``, and
checks that the channel's next dump enters the queue with the ``JUMP``
flag and the lost mark, ends the wait and lets the next window close.
``side_peak_random`` runs 600
random dumps on eight channels with one under override and also compares
every NCO update. ``symbol_length_dumps`` sends aligned 4 and 10 ms dumps
and checks ``BITSYNC`` with ``BS_MS`` 0 and no decision pulse, the NCO
updates, and the C/N0 of the last window against the bench's own C/N0
reference. A bound checker on ``mgn_lpa_spm`` holds that a jump request
follows only a winning window end, never under override, with the window's
generation and the channel's current one unless it moved after the dump
left the queue, that the window sums never wrap and stay below
255 × 2^29, that a counted dump finds the monitor idle and is done within
25 cycles, and that a request always comes with its event. It also holds
the proved rules of the monitor (:doc:`formal`, Side-peak monitor): the
engine hold of at most 20 cycles, a request exactly 20 cycles after its
dump and at most one per window end, no dump counted while its channel
waits on that generation, the waiting channels against its own record of
requests and dumps, and ``SPM_STATUS`` against the events and requests.

Results
~~~~~~~

The unit bench, the top-level tracking tests and the top-level register
and reset tests were run with seed 1 after the C/N0 change to dB-Hz, with
every bound checker in. The acceptance and model rows predate that change.
Acceptance case 6 ran under Verilator with every bound checker in, on a
machine shared with other simulations.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Outcome
   * - ``make test-lpa`` and ``make test-lpa lpa_SEEDS=2`` (after the
       segmented code point of the hand-off)
     - All 18 tests pass on both seeds (60 s and 55 s of simulation) with
       no checker error. ``handoff_segmented`` made 48 hand-offs, 11 of them
       past the end of the period, each 492 cycles from the ``HO_CTRL``
       write to the load. On copies of the unit it failed at the first
       second-half peak with the window index taken as the code point, at
       the first wrapping peak without the subtraction, and at point
       65,024 with X cut to its old width.
   * - ``make test-lpa`` (after the queue began to carry the ``JUMP`` flag
       of a dropped dump)
     - All 18 tests pass (60 s of run time) with no checker error.
   * - ``make test-lpa`` (after the side-peak monitor and symbol-length
       dumps, with the monitor's bound checker in)
     - All 16 tests pass (about 80 s of run time) with no checker error.
       ``side_peak_random`` compared 129 jump requests and 133 events with
       the model. An earlier run of the same tests raised checker errors on
       every request, from the checker reading the request's channel one
       cycle late, which was corrected in the checker.
   * - ``make test-lpa`` (before)
     - All ten tests pass (111 s of run time). ``cn0_in_db_hz``
       measured 128 cycles per dump and 158 for a window close, and it fails
       on the divider form of the estimate (CN0 37,632 for 11,436 on its
       fourth window). Before the change, ``random_dumps`` failed when the
       reference left out the S3 term.
   * - ``make test-top-trk``
     - All nine tests pass (964 s of run time on a shared machine), with
       the same 369 dumps and 368 loop words equal to the model chain as
       before the change.
   * - ``make test-top-seed1`` (register and reset tests, reset values read
       from the register tables)
     - All 13 tests pass (523 s of run time).
   * - ``make acceptance-trk MGN_ACCEPT6_PASSES=4 MGN_ACCEPT6_MS=260``
       (before the refine job and the changes)
     - Fails on the C/N0 estimate. The hand-off left the carrier 370 Hz
       off, outside the FLL range. All 295 dumps and loop words equal the
       model chain, phase lock showed 294 ms after the start, the C/N0
       estimate read 38.5 dB-Hz for 45 dB-Hz, and no bit-sync decision came.
   * - The same tracking on the model chain (2-bit ports and the front-end
       model, 370 Hz and 0.31 chips off, ``make stats-cn0`` with
       ``STATS_ARGS="--handoff 370 31 --seeds 1 --length-ms 700"``)
     - The carrier error reads 370, 477, 504 and 498 Hz at 50-dump steps
       and stays near 500 Hz, phase lock is declared at dump 320, and the
       windows ending between 256 and 288 ms read 37.8 and 38.8 dB-Hz, so
       the false lock that Loops after a hand-off predicts is what the
       shortened run measured. From 31 Hz the same chain locks at dump 137
       (the estimate above gives 159 ms from 31 Hz) and decides bit sync on
       the true edge at dump 339.
   * - ``make acceptance-trk MGN_ACCEPT6_REFINE=4 MGN_ACCEPT6_MS=400
       MGN_ACCEPT6_BS_MIN=4`` (4 + 4 passes, after the changes, before the
       later ``LATCH_VALID`` read-order and ``GEN_CTRL`` race fixes)
     - Passes, with all 199 dumps and loop words equal to the model chain.
       From a hand-off 36.4 Hz off, phase lock came at dump 123 (124 ms after
       the start), inside Loops after a hand-off's estimate of 163 ms for
       that error and its factor of 1.5. The carrier was within 4 Hz of the
       signal from 50 ms on. The C/N0 windows after the lock read 45.0 and
       43.3 dB-Hz for 45 dB-Hz, and bit sync decided at dump 148 on the data
       edge (``BS_MIN`` 4). The run details are in the verification
       document.

C/N0 accuracy
-------------

We measured the estimator on the bit-accurate model with ``make stats-cn0
MODEL_JOBS=2`` (``dv/model/cn0_study.py``, 84 runs, three seeds a point).
An L1 C/A signal at 2.046 Msps without data bits starts on the true
carrier and code, so the loops are locked from the first dump. The loops
have no FLL and use a 15 Hz PLL and a 1 Hz DLL at 1 ms, a 10 Hz PLL and a
0.5 Hz DLL at 5 ms, and a 5 Hz PLL and a 0.5 Hz DLL at 20 ms. Windows are
32 dumps (the reset ``CN_LOG2W``). Windows that end in the first 300 ms,
500 ms or 1 s are left out, which leaves 120, 48 and 24 windows per point.

The C/N0 at the correlators comes from the prompt sums of the same dumps
after settling. The spread of Q is taken as the noise of one component,
and the power of I less that noise as the signal. The table gives that
figure against the true C/N0, the mean estimate against the true C/N0
with the standard deviation of single windows, and the mean estimate
against the C/N0 at the correlators, which is what the limit in the C/N0
section above is judged on. The 1 ms runs were made with and without a
20 Hz/s carrier drift. The longer dumps were run without drift, because
their narrow PLLs do not follow it.

.. list-table::
   :header-rows: 1
   :widths: 9 10 10 15 19 17 10

   * - Dumps
     - Drift
     - C/N0
     - At the correlators
     - Estimate
     - Against the correlators
     - Verdict
   * - 1 ms
     - 0 Hz/s
     - 25 dB-Hz
     - −9.52 dB
     - +2.38 ± 1.62 dB
     - +11.91 dB
     - miss
   * - 1 ms
     - 0 Hz/s
     - 30 dB-Hz
     - −0.51 dB
     - +0.83 ± 1.17 dB
     - +1.34 dB
     - miss
   * - 1 ms
     - 0 Hz/s
     - 35 dB-Hz
     - −0.26 dB
     - +0.05 ± 1.09 dB
     - +0.31 dB
     - pass
   * - 1 ms
     - 0 Hz/s
     - 40 dB-Hz
     - −0.26 dB
     - +0.03 ± 0.88 dB
     - +0.30 dB
     - pass
   * - 1 ms
     - 0 Hz/s
     - 45 dB-Hz
     - −0.05 dB
     - −0.00 ± 1.05 dB
     - +0.05 dB
     - pass
   * - 1 ms
     - 0 Hz/s
     - 50 dB-Hz
     - −0.11 dB
     - +0.06 ± 1.14 dB
     - +0.17 dB
     - pass
   * - 1 ms
     - 0 Hz/s
     - 55 dB-Hz
     - −0.05 dB
     - +0.35 ± 1.82 dB
     - +0.40 dB
     - pass
   * - 1 ms
     - 20 Hz/s
     - 25 dB-Hz
     - none
     - +1.82 ± 1.37 dB
     - none
     - miss
   * - 1 ms
     - 20 Hz/s
     - 30 dB-Hz
     - −0.86 dB
     - +0.40 ± 1.17 dB
     - +1.25 dB
     - miss
   * - 1 ms
     - 20 Hz/s
     - 35 dB-Hz
     - −0.41 dB
     - −0.15 ± 1.11 dB
     - +0.26 dB
     - pass
   * - 1 ms
     - 20 Hz/s
     - 40 dB-Hz
     - −0.25 dB
     - −0.06 ± 1.09 dB
     - +0.19 dB
     - pass
   * - 1 ms
     - 20 Hz/s
     - 45 dB-Hz
     - −0.17 dB
     - −0.16 ± 1.08 dB
     - +0.01 dB
     - pass
   * - 1 ms
     - 20 Hz/s
     - 50 dB-Hz
     - −0.37 dB
     - −0.14 ± 1.33 dB
     - +0.23 dB
     - pass
   * - 1 ms
     - 20 Hz/s
     - 55 dB-Hz
     - −0.24 dB
     - +0.53 ± 2.01 dB
     - +0.76 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 25 dB-Hz
     - −1.24 dB
     - −0.15 ± 1.25 dB
     - +1.09 dB
     - miss
   * - 5 ms
     - 0 Hz/s
     - 30 dB-Hz
     - −0.50 dB
     - −0.27 ± 1.01 dB
     - +0.23 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 35 dB-Hz
     - −0.18 dB
     - +0.47 ± 1.31 dB
     - +0.65 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 40 dB-Hz
     - −0.37 dB
     - +0.17 ± 1.26 dB
     - +0.54 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 45 dB-Hz
     - −0.49 dB
     - −0.48 ± 1.26 dB
     - +0.01 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 50 dB-Hz
     - −0.52 dB
     - −0.59 ± 1.24 dB
     - −0.07 dB
     - pass
   * - 5 ms
     - 0 Hz/s
     - 55 dB-Hz
     - −0.71 dB
     - −0.67 ± 1.52 dB
     - +0.04 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 25 dB-Hz
     - −1.61 dB
     - −1.01 ± 1.02 dB
     - +0.60 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 30 dB-Hz
     - −1.22 dB
     - −1.04 ± 0.76 dB
     - +0.18 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 35 dB-Hz
     - −0.99 dB
     - −0.24 ± 1.16 dB
     - +0.76 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 40 dB-Hz
     - −1.28 dB
     - −1.29 ± 1.55 dB
     - −0.02 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 45 dB-Hz
     - −0.87 dB
     - −1.07 ± 1.20 dB
     - −0.20 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 50 dB-Hz
     - −0.90 dB
     - −1.01 ± 1.12 dB
     - −0.11 dB
     - pass
   * - 20 ms
     - 0 Hz/s
     - 55 dB-Hz
     - −1.44 dB
     - −1.19 ± 0.90 dB
     - +0.25 dB
     - pass

Five points miss the limit: 1 ms at 25 and 30 dB-Hz, with and without
drift, and 5 ms at 25 dB-Hz. Against the true C/N0 the same points read
+2.38, +1.82, +0.83, +0.40 and −0.15 dB, which the limit's figures would
allow, so the misses come mostly from the distance between the true C/N0
and the C/N0 at the correlators as the study measures it. At low SNR per dump the PLL's phase jitter moves part
of the signal into Q, so the spread of Q counts it as noise and the
reference drops 0.5 to 1.2 dB below the truth. At 25 dB-Hz with 1 ms
dumps the reference no longer means anything (−9.52 dB, and with drift
the power of I fell below the Q spread). The specification does not say
how the C/N0 at the correlators is to be measured, so these stay misses
until it does. Every other point passes.

No window reached 65,535 anywhere from 25 to 55 dB-Hz. Before the change
every window of 20 ms dumps at 45 and 50 dB-Hz saturated at 41.1 dB-Hz.
At 20 ms both the estimate and the C/N0 at the correlators sit about 1 dB
below the truth, and they agree within 0.8 dB of each other. The windows
were not filtered on lock. Phase lock was lost 20 times
over the three runs at 35 dB-Hz with 1 ms dumps, 11 times at 30 dB-Hz with
5 ms, 4 times at 25 dB-Hz with 20 ms and 3 times each at 35 and 40 dB-Hz
with 1 ms and drift.

The study also computes the form without S3 from the same dumps. Under
the 20 Hz/s drift, which leaves the 15 Hz PLL with a static phase error of
about 9°, it reads 2.67 dB low at 45 dB-Hz, 5.59 dB at 50 dB-Hz and
9.57 dB at 55 dB-Hz. An SNR ρ reads as ρ cos²φ / (1 + ρ sin²φ) there,
which is why S3 was added. The study checks that the model's own windows
equal its form with S3. The run took 1,037 seconds on two processes of a
loaded machine.

Reset
-----

``core_rst_n`` clears the queue, the counters and every flag, returns every
register to its reset value, marks every channel unseen (so its next dump
reseeds it), clears the lost flags, forgets the ``OVERRIDE`` notes,
disarms the time base and forgets the kept jobs and reports. A hand-off in
progress is abandoned, and ``mgn_trk``, which shares the reset, forgets it
too. The RAM
contents are not cleared and nothing reads them before a reseed writes
them. No register access is accepted while the unit is in reset.

Registers and interrupts
------------------------

The register window is specified in the interface document (loop-assist
registers).

``lpa_irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is
set. The status bits are sticky and cleared by writing one, and a new event
in the cycle of the clearing write wins.
