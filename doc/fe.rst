Front end
=========

``mgn_fe`` takes the two 4-bit I/Q sample streams on ``clk_fe``, moves them
into the core clock domain through one asynchronous FIFO and turns each
stream into 8-bit complex samples at 20.46, 4.092 or 2.046 Msps. Every
sample leaves with its tick, the 48-bit count of 20.46 MHz sample periods
shared by both streams, and with a gap flag that marks the first sample
after a break in the input. The register window is at ``0x1000`` and its
table is in the interface document (Front end registers).

Each stream runs the same chain, in this order:

#. mode decode to one odd-level scale,
#. DC removal,
#. IF mixer with a 32-bit NCO,
#. CIC decimation by 5 (4.092 and 2.046 Msps),
#. half-band decimation by 2 (2.046 Msps),
#. rounding and saturation to 8 bits,
#. four adaptive complex notches, which ``mgn_icm`` seeds and engages.

The level histograms tap the decoded input before DC removal, and
``mgn_icm`` observes the notch input.

Clock crossing and the tick
---------------------------

On every rising edge of ``clk_fe`` the capture logic registers both
streams' ``i``, ``q``, ``mode`` and ``valid`` and writes them as one entry
into ``mgn_fifo_async`` (depth 8). An entry is written in every cycle,
including cycles where neither stream is valid, because the entry count is
the time base. The core side takes an entry in every cycle one is
available, so ``rd_ready`` is always high.

The tick is counted on the core side. The first entry taken after the core
reset has tick 0, and each later entry has the tick of the entry before it
plus one plus the drop count that it carries (see below). ``fe_tick`` shows
the tick of the newest entry taken and is zero during the core reset.

While the front end is in reset no entry is written, so the tick stands
still. The core reset clears both sides of the FIFO at once. The front-end
reset clears only the write side at once and reaches the core side through
a synchronizer on ``clk_core`` (see Library cells), so the read side stops
two to four core cycles later, on a core clock edge. Entries read before
it stops are ordinary entries. The tick and its modulo-10 counter, which
only the core reset clears, therefore go on from the last entry taken. The
first entry after either reset starts from an empty FIFO and carries a
*fresh* flag, which counts as a gap for both streams.

The FIFO needs its write side held in reset for six core periods after a
front-end reset. The two reset synchronizers in series on ``clk_fe`` hold
it for at least three ``clk_fe`` periods, which is enough whenever
``clk_core`` runs at least twice as fast as ``clk_fe``.

Overflow
~~~~~~~~

The core clock is three times the sample clock, so the FIFO never holds
more than three or four entries in normal operation. It can only fill when
``clk_core`` stops or runs slower than ``clk_fe`` while the front end keeps
sampling, for example while the core PLL relocks without the core being
held in reset. In that case the capture logic drops each entry that finds
the FIFO full and counts it in a 48-bit drop counter, together with the
count modulo 10. The next entry that goes into the FIFO carries both
counts, and the counters restart from zero. The tick of that entry
therefore advances by exactly the number of lost sample periods. Entries
are not counted as dropped while the write side is held in reset.

The core side keeps the tick modulo 10 in a separate 4-bit counter, which
the decimators use. It is advanced with the modulo-10 drop count, and when
the 48-bit tick wraps it is corrected by 4 (2^48 is 6 modulo 10), so it
always equals the tick modulo 10. The decimated streams therefore keep
their tick phases across the wrap, with one longer step there, and every
unit orders ticks modulo 2^48 (interface document, Tick order).

Stream processing
-----------------

Each stream has its own settings (``CTRL``, ``IF_FREQ``, ``DC_CTRL``,
``HIST_WIN``). A sample is *processed* when its entry has the stream's
``valid`` high, the stream is enabled and ``RATE`` is not 3. All arithmetic
below is on integers. ``floor`` rounds toward minus infinity, which is an
arithmetic right shift in the RTL, and ``sat8`` clips to -128..127.

In the RTL, ``mgn_fe_stream`` holds the decode, the DC removal, the mixer
(pipeline stages 1 to 4), the rate select and the output register. The CIC
and half-band decimators (stages 5 to 10) are in ``mgn_fe_decim``, which
the stream instantiates once and feeds from stage 4.

Mode decode
~~~~~~~~~~~

With ``b`` = ``mode`` + 1 significant bits, the sample code ``v`` is bits
``[b-1:0]`` of the port value read as a ``b``-bit two's complement number.
Higher bits are ignored. The decoded level is

    L = (2v + 1) × 2^(4−b)

so every mode lands on one scale from -15 to +15. For example, a 1-bit
sample gives ±8, and a 2-bit sample gives ±4 or ±12. The mode of each entry
applies to that entry's sample alone.

DC removal
~~~~~~~~~~

Each of I and Q has a 22-bit signed accumulator ``A`` holding the DC
estimate in units of 2^-16 level. With ``k`` = ``DC_CTRL.SHIFT``, a
processed sample gives

    y = 16 L − floor(A / 4096)

and then updates ``A ← A + floor((65536 L − A) / 2^k)``. With ``k`` = 0
the removal is off, ``y`` = 16 L and ``A`` is not updated. ``y`` has four
fractional bits and lies in -480..480. The accumulators are cleared by the
core reset and by every write to ``DC_CTRL``. They carry on across gaps.
The loop's time constant is about 2^k samples.

NCO and mixer
~~~~~~~~~~~~~

The NCO phase ``θ`` is 32 bits. For processed sample number ``n`` of a run
(a run starts at each restart, see Gaps and restarts), ``θ_n = n × F``
modulo 2^32, with ``F`` = ``IF_FREQ`` in cycles per 20.46 MHz sample times
2^32. The table index is ``p = θ_n >> 23`` (9 bits), and the tables hold

    C[p] = round(127 cos(2π (p + 0.5) / 512))
    S[p] = round(127 sin(2π (p + 0.5) / 512))

rounded half away from zero. The half-step offset makes the four quadrants
exact mirror images, so the RTL keeps only a 128-entry quarter table
(``rtl/fe/mgn_fe_sine_rom.v``, generated by ``rtl/fe/gen_fe_sine_rom.py``).
The mixer rotates by ``−θ``:

    P_I = y_I C[p] + y_Q S[p]
    P_Q = y_Q C[p] − y_I S[p]
    M = floor((P + 64) / 128)

``M`` fits in 11 bits signed. At 20.46 Msps the output is
``sat8(floor((M + 2) / 4))``, one sample per processed input sample.

CIC decimator
~~~~~~~~~~~~~

At 4.092 and 2.046 Msps the mixer output goes through a third-order CIC
filter (decimation 5, differential delay 1). It is computed exactly as

    Q_t = Σ g[j] M_(t−j),  j = 0 .. 12
    g = 1, 3, 6, 10, 15, 18, 19, 18, 15, 10, 6, 3, 1

where ``M`` of samples before the start of the run are zero. A CIC output
is formed only for a processed sample whose tick is 4 modulo 5, and it
carries that sample's tick. ``Q`` fits in 18 bits signed. At 4.092 Msps the
output is ``sat8(floor((Q + 64) / 128))``.

Half-band decimator
~~~~~~~~~~~~~~~~~~~

At 2.046 Msps the CIC outputs go through an 11-tap half-band filter

    H_m = Σ h[k] Q_(m−k),  k = 0 .. 10
    h = 3, 0, −25, 0, 150, 256, 150, 0, −25, 0, 3

where ``Q_m`` is the newest CIC output and CIC outputs from before the start
of the run are zero. A half-band output is formed only when the newest CIC
output has a tick of 9 modulo 10, and it carries that tick. The output is
``sat8(floor((H + 32768) / 65536))``. The half-band response is flat to
0.2 dB up to 0.5 MHz and 3.5 dB down at 0.9 MHz.

Consequently, a stream at 4.092 Msps has samples only on ticks that are 4
modulo 5, and a stream at 2.046 Msps only on ticks that are 9 modulo 10.
Every stream has a sample on each tick that is 9 modulo 10 unless a gap
falls within the filter span.

Both filters are symmetric, so a decimated sample is centred on an earlier
input than the tick it carries. At 4.092 Msps a sample with tick t holds the
signal of tick t − 6 (the CIC centre tap), and at 2.046 Msps that of tick
t − 31 (six ticks for the CIC and five CIC outputs for the half-band). A
code phase read from a job's cells at these rates is therefore the phase of
the signal 6 or 31 ticks (1.2 or 1.5 samples) before the tick of the
sample. A tracking channel on the same stream at the same rate sees the
same delay, so a hand-off needs no correction. The delay matters only where
a phase is compared with the signal itself, as the acceptance tests do.

Output
~~~~~~

The rounded 8-bit sample of the rate select is the notch input. It leaves
on the tap (``fe_X_tap_valid``, ``_i``, ``_q``, ``_tick``, ``_gap``,
``_flush``) for ``mgn_icm`` and goes through the four notches to the
stream output, a
no-back-pressure stream on ``clk_core`` (``fe_X_out_valid``, ``_i``,
``_q``, ``_tick``, ``_gap``). The tick and the gap flag pass through the
notches unchanged, so a sample carries the same gap flag at the tap and at
the output. The flush flag exists only at the tap (see Gaps and restarts). The tap also shows the samples that a settings write drops
before the output (see Gaps and restarts). ``fe_X_rate`` and ``fe_X_band`` show the stream's
current ``CTRL.RATE`` and ``CTRL.BAND``. ``BAND`` is only a label that the
acquisition jobs check, and it does not change the processing.

Notches
~~~~~~~

Each stream has four notches in cascade, notch 0 first. A notch is a
first-order complex notch, (1 − e^(jω) z^-1) / (1 − r e^(jω) z^-1) with
r = 1 − 2^-k, built in a frame that rotates with the notch frequency. It
mixes the sample down by its own NCO, removes the DC of the mixed signal
with a one-pole high-pass filter and mixes the result back up. Because the
filter recursion is a plain addition and the frequency lives only in the
NCO, a notch can take a sample in every cycle and can retune without
disturbing its filter.

The chain works on 16-bit parts. For a tap sample s, the input of notch 0
is u = 64 s, the output of notch t is the input of notch t + 1, and the
stream output is ``sat8(floor((u + 32) / 64))`` of the output of notch 3.
A notch that is not engaged passes u unchanged, so with every notch
disengaged the output equals the tap exactly.

Each notch keeps a 32-bit frequency ω and phase φ (cycles per sample and
cycles, times 2^32), a complex 25-bit accumulator v and a queue of
adaptation signs. ``mgn_icm`` supplies, per stream, the shift
k = ``NOTCH_CFG.SHIFT`` (1 to 8), the step exponent ``STEP``, the freeze
bit, and per notch the engage level and the seed. For each sample with
input u the notch computes, with rnd15(x) = sat16(floor((x + 2^14) / 2^15)):

#. p = φ >> 22 (10 bits), C = C10[p] and S = S10[p], where
   C10[p] = round(32767 cos(2π (p + 0.5) / 1024)) and
   S10[p] = round(32767 sin(2π (p + 0.5) / 1024)), halves away from zero
   (``rtl/fe/mgn_fe_notch_rom.v``, a quarter table generated by
   ``rtl/fe/gen_fe_notch_rom.py``);
#. mix down: w_I = rnd15(u_I C + u_Q S), w_Q = rnd15(u_Q C − u_I S);
#. high-pass: l = v >> k (arithmetic, each part), e = w − l exactly,
   d = sat16(e), then v ← v + e;
#. mix up: y_I = rnd15(d_I C − d_Q S), y_Q = rnd15(d_Q C + d_I S);
#. adaptation term: g = d_Q × sat16(l_I) − d_I × sat16(l_Q);
#. output y when engaged, u otherwise;
#. φ ← φ + ω, then ω ← ω + Δ (both modulo 2^32).

The sign of g tells on which side of ω the remaining tone lies, so the
frequency follows the tone by sign-sign steps. Δ for sample n is
+2^``STEP`` when g of sample n − 8 is positive, −2^``STEP`` when it is
negative, and 0 when it is zero, when the stream is frozen, or when
n < 8. Here n counts the samples since the notch last *started*, and the
delay of 8 samples lets the sign come out of the pipeline even when
samples arrive in consecutive cycles. The frequency therefore moves by
2^``STEP`` × 2^-32 cycles per sample and sample (for example about 2 Hz at
2.046 Msps with ``STEP`` = 12) and then dithers around the tone by one
step.

A notch *starts* on the first sample that reaches it after any of these:
a seed (ω takes the seed frequency and φ is cleared), the change from not
engaged to engaged, and a gap-flagged sample. A start clears v and restarts
the count n, and it applies to that sample. While a notch is not engaged, v
stays zero and φ and ω hold their values. The current ω of every notch
goes back to ``mgn_icm`` as ``fe_notch_freq``. The core reset clears ω, φ,
v and the queue of every notch and disengages it. The front-end reset alone
reaches the notches only as the gap flag of the first sample after it,
which starts every engaged notch.

A notch change never raises a gap. When a notch engages, v is zero, so its
first output is the input up to rounding, and the tone then decays by the
factor 1 − 2^-k per sample (to 1/e in about 2^k samples). A seed while
engaged restarts the filter the same way. When a notch disengages, the
tone that it removed is back in the output from the next sample on. The
−3 dB width of the notch is about 2^-k / π cycles per sample, for example
10 kHz at 2.046 Msps with k = 6.

Gaps and restarts
-----------------

A stream *restarts* on any of these:

* the core reset,
* an entry with the fresh flag (the first entry after a front-end or core
  reset) or with a nonzero drop count (an overflow),
* an entry with the stream's ``valid`` low (a missing sample),
* a register write to the stream's ``CTRL`` or ``IF_FREQ``, whether or not
  the value changes,
* any entry while the stream is disabled or ``RATE`` is 3.

A restart takes effect before the next processed sample. That sample starts
a new run: the NCO phase is zero, and the CIC and half-band hold only
zeros. The first output sample after a restart carries the gap flag, which
also sets the stream's ``GAP`` status bit, pulses ``fe_evt_gap_a`` or
``fe_evt_gap_b`` in the same cycle and increments ``GAP_COUNT``. A register
write also discards the samples that are still inside the stream's
pipeline, so no output produced with the old settings appears after the
write has been acknowledged. Samples that have already passed the tap are
still processed by the notches, so the notch state takes every tap sample,
but they are dropped at the stream output. The DC accumulators and the histograms are not
affected by restarts.

For example, at 4.092 Msps a run that starts with tick 12 gives its first
output at tick 14 with the gap flag, built from the samples of ticks 12 to
14 only, and the next output at tick 19.

The flush flag
~~~~~~~~~~~~~~

Most restarts leave the signal as it was, and only some of them change
what the stream carries. The tap therefore has a second flag beside the
gap flag, ``fe_X_tap_flush``, which tells ``mgn_icm`` that the tones it
found on the stream no longer apply. It is set together with the gap flag
on the first tap sample after a restart whose causes include any of these:

* the core reset,
* an entry with the fresh flag (the first entry after a front-end reset),
* a ``CTRL`` write whose ``RATE`` or ``BAND`` field differs from the value
  held before the write,
* an ``IF_FREQ`` write that changes the value.

A ``CTRL`` write that leaves ``RATE`` and ``BAND`` alone (for example one
that only toggles ``ENABLE``), an ``IF_FREQ`` write of the value already
held, a missing sample, an overflow and entries while the stream is
disabled or at ``RATE`` 3 give the gap flag without the flush flag.
In every other respect the two kinds of restart behave alike, and a
register write discards the pipeline samples whether it flushes or not.

Causes accumulate until the next tap sample, so when several restarts come
before it, its flush flag is the OR over all of them. For example, an
``IF_FREQ`` write with a new value followed two cycles later by a ``CTRL``
write of the same value gives one gap-flagged tap sample with the flush
flag, even if the second write discarded the first sample of the new run.
At 4.092 and 2.046 Msps a flush cause stays pending in the decimators
as the gap flag does, until the next decimated sample. The flush
flag is never set without the gap flag, and the stream output, the
``GAP`` status and ``GAP_COUNT`` do not show it.

Level histograms
----------------

For each stream, the decoded codes of I and Q are counted in 16 bins each.
Bin ``v + 8`` counts code ``v`` (-8 to 7), so a 1-bit stream fills bins 7
and 8 only. Every entry with the stream's ``valid`` high counts, enabled or
not, while ``HIST_WIN`` is nonzero.

A window is ``HIST_WIN`` samples. When its last sample has been counted,
the 32 counts are copied to the read-out registers ``HIST_I0`` to
``HIST_Q15``, the stream's ``HIST`` status bit is set, ``fe_evt_hist``
pulses and the next window starts from zero. While ``HIST`` is set, the
read-out registers hold, and windows that complete in that time are
discarded. Firmware reads the bins and then writes 1 to ``HIST`` to accept
the next window, so every read-out belongs to one complete window. A write
to ``HIST_WIN`` restarts the window in progress. The new window starts
with the sample that arrives in the acknowledge cycle, if there is one, so
the write loses no sample. A window of 1 written in that cycle is
complete with that sample.

Events and status
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Pulse on ``clk_core``
     - Status bit set
   * - Gap on stream A or B
     - ``fe_evt_gap_a``, ``fe_evt_gap_b`` with the gap-flagged output sample
     - ``GAP_A``, ``GAP_B``
   * - FIFO overflow
     - ``fe_evt_ovf`` when the entry with the drop count is taken
     - ``OVF``
   * - Histogram window copied
     - ``fe_evt_hist`` (both streams share it)
     - ``HIST_A``, ``HIST_B``

A status bit that is set by hardware in the same cycle as a write of 1 to
it stays set.

Timing
------

The register bus answers every request in the cycle after ``ctl_rb_req``.
Settings written by a request apply to entries taken from the cycle of its
acknowledge on. The acknowledge cycle can still show one output sample made
with the old settings, and none appears after it. Counted from the core-side
entry register, a tap sample appears 5 cycles later at 20.46 Msps, 7 cycles
later at 4.092 Msps and 11 cycles later at 2.046 Msps, and the output 29
cycles after the tap (7 cycles per notch and the output register), whether
the notches are engaged or not. Before that, a sample
spends two ``clk_fe`` cycles in the port register and the FIFO, plus the
synchronizer delay of the FIFO.

Verification
------------

The bench in ``dv/tests/fe`` (``make test-fe``, seeds 1 and 2) drives
``mgn_fe`` from cocotb with ``clk_fe`` 10 ps short of three core periods, so
the clock phase drifts through a whole core cycle during a test. Expected
outputs come from ``dv/tests/fe/fe_ref.py``, which follows this page entry
by entry in exact integer arithmetic. Whenever one stream runs at 20.46
Msps, its first output gives the tick of the first sample, and stream B
often carries a counter pattern, so every output can be traced back to the
input cycle it came from. The checker ``dv/checkers/mgn_fe_chk.sv`` is bound
to ``mgn_fe`` and asserts the tick phase and spacing of every output, the
gap events, that a tap gap flag comes only with a tap sample, that every
output sample left the tap 29 cycles earlier with the same tick and gap
flag, that the tap flush flag comes only with the gap flag, that the first
gap-flagged tap sample after a register write that changes ``RATE``,
``BAND`` or ``IF_FREQ`` carries the flush flag, that a pending flush
always has a pending restart, and the one-cycle register response. A
second checker in the same file is bound to ``mgn_fe_tick``. It fails when
the FIFO valid, or the FIFO entry while valid, changes between
``clk_core`` edges while the core reset is released, and asserts that the
entry phase is the tick modulo 10. ``mgn_lib_chk.sv`` covers the FIFO.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rate_a_2m``, ``rate_a_4m``, ``rate_b_2m``, ``rate_b_4m``
     - One stream at 2.046 or 4.092 Msps and the other at 20.46 Msps, all
       four modes mixed sample by sample, random IF and DC shift, a stretch
       of full-scale input that saturates the output. Every output equals
       the model, and no sample is lost in the FIFO.
   * - ``histograms``
     - Windows of 300 and 250 samples with valid-low entries and a disabled
       stream, read-out held until ``HIST`` is written, the next window
       copied after the release, ``fe_evt_hist`` count
   * - ``gap_missing_sample``
     - Single and multi-cycle holes in stream A at 4.092 Msps, outputs and
       gap flags against the model, tap gap flags on the model's gap ticks
       and the flush flag only on the first, ``MISS_COUNT``, ``GAP_COUNT``,
       ``GAP`` status and its clearing write
   * - ``gap_fe_reset``
     - Front-end reset alone mid-stream, the tick continues from the last
       entry, both streams restart with a gap flag at the output and the
       tap, and with the flush flag at the tap, register access right after
       the reset
   * - ``gap_fe_reset_off_core_edge``
     - Six front-end resets alone while entries flow, each asserted 0.7 to
       15.8 ns after a ``clk_core`` edge. Stream B's ticks run on without a
       hole across every reset, no sample is lost within a run, and every
       2.046 Msps sample of stream A is on a tick that is 9 modulo 10.
   * - ``gap_core_reset``
     - Core reset alone mid-stream, ``fe_tick`` zero in reset, register
       access in the first cycle after it, restart from tick 0 with reset
       settings and the flush flag
   * - ``gap_rate_and_if_change``
     - Four IF writes at 20.46 Msps, a rate write to 4.092 Msps and an IF
       write there. Each starts a new run with a gap flag within 20 ticks,
       no old-setting sample appears after the acknowledge cycle, and the
       tap flags exactly the first sample of every run, every one with
       the flush flag.
   * - ``flush_causes``
     - Register writes at 20.46 Msps while samples flow: ``CTRL`` and
       ``IF_FREQ`` writes of the held value, of a new ``IF_FREQ``, ``RATE``
       or ``BAND``, an ``ENABLE`` toggle, and pairs of writes two cycles
       apart in both orders. The tap flush flag of each run against the
       causes of its restart.
   * - ``flush_in_holes``
     - Stream A at 4.092 Msps with holes, register writes inside some holes
       and a second hole shortly after one of them. Outputs, tap gap flags
       and tap flush flags against the model, which ORs the causes up to
       the next decimated sample.
   * - ``overflow_drop_count``
     - ``clk_core`` stopped for 40 sample periods, the tick of every output
       against its input cycle, ``DROP_COUNT`` equal to the lost entries,
       ``OVF`` status, ``OVF_COUNT`` and one ``fe_evt_ovf``, and no flush
       flag on the restart after the overflow
   * - ``registers``
     - Reset values, read-back of every RW field, refused writes to RO
       registers, errors on unmapped offsets, ``TICK_LO``
   * - ``hist_write_keeps_sample``
     - ``HIST_WIN`` written while samples arrive every cycle: every window
       after the write holds exactly ``HIST_WIN`` samples, counted from the
       acknowledge cycle
   * - ``notch_tap_and_bypass``
     - Notches disengaged: the output equals the tap sample by sample.
       One notch seeded on a tone: output against a model of the notch
       steps above, and the tone is removed.
   * - ``notch_freeze_and_disengage``
     - A frozen notch keeps its seed frequency and follows the model, and
       once disengaged the output equals the tap again

A drop count above 2^32 (which only ``DROP_COUNT`` saturates at) was not
simulated. The tick wrap after 2^48 entries is simulated at 20.46 Msps on
both streams by the top-level test ``test_top_tick_wrap``, which deposits
the tick counter (``tick_next_q`` and its phase in ``mgn_fe_tick``) 2 ms
below 2^48. The decimated streams across the wrap were not simulated (see
Known issues in the README).
