BOC signals and memory codes
============================

The block receives binary offset carrier signals on either stream: sine- or
cosine-phased BOC(m, n) such as the BOC(1,1) parts of Galileo E1 B/C, GPS
L1C and BeiDou B1C. MBOC components are received through their BOC(1,1)
part with a BOC(1,1) replica, which costs 0.41 dB on E1's CBOC(6,1,1/11),
0.56 dB on the B1C pilot's QMBOC(6,1,4/33) and 1.12 dB on the L1C pilot's
TMBOC(6,1,4/33), whose BOC(6,1) chips have no correlation with BOC(1,1)
(``make stats-mboc`` measures 0.36, 0.54 and 1.12 dB on the model). None of these codes comes from a shift
register, and their pilots carry secondary codes longer than the 20-bit
overlay register, so the code generators also read a code memory that
firmware loads. No code is built in.

This document fixes the rules that every generator follows, in acquisition
and in tracking. The unit documents (:doc:`cgen`, :doc:`wipe`,
:doc:`trk`, :doc:`lpa`) describe how each unit implements them, and the
registers are in :doc:`interface`.

Memory codes
------------

``GEN_MODE`` 3 selects a memory code. The generator words then mean:

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Word
     - Field
     - Meaning in mode 3
   * - ``GEN_LEN`` [19:0]
     - ``GEN_LEN``
     - Code length in chips minus one, as in every mode
   * - ``G1_TAPS`` [12:0]
     - ``MEM_BASE``
     - Code memory word that holds chips 0 to 31
   * - ``G2_TAPS`` [12:0]
     - ``OVL_BASE``
     - Code memory word that holds overlay bits 0 to 31
   * - ``G1_RESET`` [11:0]
     - ``OVL_MLEN``
     - Memory overlay length in bits, 1 to 2,048
   * - ``G1_INIT``, ``G2_INIT``
     -
     - Not used
   * - ``GEN_CTRL`` [22]
     - ``OVL_MEM``
     - Take the overlay from memory instead of ``OVERLAY``

Chip i of the code (i = 0 to ``GEN_LEN``) is bit (i mod 32) of word
``MEM_BASE`` + floor(i / 32), where bit 0 is the least significant bit of
the word. A chip of 1 is a code one and maps to −1 in the replica, as for
the shift-register codes. Chip index, wrap, epoch count, bookmark and seek
keep the meaning that :doc:`cgen` gives them for modes 0 and 1, with one
position per chip index.

With ``OVL_EN`` set and ``OVL_MEM`` set, the overlay period p counts
completed code periods modulo ``OVL_MLEN``, and the overlay bit of period p
is bit (p mod 32) of word ``OVL_BASE`` + floor(p / 32). With ``OVL_MEM``
clear, the register overlay (``OVERLAY`` and ``OVL_LEN``, up to 20 bits)
applies in mode 3 as in every other mode. ``OVL_MEM`` is only valid in
mode 3.

For example, an E1-B-like code of 4,092 chips at ``MEM_BASE`` = 0x0100
fills words 0x0100 to 0x017F (128 words, the last one full), and an
L1C-like code of 10,230 chips at 0x0200 fills words 0x0200 to 0x033F with
22 chips in the last word. A 1,800-bit overlay needs 57 words.

The memory holds 262,144 bits, for example 21 codes of 10,230 chips with
their 1,800-bit overlays, or 60 codes of 4,092 chips with their 25-bit
overlays.

Subcarrier
----------

``BOC_K`` (``GEN_CTRL`` [27:24]) is the number of subcarrier half-periods
per chip: 0 for none, 2 for BOC(1,1), 12 for BOC(6,1), 1 to 15 in all.
``BOC_COS`` (``GEN_CTRL`` [28]) selects cosine phasing. Both apply in every
``GEN_MODE``, in the job descriptor and in every tracking channel.

A replica point at sub-chip phase φ, taken to eight bits (φ = 0 to 255 in
units of 1/256 chip), gets the subcarrier sign

* −1 when bit 8 of φ × ``BOC_K`` is 1 (sine phasing), or when bit 8 of
  φ × ``BOC_K`` + 128 is 1 (cosine phasing),
* +1 otherwise, and always when ``BOC_K`` is 0,

that is, −1 when floor(φ·K) is odd for sine or floor(φ·K + 1/2) is odd for
cosine, with φ as a fraction of a chip. The replica value is the chip value
(±1, or 0 for a dropped L2C slot) times the subcarrier sign.

For BOC(1,1) (K = 2), sine phasing gives +1 for φ = 0 to 127 and −1 for 128
to 255. Cosine phasing gives +1 for 0 to 63, −1 for 64 to 191 and +1 for
192 to 255.

In acquisition φ comes from the chip-rate accumulator of the code block.
Point k of a code block holds chip floor(g × ``CHIP_RATE`` / 2^28) past
``CODE_PHASE`` (g as :doc:`interface` defines it for every kind of job),
and its φ is bits [27:20] of (g × ``CHIP_RATE``) mod 2^28. In tracking each
of the five taps takes its own φ: tap t reads the position
floor(((f >> 24) + δ_t) / 256) chip steps from the prompt, and its φ is
((f >> 24) + δ_t) mod 256, so VE, E, P, L and VL each see the subcarrier at
their own delay.

Loss in the decimation filters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decimation filters of the front end (:doc:`fe`) pass the centre of the
band and cut its edges, and a BOC(1,1) signal keeps most of its power in
the main lobes near ±1.023 MHz. A replica on the filtered code therefore
sees less C/N0 than the signal has at the ports. The table gives this loss
for a 1.023 Mcps code against 20.46 Msps, computed from the model's filter
taps with an unfiltered replica at the filters' group delay (``make
stats-cn0-symbol``).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Stream rate
     - BPSK
     - BOC(1,1)
   * - 4.092 Msps
     - −0.54 dB
     - −1.92 dB
   * - 2.046 Msps
     - −1.40 dB
     - −6.64 dB

BOC(1,1) channels should therefore run at 4.092 or 20.46 Msps. A code much
slower than the stream rate loses nothing in the filters, and the 4-bit
port quantization and the front end's rounding cost it about 0.1 dB on the
model (same target). The C/N0 at the correlators, which the loop assist's
accuracy refers to (:doc:`lpa`, C/N0), is the C/N0 of the signal less
these losses.

Checks
------

The push check refuses, in this order after the existing checks of the
refusal table:

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Refused when
   * - 21
     - ``MEM_RATE``
     - ``GEN_MODE`` 3 with ``CHIP_RATE`` above 2^28 (more than one chip
       step per point)
   * - 22
     - ``MEM_RANGE``
     - ``GEN_MODE`` 3 with ``MEM_BASE`` + floor(``GEN_LEN`` / 32) above
       8,191
   * - 23
     - ``MEM_OVL``
     - ``OVL_MEM`` set with ``GEN_MODE`` other than 3, or with
       ``OVL_MLEN`` 0 or above 2,048, or with ``OVL_BASE`` +
       floor((``OVL_MLEN`` − 1) / 32) above 8,191
   * - 24
     - ``BOC_RATE``
     - ``BOC_K`` × ``CHIP_RATE`` above 2^27 + 2^16 (fewer than about
       1.999 points per subcarrier half-period)

``GEN_MODE`` 3 is no longer a ``GEN`` refusal. A channel start or hand-off
applies the same memory rules to the channel's registers (``MEM_RANGE``
and ``MEM_OVL``) and refuses a BOC channel whose ``BOC_K`` × ``CODE_FREQ``
is above 2^31 + 2^20, each with its own reason in the channel's ``REFUSE``
register.

Both rate limits sit 2^-11 above two points or samples per subcarrier
half-period. BOC(1,1) at 4.092 Msps runs at exactly two, so a limit of two
would refuse every job or channel whose code rate carries a positive code
Doppler, and every hand-off of a signal with a positive Doppler. The
margin admits code Doppler up to about 500 chips/s at 1.023 Mcps, far
beyond that of any receiver's dynamics, and the subcarrier at 1.999 samples
per half-period is sampled as well as at two. The rate rule of memory codes
needs no check at a start, because ``CODE_FREQ`` is below one chip step per
sample by its width.

Code memory access
------------------

The memory is one single-port 8192x32 macro in ``mgn_cgen``. Its readers
are the acquisition generator, the eight lane slices of ``mgn_trk`` and
the APB port. One round-robin arbiter grants one access a cycle. The read
data is registered after the macro, so it reaches the requester two cycles
after the grant.

Each memory-mode generator holds three words of its code, the current word
and the next two in code order through the wrap. When the generator enters
a new word it asks for the word two ahead, which is needed only after the
rest of the current word and the whole next word have been stepped, at
least 33 chip steps (32 + 1 for a code of length 32q + 1). At one chip
step per point that is 33 cycles in acquisition, and at one step per sample
with three cycles per sample it is 99 cycles in tracking. The memory
overlay needs one word per 32 code periods. The generator holds three
overlay words in the same way, and raises an overlay read only while none
of its code reads is out, so one generator never has more than two reads
waiting (:doc:`cgen`).

A lane slice serves its three channels and its seek engine through one
queue. Channel reads are served in arrival order (the lowest slot first in
one cycle), and a seek's fetches go only when no channel read waits. A lane
presents one request at a time, so it is granted at least once every ten
cycles while it has work.

Firmware loads words through ``MEM_ADDR`` and ``MEM_DATA`` in the code
generator window. A write into words that a running job or channel uses
gives that generator undefined chips and nothing else: no other generator,
register or state changes.

The worst waits, from the cycle a read is raised (entering the lane queue,
for a lane) to the cycle its data reaches the requester, are:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Requester
     - Bound
     - Reason
   * - Acquisition code or overlay word
     - 24 cycles
     - Up to nine other grants, then the data two cycles later, behind at
       most one other read of its own
   * - Lane, channel read
     - 72 cycles
     - Up to six reads ahead in the lane queue (the other channels' code
       and overlay words and a seek fetch already presented), ten cycles
       each, then two cycles for the data
   * - Lane, seek fetch
     - 72 cycles each
     - As a channel read, with the channel reads that arrive meanwhile
   * - APB access
     - 11 cycles
     - Up to nine other grants, then two cycles, inside the register
       bus's 16-cycle answer bound

``MEM_WAIT`` shows the longest wait seen per requester class since it was
last cleared, and a bound checker asserts each bound in simulation.

Side-peak monitor and code jump
-------------------------------

A BOC channel tracks with VE and VL set one subcarrier half-period out
(``SPACING.V`` = 256 / ``BOC_K``, half a chip for BOC(1,1)). The loop
assist sums \|VE\|², \|VL\|² and \|P\|² over a firmware-set number of
dumps, and at the end of each window compares each side sum with the prompt
sum and a margin. When a side sum wins it asks ``mgn_trk`` for a jump of
one half-period toward that side, raises an event and records it. Under
firmware override it only raises the event. ``mgn_trk`` owns the jump: it
slews the code phase by one half-period at sample boundaries, counting the
steps itself, never changes ``CODE_FREQ``, and flags the dump in which the
jump happens. :doc:`lpa` gives the monitor's arithmetic.

A jump moves the code phase by the half-period J = round(2^32 / ``BOC_K``)
in units of 2^-32 chip steps (2^31 for BOC(1,1)), with J = 2^32 for a
channel whose ``BOC_K`` is 0. It begins at the first sample that the
channel takes four or more cycles after the request is taken, and
``JUMP_TICK`` shows the low 32 bits of that sample's tick. With R the part
of J not yet slewed, sample n of the jump adds

* F_k(n) + s(n) to the code fraction for a jump toward VE, with s(n) =
  min(R, 2^27, 2^32 − F_k(n)), which keeps the step below two chip
  steps,
* F_k(n) − s(n) for a jump toward VL, with s(n) = min(R, 2^27, F_k(n)),

and R drops by s(n). The jump ends with the sample that brings R to 0. A
BOC(1,1) jump toward VE therefore takes 16 samples. The prompt position
still moves at most one chip step per sample, and the epoch count, the
overlay period and the taps follow the position as always. ``CODE_FREQ``
is never changed. Every dump that holds a slewed sample carries the
``JUMP`` flag.

A request is refused (``REFUSE`` reason ``JUMP``) when the channel is not
in ``RUN`` or a jump is under way. A stop, start or hand-off cancels a
jump that has not begun. A generation change during a jump lets it
finish.

Monitor settings
~~~~~~~~~~~~~~~~

For BOC(1,1) tracking with 4 ms dumps we recommend ``WINDOW`` 100 and
``MARGIN`` 64, a window of 400 ms and a side sum above 1.25 times the
prompt sum. We measured the monitor on the bit-accurate model, with the
channel held on the signal open loop (exact code and carrier words, so no
loop jitter) at 4.092 Msps and an E1-like 4,092-chip code, 600 s of signal
per C/N0 in four seeds. A false jump is a window on the main peak that a
side wins (``make stats-spm``). Detection is the share of windows that
the main peak's side wins with the channel held half a chip off, on a side
peak, 60 s per C/N0 in two seeds (``make stats-spm-side``).

.. list-table::
   :header-rows: 1
   :widths: 12 12 19 19 19 19

   * - ``WINDOW``
     - ``MARGIN``
     - False jumps, 20 dB-Hz
     - False jumps, 25 dB-Hz
     - Detection, 20 dB-Hz
     - Detection, 25 dB-Hz
   * - 25
     - 64
     - 268 of 5,996
     - 2 of 5,996
     - 0.53
     - 0.94
   * - 50
     - 64
     - 16 of 2,996
     - 0 of 2,996
     - 0.55
     - 0.98
   * - 50
     - 128
     - 0 of 2,996
     - 0 of 2,996
     - 0.15
     - 0.85
   * - 100
     - 32
     - 2 of 1,496
     - 0 of 1,496
     - 0.89
     - 1.00
   * - 100
     - 64
     - 0 of 1,496
     - 0 of 1,496
     - 0.57
     - 0.99

With the recommended setting no window of the 1,496 at either C/N0 made a
false jump, so the rate is below 0.2 % of windows (three in 1,496, the 95 %
bound), that is below one jump in 200 s. A side peak is left within one
window at 25 dB-Hz and, on average, within two at 20 dB-Hz. ``MARGIN`` 32
finds the side peak faster at 20 dB-Hz but made two false jumps there. A
wrong jump costs half a chip (146 m) and a window to come back, while a
missed window only delays the correction by 400 ms, so we take the larger
margin. Shorter windows need a larger margin, and at 128 and above the
monitor no longer finds a side peak reliably at 20 dB-Hz, because the
side sum there reads only about 1.3 times the prompt sum.

Symbol-length dumps
-------------------

A code whose period is one data symbol (E1-B at 4 ms, L1C data at 10 ms)
dumps on its code-period boundaries, which are its symbol edges, with no
bit-sync search. Firmware sets ``EPOCH_STEPS`` to 0 (one epoch per code
period), ``DUMP_MS`` to the number of code periods per dump and
``CTRL.EPOCH_MS`` to the code period in ms. The C/N0 term, the loops and
the bit-sync logic then use the true dump length ``DUMP_MS`` ×
``EPOCH_MS`` in ms. A dump stays within 20 ms, so ``EPOCH_MS`` above 20
acts as 20, and a dump closes after at most floor(20 / ``EPOCH_MS``)
epochs whatever ``DUMP_MS`` holds.

For example, an E1-B channel is set up with ``EPOCH_STEPS`` 0,
``CTRL.EPOCH_MS`` 4 and ``DUMP_MS`` 1, so it dumps every 4 ms on each
symbol, and an L1C data channel with ``EPOCH_STEPS`` 0, ``CTRL.EPOCH_MS`` 10
and ``DUMP_MS`` 1 dumps every 10 ms. A pilot with its overlay wiped
(``PILOT_WIPE``) may take several code periods per dump, such as
``EPOCH_MS`` 4 and ``DUMP_MS`` 5 for 20 ms on E1-C. Firmware scales the loop
coefficients for the dump length as for any other, and sets no bit sync:
:doc:`lpa` sets the channel's ``BITSYNC`` from its first aligned dump.

Hand-off in the acceptance case
-------------------------------

The BOC acceptance case ends with a hand-off at 40 dB-Hz per component: the
search's strongest report starts a tracking channel, which must lock on the
main peak. ``make acceptance-boc-handoff`` runs this step on the
bit-accurate model for 20 seeds. Each seed draws the acceptance case's
E1-like signal at 40 dB-Hz, plays it through the model of the front end as
2-bit port samples at 20.46 Msps, captures 262,144 samples of the 4.092 Msps
stream one-shot and runs the 18 half-code jobs with 4 passes. The
strongest report is handed off, the channel tracks for 400 ms, and the
state at the end is judged against the generator's signal, taken 6 ticks
behind the sample as the decimation filter delays it.

Channel set-up
~~~~~~~~~~~~~~

The channel tracks the pilot, because the report gives the pilot code's
phase and the pilot's only sign changes are the overlay's, which fall on
code-period edges. The data component with symbol-length dumps would need
4 ms dumps from the start, and their FLL range of ±62.5 Hz is exactly the
error that a 125 Hz bin leaves, so a signal near a bin edge could be pulled
the wrong way. The overlay is not wiped, because the search does not give
its phase, so the Costas loop and the folded FLL see its bits as data.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Setting
     - Value
     - Reason
   * - Code
     - ``GEN_MODE`` 3, ``BOC_K`` 2, no overlay
     - The pilot code from the search's code memory
   * - ``EPOCH_STEPS``, ``DUMP_MS``
     - 1,023 and 1
     - 1 ms dumps keep the FLL range at ±250 Hz. A code period is four
       epochs, so no dump holds an overlay edge.
   * - ``SPACING``
     - ``EL`` 32, ``V`` 128
     - Early and late an eighth of a chip out, VE and VL on the side peaks
   * - PLL
     - 15 Hz: ``CK1`` 21,002, ``CK2`` 420, ``CG`` 9
     - As in acceptance case 6, at 4.092 Msps
   * - FLL
     - 10 Hz: ``CKF`` 20,992, cleared at ``PLOCK``
     - Pulls in the bin's error. At 1 ms and 40 dB-Hz its noise alone
       slips the Costas loop by half a cycle now and then, so firmware
       clears ``CKF`` once the channel is locked.
   * - DLL
     - 5 Hz, first order: ``DK1`` 17,493, ``DG`` 7
     - Gain for the BOC(1,1) main peak, whose slope is three times that of
       BPSK, so the normalized discriminator reads 3τ / (1 − 3d) at an
       offset d of an eighth of a chip
   * - ``PL_CFG``, ``LOCK_CFG``
     - ``PL_ON`` 0x1000, ``PL_OFF`` 0x1800, ``PL_SHIFT`` 4
     - A 1 ms prompt at 40 dB-Hz carries about 0.26 rad of phase noise, so
       a locked channel's lock average sits near 2,500 and the reset
       ``PL_ON`` of 2,048 is crossed at random. Noise alone reads 8,192.
   * - ``SPM_CFG``
     - ``ON``, ``WINDOW`` 100, ``MARGIN`` 64
     - The recommended setting. With 1 ms dumps a window is 100 ms.

The strongest report is handed off as it stands. For a segmented job the
hand-off takes the peak's code point as ``WIN_START`` plus the window
index (:doc:`lpa`, Command), so a peak in a second-half window (``WIN_START``
8,192) starts at its true phase. The rate check's margin (Checks above)
lets a channel start from every bin, although its code rate is above
1.023 Mchip/s for every bin above 0 Hz (the +125 Hz bin, for example, hands
off ``CODE_FREQ`` 0x40000056). The study keeps the earlier workaround as an
option (``--recentre``), which searches a second-half peak again in its bin
with one job of ``WIN_START`` 0 whose ``START_TICK`` is moved by
round((point − 4,096) × 16,368 / 16,384) samples (modulo 16,368), and hands
that report off instead.

The loaded phase can still be up to a quarter chip late. In some bins the
job's ``REF_TICK`` lies one sample past the period start whose code phase
the cells hold, and the hand-off carries the point forward from there.
Together with the rounding of the peak to a point (a quarter chip), a start
can be about a third of a chip late, which the DLL and the monitor then
remove.

Judging the code phase needs a tolerance of more than an eighth of a chip.
At exactly four samples per chip every tap crosses a chip or subcarrier
edge at the same sample, so the correlators see the code phase in steps of
an eighth of a chip, and the DLL settles anywhere within a step of the true
phase. A seed passes when the right cell and bin are found above the
search's threshold, the hand-off is taken, ``PLOCK`` is set at the end, the
mean of the last 100 carrier words is within 5 Hz of the signal and the
code phase is within 0.15 chip of the main peak, against 0.5 chip to a side
peak. The threshold is set as in the acceptance case, from 100 noise-only
searches of 4 passes.

The channel tracks for 400 ms. From 62.5 Hz off, the loop document's
estimate puts ``PLOCK`` about 180 ms after the start, and a measurement
agrees with it up to 270 ms. The 100 dumps over which the carrier is
judged, and a whole monitor window, then still fall after the lock.

Results
~~~~~~~

``make acceptance-boc-handoff`` passes in 20 of 20 seeds. The search found
the right cell and bin in every seed, with PSNRs from 13.61 to 17.98 dB
against a threshold of 9.77 dB (the strongest of the 100 noise-only
searches read 9.79 dB). Ten of the strongest reports were in a
second-half window and were handed off as they stand, and no hand-off was
refused, the signals running from −414 to +456 Hz.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - 20 seeds
   * - Code phase at the start
     - −0.345 to +0.089 chip from the signal
   * - Carrier at the start
     - −68.1 to +58.1 Hz from the signal
   * - ``PLOCK`` set
     - 71 to 249 ms after the start, never lost
   * - Monitor jumps
     - One, toward VE in the first window of the seed that started
       0.345 chip late, which then locked on the main peak
   * - Code phase after 400 ms
     - −0.112 to +0.098 chip from the signal
   * - Mean carrier over the last 100 dumps
     - −0.22 to +0.25 Hz from the signal
   * - C/N0 estimate at the end
     - 36.1 to 39.7 dB-Hz

The run took 562 s on one process. Before the hand-off took a segmented
job's ``WIN_START`` and before the rate check's margin, the same study
passed 9 of 20 seeds. Every hand-off from +67 Hz up was refused, and the
second-half peaks needed the re-centring job.
``make acceptance-boc-handoff-rtl`` runs the same chain for one seed
through the top (see the verification document, BOC acceptance case).
