Formal proofs
=============

We prove with SymbiYosys the properties of the block that simulation
reaches rarely:

* snapshot replay never returns a sample that capture has not written or
  has already overwritten, at each of the three stream rates,
* a replay reader that is never held up ends its read within one cycle per
  sample plus a fixed setup time, and a cancel ends a read in the next
  cycle,
* the control unit never loses, duplicates or reorders a job, a grid dump
  or a report, and its abort wait ends after 65,536 cycles whatever the
  units do,
* the loop-assist dump queue hands every accepted dump to the engine once,
  in order and with the right lost mark, and a dump of a channel whose
  ``JUMP`` dump was dropped carries that flag,
* the loop-assist engine makes at most one NCO update per dump, for the
  dump's own channel and generation,
* a code jump begins only where its rule allows, moves the code phase by
  exactly one half-period in slices of the stated size, flags each dump
  that holds a slewed sample and never writes ``CODE_FREQ``, and a refused
  request changes nothing,
* the side-peak monitor ignores the dumps of a channel that waits for its
  jump, sends at most one request per window end, toward the winning side
  and never under override, keeps ``SPM_STATUS`` with its events, and
  holds the engine for at most 20 cycles per dump,
* with the queue in front of it, the monitor ends a wait at the first dump
  of the channel queued after a dropped ``JUMP`` dump, and never at a dump
  of the request's generation made before the request,
* a finished run gets its report, and a queued job its start, within a
  fixed number of cycles when the slave answers in time, and every chain
  unit goes idle within a few cycles of an abort.

Each proof runs on a small harness in ``dv/formal`` that instantiates the
unchanged RTL, leaves every input free apart from the assumptions listed
below, and states the properties as plain clocked assertions. The same
properties exist as concurrent SVA in the bound checkers, so every
simulation run checks them too.

Running the proofs
------------------

``make formal`` runs every job of the tables but those marked by hand,
and fails unless each one ends with its expected result. A failed,
undecided (induction counterexample), timed out (25 minutes of wall time
for each snapshot proof part, 10 for the snapshot cover, 15 for the two
snapshot covers by hand and for the others)
or errored proof fails the target, and so does a reach job that finds no
witness or breaks the wrong assertion. Work directories go to ``build/formal/<sby>_<task>``,
and each job's log sits next to its directory. The jobs are independent,
so ``make -j4 formal`` runs them side by side.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 14 10 10

   * - Job
     - Checks
     - Engine
     - Depth
     - Result
     - Time
   * - ``snap_replay:<part>_<rate>`` (45 jobs)
     - Replay against capture at 20.46, 4.092 and 2.046 Msps, in 15 parts
       per rate (see `Proof in parts`_), with stream ticks free to cross
       the wrap at 2^48
     - smtbmc, Bitwuzla
     - k-induction, k = 1 or 2
     - proved
     - 5.7 min four at a time (14.8 min) in all
   * - ``snap_replay:cover``
     - Both readers read the watched word, reader 0 waits for capture, and
       reader 0 reads while the held ticks straddle the wrap
     - smtbmc, Bitwuzla
     - 14 cycles
     - reached at cycle 12
     - 24 s (26 s)
   * - ``snap_replay:cover_4m``, ``cover_2m`` (by hand)
     - The same at 4.092 and 2.046 Msps
     - smtbmc, Bitwuzla
     - 40 cycles
     - reached at cycle 31
     - 7.9 min (7.5 min) each
   * - ``snap_bound:prove``
     - A reader that is not held up ends its read in time, a cancel ends
       it at once (two assertions, 20 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 1 s (1 s)
   * - ``snap_bound:cover``
     - The last sample of a clean read, an error at the bound, a cancel
     - smtbmc, Bitwuzla
     - 48 cycles
     - reached at cycles 10, 12 and 4
     - 2 s (2 s)
   * - ``ctl_order:prove``
     - Job, report and burst ordering (10 assertions, 15 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 4
     - proved
     - 29 s (6 s)
   * - ``ctl_order:abort_wait``
     - The abort wait ends within 65,536 cycles (one assertion, one helper)
     - smtbmc, Yices
     - k-induction, k = 2
     - proved
     - 7 s (1 s)
   * - ``ctl_order:reach_report``
     - A report after a dump burst answered with an error
     - abc bmc3
     - up to 200 cycles
     - witness at cycle 133
     - 19 s (20 s)
   * - ``ctl_order:reach_flight``
     - Four bursts in flight
     - abc bmc3
     - up to 200 cycles
     - witness at cycle 110
     - 308 s (62 s)
   * - ``lpa_queue:prove``
     - Dump queue order, lost marks, carried ``JUMP`` flags, entries and
       level (seven assertions, eleven helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 17 s (17 s)
   * - ``lpa_queue:cover``
     - A marked dump leaves the queue, a dump is dropped at a full queue,
       a carried ``JUMP`` flag enters the queue
     - smtbmc, Bitwuzla
     - 40 cycles
     - reached at cycles 6, 34 and 35
     - 71 s (71 s)
   * - ``lpa_engine:prove``
     - Engine pops and NCO updates (four assertions, eight helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 38 s (9 s)
   * - ``lpa_engine:cover``
     - An NCO update, a stale dump taken
     - smtbmc, Bitwuzla
     - 24 cycles
     - reached at cycles 20 and 2
     - 145 s
   * - ``trk_jump:prove``
     - Code jump order, length, begin, ``JUMP_TICK``, dump flag and
       ``CODE_FREQ`` (18 assertions, 7 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 57 s (56 s)
   * - ``trk_jump:progress``
     - A jump of whole slices ends at its ceil(J / 2^27)-th sample
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 6 s (4 s)
   * - ``trk_jump:cover``
     - A jump toward VE ends, a jump is cancelled, a request is refused
       during a jump, a dump carries the ``JUMP`` flag
     - smtbmc, Bitwuzla
     - 30 cycles
     - reached at cycles 15, 7, 5 and 12
     - 8 s (6 s)
   * - ``lpa_spm:prove``
     - Side-peak monitor counting, wait, requests, ``SPM_STATUS`` and hold
       (11 assertions, 12 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 3 s (2 s)
   * - ``lpa_spm:cover``
     - A request, an event under override, a dump ignored while its
       channel waits
     - smtbmc, Bitwuzla
     - 24 cycles
     - reached at cycles 22, 22 and 23
     - 70 s (68 s)
   * - ``lpa_spm:judge`` (by hand)
     - The window-end decision against the margin rule (one assertion,
       one lemma, 9 helpers of its own)
     - smtbmc, Bitwuzla
     - k-induction, k = 2
     - proved
     - 612 s (585 s)
   * - ``lpa_wait:prove``
     - Queue and monitor together: the wait after a dropped ``JUMP`` dump
       ends at the channel's next queued dump, and at no dump made before
       the request (three assertions, 11 helpers of its own)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 97 s (98 s)
   * - ``lpa_wait:cover``
     - A request of the watched channel, a dump made before it ignored
     - smtbmc, Bitwuzla
     - 30 cycles
     - reached at cycles 26 and 27
     - 107 s (108 s)
   * - ``lpa_wait:cover_drop``
     - A flagged dump of the watched channel dropped while the monitor
       waits, and the target entering the queue
     - smtbmc, Bitwuzla
     - 38 cycles
     - reached at cycles 35 and 36
     - 266 s (267 s)

Times are wall clock from single runs on the shared 8-core machine while
its load average stood between 25 and 35 (about 22 for the snapshot jobs,
run two at a time), with the processor time of the solvers in brackets
where it was recorded. The code jump and side-peak monitor rows were
measured at a load average of about 7, and the dump queue and
``lpa_wait`` rows, each with ``make formal-<sby>-<task>``, at 4 to 10. On
an idle machine a job takes about its processor time.

Snapshot replay
---------------

Harness
~~~~~~~

``mgn_snap_formal`` instantiates the whole ``mgn_snap``: capture, both
readers, the bank arbitration and the register window. The four
``mgn_ram_1p`` banks are replaced by ``dv/formal/lib/mgn_ram_1p.v``, whose
read data is free in every cycle. The property is about which word a
reader fetches for which tick, not about the data, so the 128 KiB array
adds nothing but state. Sizes are the real ones (32,768 words, 48-bit
ticks, 24-bit lengths). No RTL parameter shrinks the store, so laps are
covered by induction rather than by reaching them.

Everything the unit sees is free: register writes of any kind and at any
time (arming, stopping, mode, stream, threshold, reader 1 commands), both
front-end streams (any valid pattern, gap flags, ticks and samples), both
readers' requests, windows, cancels and ready, and the job abort. The
assumptions are:

* reset is asserted in the first cycle only,
* stream ticks lie in a window of 2^47 ticks that starts at a free base
  tick B, any tick but fixed for the whole trace: (t − B) mod 2^48 is at
  most 2^47 − 1 for every stream tick t,
* both streams run at the rate of the job: 20.46 Msps (R = 1) in the
  jobs ending in ``_20m``, 4.092 Msps (R = 5) in ``_4m`` and 2.046 Msps
  (R = 10) in ``_2m``.

The stream ticks of a trace may therefore cross the wrap at 2^48 anywhere,
in a session or between sessions. The window replaces the assumption of
the earlier proof that every stream tick stays at or below 2^47 − 1, which
is the window with B = 0 and excluded the wrap. The readers compare ticks
in tick order and add them modulo 2^48 (interface document, Tick order),
so the RTL behaves alike wherever the window lies, and the helpers below
measure every tick from B, where no tick sum of capture wraps. What the
window still excludes is a trace whose stream ticks span 2^47 ticks or
more (79 days in one run), where the tick order no longer gives the true
order of a window's tick and the held ticks. A session that long is
outside the order's range (see :doc:`snap`), and we keep the window in
every replay job for that reason. ``snap_bound`` never had a tick
assumption: its capture inputs and requests are free 48-bit values.

The rate is fixed for a whole run, because the helpers then multiply
sample numbers by a constant. A run with a free rate per stream did not
finish its induction step in 10 minutes. In the block a rate change raises
the stream's gap flag and so starts a new session, which means each
session has one rate and is covered by the jobs of that rate.

Property
~~~~~~~~

The harness watches one word W, any address but fixed for the whole trace.
A shadow holds the tick of lane 0 of the last capture write to W, and a
session start clears it (a write that lands in the cycle of a session
start belongs to the old session). Because W is arbitrary, a property
proved for W holds for every word.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Meaning
   * - ``rd0_reads_written_sample``
     - When reader 0 is granted a read of W, W was written in the current
       session and the tick the reader checked is one of the eight sample
       ticks of that write (the first tick plus 0, R, ... 7R)
   * - ``rd1_reads_written_sample``
     - The same for reader 1

A reader that ran ahead of capture would fetch W before the write of its
tick, and a reader that was lapped would fetch W after a later write, so
both cases break the assertion. The RTL checks the tick against
``LAST_TICK`` and the oldest held tick in the read cycle, and the proof
shows that these checks, the address the reader derived in setup and the
bank arbitration together keep every granted read inside the held range.

Induction helpers
~~~~~~~~~~~~~~~~~

Plain induction fails on unreachable states such as a write pointer that
does not match ``LAST_TICK``, so the harness asserts a few invariants that
hold in every reachable state. They are proved in their own jobs (see
`Proof in parts`_).
To relate ticks to addresses at any R, the harness counts sample numbers
in the session next to the RTL: the first sample of the next word to
commit, the next sample to be taken and, per reader, the dividend the
divider took, the full quotient it builds and the sample number of the
next word to fetch. Every tick is then T0 plus R times a sample number,
and a word address is that number divided by eight. The harness and the
reader invariants (``mgn_snap_formal_reader``) compute these products with
the same functions, kept in ``mgn_snap_formal_ticks.svh``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Helper
     - Invariant
   * - ``inv_step``, ``inv_rate_*``
     - The capture step and the readers' steps are the rate's R once a
       session exists
   * - ``inv_numbers``, ``inv_unwritten``, ``inv_t0_range``
     - Sample numbers are word-aligned where they must be, T0 lies in the
       window once a session exists (before that capture holds and fills
       nothing), and T0 plus R times each number, measured from B, stays
       below 2^48
   * - ``inv_last``
     - ``LAST_TICK`` is the tick of the last sample of the last committed
       word
   * - ``inv_unwrapped``, ``inv_wrapped``, ``inv_oldest``
     - Before the first lap the newest word is at most word 32,766 and the
       oldest held tick is T0, after it the oldest held tick is
       ``LAST_TICK`` − 262,143 R, and it is never below T0
   * - ``inv_pending``
     - A word in the write stage is the one that follows ``LAST_TICK``,
       at the address its sample number gives
   * - ``inv_fill_count``, ``inv_fill_expect``, ``inv_fill_first``
     - The word being filled starts one word after the pending one, its
       pointer and lane match the next sample number, the expected tick is
       T0 plus R times that number, and the tick of its lane 0 is the
       expected tick less R times the lane
   * - ``inv_watch``
     - If W is held, its shadow tick is exactly where the newest write and
       the address distance put it
   * - ``inv_reader_offset``, ``inv_reader_taken``
     - With no session start since setup, the reader's start offset
       agrees with T0, and the divider took the start offset plus R − 1
       (halved for R = 10, the dropped bit kept)
   * - ``inv_reader_radix``, ``inv_reader_count``, ``inv_reader_finish``
     - After c steps of the radix-4 loop, the top 2c bits of the dividend
       equal five times the quotient so far plus the remainder, the
       remainder is below five, and the quotient register holds the low
       18 bits of that quotient (older bits are compared only once they
       have been shifted out, because the divider does not clear them)
   * - ``inv_reader_plain``, ``inv_reader_issue``
     - At R = 1 the dividend is the start offset itself, and in run the
       issue tick is T0 plus R times the next sample number, whose low 18
       bits are the word address and lane
   * - ``lemma_last_exact``, ``lemma_reader_exact``
     - ``LAST_TICK`` + R is T0 plus R times the number of committed samples,
       and an issue tick at or above T0 is T0 plus R times the reader's
       sample number, both measured from B as plain integers (no wrap at
       2^48 from B)
   * - ``lemma_reader_scale``
     - R times the sample distance (committed samples − 1 − the reader's
       sample number) is the difference of the two multiples
   * - ``lemma_reader_distance``
     - In run, ``LAST_TICK`` less the issue tick is R times the sample
       distance
   * - ``lemma_reader_in_window``
     - A granted read has an issue tick at or above T0, measured from B:
       its read check found the tick at or after the oldest held tick in
       tick order, and that tick is never below T0 and lies, like
       ``LAST_TICK``, in the window
   * - ``lemma_rd0_on_watch``, ``lemma_rd1_on_watch``
     - A granted read of W has a sample distance of 8 times W's distance
       in words from the newest word, plus 7, less the reader's lane

Proof in parts
~~~~~~~~~~~~~~

With all helpers in one job, the induction step at 4.092 and 2.046 Msps
gave no answer in 31 minutes. Taken apart, every helper is proved in
seconds on its own. What the solvers cannot do quickly is compare two
multiples of R. For example, concluding n ≤ c − 1 from
T0 + 5n ≤ T0 + 5(c − 1) at 48 bits takes Bitwuzla or Yices about 20 seconds
alone, and inside the step it did not finish. A multiple of a single
variable compared with constants takes them well under a second. At
R = 1 there is no multiple, which is why that rate always closed.

The proof is therefore split into jobs that together make up one
induction, and a stack of lemmas on top of it:

1. Invariant parts ``cap_a`` to ``cap_e`` and ``rd_a`` to ``rd_d``. Each
   job asserts a few helpers and assumes all helpers as they stood two
   cycles back (``invariants_earlier``). A clocked assertion looks at the
   state before the current cycle, so the assumption covers the state
   just before the one checked, and never that state itself. Each job
   thus shows that its helpers hold in the next state whenever all helpers
   hold now, and the jobs together are the ordinary induction step.
2. ``exact`` assumes every helper in the same state and proves
   ``lemma_last_exact`` and ``lemma_reader_exact``.
3. ``scale`` proves ``scale_linear`` on ``mgn_snap_formal_scale``, a small
   harness with the same expressions and widths and free inputs, so it
   holds for any values. ``lemma_reader_scale`` is the same equation on
   the replay harness, and the jobs above assume it.
4. ``distance`` assumes the exact and scale lemmas and the step helpers
   and proves ``lemma_reader_distance``.
5. ``window`` assumes every helper and ``lemma_last_exact`` and proves
   ``lemma_reader_in_window`` for both readers, so that the jobs above it
   need not rederive from the modular read check that a granted read lies
   in the window.
6. ``onword`` assumes the helpers and the lemmas above and proves
   ``lemma_rd0_on_watch`` and ``lemma_rd1_on_watch``. Here the read check
   compares R times one distance with constants, which is quick.
7. ``replay`` assumes all of the above and proves the two replay
   assertions, which are then a matter of R times a lane.

A lemma may be assumed in the same state by the jobs above it because no
job below it assumes it. Each rate has its own 15 jobs.

Requests are free, so a window may start anywhere. The reader takes its
start offset Ts − T0 + R − 1 modulo 2^48 and ends a window whose offset is
before zero in tick order with the gap error, so its first tick is at most
2^47 + R ticks from T0 and, measured from B, never wraps. A long window
can still run on past 2^48 ticks from B, and its issue tick then wraps to
a value below T0 measured from B. ``lemma_reader_exact`` therefore holds
only for issue ticks at or above T0, which is enough because no read of
such a tick passes the read check (``lemma_reader_in_window``). In the
earlier proof a window whose start tick lay within R − 1 ticks of 2^48 got
its first tick wrapped below T0 in this way and ended with the lapped
error; with the tick order the reader takes the sample after the wrap.

.. list-table:: Processor time of the replay jobs in seconds (``make formal``)
   :header-rows: 1
   :widths: 14 44 8 11 11 12

   * - Part
     - Asserts
     - k
     - 20.46 Msps
     - 4.092 Msps
     - 2.046 Msps
   * - ``cap_a``
     - ``inv_step``, ``inv_t0_range``, ``inv_unwrapped``, ``inv_wrapped``,
       ``inv_oldest``, ``inv_fill_count``, ``inv_fill_first``,
       ``inv_unwritten``, ``inv_rate_*``
     - 2
     - 10
     - 15
     - 12
   * - ``cap_b``
     - ``inv_numbers``, ``inv_last``
     - 2
     - 9
     - 31
     - 29
   * - ``cap_c``
     - ``inv_pending``
     - 2
     - 4
     - 5
     - 5
   * - ``cap_d``
     - ``inv_watch``
     - 2
     - 4
     - 4
     - 6
   * - ``cap_e``
     - ``inv_fill_expect``
     - 2
     - 5
     - 8
     - 8
   * - ``rd_a``
     - ``inv_reader_step``, ``_offset``, ``_plain``, ``_taken``,
       ``_count`` and ``_finish`` of both readers
     - 2
     - 4
     - 7
     - 4
   * - ``rd_b``
     - ``inv_reader_radix`` of both readers
     - 2
     - 3
     - 19
     - 11
   * - ``rd_c``
     - ``inv_reader_issue`` of reader 0
     - 2
     - 4
     - 13
     - 10
   * - ``rd_d``
     - ``inv_reader_issue`` of reader 1
     - 2
     - 4
     - 13
     - 10
   * - ``exact``
     - ``lemma_last_exact``, ``lemma_reader_exact``
     - 2
     - 20
     - 35
     - 31
   * - ``distance``
     - ``lemma_reader_distance``
     - 1
     - 7
     - 15
     - 11
   * - ``window``
     - ``lemma_reader_in_window`` of both readers
     - 2
     - 13
     - 7
     - 9
   * - ``onword``
     - ``lemma_rd0_on_watch``, ``lemma_rd1_on_watch``
     - 2
     - 20
     - 128
     - 46
   * - ``replay``
     - ``rd0_reads_written_sample``, ``rd1_reads_written_sample``
     - 2
     - 23
     - 73
     - 168
   * - ``scale``
     - ``scale_linear``
     - 1
     - 0
     - 15
     - 12
   * - Total
     -
     -
     - 130
     - 388
     - 372

These times are from one run of the 45 jobs four at a time (5.7 minutes of
wall time at a load average of 5 to 9). Before the tick order the 42 jobs
took 585 seconds in all. Most of the increase is in ``onword`` and
``replay`` at 4.092 and 2.046 Msps, which now reason from a read check in
tick order and ticks measured from the base. Without the ``window`` lemma
``replay_4m`` took 310 seconds and ``replay_2m`` 457 seconds.

At 4.092 and 2.046 Msps a reader needs 28 cycles from its request to its
first read, so the covers of these rates search 40 cycles and take
8.5 minutes of processor time each. They are left out of ``make formal``
to keep its processor time down and run by hand (``make
formal-snap_replay-cover_4m``, ``make formal-snap_replay-cover_2m``).
Both reach a read of W by each reader, a wait of reader 0 and a read of
reader 0 across the wrap at cycle 31.

Not proved
~~~~~~~~~~

* A trace with sessions at two rates, because each job fixes the rate of
  both streams.
* The data path from the RAM to the reader output (the read pipeline, the
  two-word buffer and the lane order). The RAM data is free, so the proof
  says nothing about which bits come out.
* Error codes, ``snap_rdK_last``, one-shot mode events and the register
  window. The timing of the end of a read is proved on its own below.
* A trace whose stream ticks span 2^47 ticks or more, which the window
  assumption above excludes. The wrap at 2^48 itself is covered.

Replay reader bounds
--------------------

``mgn_snap_formal_bound`` instantiates one ``mgn_snap_reader``, the
smallest piece that holds the whole read sequence. All of its inputs are
free: requests with any tick and length, cancels, ready, bank grants, RAM
data and every capture output. The assumptions are that reset is asserted
in the first cycle only and that the capture step is 1, 5 or 10 ticks,
which are the only steps capture produces (``inv_step`` above). The step
is free otherwise, so one job covers all three rates.

We call a read *held up* in a cycle when it waits for capture (the read
check finds its word not yet written, or setup waits for the first sample
of a re-armed session), loses its bank, or offers a sample that is not
taken. The harness counts the cycles since the request was taken and
marks a read that was held up at least once.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Meaning
   * - ``read_ends_in_time``
     - A read of L samples that was never held up is idle again at most
       L + 32 cycles after its request at R = 5 or 10, and L + 9 at R = 1.
       This covers a normal end after ``snap_rdK_last`` as well as an end
       by an error pulse.
   * - ``cancel_ends_read``
     - In the cycle after a cancel the reader is idle, offers no sample and
       gives no error.

For example, at 4.092 Msps a window of 100 samples requested in cycle 0
is in setup in cycle 1, divides in cycles 3 to 26, issues its first read
in cycle 28, delivers its first sample in cycle 31 and its last in cycle
130, and is idle in cycle 131, that is L + 31. At R = 1 the divider takes
one cycle, so the first read goes out in cycle 5 and the read is idle in
cycle L + 8. An error found while fetching a later word can end the read
one cycle later than its normal end, because the error pulse follows the
last delivered sample. ``cover_late_error`` reaches an error exactly
there, so the bound is tight.

The helpers tie the state to the cycle count of a clean read (1 in setup,
2 in the offset state, 3 plus the step count in the divider and so on),
hold the count of samples still to deliver at the window length from
setup to the end of the divide, keep the sample count of the words in
flight and in the buffer equal to the difference of the two remaining
counts, and give the minimum number of samples the head word must still
hold when the next word is one, two or three cycles away, so that a
clean read delivers one sample per cycle from its first sample on. ``snap_bound:prove`` closes at k = 3.
``snap_bound:cover`` reaches the last sample of a clean read, an error
at the bound and a cancel of a clean read.

Control ordering
----------------

Harness
~~~~~~~

``mgn_ctl_formal`` instantiates ``mgn_ctl_queue`` and ``mgn_ctl_axi``,
wired as in ``mgn_ctl``. The APB front end, the register block and the
descriptor check stay outside, and their outputs to these two modules are
free inputs. The wiring, the reset and the first four assumptions below
sit in ``mgn_ctl_formal_env.svh``, and the free inputs in
``mgn_ctl_formal_ports.svh``. The progress harness includes both and the
drain harness the writer part, so the three control harnesses share one
copy. The queue RAM is replaced by ``dv/formal/lib/mgn_ram_2p.v`` with
free read data, so every descriptor the queue loads is arbitrary.
Sizes are the real ones: a 16-entry queue, 32-word descriptors, the
32-word write FIFO and four bursts in flight.

The environment is free apart from these assumptions:

* reset is asserted in the first cycle only,
* a push check (``ctl_check_done``) never arrives while a push is still
  being copied, because the register block holds the APB write until
  ``ctl_push_done``,
* ring entry addresses are 256-byte aligned (the register block builds
  them that way),
* the dump address of a loaded descriptor is 8-byte aligned (the push
  check refuses others),
* the AXI slave only answers bursts whose last beat it has taken.

Any back-pressure on AW and W, any response code (``SLVERR`` and
``DECERR`` included), idle flags, ``pk_done``, ``det_done``, aborts with or
without flush, snapshot errors, the dump stream, ring room and the holding
registers are all free.

Properties
~~~~~~~~~~

The harness counts accepted pushes and written reports, and it keeps its
own record of the kind and length of every accepted burst, in order.
A burst is a report burst when the last ``ctl_wr_start`` opened a report
stream.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Meaning
   * - ``seq_matches_pushes``
     - The next sequence number equals the number of accepted pushes
   * - ``jobs_conserved``
     - Accepted pushes equal written reports plus queued jobs plus the job
       in hand, so no job is lost or duplicated
   * - ``report_in_order``
     - A report carries the sequence number equal to the count of earlier
       reports, so reports leave in sequence order, and its job was pushed
   * - ``queue_bounded``
     - The queue never holds more than 16 jobs
   * - ``report_after_dump``
     - A report burst address is only offered when every dump burst has
       had its response
   * - ``flight_max``
     - Accepted bursts without a response, plus an address still offered,
       never exceed four
   * - ``burst_len_max``, ``no_page_cross``
     - No burst is longer than 16 beats or crosses a 4 KiB boundary
   * - ``w_after_aw``, ``wlast_position``
     - Write data never runs ahead of its address, and ``wlast`` marks
       exactly the last beat of the burst it belongs to

Fifteen induction helpers (``inv_*``) tie the counters to the queue state,
the descriptor load pipeline, the writer FIFOs and the burst record. For
example, the writer is empty (no word, no planned beat, no burst in
flight) whenever the queue is idle, loading, checking or waiting for ring
room, and the three writer FIFOs hold exactly the lengths and kinds of the
recorded bursts that are still open.

The two ``reach`` jobs show that these assumptions still allow the traces
that matter. Each asserts that something can never happen (a report after
a dump burst answered with an error, four bursts in flight) and passes
when the bounded search finds a trace that breaks the assertion. To keep
the search short they narrow the environment further: one push in cycle
2, no abort, snapshot error or refusal, every unit idle, ring room, and
``awready``, ``wready`` and the dump valid always high. The flight run
gives no response at all. In the report run every dump word is marked
last, each burst is answered at once (``SLVERR`` for dump bursts, OKAY for
report bursts) and ``pk_done`` follows the error response. A trace found
under these extra assumptions is also a trace of the proof environment.

Abort wait
~~~~~~~~~~

After an abort or a unit error the queue waits for every unit to go idle,
but never longer than 65,536 cycles (a timer of ``ABORT_WAIT_W`` = 16 bits).
``ctl_order:abort_wait`` proves this at the real width with every input
free, idle flags included, so a unit that never goes idle is covered. The
harness counts the cycles the queue spends in its abort state, and
``abort_wait_bounded`` states that the count never exceeds 65,536. One
helper (``inv_abort_timer``) ties the count to the queue's own timer, and
k-induction closes at k = 2 in a few seconds. No simulation reaches this
wait, because it needs a unit that stays busy for 65,536 cycles after an
abort.

Progress after the wait
~~~~~~~~~~~~~~~~~~~~~~~

Once the abort wait ends, the queue goes through drain, ring room, report
feed and the wait for the report's responses. None of these states looks
at an idle flag, so a unit that never goes idle delays the report by the
65,536 cycles proved above and no more. How long the report then takes is
proved in parts under `Progress within a bound`_.

We first tried one search from a job's start to its report, under a slave
whose stalls and response waits last at most one cycle, at
``ABORT_WAIT_W`` = 2. The first job cannot leave its run before cycle 72
(32 cycles to copy the descriptor in, 34 to read it back), so a bounded
search from reset needs well over 170 cycles. abc bmc3 reached cycle 175 in
9 minutes and then spent 15 minutes on cycle 176 without an answer. abc
pdr gave no answer in 4 minutes, nor did a bounded search from any state
that satisfies the ordering invariants (19 cycles in 3 minutes), nor one
on the writer alone for the drain of a stream (cycle 71 in 2 minutes).

Not proved
~~~~~~~~~~

* The APB front end, the register block (ring and holding registers,
  interrupts, the held report copy) and the descriptor check.
* The data words themselves. Report contents, dump data and their order in
  memory are checked by simulation.
* The flush of queued jobs, beyond what the ordering properties cover.
* The run itself, from ``ctl_job_start`` to ``pk_done``, which depends on
  every chain unit and the snapshot.
* The sequence numbers wrap after 2^32 jobs. The proof allows this, and
  ``report_in_order`` only requires that a report's job was pushed.

Loop-assist dump queue
----------------------

Harness
~~~~~~~

``mgn_lpa_queue_formal`` instantiates ``mgn_lpa_queue`` with the flop
build of ``mgn_ram_2p`` at its real size: 32 dumps of 410 bits, the lost
and jump flags of each of the 24 channels, the registered head and the
two-cycle RAM read. The tracking unit (a dump of any channel below 24 in
any cycle) and the engine (a pop in any cycle) are free. The harness
numbers the dumps the queue accepts and writes that number into six bits
of each dump (in its early in-phase field). Two more bits hold what the
dump must leave with. The first is the lost mark, set when the tracking
unit marked the dump or when a dump of the same channel was dropped after
the channel's last accepted dump. The second is the ``JUMP`` flag, set
when the tracking unit flagged the dump or when a flagged dump of the same
channel was dropped after the channel's last accepted dump. The other 402
bits are free and play no part. The assumptions are only the reset in the
first cycle and the numbering itself.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Meaning
   * - ``offer_taken_or_dropped``
     - A dump offered by the tracking unit is either accepted or signalled
       on the drop output, which the register block counts in
       ``DROP_COUNT``, never both
   * - ``pop_in_order``
     - The dump the engine takes carries the number of the next dump to
       leave, so every accepted dump leaves exactly once and in the order
       it came, which keeps the order within each channel
   * - ``lost_mark_right``
     - The dump the engine takes carries the lost mark if and only if the
       tracking unit marked it or it is the first accepted dump of its
       channel after a drop of that channel
   * - ``jump_flag_right``
     - The dump the engine takes carries the ``JUMP`` flag if and only if
       the tracking unit flagged it or it is the first accepted dump of its
       channel after a drop of a flagged dump of that channel
   * - ``entry_as_offered``
     - An accepted dump is written as offered, apart from the lost mark and
       the ``JUMP`` flag above
   * - ``jump_mark_by_drop``
     - A channel's jump flag is set only by a dropped dump with the
       ``JUMP`` flag and cleared by the channel's next accepted dump, so a
       dropped dump without the flag leaves it as it is
   * - ``queue_holds_accepted``
     - The level equals the accepted dumps that have not left, at most 32

The eleven helpers tie the pointers, the unread count, the read in flight,
the head register and every unread RAM word to the numbering, and the lost
flags to the harness's own record of drops (``jump_mark_by_drop`` does the
same for the jump flags). ``lpa_queue:prove`` closes by k-induction at
k = 3. ``lpa_queue:cover`` reaches a marked dump leaving the queue, a drop
at a full queue and a dump that takes a carried ``JUMP`` flag into the
queue. A carried flag leaving the queue needs about 130 cycles (a full
queue drained at three cycles a dump), which is beyond the cover's depth.

``entry_as_offered`` looks at the word written into the RAM, and the
numbering follows it from there to the engine. The queue proved is the one
that carries the epoch number, the lost mark and the carried ``JUMP`` flag
in each dump. HOLD stops pops in the engine and is free here, like every
other reason the engine has not to pop.

Not proved
~~~~~~~~~~

* The drop counter and the ``DROP`` interrupt in ``mgn_lpa_regs``. The
  lpa bench checks them.
* What the engine does with a dump. This is the subject of the next
  section.
* The tracking unit's side: one dump per closed epoch, its channel, length
  and epoch number, and the generation it carries. ``mgn_trk`` holds 24
  channels in eight lanes with their NCOs, correlators and code generator
  slices, and no RTL parameter reduces the channel count, so the unit
  cannot be taken at a small size. Its properties are bound assertions in
  ``mgn_trk_chk``.

Loop-assist engine
------------------

``mgn_lpa_engine_formal`` instantiates ``mgn_lpa_engine`` at its real size
(24 channels) with its discriminators, CORDIC, dividers, multipliers, lock
and bit-sync units and channel bookkeeping. The state-word RAM is replaced
by ``dv/formal/lib/mgn_ram_1p.v``, so every channel state the engine reads
is arbitrary. The queue head (any dump of a channel below 24), the
generations of the tracking unit, generation bumps, hand-off notices and
the whole configuration, HOLD and ``OVERRIDE`` included, are free. The
harness records the channel and generation of the dump the engine took
last, whether it was stale at that moment, and the NCO updates since.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Meaning
   * - ``pop_when_idle``
     - The engine takes a dump only when the queue has one, HOLD is clear
       and its sequence is idle
   * - ``one_update_per_dump``
     - At most one NCO update follows each dump taken
   * - ``update_of_taken_dump``
     - An NCO update carries the channel and generation of the dump taken
       last, and never follows a dump that was stale when taken
   * - ``no_update_under_override``
     - No NCO update goes to a channel whose ``OVERRIDE`` bit was set in
       the cycle before

Eight helpers tie the sequence state and its step counter to the dump in
hand, and ``lpa_engine:prove`` closes by k-induction at k = 3.
``lpa_engine:cover`` reaches an NCO update and a stale dump taken.

Every dump that is not stale and whose channel is not under ``OVERRIDE``
gets exactly one update. The proof shows at most one; that it comes is
checked by simulation (``mgn_lpa_chk`` asserts an NCO write or the idle
state within 300 cycles of each pop), because a bounded search over the
sequence with its CORDIC and divider waits would have to run to several
hundred cycles.

Code jump
---------

Harness
~~~~~~~

``mgn_trk_jump_formal`` takes the smallest piece of a lane that holds the
jump rules: ``mgn_trk_jump`` with the lane's page words (``mgn_trk_page``,
which holds ``CODE_FREQ``, ``REFUSE`` and ``JUMP_TICK``) and its epoch and
dump logic (``mgn_trk_epoch``, which sets the ``JUMP`` flag). The jump
unit reads ``CODE_FREQ`` of the slot from the page, as in the lane. The
rest of the lane is replaced by a small model in the harness: the slot
turn (0, 1, 2 from reset), a state per channel, the generations and the
lane's wiring of ``cancel`` (a start, or a stop of a channel that is not
idle) and ``clear`` (a channel leaving for ``IDLE`` in its slot cycle).
The model keeps the lane's rules and leaves every choice within them free:

* a start reaches only an idle channel, and a stop arms the channel,
* a channel changes state only in its own slot cycle, from ``SEEK`` to any
  state, from ``ARMED`` to ``RUN``, and to ``IDLE`` from ``ARMED`` or
  ``RUN`` only after a stop,
* a channel takes a sample only into ``RUN``, and in ``RUN`` takes one or
  not in any slot cycle,
* generations move with a start, a taken stop and a free bump (an
  ``OVERRIDE`` change).

Requests (slot, direction), starts, hand-offs, stops, bumps, ``BOC_K``, the
code phase, ticks, epoch starts, register writes, loop-assist and hand-off
frequency words and refusals of starts are all free. The lane checker
holds the same rules on the real lane (``jump_only_in_run``, below).

A second copy of ``mgn_trk_jump`` sees the same inputs but never a refused
request, and the harness keeps its own record per channel: the cycles
since the request was taken, its direction, whether it is still to begin,
the half-period computed as (2^33 + k) / 2k (2^32 for k = 0) from ``BOC_K``
at the first sample, and the phase moved and samples taken since. The
phase moved by a sample is read from the unit's output as the code step
less ``CODE_FREQ``, so the record does not depend on the unit's slice.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``refused_by_rule``
     - A request is refused exactly when its channel is not in ``RUN`` or
       has a jump pending or under way
   * - ``refused_changes_nothing``
     - The unit's whole state and its outputs equal those of the copy that
       never saw the refused request
   * - ``one_jump_per_channel``, ``jump_only_in_run``
     - A channel never has a jump pending and one under way, and has
       neither outside ``RUN``
   * - ``slews_only_when_asked``, ``slews_only_in_jump``, ``begun_jump_slews``
     - A jump begins only from a request that no start, stop, hand-off or
       exit from ``RUN`` has cancelled since, and a sample is slewed only
       by a jump that has begun and not ended
   * - ``pending_matches``
     - The pending and active flags of the unit equal the record
   * - ``plain_step_outside_jump``
     - A sample outside a jump moves the code phase by ``CODE_FREQ`` alone
   * - ``slice_by_step_rule``, ``slice_bounded``
     - Each slewed sample moves the phase by s(n) = min(R, 2^27, 2^32 −
       F) toward VE or min(R, 2^27, F) toward VL, with F the ``CODE_FREQ``
       of that sample and R the rest of the half-period (:doc:`boc`, Side-peak
       monitor and code jump)
   * - ``never_past_half_period``, ``half_period_kept``
     - A jump ends with the sample that brings the phase moved to J, its
       half-period at the first sample, and never moves past it. Only an
       exit from ``RUN`` ends it earlier, so a generation change does not.
   * - ``begins_after_delay``, ``begins_at_first_sample``
     - A jump begins only at a sample taken four or more cycles after its
       request, and always at the first such sample of its channel
   * - ``jump_tick_of_first_sample``
     - ``JUMP_TICK`` holds the low 32 bits of the tick of the first sample
       of the last jump
   * - ``dump_flag_iff_slewed``
     - A closing dump carries the ``JUMP`` flag exactly when one of its
       samples was slewed, so the flag marks each such dump once and does
       not carry into the next
   * - ``code_freq_by_write_only``
     - ``CODE_FREQ`` changes only with a register write, a loop-assist
       update or a hand-off, never with a jump or a refusal
   * - ``samples_within_bound``, ``ends_at_bound`` (``progress`` only)
     - A jump whose slices can all be whole (``CODE_FREQ`` at or below 2^32
       − 2^27 toward VE, at or above 2^27 toward VL) ends at exactly its
       ceil(J / 2^27)-th sample: 16 for BOC(1,1), 32 at most

``trk_jump:prove`` closes by k-induction at k = 3 with seven helpers that
tie the unit's rest, direction and wait count and the epoch logic's flag to
the record. ``trk_jump:progress`` adds the assumption of whole slices and
one helper (the phase moved is 2^27 times the samples taken). With a
sample at every turn of the channel, the slot turn then puts the last
sample 3 × (ceil(J / 2^27) − 1) cycles after the first, 45 cycles for
BOC(1,1). ``trk_jump:cover``
reaches a jump toward VE that ends, a cancelled jump, a request refused
during a jump and a dump with the ``JUMP`` flag.

Under other ``CODE_FREQ`` values a slice can be smaller, and toward VL at a
``CODE_FREQ`` of 0 the jump never ends (:doc:`trk`, Code jumps), so the
bound holds only under the assumption. The sby scripts of this harness and
the monitor's map every ROM after ``prep`` (``memory_map -rom-only``). The
half-period table becomes a ROM, whose words the induction step otherwise
treats as free state, and the first run failed there on a table word that
no reset could give.

Not proved
~~~~~~~~~~

* The lane's own wiring of ``cancel``, ``clear`` and the running check,
  and the lane's state machine, which the harness models. The lane checker
  holds ``jump_only_in_run`` and ``dump_flag_iff_slewed`` on the real lane,
  and ``mgn_trk_jump_chk`` holds the begin rule, cancel and refusal rules
  and the sample bound (see `Checker correspondence`_).
* The choice in ``mgn_trk`` between a loop-assist and a firmware request
  and the drop of a request with a stale generation. These are bound
  assertions and bench tests only (``code_jump``, ``jump_cancelled_by_stop``,
  ``jump_across_generation_change``).
* That a dump which holds slewed samples reaches the loop assist. If the
  queue drops it, the flag goes on with the channel's next queued dump
  (see `Queue and monitor together`_).

Side-peak monitor
-----------------

Harness
~~~~~~~

``mgn_lpa_spm_formal`` instantiates ``mgn_lpa_spm`` at its real size (24
channels) with the free-data stand-in for its window RAM, so every window
the monitor reads back (sums, count, shift and generation) is arbitrary.
The queue head (any dump of a channel below 24, the lost mark, flags and
sums included), the tracking unit's generations, ``SPM_CFG`` and
``OVERRIDE`` are free. One assumption ties the harness to ``mgn_lpa``: a
dump leaves the queue only while the monitor is ready, because ``mgn_lpa``
holds the engine with ``engine_hold`` = ``HOLD`` | ~``spm_ready`` and the
engine pops only with its hold clear (``pop_when_idle`` of
``lpa_engine:prove``).

The harness keeps the rule of :doc:`lpa` (Window) on its own: which channels
wait for their jump and on which generation, taken from the requests the
monitor sends and the dumps that leave the queue, and from these which dump
must be counted. It also records the channel, generation and margin of the
dump in hand, the cycles since it left the queue, the requests since, and
what ``SPM_STATUS`` must hold after each event.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``counts_by_rule``, ``no_judgement_while_waiting``
     - The monitor starts on a dump exactly when the rule counts it: not
       stale, ``ON`` set, a BOC dump, no gap and no ``JUMP`` flag, and not a
       dump of the generation its channel waits on. No window of a waiting
       channel is judged on such a dump.
   * - ``wait_matches_record``
     - A channel waits from its request until the first dump of the
       channel with the ``JUMP`` flag or of another generation leaves the
       queue, and stops waiting in the next cycle
   * - ``event_after_judgement``, ``one_request_per_window``
     - An event or request follows only a window end, with at most one
       request per counted dump
   * - ``event_when_side_wins``, ``request_unless_override``
     - A window end raises the event exactly when a side wins, and sends a
       request exactly when a side wins and the channel's ``OVERRIDE`` bit
       is clear
   * - ``request_toward_winner``
     - The request carries the winning side, the channel and the
       generation of the dump that closed the window
   * - ``status_matches_events``
     - Every channel's ``SPM_STATUS`` holds the count of its events (held
       at 255), the side of its last event and the ``OVERRIDE`` bit at that
       event
   * - ``hold_bounded``, ``request_on_time``
     - The monitor stays busy, and so holds ``engine_hold``, for at most
       20 cycles after the dump it took left the queue, and a request
       leaves exactly 20 cycles after that dump
   * - ``judged_by_rule`` (``judge`` only)
     - At a window end the monitor's VE, VL and choice signals equal the
       rule 256 × S > (256 + M) × S_P of :doc:`lpa` (Comparison and jump),
       with M the ``MARGIN`` taken with the dump and the larger sum, VE on
       a tie, when both sides win

``lpa_spm:prove`` closes by k-induction at k = 3 with 12 helpers that tie
the sequence state and step to the cycles since the pop and the dump in
hand to the record. It takes the window-end decision as the monitor makes
it. ``lpa_spm:judge`` holds that decision to the rule. It follows the
margin product through its eight shift-and-add steps with one helper per
step, takes ``counts_by_rule`` as an assumption, and a lemma states that
eight such steps give (256 + M) × S for every 8-bit M and 37-bit S. It
closes by k-induction at k = 2, but only after 10 minutes of processor
time, so it runs by hand (``make formal-lpa_spm-judge``). Runs stopped
after one to five minutes (Yices and Boolector at k = 2, Bitwuzla at
k = 3 and a bounded search of 24 cycles) gave no answer, and abc pdr
refused the model because of undefined bits. The lpa bench also checks
the decision against the model, with sums exactly on the margin and one
unit past it (``side_peak_margin_limit``). ``lpa_spm:cover`` reaches a
request, an event under override and a dump ignored while its channel
waits.

A dump of a waiting channel is ignored for as long as the channel's dumps
carry its generation and no ``JUMP`` flag, so the wait has no bound in
cycles. What the design gives is a bound in dumps: the wait ends with the
first dump that carries the flag or another generation. A stop, start or
hand-off that cancels the jump brings a new generation, so the wait ends
with the first dump after it. A jump that goes ahead flags the dump that
holds its first slewed sample (``dump_flag_iff_slewed`` of ``trk_jump``).

The fault of the dropped ``JUMP`` dump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier job, ``lpa_spm:lost_wait``, asserted that a waiting monitor
never ignores a dump with the lost mark, and a bounded search broke it at
step 23. The trace showed a fault in the queue rather than in the monitor.
When the queue dropped the dump that carried the ``JUMP`` flag (under
``HOLD``, for example), the channel's next dump came with the lost mark
and the request's generation but no flag. The monitor ignored it and every
later dump of that generation, so it judged the channel again only after a
stop, start, hand-off or ``OVERRIDE`` change. The assertion itself stated
the wrong rule. A lost mark can come from an earlier drop and sit on a dump
queued before the jump, and such a dump must not end the wait, because it
would open a window on the old code phase and ask for a second jump.

Commit ``8fda464`` mended the queue. It keeps a jump flag per channel
beside the lost flag, and a dropped dump with the ``JUMP`` flag passes the
flag on to the channel's next queued dump (:doc:`lpa`, Dump queue and
Side-peak monitor). ``lost_wait`` is retired. ``lpa_queue:prove`` holds
the carry rule, and ``lpa_wait`` shows on the queue and the monitor
together that the fault is gone.

Queue and monitor together
~~~~~~~~~~~~~~~~~~~~~~~~~~

``mgn_lpa_wait_formal`` instantiates the queue proof's harness whole
(``mgn_lpa_queue_formal`` with ``mgn_lpa_queue``, its numbering, its
assumptions and its assertions) and feeds the queue head to
``mgn_lpa_spm``, as ``mgn_lpa`` does. A dump leaves only while the monitor
is ready, as in ``lpa_spm``. The tracking unit's generations, ``SPM_CFG``,
``OVERRIDE`` and the dumps of every channel are free, apart from two
assumptions about one watched channel W, any channel but fixed for the
trace:

* every dump of W carries one generation, any value but fixed,
* the tracking unit flags a dump of W only between a request for W and
  the first unflagged dump after the jump began, as ``mgn_trk`` does
  (``begins_after_delay`` and ``dump_flag_iff_slewed`` of ``trk_jump``).

The requests are the monitor's own, from windows it judged on free sums.
The fixed generation leaves out the end of a wait by a new generation,
which ``wait_matches_record`` of ``lpa_spm:prove`` covers for every dump.
The harness marks in a data bit of its own the *target*: the first dump of
W that enters the queue after a flagged dump of W was dropped, once a
request for W has been sent.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Meaning
   * - ``target_not_ignored``, ``jump_drop_ends_wait``
     - The monitor does not ignore the target as a dump of the generation
       it waits on, and in the cycle after the target leaves the queue it
       no longer waits for W
   * - ``early_dump_ignored``
     - A dump of W offered in or before the cycle of the request, which
       leaves the queue while the monitor waits, is ignored and so does not
       end the wait

The harness counts the pushes since the last request for W, since the
first flagged dump of W that entered after it, and since the first
unflagged dump of W after that. How many pushes followed a queued dump
then tells which of these points it came after. The main helper
(``inv_queue``) states for every queued dump of W that it carries the
``JUMP`` flag exactly when it entered between the second and the third
point, that none carries it while the monitor works on a dump of W, and
that once the wait has ended no dump queued ahead of the jump remains. Ten
more helpers tie the tracking unit's phase, the jump flag of W, the
monitor's request and the generation it waits on to these counts.
``lpa_wait:prove`` closes by k-induction at k = 3, and ``lpa_wait:cover``
reaches a request for W and an ignored dump of W made before it. The
covers of the queue harness are left out of this harness
(``QUEUE_COVERS_OFF``), because ``lpa_queue:cover`` reaches them. A
flagged dump dropped behind a request needs a full queue, so it has a job
of its own, ``lpa_wait:cover_drop``, which reaches that drop and the
target entering the queue after it. A trace in which the target leaves
needs about 100 more cycles of draining, which is too deep to cover. The
lpa bench runs that case (``side_peak_jump_dump_dropped``).

Not proved
~~~~~~~~~~

* The squares, the window shift and the sums themselves. The window RAM is
  free, so the proofs hold for any sums, and the lpa bench compares them
  with the model (``side_peak_random``, ``side_peak_margin_limit``).
* That a request reaches ``mgn_trk`` and that its jump is flagged in a
  dump. ``lpa_wait`` takes the tracking unit's flagging rule as an
  assumption and proves the way from the queue's input to the monitor,
  dropped dumps included.

Tracking unit
-------------

The tracking unit's side of the dump path (one dump per closed epoch, its
channel, length, epoch number and generation) has bound assertions only,
in ``mgn_trk_chk``. ``mgn_trk`` holds 24 channels in eight lanes with
their NCOs, five correlators each and code generator slices, and no RTL
parameter reduces the number of channels or lanes, so the unit cannot be
taken at a small size. A harness around one lane (``mgn_trk_lane``) would
need a model of the shared seek engine and the code generator slices, and
is not written. The jump path of a lane is proved on its own (see
`Code jump`_).

Progress within a bound
-----------------------

A job's way from the queue to its report is too long for one search, so we
prove it in parts, each with the others as assumptions. The control unit
is taken at its real size. The chain units have no size parameters, so
they are taken whole, with every RAM replaced by the free-data stand-in
and every input free apart from the assumptions below. Each harness counts
cycles in a phase and asserts that the count stays within the bound, and
the same counter with the same bound sits in the unit's checker.

Control unit
~~~~~~~~~~~~

``mgn_ctl_progress_formal`` includes the wiring, free inputs and
assumptions of ``mgn_ctl_formal``. It adds a slave that answers in time
and firmware that keeps up:

* ``m_axi_awready`` is high by the fourth cycle of ``m_axi_awvalid``
  (at most 3 cycles of stall), and ``m_axi_wready`` by the fourth cycle of
  ``m_axi_wvalid``,
* the oldest written burst gets ``m_axi_bvalid`` within 8 cycles of its
  last beat or of the response before it, and no response comes for a
  burst that is not written,
* ``RING_ROOM`` and a free holding store are always there.

The ordering invariants of ``ctl_order:prove`` (writer empty while the
queue is idle, loading, checking or waiting for ring room, the load
pipeline in order, at most 16 jobs) and two writer invariants of
``ctl_drain:prove`` (at most four bursts in flight, an offered address
counted among them) are taken as assumptions here, since the environments
of those proofs contain this one.

The drain of the writer is proved on ``mgn_ctl_axi`` alone
(``mgn_ctl_drain_formal``), under the same slave. This harness takes only
the writer, the reset and the slave from the shared include
(``CTL_WRITER_ONLY`` and ``CTL_SLAVE_IN_TIME``) and drives the writer's
stream itself. Once a stream is closed by its last word or by
``ctl_wr_end`` and nothing more enters, ``ctl_wr_drained`` rises within
203 cycles. The proof weighs the remaining work: 4 cycles for each word in
the FIFO, 13 for each burst still to be planned (counted by cutting the
pending words at 16 beats and 4 KiB boundaries, at most three), 4 for an
offered address and 8 for each burst in flight, less the stall counters.
This weight drops by at least one in every cycle before the drain, and it
is at most 4 × 32 + 13 × 3 + 4 + 8 × 4 = 203. The queue harness takes
from it only a fact about the writer: in the drain state ``ctl_wr_drained``
stays low for at most 204 cycles in a row (the stream closes in the
state's first cycle at the latest), and in the wait state for at most 203.
The harness proves that both states feed the writer nothing, which the
drain proof needs, and that they are left as soon as the writer has
drained. A first version assumed the lengths of the two states directly.
A queue changed to wait in the drain state for idle units still passed it,
so we moved the assumption to the writer, and that change now fails.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Assertion
     - Meaning
     - Bound
   * - ``drain_bounded``
     - A closed stream drains
     - 203 cycles
   * - ``report_bounded``
     - ``ctl_rpt_ok`` or ``ctl_rpt_fail`` after the run ends (the later of
       ``pk_done`` and ``gpc_done``, or the end of the abort wait)
     - 442 cycles
   * - ``dispatch_bounded``
     - ``ctl_job_start`` after the queue is idle with a job queued and every
       unit idle (one idle cycle, 34 of descriptor read and one of checks)
     - 36 cycles
   * - ``queue_wait_bounded``
     - The head job leaves the queue while no job runs and every unit is
       idle, including the report of the job before it
     - 479 cycles

The report bound is 205 cycles of drain, one of ring room, 32 of feed and
204 of wait, and the pulse comes in the last cycle of the wait. A job
refused by a stream mismatch or marked by a flush takes the same path from
the check state.
The queue bound adds to the 442 cycles in the report states the idle
cycle, 34 cycles of load and two cycles of abort state. Together with the abort wait this means that a job
in the queue never waits forever while the engine is idle. It waits for
the job ahead of it to run, which the chain units decide, and then for at
most 479 cycles.

``ctl_progress:reach`` runs the same harness with one push in cycle 2,
idle units and immediate ``pk_done`` and ``gpc_done``, and asserts that no
report is ever written. abc bmc3 breaks this at cycle 125, so the
assumptions leave the normal path of a job open.

Chain units
~~~~~~~~~~~

Each unit harness (``mgn_<unit>_prog_formal``) starts a job only while the
unit is idle and never aborts in the same cycle. After ``ctl_job_abort``
the unit must show idle within the bound below, unless a new job starts.
Register accesses, upstream data and every descriptor field stay free,
with one exception: in ``mgn_det`` a register write may start a debug read
of the grid whenever the scan is idle, which holds the unit for three
cycles, so the det harness allows no register request during the wait.
The det and wipe harnesses also assert that their dump FIFO and update
queue hold at most 8 words, which induction does not see alone.

The harnesses share their control side. Each includes its clock, reset,
register bus and job inputs from ``mgn_unit_formal_ports.svh`` and
instantiates ``mgn_job_formal``, which holds the reset, the start rules
and the abort count. The count and its assertion are ``mgn_bound_formal``,
a counter of the cycles in a phase with the bound as a parameter, which
the det, pk and gpc harnesses also use for their done bounds. The logs
therefore name the abort bound ``u_job.u_abort.g_check.bounded`` and a
done bound ``u_done.g_check.bounded``.

.. list-table::
   :header-rows: 1
   :widths: 14 36 18 14 18

   * - Unit
     - Idle after ``ctl_job_abort``
     - Engine
     - Depth
     - Bound tight
   * - ``mgn_cgen``
     - next cycle
     - smtbmc, Yices
     - k = 4
     - yes
   * - ``mgn_wipe``
     - within 9 cycles (update queue drains)
     - smtbmc, Yices
     - k = 13
     - not known
   * - ``mgn_fft``
     - within 2 cycles
     - smtbmc, Yices
     - k = 6
     - yes
   * - ``mgn_det``
     - within 10 cycles (dump FIFO drains)
     - smtbmc, Yices
     - k = 4
     - not known
   * - ``mgn_pk``
     - next cycle
     - smtbmc, Yices
     - k = 4
     - yes
   * - ``mgn_gpc``
     - within 7 cycles (fixed abort count of 5)
     - smtbmc, Yices
     - k = 10
     - yes

A bound is tight where one cycle less failed with a trace from reset, or
where it is the next cycle. For ``mgn_wipe`` a bound of 8 cycles failed
only in the induction step, which may start from an unreachable state,
and for ``mgn_det`` no shorter bound was tried.

Only ``mgn_det``, ``mgn_pk`` and ``mgn_gpc`` have a job-level done. We count
each from the event that lets it happen, because the time from the start
depends on the whole chain:

* ``mgn_gpc`` from ``det_done``, one job at a time and no taps after
  ``det_done``. A job without confirmation raises ``gpc_done`` exactly 2
  cycles later (``gpc_prog:follow``). For the smallest GPCDD job (M = 2,
  one candidate) we state 4,096 cycles, with up to 512 taps still in the
  FIFO, but ``gpc_prog:done`` has no answer (see `Undecided`_).
* ``mgn_pk`` from ``det_done``, which must follow ``det_acc_done`` once per
  job. ``pk_prog:done`` proves 256 cycles, though the proof is fragile
  (see `Undecided`_). A first run with 121 cycles failed with a trace in which ``det_done`` comes 16
  cycles after the start, while the reference tick is still being
  computed, and ``pk_done`` follows more than 121 cycles later. That is a
  bound too small for such an early ``det_done``, not a fault, because in
  a real job the grid takes far longer than the tick.
* ``mgn_det`` from the last frame (``fft_out_eof`` with ``fft_out_last``)
  at the smallest grid: N = 256, one rotation, one sub-offset, one plane,
  no segments and no dump, with ``pk_zone_req`` within 6 cycles of
  ``det_acc_done`` as ``mgn_pk`` gives it and no register requests. We
  state 4,096 cycles, but ``det_prog:done`` has no answer.

The wipe, transform and code generator units have no done of their own.
They go idle when the next unit has taken their last block, which the
chain's own order decides.

.. list-table::
   :header-rows: 1
   :widths: 20 28 14 12 12 14

   * - Job
     - Property
     - Engine
     - Depth
     - Result
     - Time
   * - ``ctl_drain:prove``
     - ``drain_bounded`` and 14 helpers
     - smtbmc, Bitwuzla
     - k = 2
     - proved
     - 64 s (38 s)
   * - ``ctl_progress:prove``
     - Report, dispatch and queue bounds, 25 helpers
     - smtbmc, Yices
     - k = 2
     - proved
     - 3 s (2 s)
   * - ``ctl_progress:reach``
     - A job reaches its report
     - abc bmc3
     - up to 160 cycles
     - witness at cycle 125
     - 72 s (73 s)
   * - ``<unit>_prog:abort``
     - Abort bound of each unit (six jobs)
     - smtbmc, Yices
     - as above
     - proved
     - 2 to 14 s each (28 s in all)
   * - ``gpc_prog:follow``
     - ``gpc_done`` 2 cycles after ``det_done``
     - smtbmc, Yices
     - k = 4
     - proved
     - 5 s (3 s)
   * - ``gpc_prog:done`` (by hand)
     - ``gpc_done`` within 4,096 cycles, smallest GPCDD job
     - abc pdr
     - unbounded
     - no answer
     - stopped after 15 min
   * - ``pk_prog:done`` (by hand)
     - ``pk_done`` within 256 cycles of ``det_done``
     - abc pdr
     - unbounded
     - proved
     - 309 s (298 s)
   * - ``det_prog:done`` (by hand)
     - ``det_done`` within 4,096 cycles of the last frame, smallest grid
     - abc pdr
     - unbounded
     - no answer
     - stopped after 15 min

Undecided
~~~~~~~~~

The done bounds of ``mgn_gpc`` and ``mgn_det`` gave no answer in two
attempts each, so they are stated but not proved. The done bound of
``mgn_pk`` was proved once, on the harness as it stands, while the same
property on the harness before its counters moved into
``mgn_bound_formal`` (the same logic, its nets in another order) ran into
the 15-minute limit. The proof therefore depends on the order in which abc
pdr takes the model. All three jobs are left out of ``make formal`` and
run by hand (``make formal-gpc_prog-done``, ``make formal-pk_prog-done``,
``make formal-det_prog-done``). Their twins still run in every
simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Job
     - Best result
   * - ``gpc_prog:done``
     - abc pdr reached frame 830 without a counterexample and without an
       invariant, stopped at 15 minutes. A bound of 11 cycles fails with a
       trace at cycle 17, and a bound of 2,053 cycles gave no answer in 10
       minutes.
   * - ``pk_prog:done``
     - Proved with 256 cycles at frame 178 in 5 minutes. Earlier runs with
       256 cycles reached frame 168 in 10 minutes and, on the harness
       before the shared counter, frame 179 in 15 minutes, both without an
       answer. With 121 cycles abc pdr found the trace described above at
       cycle 140 (12 minutes).
   * - ``det_prog:done``
     - abc pdr reached frame 421 in 15 minutes without a counterexample
       and without an invariant. The trace to the bound needs a whole job
       of 256 points first, so a bounded search from reset was not tried.

Also undecided: whether the wipe and det abort bounds are tight. The run
itself, from ``ctl_job_start`` to ``pk_done``, is not bounded at all,
because it depends on the snapshot and on every unit's data, and the
queue wait above starts only once the job ahead has finished.

Checker twins
~~~~~~~~~~~~~

Every bound above has a twin in the unit's checker, so each simulation
checks it too. The twins carry the names used here, ``abort_bounded`` and
``done_bounded`` for the chain units, which the harnesses assert through
``mgn_bound_formal``. ``mgn_ctl_progress_chk`` (in
``mgn_ctl_chk.sv``) counts the writer's drain and the same three phases.
It checks a phase only
while the slave keeps to the limits above and ``RING_ROOM`` and the
holding store are free, because a slower slave or a full ring stretches
the phase legally. The checker of each chain unit holds ``abort_bounded``,
and the det twin ends its check at a register request as the proof does.
``mgn_gpc_chk`` holds ``follow_done_bounded`` and ``done_bounded``, the
latter only for a GPCDD job with M = 2 and one candidate and no tap after
``det_done``.
``mgn_pk_chk`` holds ``done_bounded`` at the stated 256-cycle bound of
``pk_prog:done``, counted from a ``det_done`` that follows
``det_acc_done``, and ``mgn_det_chk`` holds ``done_bounded`` at the stated
bound of ``det_prog:done`` for a job at the smallest grid, ending its check
at a register request or a zone request later than 6 cycles. These three
done twins check bounds that are not proved.

The chain-unit twins are instances of ``mgn_cycle_bound_chk``
(``dv/checkers/mgn_cycle_bound_chk.sv``), named after the bound they hold.
It counts the cycles from a start event until the event that ends the wait
and asserts the count against the bound while the unit's condition holds,
so a failure shows the twin's name in its scope (for example
``u_mgn_pk_chk.done_bounded.held``). Each unit checker takes its bounds as
parameters (``AbortBound``, ``DoneBound`` and, in ``mgn_gpc_chk``,
``FollowBound``).

Seeded bugs
-----------

To see that the proofs can fail, we ran them on copies of the RTL with one
change each. Every change but the burst issue at four in flight and the
unsigned read checks made a proof fail, and the unsigned read checks made
the replay cover fail.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Change
     - Outcome
   * - Reader read checks with plain unsigned compares, as before the tick
       order (run at 20.46 Msps)
     - ``snap_replay:window_20m`` and ``onword_20m`` still pass, because an
       unsigned compare never grants a read while the held ticks straddle
       the wrap: the reader waits or ends with the lapped error, which is
       safe. ``snap_replay:cover`` fails, with
       ``cover_rd0_reads_across_wrap`` unreached in 14 cycles. The stall
       and the wrong error are caught by the snapshot bench
       (``windows_across_the_tick_wrap``) and ``test_top_tick_wrap``.
   * - Reader lapped check lets a tick one below the oldest through (run
       at 4.092 Msps)
     - ``snap_replay:onword_4m`` fails (``lemma_rd0_on_watch`` in the
       induction step). ``replay_4m`` assumes that lemma and still passes.
       Run again with the tick order: ``window_4m`` fails
       (``lemma_reader_in_window`` of reader 0) and ``onword_4m`` fails
       (``lemma_rd1_on_watch``), both in the induction step.
   * - A cancel is ignored while the divider runs
     - ``snap_bound:prove`` fails (``cancel_ends_read`` in the induction
       step)
   * - A reader keeps one word fetched or in flight instead of two
     - ``snap_bound:prove`` fails (``time_gaps`` in the induction step),
       and a 50-cycle search with the helpers removed breaks
       ``read_ends_in_time`` at cycle 13
   * - Page room one beat too large
     - ``no_page_cross`` fails
   * - Queue leaves the drain state without waiting for the writer
     - ``inv_writer_quiet`` fails
   * - Job sequence number one too high
     - ``inv_job_seq`` fails
   * - Burst issue allowed at four in flight (``<=`` for ``<``)
     - still proved, because the length and tag FIFOs (four entries
       each) also stop a fifth burst
   * - Abort timer stops counting
     - ``ctl_order:abort_wait`` fails (``inv_abort_timer`` in the
       induction step)
   * - The lost flag of a channel is set by an accepted dump instead of
       cleared
     - ``lpa_queue:prove`` fails (``inv_lost_flags``)
   * - The lost mark of channel 0 goes on every accepted dump
     - ``lpa_queue:prove`` fails (``inv_ram``)
   * - The head stays valid after a pop, so the engine would take a dump
       twice
     - ``lpa_queue:prove`` fails (``inv_head``, ``inv_ram``)
   * - The engine handles a stale dump instead of dropping it
     - ``lpa_engine:prove`` fails (``inv_in_hand``)
   * - The drain state also waits for idle units
     - ``ctl_progress:prove`` fails (``inv_drain_max``)
   * - The planner keeps the last word of a closed stream when it is alone
     - ``ctl_drain:prove`` fails (``inv_work``)
   * - The abort count of ``mgn_gpc`` one higher
     - ``gpc_prog:abort`` fails in the induction step
   * - A code jump waits one cycle less after its request
     - ``trk_jump:prove`` fails (``inv_wait`` in the induction step)
   * - A stop or start no longer cancels a pending jump
     - ``trk_jump:prove`` fails (``pending_matches`` in the induction
       step)
   * - One half-period table word one below its rounded value (``BOC_K``
       6)
     - ``trk_jump:prove`` fails (``inv_rest`` in the induction step)
   * - The largest slice halved to 2^26
     - ``trk_jump:progress`` fails (``slice_by_step_rule`` in the
       induction step)
   * - The side-peak monitor no longer waits after its request
     - ``lpa_spm:prove`` fails (``wait_matches_record`` in the induction
       step)
   * - A request also under override
     - ``lpa_spm:prove`` fails (``request_unless_override``)
   * - The queue no longer carries the ``JUMP`` flag of a dropped dump (the
       queue before commit ``8fda464``)
     - ``lpa_queue:prove`` and ``lpa_wait:prove`` fail (``entry_as_offered``
       in the induction step). With the three carry checks of the queue
       harness taken out of the copy as well, ``lpa_wait:prove`` fails on
       ``inv_queue`` in the induction step. The lpa bench's
       ``side_peak_jump_dump_dropped`` fails on the ``JUMP`` flag of the
       queued dump, and with that check taken out, on the missing second
       request. ``push_carries_jump`` and the queue checker's
       ``pop_in_order`` report the dump too.
   * - A dropped dump without the ``JUMP`` flag clears its channel's jump
       flag
     - ``lpa_queue:prove`` fails (``jump_mark_by_drop``)
   * - The monitor also ends a wait at a dump with the lost mark (the rule
       of the retired ``lost_wait``)
     - ``lpa_wait:prove`` fails (``early_dump_ignored`` in the induction
       step)

Checker correspondence
----------------------

The snapshot assertions ``rd0_reads_written_sample`` and
``rd1_reads_written_sample`` exist under the same names in
``dv/checkers/mgn_snap_chk.sv``, where the check of the held ticks takes
the session's step, so they cover every rate. The same file holds
``cancel_ends_read`` in ``mgn_snap_rd_chk``, bound to both readers with
the cancel each one sees (``wipe_rd_cancel`` or ``ctl_job_abort`` for
reader 0, ``icm_rd_cancel`` or ``RD1_CMD.CANCEL`` for reader 1), and
``read_ends_in_time`` in ``mgn_snap_rd_bound_chk``, which is bound into
every ``mgn_snap_reader`` and keeps the same count, mark and bound as the
harness. Both pass in ``make test-snap`` (seeds 1 and 2). To see that the
bench reaches them, we ran seed 1 once on a copy of the checker with the
bound two cycles lower and the cancel check moved into the cancel cycle.
The bound then failed on nine clean reads (of 40 to 8,000 samples) and the
cancel check on two cancels. ``mgn_ctl_chk.sv`` holds
``a_seq_matches_pushes``, ``a_report_in_order``, ``a_jobs_conserved``,
``a_report_after_dump``, ``a_flight_max``, ``a_aw_fields``,
``a_no_page_cross``, ``a_w_after_aw`` and ``a_wlast_position``, which match
the proved properties of the same names. The checker's ``a_flight_max``
does not count an address that is still offered. The checker tells report
bursts by the writer's own tag (``u_axi.aw_report_q``), while the harness
takes the kind from ``ctl_wr_start_report``.

The code jump and side-peak monitor rules have twins under their proof
names. ``mgn_trk_jump_chk`` (in ``dv/checkers/mgn_trk_chk.sv``) holds
``one_jump_per_channel``, ``jump_begins_after_delay``,
``jump_begins_at_first_sample``, ``cancel_before_begin``,
``refused_changes_nothing`` (the direction is kept and no jump becomes
pending) and ``jump_samples_bounded``, which checks the ceil(J / 2^27)
samples of every jump whose slices were all whole. ``mgn_trk_lane_chk``
holds ``jump_only_in_run`` and ``dump_flag_iff_slewed`` on the real lane,
which covers the lane wiring that the jump harness models.
``mgn_lpa_spm_chk`` holds ``hold_bounded`` (20 cycles), ``request_on_time``,
``one_request_per_window``, ``no_judgement_while_waiting``, a
``wait_matches_requests`` that keeps its own record of the waiting
channels, and ``status_counts_events`` and ``status_direction_of_request``
for ``SPM_STATUS``. ``make test-trk`` (21 tests), ``make
test-trk-verilator`` (21 tests) and ``make test-lpa`` (17 tests) pass with
them, seed 1. To see that the benches reach them, we ran copies of the
checkers with one rule made stricter. ``hold_bounded`` at 19 cycles
failed in ``side_peak_wins``. Under Verilator, ``jump_samples_bounded``
with one sample less failed at sample 16 of a BOC(1,1) jump,
``jump_begins_after_delay`` with no begin allowed failed on a jump that
began 6 cycles after its request, and ``dump_flag_iff_slewed`` with the
flag forbidden failed in ``code_jump``.

``mgn_ctl_abort_chk``, at the end of ``mgn_ctl_chk.sv``, holds
``abort_wait_bounded`` at the real abort wait of 65,536 cycles.
``dv/checkers/mgn_lpa_queue_chk.sv``
and ``dv/checkers/mgn_lpa_engine_chk.sv`` hold the queue and engine
assertions under the names of the proofs. The queue checker keeps every
accepted dump whole in a queue of its own, with the lost mark and the
``JUMP`` flag it must carry, so it compares all 410 bits of the dump the
engine takes, where the proof follows a number and two marks.
``mgn_lpa_chk`` holds the jump flags themselves (``drop_keeps_jump``,
``push_carries_jump`` and ``push_clears_jump``). ``lpa_wait`` has no twin
of its own, because its properties follow from the queue checker and the
monitor's ``no_judgement_while_waiting`` and ``wait_matches_requests``
under the tracking unit's flagging rule.
