Formal proofs
=============

We prove with SymbiYosys the properties of the block that simulation
reaches rarely:

* snapshot replay never returns a sample that capture has not written or
  has already overwritten, at 20.46 Msps (the jobs for 4.092 and
  2.046 Msps exist but have not given an answer),
* the control unit never loses, duplicates or reorders a job, a grid dump
  or a report, and its abort wait ends after 65,536 cycles whatever the
  units do,
* the loop-assist dump queue hands every accepted dump to the engine once,
  in order and with the right lost mark,
* the loop-assist engine makes at most one NCO update per dump, for the
  dump's own channel and generation.

A bounded search also looks for the report bound after a job's run. Each
proof runs on a small harness in ``dv/formal`` that instantiates the
unchanged RTL, leaves every input free apart from the assumptions listed
below, and states the properties as plain clocked assertions. The same
properties exist as concurrent SVA in the bound checkers, so every
simulation run checks them too.

Running the proofs
------------------

``make formal`` runs every job of the table but the two marked by hand,
and fails unless each one ends with its expected result. A failed, undecided (induction counterexample), timed
out (30 minutes for the snapshot jobs, 15 for the others) or errored proof
fails the target, and so does a reach job that finds no witness or breaks
the wrong assertion. Work directories go to ``build/formal/<sby>_<task>``,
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
   * - ``snap_replay:prove``
     - Replay against capture at 20.46 Msps (two assertions, 14 helpers
       and 8 for each reader)
     - smtbmc, Bitwuzla
     - k-induction, k = 2
     - proved
     - 8.7 min (3.0 min)
   * - ``snap_replay:prove_4m`` (by hand)
     - The same at 4.092 Msps
     - smtbmc, Bitwuzla
     - k-induction, k = 2
     - base case passes, induction step unfinished
     - stopped after 31 min (11.3 min)
   * - ``snap_replay:prove_2m`` (by hand)
     - The same at 2.046 Msps
     - smtbmc, Bitwuzla
     - k-induction, k = 2
     - base case passes, induction step unfinished
     - stopped after 31 min (11.5 min)
   * - ``snap_replay:cover``
     - Both readers read the watched word, reader 0 waits for capture
     - smtbmc, Bitwuzla
     - 14 cycles
     - reached at cycle 12
     - 60 s (16 s)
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
     - witness at cycle 134
     - 144 s (28 s)
   * - ``ctl_order:reach_flight``
     - Four bursts in flight
     - abc bmc3
     - up to 200 cycles
     - witness at cycle 110
     - 308 s (62 s)
   * - ``lpa_queue:prove``
     - Dump queue order, lost marks and level (four assertions, eleven
       helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 3
     - proved
     - 108 s (21 s)
   * - ``lpa_queue:cover``
     - A marked dump leaves the queue, a dump is dropped at a full queue
     - smtbmc, Bitwuzla
     - 40 cycles
     - reached at cycles 6 and 34
     - 168 s (42 s)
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

Times are wall clock from single runs on the shared 8-core machine while
its load average stood between 25 and 35, with the processor time of the
solvers in brackets where it was recorded. On an idle machine a job takes
about its processor time.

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
* stream ticks stay at or below 2^47 − 1, so no tick sum wraps,
* both streams run at the rate of the job: 20.46 Msps (R = 1) in
  ``snap_replay:prove``, 4.092 Msps (R = 5) in ``snap_replay:prove_4m``
  and 2.046 Msps (R = 10) in ``snap_replay:prove_2m``.

The rate is fixed for a whole run, because the helpers then multiply
sample numbers by a constant. A run with a free rate per stream did not
finish its induction step in 10 minutes. In the block a rate change raises
the stream's gap flag and so starts a new session, which means each
session has one rate and would be covered by the run of that rate.

Only the run at 20.46 Msps has an answer. At 4.092 and 2.046 Msps the
base case passes and the induction step was still running when we
stopped it, after up to 31 minutes of wall time and 11 minutes of
processor time, with Bitwuzla and with Yices, and with the divider helper
written both with variable and with constant shifts. These two jobs
are left out of ``make formal`` and run by hand (``make
formal-snap_replay-prove_4m``, ``make formal-snap_replay-prove_2m``). At
R = 1 the reader skips the divider, so the helpers that the slower rates
add (``inv_reader_taken``, ``inv_reader_radix``, ``inv_reader_count`` and
``inv_reader_finish``) are the likely cost. A job per reader, each with
only its own reader's helpers, gave no answer in 11 minutes (4 minutes of
processor time) either.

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
hold in every reachable state. They are proved along with the property.
To relate ticks to addresses at any R, the harness counts sample numbers
in the session next to the RTL: the first sample of the next word to
commit, the next sample to be taken and, per reader, the dividend the
divider took, the full quotient it builds and the sample number of the
next word to fetch. Every tick is then T0 plus R times a sample number,
and a word address is that number divided by eight.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Helper
     - Invariant
   * - ``inv_step``, ``inv_rate_*``
     - The capture step and the readers' steps are the rate's R once a
       session exists
   * - ``inv_numbers``, ``inv_unwritten``, ``inv_t0_range``
     - Sample numbers are word-aligned where they must be, and T0 plus R
       times each number stays below 2^48
   * - ``inv_last``
     - ``LAST_TICK`` is the tick of the last sample of the last committed
       word
   * - ``inv_unwrapped``, ``inv_wrapped``, ``inv_oldest``
     - Before the first lap the newest word is at most word 32,766 and the
       oldest held tick is T0, after it the oldest held tick is
       ``LAST_TICK`` − 262,143 R
   * - ``inv_pending``
     - A word in the write stage is the one that follows ``LAST_TICK``,
       at the address its sample number gives
   * - ``inv_filling``
     - The word being filled starts one word after the pending one, and
       its pointer, lane and expected tick match the next sample number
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

Not proved
~~~~~~~~~~

* Rates of 4.092 and 2.046 Msps (R = 5 and 10), whose jobs gave no
  answer, and a trace with sessions at two rates. The readers' windows at
  these rates are covered by simulation and by the bound checker.
* The data path from the RAM to the reader output (the read pipeline, the
  two-word buffer and the lane order). The RAM data is free, so the proof
  says nothing about which bits come out.
* Error codes and their timing, ``snap_rdK_last``, one-shot mode events
  and the register window.
* A 48-bit tick wrap, which the assumption above excludes.

Control ordering
----------------

Harness
~~~~~~~

``mgn_ctl_formal`` instantiates ``mgn_ctl_queue`` and ``mgn_ctl_axi``,
wired as in ``mgn_ctl``. The APB front end, the register block and the
descriptor check stay outside, and their outputs to these two modules are
free inputs. The queue RAM is replaced by ``dv/formal/lib/mgn_ram_2p.v``
with free read data, so every descriptor the queue loads is arbitrary.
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
at an idle flag: drain waits for the writer to empty, ring room for
``RING_ROOM`` and a free holding store, the feed for the writer to take 32
words and the last state for the writer to empty again. So a unit that
never goes idle delays the report by the 65,536 cycles proved above and
no more, and the report is written as soon as the slave and the ring
allow it. This step is read from the RTL, not proved.

A proof of an end-to-end bound from the end of a run to the report, under
a slave whose stalls and response waits last at most one cycle, was tried
at ``ABORT_WAIT_W`` = 2 and did not finish. The first job cannot leave its
run before cycle 72 (32 cycles to copy the descriptor in, 34 to read it
back), so a bounded search from reset needs well over 170 cycles. abc
bmc3 reached cycle 175 in 9 minutes and then spent 15 minutes on cycle 176
without an answer. abc pdr gave no answer in 4 minutes, nor did a bounded
search from any state that satisfies the ordering invariants (19 cycles in
3 minutes), nor one on the writer alone for the drain of a stream (cycle
71 in 2 minutes). These times are from the shared machine under heavy
load. Searches with lower bounds found jobs still without their report
75 cycles after the run at ``ABORT_WAIT_W`` = 2, so the bound there is
above 74 cycles.

Not proved
~~~~~~~~~~

* The APB front end, the register block (ring and holding registers,
  interrupts, the held report copy) and the descriptor check.
* The data words themselves. Report contents, dump data and their order in
  memory are checked by simulation.
* The flush of queued jobs, beyond what the ordering properties cover.
* A bound from the end of a run to its report (see above), and progress
  before it: the wait of a queued job for idle units, ring room and the
  jobs ahead of it, and the run itself.
* The sequence numbers wrap after 2^32 jobs. The proof allows this, and
  ``report_in_order`` only requires that a report's job was pushed.

Loop-assist dump queue
----------------------

Harness
~~~~~~~

``mgn_lpa_queue_formal`` instantiates ``mgn_lpa_queue`` with the flop
build of ``mgn_ram_2p`` at its real size: 32 dumps of 280 bits, the lost
flag of each of the 24 channels, the registered head and the two-cycle RAM
read. The tracking unit (a dump of any channel below 24 in any cycle) and
the engine (a pop in any cycle) are free. The harness numbers the dumps
the queue accepts and writes that number into six bits of each dump (in
its early in-phase field), and a seventh bit holds the lost mark the dump
must leave with: set when the tracking unit marked it, or when a dump of
the same channel was dropped after the channel's last accepted dump. The
other 273 bits are free and play no part. The assumptions are only the
reset in the first cycle and the numbering itself.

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
   * - ``queue_holds_accepted``
     - The level equals the accepted dumps that have not left, at most 32

The eleven helpers tie the pointers, the unread count, the read in flight,
the head register and every unread RAM word to the numbering, and the
channel flags to the harness's own record of drops. ``lpa_queue:prove``
closes by k-induction at k = 3. ``lpa_queue:cover`` reaches a marked dump
leaving the queue and a drop at a full queue.

The queue proved is the one that carries the epoch number and the lost
mark in each dump. HOLD stops pops in the engine and is free here, like
every other reason the engine has not to pop.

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

Tracking unit
-------------

The tracking unit's side of the dump path (one dump per closed epoch, its
channel, length, epoch number and generation) has bound assertions only,
in ``mgn_trk_chk``. ``mgn_trk`` holds 24 channels in eight lanes with
their NCOs, five correlators each and code generator slices, and no RTL
parameter reduces the number of channels or lanes, so the unit cannot be
taken at a small size. A harness around one lane (``mgn_trk_lane``) would
need a model of the shared seek engine and the code generator slices, and
is not written.

Seeded bugs
-----------

To see that the proofs can fail, we ran them on copies of the RTL with one
change each. Every change but the last made the proof fail.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Change
     - Outcome
   * - Reader lapped check lets a tick one below the oldest through
     - ``rd1_reads_written_sample`` fails in the induction step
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

Checker correspondence
----------------------

The snapshot assertions ``rd0_reads_written_sample`` and
``rd1_reads_written_sample`` exist under the same names in
``dv/checkers/mgn_snap_chk.sv``, where the check of the held ticks takes
the session's step, so they cover every rate. ``mgn_ctl_chk.sv`` holds
``a_seq_matches_pushes``, ``a_report_in_order``, ``a_jobs_conserved``,
``a_report_after_dump``, ``a_flight_max``, ``a_aw_fields``,
``a_no_page_cross``, ``a_w_after_aw`` and ``a_wlast_position``, which match
the proved properties of the same names. The checker's ``a_flight_max``
does not count an address that is still offered. The checker tells report
bursts by the writer's own tag (``u_axi.aw_report_q``), while the harness
takes the kind from ``ctl_wr_start_report``.

``mgn_ctl_abort_chk``, at the end of ``mgn_ctl_chk.sv``, holds
``abort_wait_bounded`` at the real abort wait of 65,536 cycles.
``dv/checkers/mgn_lpa_queue_chk.sv``
and ``dv/checkers/mgn_lpa_engine_chk.sv`` hold the queue and engine
assertions under the names of the proofs. The queue checker keeps every
accepted dump whole in a queue of its own, with the lost mark it must
carry, so it compares all 280 bits of the dump the engine takes, where the
proof follows a number and a mark.
