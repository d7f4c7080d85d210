Snapshot (mgn_snap)
===================

``mgn_snap`` records one front-end stream into 128 KiB of SRAM as 2-bit I
and 2-bit Q samples and plays windows of it back to two readers. Reader 0
feeds ``mgn_wipe`` and reader 1 is kept for ``mgn_icm``. Capture runs
either circularly, always holding the newest 262,144 samples, or once
(one-shot), stopping when the memory is full. A reader names its window by
a start tick and a length, and it never returns a sample that capture has
not yet written or has already overwritten.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mgn_snap``
     - Unit top: registers, bank arbitration, the four RAM banks, events
   * - ``mgn_snap_capture``
     - Stream select, quantizer, word assembly, session and tick bookkeeping
   * - ``mgn_snap_reader``
     - One replay reader (instantiated twice)

Memory and packing
------------------

The store is four ``mgn_ram_1p`` banks of 8192 words of 32 bits, 32,768
words in all. A word holds eight consecutive samples. Sample lane k
(0 to 7) sits in bits [4k+3:4k], with I in [4k+1:4k] and Q in
[4k+3:4k+2]. Word address w (15 bits) lives in bank w[1:0] at macro
address w[14:2], so consecutive words fall in different banks.

Each 8-bit signed component x becomes two bits:

* bit 1 (sign) is 1 when x < 0,
* bit 0 (magnitude) is 1 when \|x\| >= ``THRESH``, and reads as value 3,
  otherwise it is 0 and reads as value 1.

\|x\| is taken exactly, so x = −128 gives 128. For example, with
``THRESH`` = 16 the samples −20, −3, 0 and 16 become ``11``, ``10``,
``00`` and ``01``. A write to ``THRESH`` applies to samples that arrive
after the write.

Capture
-------

Capture is armed by a register write that sets ``CTRL.ENABLE`` from 0 to
1. At that moment the unit latches ``CTRL.STREAM`` and ``CTRL.MODE``, and
later writes to these two fields wait for the next arming. ``THRESH`` is
not latched.

Capture is organized in *sessions*. A session starts on the first sample
of the selected stream after arming, and it restarts on any later sample
that carries ``fe_X_out_gap`` or whose tick is not the previous sample's
tick plus R. Every session start increments ``TAG``, latches the stream
rate and makes every older word unreadable. A rate or IF change of the
stream always arrives as a gap, so a session never mixes rates.

Within a session the samples are numbered n = 0, 1, 2, ... and ticks
follow one rule. With T0 the tick of sample 0 and R the ticks per sample
at the session rate (1 at 20.46 Msps, 5 at 4.092 Msps, 10 at 2.046 Msps),
sample n has tick T0 + n × R. Sample n goes to word (n >> 3) mod 32,768,
lane n mod 8. Sample 0 is therefore always in lane 0 of word 0.

A word is written in the cycle after its eighth sample arrived, which is
at most once every eight cycles, and the write is never delayed. A partial
word is dropped when the session restarts or capture stops. ``WRAP_TICK``
takes the tick of lane 0 at every write of word 0, so it starts at T0 and
grows by 262,144 × R per lap.

Two ticks describe what the store holds after the newest write:

* ``LAST_TICK``, the tick of lane 7 of the newest written word,
* the oldest held tick, T0 before the first lap and
  ``LAST_TICK`` − 262,143 × R after it.

A sample of the current session is held exactly when its tick lies between
these two, both included. In circular mode capture goes on until
``ENABLE`` is cleared. In one-shot mode it takes no sample after the
262,144th of the session, and the write of that last word (word 32,767)
sets ``EVENTS.FULL`` and pulses ``snap_evt``. The snapshot then stays
frozen, and gaps no longer touch it, until capture is armed again by
writing ``ENABLE`` to 0 and then to 1. Clearing ``ENABLE`` stops capture at once and leaves the
session readable.

Readers
-------

A reader takes a window request (``wipe_rd_req`` with ``wipe_rd_tick`` Ts
and ``wipe_rd_len`` L, or the ``icm_rd_`` signals for reader 1) while
idle and ignores it while busy. The window is the L samples that start
with the first sample of the current session whose tick is at or after Ts.
Every tick comparison of the readers is in tick order (interface document,
Tick order), and tick sums are taken modulo 2^48.
A window of length 0 ends at once with no sample and no error.

Setup
~~~~~

If capture is running but no session has started since it was armed,
the reader waits for the first sample. This holds after a re-arm too: the
previous session is hidden from new windows from the arming write until
the first sample of the new session, so a window requested in between
waits for that sample like any other. If capture is stopped and no session
exists, the window ends with the no-data error. Otherwise the reader takes
T0 and R of the current session. Capture that is stopped again before its
first new sample leaves the previous session current and readable.

A window must not reach back before the session. The reader forms
D = (Ts − T0 + R − 1) mod 2^48. When D is before 0 in tick order (D is
2^47 or more), that is when Ts + R is at or before T0, some sample
position at or after Ts is older than the session, so the window ends with
the gap error. Otherwise the first sample is

    n0 = floor(D / R)

and its tick is (T0 + n0 × R) mod 2^48. A window that starts 2^47 or more
ticks after T0 (a session of over 79 days) is outside the range of the
order and ends with the gap error too. The division is done by a small radix-4
divider by 5 (for R = 10 the dividend is halved first) in 24 cycles. The
first read can therefore be issued 28 cycles after the request, or 5
cycles after it when R = 1.

Window reads
~~~~~~~~~~~~

The reader fetches the words of its window in order. For each word it
checks the tick t of the first sample it needs from that word, in the
cycle of the read and against the values that capture held at the start
of that cycle, in this order:

1. Capture has started a new session since the reader took T0: the
   window ends with the gap error (3).
2. t is before the oldest held tick: the window ends with the lapped error
   (1).
3. t is after ``LAST_TICK``, or no word of the session is written yet:
   if capture is running the reader waits and checks again in the next
   cycle, and if capture has stopped the window ends with the no-data
   error (2).
4. Otherwise the word is read, unless a higher priority user takes its
   bank in this cycle.

Because every check compares 48-bit ticks, replay cannot overtake capture,
even for a window that starts more than a buffer ahead. Such a reader
simply waits until capture reaches its first sample.

At 20.46 Msps a session runs on across the tick wrap (the tick after
2^48 − 1 is 0, the previous tick plus 1 modulo 2^48), and a window may
straddle the wrap or lie past it, like any other. At 4.092 and 2.046 Msps
the front end's step across the wrap is 6 or 16 ticks, so capture starts a
new session at the first sample after it. A window whose first sample
would follow the wrap in the old session's numbering (for example one that
starts within R − 1 ticks below 2^48) has a first tick that the session
never gets: the reader waits for it, and the window ends with the gap
error when the new session starts. A window requested after that is judged
against the new session like any other. Before the tick order, a window
that started within R − 1 ticks below 2^48 ended at once with the lapped
error, because its first tick wrapped to a value below T0.

When a check ends the window with an error, the samples of the words
already read are delivered first. Then ``snap_rdK_err`` pulses for one
cycle with ``snap_rdK_valid`` low, and the reader is idle in the next
cycle. A window whose words were all read before a session restart
completes normally.

Output
~~~~~~

Samples leave at up to one per clock on a valid and ready stream, lane by
lane. ``snap_rdK_i`` and ``snap_rdK_q`` carry the 2-bit codes as stored,
and ``snap_rdK_last`` marks the window's last sample. Each reader keeps up
to two words fetched or in flight, which covers the two-cycle RAM latency,
so a window runs at one sample per clock once its data are in the store.

``wipe_rd_cancel`` (or ``icm_rd_cancel``) drops the window and anything in
flight, and the reader is idle in the next cycle. ``ctl_job_abort`` cancels
reader 0 in the same way. A cancel gives no error pulse.

Bank arbitration
----------------

Capture, reader 0 and reader 1 share each bank's single port, in that
order of priority. A capture write is never delayed. A reader that loses
its bank tries again in the next cycle, so each conflict costs it one
cycle. Since capture writes at most once per eight cycles and a reader
needs at most one word per eight samples, conflicts are rare and short.

Same-word read and write
~~~~~~~~~~~~~~~~~~~~~~~~

A read and a write of the same word cannot meet in one cycle. While capture
writes word w, the reader either finds the samples of w not yet written
(``LAST_TICK`` still holds the previous word) or loses bank w[1:0] to the
write. In both cases it reads w in a later cycle and gets the newly written
contents. A read of another word of the same bank in the cycle of a write
is delayed by one cycle.

Events and idle
---------------

``snap_evt`` pulses for one cycle when one-shot capture fills the store or
a reader ends a window with an error. Several such events in one cycle give
one pulse. The same causes set the W1C bits of ``EVENTS``. ``snap_idle``
is high while reader 0 is idle.

Reader 1 from registers
-----------------------

Reader 1 can be driven from the register window for tests and bring-up. A
write of ``RD1_CMD.START`` issues a window request with ``RD1_TICK`` and
``RD1_LEN``, and ``RD1_CMD.CANCEL`` cancels. While ``RD1_CTRL.SINK`` is
set, reader 1 output is taken internally (ready held high) instead of by
``icm_rd_ready``. Every sample that reader 1 delivers, by either route,
increments ``RD1_COUNT`` and updates the signature

    sig = rotate_left(sig, 4) XOR {q, i}

where {q, i} is the 4-bit sample in bits [3:0]. ``RD1_CMD.START`` clears
both to zero.

Reset
-----

``core_rst_n`` clears every register, stops capture, drops the session and
idles both readers. The RAM contents are not cleared and are never read
before a session has written them.

Verification
------------

The unit bench (``make test-snap``) runs ``mgn_snap`` with a behavioral
front-end stream and compares every replayed sample and error with a
Python model of the capture buffer written from this document. It covers
rate change, a window far ahead, lapping, no data, a read of the word
being written, capture across a front-end gap, both readers at once,
capture priority on a bank, windows requested between a re-arm and
its first sample (one inside the new session, one before it, and one after
capture is stopped again), the ``RD0_STATUS`` and ``RD1_STATUS`` words of
windows that wait for the first sample of a session (after the first
arming, and after a re-arm that follows a window ended by the no-data
error), and windows across the tick wrap
(``windows_across_the_tick_wrap``: a session at 20.46 Msps from 3,000 ticks
below 2^48, a window requested ahead of capture that waits and then
streams across the wrap, windows from both readers that straddle or follow
it, one before the session, and at 4.092 Msps, with the bench's player
keeping the 5-tick step, windows from 1 and 4 ticks below 2^48). The model
compares ticks in tick order as the readers do. The bound checker ``mgn_snap_chk`` asserts
that no read precedes the write of its sample, that every completed word
is written in the next cycle, the reader stream rules, and the ``WAIT``
and ``REMAIN`` rules of the reader status.
