Code generator (mgn_cgen)
=========================

``mgn_cgen`` makes ranging codes from two linear feedback shift registers
whose taps, initial states, lengths, short-cycle count and overlay all come
from the job descriptor. No PRN table is built in, so firmware programs
C/A, L5 and L2C codes, or short test codes, with the same fields. One
chip step is ``mgn_cgen_step``, which holds no state. The acquisition core
``mgn_cgen_core`` and the tracking lanes (``mgn_cgen_lane`` and its seek
engine ``mgn_cgen_seek``) keep their own registers and step them through
it. ``mgn_cgen`` wraps one core as the acquisition generator for
``mgn_wipe`` and holds the register window.

Shift register convention
-------------------------

Both registers are Fibonacci registers. Stages are numbered 1 to L
(L = ``G1_LEN`` or ``G2_LEN``, 1 to 27), and stage k is bit k−1 of the
state and of the ``G1_INIT`` and ``G2_INIT`` fields. On every chip step
each stage k takes the value of stage k−1, and stage 1 takes the XOR of
every stage k whose tap bit k−1 is set. The register's output is stage L.
Tap and state bits above L are ignored.

A polynomial 1 + x^a + ... + x^L, written as in the interface
specifications, therefore has tap bits a−1, ..., L−1 set. Output chip j
satisfies

    c(j + L) = XOR over taps k of c(j + L − k)

and the initial state holds the first L output chips, chip 0 in stage L
and chip L−1 in stage 1. Any code whose register obeys this recurrence can
be programmed by loading its first L chips, even when the interface
specification draws the register in another form.

Chip index and reloads
----------------------

The generator keeps a chip index i from 0 to ``GEN_LEN``. A step moves to
i + 1, and a step from i = ``GEN_LEN`` wraps to 0 and reloads both
registers with their initial states. ``G1_RESET`` short-cycles G1: G1 also
counts the chips since its last load, and the step that would make this
count equal ``G1_RESET`` reloads G1 with ``G1_INIT`` instead of shifting
it. A ``G1_RESET`` of 0 never reloads. Every load of G1 clears its count.

Output
------

``GEN_MODE`` selects the chip:

.. list-table::
   :header-rows: 1

   * - ``GEN_MODE``
     - Chip
   * - 0
     - G1 XOR G2 (Gold codes, L5)
   * - 1
     - G1 alone
   * - 2
     - CM/CL chip multiplex, G1 as CM and G2 as CL (below)
   * - 3
     - Memory code (:doc:`boc`), described under `Memory codes`_

A chip value of 1 is a code one (−1 in the replica).

CM/CL multiplex
~~~~~~~~~~~~~~~

In mode 2 the chip index counts chip pairs, so ``GEN_LEN`` and
``G1_RESET`` are in CM (or CL) chips. The ``L2C_SEL`` register picks the
output, and it is latched at job start. A job whose ``SLOT_KEEP`` field is
nonzero runs "both" whatever ``L2C_SEL`` holds.

.. list-table::
   :header-rows: 1

   * - ``L2C_SEL``
     - Chips per index
     - Behavior
   * - 0 (both)
     - 2
     - The first chip of index i is CM (slot 0) and the second is CL
       (slot 1). A step in slot 0 shifts G1 and moves to slot 1. A step in
       slot 1 shifts G2, moves to slot 0 and advances i.
   * - 1 (CM only)
     - 1
     - The chip is G1. A step shifts both registers and advances i.
   * - 2 (CL only)
     - 1
     - The chip is G2. A step shifts both registers and advances i.
   * - 3
     - 1
     - As 1

The G1 short cycle counts G1 shifts and the code wrap happens on the step
that leaves index ``GEN_LEN`` (in slot 1 for "both"). The three choices
keep index i aligned, so a CL-only generator at index i is in step with a
CM-only one at the same index. In "both" the 1,023 kchip/s stream starts
with a CM chip.

The slot is an output, ``cgen_acq_slot``, beside ``cgen_acq_chip``. It is
1 only in a CL slot of "both", and 0 in every other mode. ``mgn_wipe``
uses it with the job's ``SLOT_KEEP`` to write a zero for a dropped slot,
so the generator itself never changes a chip. ``SLOT_KEEP`` is latched
here too, and the ``STATUS`` register shows it.

We call 2i + s the position of chip index i in slot s with both codes,
and i in every other case. A step moves the position by one, and the
code is 2 × (``GEN_LEN`` + 1) positions long with both codes and
``GEN_LEN`` + 1 otherwise.

Overlay
-------

The overlay period p counts completed code periods modulo ``OVL_LEN`` and
is 0 after a load. With ``OVL_EN`` set and ``OVL_LEN`` from 1 to 20, the
overlay bit of the current chip is ``OVERLAY`` bit p. With ``OVL_EN``
clear or ``OVL_LEN`` = 0 it is 0. The overlay bit is a separate output,
and the chip does not include it.

Load and seek
-------------

A load (``wipe_gen_load``) sets both registers to their initial states,
the index, slot, counts and overlay period to zero, and then steps the
generator at one chip index per clock until the index equals the target
(``wipe_gen_chip``). With both codes a seek step shifts both registers
and so moves one chip pair, two positions. ``cgen_acq_ready`` is low from
the cycle after the load until the seek has arrived. With the load pulse
in cycle c, a seek to chip index t raises ``ready`` in cycle c + t + 2, in
every mode. A target above ``GEN_LEN`` seeks to chip 0. The seek stops in
slot 0.

After the seek, ``cgen_acq_chip`` and ``cgen_acq_ovl`` show chip t, and
each ``wipe_gen_step`` pulse moves to the next chip, which the outputs
show in the next cycle. A step while ``ready`` is low is ignored. A load
during a seek restarts it.

Seeking the CL code to chip 767,000 takes 767,002 cycles (12.5 ms), and
the tracking slices have a faster seek engine of their own.

Bookmark
--------

A code-planes job (``CODE_PLANES`` set) would need a long seek at the start
of every pass, so the generator keeps one bookmark. A ``wipe_gen_mark``
pulse copies the whole state (both registers, index, slot, G1 count and
overlay period) that the outputs show in the mark cycle into the
bookmark. A
``wipe_gen_restore`` pulse copies the bookmark back and then behaves as a
load whose seek has already arrived. With the restore in cycle c, ``ready``
is low in cycle c + 1 and high in cycle c + 2, and the outputs show the
bookmarked chip from cycle c + 1. A mark or a restore while a seek runs
is ignored. A step must not come in a mark cycle. ``ctl_job_start`` clears
the bookmark to the state of a load at chip 0.

``mgn_wipe`` loads the generator at ``CODE_PHASE`` once, for the first code
block of the job. It marks the bookmark after the last point of plane 0 in
every pass, which is where plane 0 of the next pass starts, and restores
it before plane 0 of every later pass. So only the first pass waits for a
seek. The generator runs on through every other code block, and the chip
index wraps at ``GEN_LEN`` as it does for single steps.

Jobs
----

At ``ctl_job_start`` the unit latches ``GEN_CTRL``, ``GEN_LEN``,
``G1_TAPS``, ``G1_INIT``, ``G2_TAPS``, ``G2_INIT``, ``G1_RESET`` and
``OVERLAY`` from the descriptor, together with ``L2C_SEL``, and clears
``ready``. ``ctl_job_abort`` stops a seek and clears ``ready``. The unit
also latches ``SLOT_KEEP`` (``GEN_CTRL`` [21:20]).
``cgen_idle`` is low only while a seek runs.

Programming the standard codes
------------------------------

The examples below follow this convention. Values in octal or binary are
those of the interface specifications.

C/A (*IS-GPS-200*, Section 3.3.2.3). G1 = 1 + x^3 + x^10 and G2 = 1 + x^2
+ x^3 + x^6 + x^8 + x^9 + x^10, both 10 stages, ``GEN_MODE`` 0,
``GEN_LEN`` 1022, ``G1_RESET`` 0.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``G1_TAPS``
     - ``0x204`` (stages 3 and 10)
   * - ``G1_INIT``
     - ``0x3FF``
   * - ``G2_TAPS``
     - ``0x3A6`` (stages 2, 3, 6, 8, 9, 10)
   * - ``G2_INIT``
     - The first ten chips of the PRN's delayed G2 sequence, chip 0 in
       stage 10. Since G1 starts at all ones, this is the complement of the
       first ten C/A chips of *IS-GPS-200*, Table 3-Ia, read with the first
       chip in bit 9. For PRN 1 (octal 1440) it is ``0x0DF``.

L5 I5 and Q5 (*IS-GPS-705*, Section 3.3.2.1). XA = 1 + x^9 + x^10 + x^12 +
x^13 in G1 and XB = 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13 in
G2, 13 stages each, ``GEN_MODE`` 0, ``GEN_LEN`` 10229, ``G1_RESET`` 8190,
``G1_TAPS`` ``0x1B00``, ``G1_INIT`` ``0x1FFF``, ``G2_TAPS`` ``0x18ED``.
``G2_INIT`` is the PRN's initial XB state of *IS-GPS-705*, Table 3-Ia,
whose leftmost digit is stage 1, so the string is reversed into bits 0 to
12. For PRN 1 I5 (``0101011100100``) it is ``0x04EA``. The overlay is
NH10 (``0000110101``) on I5 and NH20 (``00000100110101001110``) on Q5,
first bit in bit 0 of ``OVERLAY``.

L2C CM and CL (*IS-GPS-200*, Section 3.3.2.4). Both registers use 1 + x^3
+ x^4 + x^5 + x^6 + x^9 + x^11 + x^13 + x^16 + x^19 + x^21 + x^24 + x^27,
27 stages, ``G1_TAPS`` = ``G2_TAPS`` = ``0x494953C``. The specification
draws the register in modular form with the initial states of Table 3-IIa,
so firmware runs that register for 27 chips once to get the first 27 chips
and loads them as the initial state. In mode 2 with "both", ``GEN_LEN`` is
767,249 and ``G1_RESET`` is 10,230, which reloads CM every 20 ms and both
codes at the 1.5 s CL period. A CM-only job can use ``GEN_LEN`` 10,229.

Test codes use maximal-length registers, for example 1 + x^6 + x^7 for a
127-chip code (``G1_TAPS`` ``0x60``) and 1 + x^4 + x^5 + x^6 + x^8 for a
255-chip code (``G1_TAPS`` ``0xB8``), in mode 1.

Memory codes
------------

The unit holds the code memory, one single-port 8192x32 array behind the
RAM wrapper, which registers the macro output. Every reader goes through
the round-robin arbiter ``mgn_cgen_arb``, which grants one access a cycle
to the acquisition generator, the eight lane slices and the APB port, in
the order of ``MGN_CMEM_REQ_*``. It searches from the requester after the
last grant, so a request that is held until its grant waits at most nine
cycles. The data reaches the requester two cycles after the grant.

A memory-mode generator keeps a ring of three code words (the current one
and the next two in code order) and, with ``OVL_MEM`` and ``OVL_EN``, a
ring of three overlay words. A step into a new word fetches the word two
ahead into the slot just left. A code of one or two words never fetches,
because the word two ahead is then the new current word, which is copied.
An overlay read waits until none of the generator's code reads is raised
or in flight, so a generator never has more than two reads out at once. We
hold three overlay words instead of two for the same reason as the code
words: a one-bit last overlay word would otherwise leave a single code
period for the fetch.

The word after a word is the next word number, or word 0 after the last
word of the code or overlay. The acquisition core, the lane slices and the
seek engine all take it from one function, ``mgn_word_after`` in the
include ``mgn_cmem_word.vh``, so the three cannot drift apart.

A load in mode 3 is a jump: the index takes the target at once and the
unit fetches the three code words and the three overlay words, one at a
time, as the previous one is presented. ``ready`` rises after the last one
is back, at most 64 cycles after the load. A restore of the bookmark works
the same way at the bookmarked index and period, so in mode 3 ``ready``
comes after the fetches and not in the second cycle. The other bookmark
rules stay as they are.

Each lane slice queues its channels' reads in arrival order in a
first-in first-out queue of eight entries. A channel only enters reads in
its own slot cycle, so one read at most arrives in a cycle. The lane
presents the queue head, or the seek engine's fetch when the queue is
empty, and holds a presented seek fetch until its grant. A channel's reads
are tagged with the ring slot they fill, so the data lands where it
belongs even when the channel steps in between.

A memory-mode seek in the lane's seek engine is a fixed sequence: five code
words and (with a memory overlay) five overlay words from the position two
chips before the prompt, the epoch count as the start chip modulo
``EPOCH_STEPS`` by a 20-cycle shift-and-subtract, then five single steps
through the fetched words. This leaves the generator three chips past the
prompt with the five replica values, as the shift-register seek does. The
position two chips before the prompt is in the previous code period when
the prompt is at index 0 or 1, and two periods back for a code of one chip
(``GEN_LEN`` 0), where it is index 0 with ``START_PERIOD`` − 2 modulo the
overlay length. Both seeks therefore place every code length from one chip
exactly. A
seek with ten fetches takes about 10 × 11 + 7 cycles when the memory is
busy, and about 20 cycles when it is idle (the remainder sets the floor).
A seek cancelled while fetches are out stays busy until they are back.

The waits from the cycle a read is raised to its data are:

.. list-table::
   :header-rows: 1

   * - Reader
     - Bound
     - How it is reached
   * - Acquisition, run read
     - 24 cycles
     - The read is presented one cycle after it is raised and may wait
       behind one other read of its own (22 cycles at most)
   * - Lane, channel read
     - 72 cycles
     - At most two reads per channel in the queue and one presented seek
       fetch, so six reads ahead, ten cycles each, then the data
   * - Lane, seek fetch
     - 72 cycles
     - Raised as the previous fetch is granted, then as a channel read
   * - APB access
     - 11 cycles
     - Raised the cycle after the request, granted within nine cycles

``MEM_WAIT`` records the wait of every access at its grant (the age of the
read plus two), and ``MEM_DATA`` is answered the cycle after its data, at
most 13 cycles after the request.

Verification
------------

The unit bench (``make test-cgen``) programs these values into the job
descriptor and compares the chips with codes generated in Python directly
from the interface specifications (C/A by the G2 phase selector, L5 by
the XA and XB registers with the tabulated XB states, L2C by the modular
register from the tabulated initial and end states). It covers every mode,
seeks, overlays, the CL rollover at 767,250 chips and the register window.
The slot tests check ``cgen_acq_slot`` in every mode and with every
``SLOT_KEEP`` (also right after a job that stopped in a CL slot), the seek
cycles with both codes, a mark and restore across the CL rollover, and a
run-on through the rollover against the Python codes.

The lane bench (``make test-cgen_lane``) runs ``mgn_cgen_lane`` with its
seek engine and a code memory that grants after random waits. It seeks
Gold, single-register, both-L2C-code and memory codes of 1 to 8 chips to
every start chip, with register or memory overlays and the pilot wipe, and
longer codes of 9 to 100 chips to chips near the period ends. After the
seek and after every run step it compares the prompt index, slot and
overlay period, the five replica values and the epoch flag with positions
taken from the Python codes (``GenRef`` and ``MemRef``). On the seek
without the two-period start it failed at one chip in both kinds and
passed at every other length. ``make test-cgen`` passes its 16 tests and
``make test-cgen_lane`` its three on both seeds.

Checker
-------

``mgn_cgen_chk`` is bound to ``mgn_cgen``. It asserts that ``cgen_acq_slot``
is 1 only in mode 2 with both codes, that a mark or a restore comes only
while ``ready`` is high, never together with a load or a step, that ``ready``
is low in the cycle after a load or a restore, and that the index never
passes ``GEN_LEN``. ``mgn_cgen_arb_chk`` asserts one grant a cycle, only to
a requester, that a request is held until its grant and granted within
nine cycles, the property that ``make formal`` proves by k-induction at
three requesters (job ``cgen_arb:prove``). ``mgn_cgen_mem_chk`` asserts the
four bounds above at every grant, from the age that the requester reports.
