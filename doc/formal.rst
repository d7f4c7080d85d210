Formal proofs
=============

We prove two properties of the block with SymbiYosys, because simulation
reaches them rarely: snapshot replay never returns a sample that capture
has not written or has already overwritten, and the control unit never
loses, duplicates or reorders a job, a grid dump or a report. Each proof
runs on a small harness in ``dv/formal`` that instantiates the unchanged
RTL, leaves every input free apart from the assumptions listed below, and
states the properties as plain clocked assertions. The same properties
exist as concurrent SVA in the bound checkers, so every simulation run
checks them too.

Running the proofs
------------------

``make formal`` runs every job and fails unless each one ends with its
expected result. A failed, undecided (induction counterexample), timed
out (15 minutes) or errored proof fails the target, and so does a reach
job that finds no witness or breaks the wrong assertion. Work directories
go to ``build/formal/<sby>_<task>``, and each job's log sits next to its
directory. The jobs are independent, so ``make -j5 formal`` runs them
side by side.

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
     - Replay against capture (two assertions, 13 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 2
     - proved
     - 3.8 min
   * - ``snap_replay:cover``
     - Both readers read the watched word, reader 0 waits for capture
     - smtbmc, Bitwuzla
     - 14 cycles
     - reached at cycle 12
     - 22 s
   * - ``ctl_order:prove``
     - Job, report and burst ordering (10 assertions, 15 helpers)
     - smtbmc, Bitwuzla
     - k-induction, k = 4
     - proved
     - 9 s
   * - ``ctl_order:reach_report``
     - A report after a dump burst answered with an error
     - abc bmc3
     - up to 200 cycles
     - witness at cycle 134
     - 48 s
   * - ``ctl_order:reach_flight``
     - Four bursts in flight
     - abc bmc3
     - up to 200 cycles
     - witness at cycle 110
     - 84 s

Times are wall clock from one ``make -j5 formal`` on the shared 8-core
build machine, which took 3.9 minutes in all while other work was running.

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
* both streams run at 20.46 Msps, so R = 1.

The rate assumption is there because the induction helpers relate ticks to
word addresses by subtraction and bit selection. With R = 5 or 10 the
reader divides the tick distance in a radix-4 loop, and a helper for that
loop is not written yet.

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
       ticks of that write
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

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Helper
     - Invariant
   * - ``inv_last``, ``inv_t0_range``
     - T0 and ``LAST_TICK`` are in range, and ``LAST_TICK`` is lane 7 of a
       word at or after T0
   * - ``inv_unwrapped``, ``inv_wrapped``, ``inv_oldest``
     - Before the first lap the newest word is at most word 32,766 and the
       oldest held tick is T0, after it the oldest held tick is
       ``LAST_TICK`` − 262,143
   * - ``inv_pending``
     - A word in the write stage is the one that follows ``LAST_TICK``,
       at the address its ticks give
   * - ``inv_filling``
     - The word being filled starts one word after the pending one, and
       its pointer and lane match the expected tick
   * - ``inv_watch``
     - If W is held, its shadow tick is exactly where the newest write and
       the address distance put it
   * - ``inv_reader_*``
     - In setup, divide and run, with no session start since setup, the
       reader's start offset and issue tick agree with T0 and with its
       word address and lane

Not proved
~~~~~~~~~~

* Rates of 4.092 and 2.046 Msps (R = 5 and 10). The divider and the
  windows at these rates are covered by simulation only. Bounded model
  checking of the full unit with free rates got no further than cycle 14
  in several minutes with either Yices or Bitwuzla, while the first read
  at these rates needs about 30 cycles.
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

Not proved
~~~~~~~~~~

* The APB front end, the register block (ring and holding registers,
  interrupts, the held report copy) and the descriptor check.
* The data words themselves. Report contents, dump data and their order in
  memory are checked by simulation.
* The 65,536-cycle abort bound and the flush of queued jobs, beyond what
  the ordering properties cover.
* Progress. Nothing here shows that a job is ever reported, only that no
  job is lost, duplicated or reordered on the way. A bounded-progress run
  under a fair environment (every unit idle, ring room, AW and W stalls of
  at most two cycles, responses within two cycles, ``pk_done`` within 64
  cycles, and a bound of 640 cycles per job) ran with abc pdr for more
  than 20 minutes without a result, so it is not part of ``make formal``.
  Long jobs and back-pressure are covered by the control bench.
* The sequence numbers wrap after 2^32 jobs. The proof allows this, and
  ``report_in_order`` only requires that a report's job was pushed.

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

Checker correspondence
----------------------

The snapshot assertions ``rd0_reads_written_sample`` and
``rd1_reads_written_sample`` exist under the same names in
``dv/checkers/mgn_snap_chk.sv``. ``mgn_ctl_chk.sv`` holds
``a_seq_matches_pushes``, ``a_report_in_order``, ``a_report_after_dump``,
``a_flight_max``, ``a_aw_fields``, ``a_no_page_cross``, ``a_w_after_aw`` and
``a_wlast_position``, which match the proved properties of the same names.
``jobs_conserved`` has no counterpart there yet (``a_queue_count`` is
weaker), and the checker's ``a_flight_max`` does not count an address that
is still offered. The checker tells report bursts by the writer's own tag
(``u_axi.aw_report_q``), while the harness takes the kind from
``ctl_wr_start_report``.
