Control registers
~~~~~~~~~~~~~~~~~

The control window sits at ``0x0000``. Offsets that the table does not list
give ``pslverr`` on every access. Reserved bits of an RW register read zero
and ignore writes. An access to this window takes two wait states. A held
word read takes four, and a ``PUSH`` write holds ``pready`` low for up to 38
cycles while the descriptor is checked and copied into the queue.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4D474E31``
     - [31:0] block identifier ("MGN1")
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - [31:16] major, [15:0] minor
   * - ``0x008``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [9:0] event bits as in the interrupt table. An event and a clearing
       write on the same bit in one cycle leave the bit set. [12:10] the
       unit summaries ``ICM``, ``TRK`` and ``LPA``, read only, which follow
       the units' own status and ignore a clearing write here.
   * - ``0x00C``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [12:0] enable per ``IRQ_STATUS`` bit
   * - ``0x010``
     - ``QUEUE_STATUS``
     - RO
     - 0
     - [4:0] ``COUNT``, jobs waiting in the queue (0 to 16). [8]
       ``RUNNING``, a job has started in the chain and has not yet ended. [9]
       ``SEQ_VALID``, ``RUNNING_SEQ`` names a job that has left the queue and
       whose report is not yet finished.
   * - ``0x014``
     - ``PUSH``
     - W1P
     - 0
     - [0] push the staged descriptor ``DESC0`` to ``DESC31``
   * - ``0x018``
     - ``PUSH_RESULT``
     - RO
     - 0
     - [7:0] ``REASON``, refusal code of the last push (0 when accepted). [8]
       ``ACCEPTED``, the last push entered the queue.
   * - ``0x01C``
     - ``LAST_SEQ``
     - RO
     - ``0xFFFFFFFF``
     - [31:0] sequence number given to the last accepted push
   * - ``0x020``
     - ``ABORT``
     - WO
     - 0
     - [31:0] sequence number of the job to abort. Ignored unless that job is
       running (``RUNNING`` set and ``RUNNING_SEQ`` equal).
   * - ``0x024``
     - ``ABORT_FLUSH``
     - WO
     - 0
     - [31:0] as ``ABORT``. When the abort is taken, every job then waiting
       in the queue is also removed and reported as aborted.
   * - ``0x028``
     - ``RUNNING_SEQ``
     - RO
     - 0
     - [31:0] sequence number of the job that last left the queue
   * - ``0x02C``
     - ``RING_BASE``
     - RW
     - 0
     - [31:8] report ring base address, 256-byte aligned. [7:0] read zero.
   * - ``0x030``
     - ``RING_SIZE``
     - RW
     - 0
     - [3:0] ``LOG2``, the ring holds 2^LOG2 entries (1 to 32,768)
   * - ``0x034``
     - ``RING_WR``
     - RO
     - 0
     - [15:0] reports written, modulo 2^16
   * - ``0x038``
     - ``RING_RD``
     - RW
     - 0
     - [15:0] reports consumed by firmware, modulo 2^16
   * - ``0x03C``
     - ``HELD_STATUS``
     - RO
     - 0
     - [0] ``VALID``, the holding registers keep a report whose write failed
   * - ``0x040``
     - ``HELD_SEQ``
     - RO
     - 0
     - [31:0] sequence number of the held report, zero unless ``VALID``
   * - ``0x044``
     - ``HELD_ACK``
     - W1P
     - 0
     - [0] free the holding registers
   * - ``0x048``
     - ``AXI_ERR``
     - W1C
     - 0
     - Sticky. [0] ``REPORT``, a report write got an error response. [1]
       ``DUMP``, a grid dump write got an error response. [2] ``SLVERR``
       seen. [3] ``DECERR`` seen.
   * - ``0x100`` + 4w
     - ``DESC0`` to ``DESC31``
     - RW
     - 0
     - Staging register for descriptor word w (w = 0 to 31)
   * - ``0x200`` + 4k
     - ``HELD_WORD0`` to ``HELD_WORD63``
     - RO
     - 0
     - Held report, bits [31:0] of report word k/2 for even k and bits
       [63:32] for odd k. Zero unless ``VALID``.

A report's entry address comes from ``RING_BASE``, ``RING_SIZE`` and
``RING_WR``, and ``RING_RD`` only decides whether the ring has room, so
firmware can write ``RING_RD`` at any time. Write ``RING_BASE`` and
``RING_SIZE`` only while no job is queued or running (``COUNT`` zero and
``SEQ_VALID`` clear). The ring is full when ``RING_WR`` − ``RING_RD``,
modulo 2^16, is the number of entries or more.

Refusal codes in ``PUSH_RESULT.REASON``:

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Refused when
   * - 1
     - ``FULL``
     - The queue already holds 16 jobs
   * - 2
     - ``LOG2N``
     - ``LOG2N`` below 8 or above 13
   * - 4
     - ``BINS``
     - ``NROT`` is 0 or above 128, ``NSUB`` is 0 or above 8, bins
       (``NROT`` × ``NSUB``) above 128, or ``NSUB`` other than 1 with
       ``SEGMENT`` set
   * - 5
     - ``PLANES``
     - ``PLANES`` is 0, above 20 with ``CODE_PLANES`` clear, or above 75
       with ``CODE_PLANES`` set
   * - 6
     - ``PASSES``
     - ``PASSES`` is 0 or above 2000
   * - 7
     - ``PREFILT``
     - ``P`` is 0 or above 20, or other than 1 with ``SEGMENT`` set
   * - 8
     - ``WINDOW``
     - ``WIN_START`` ≥ N or ``WIN_LEN`` > N. With ``SEGMENT`` set instead:
       ``SEGMENTS`` below 2, ``WIN_LEN`` 0 or above 8,192, ``WIN_START``
       or ``WIN_LEN`` not a multiple of N/2, ``WIN_START`` ≥ S × N/2 or
       ``WIN_LEN`` > S × N/2 (S = ``SEGMENTS``). The 8,192 limit keeps
       window indices within the peak search's 13-bit points.
   * - 3
     - ``CELLS``
     - Bins × window points × ``PLANES`` above 32,768, or above 16,384 with
       ``SEGMENT`` set. Window points are ``WIN_LEN``, or N when it is 0.
   * - 9
     - ``RATE``
     - ``RATE`` is 3
   * - 10
     - ``DETECTOR``
     - ``DETECTOR`` above 4
   * - 11
     - ``UNSUPPORTED``
     - Not given by this release. The code is kept so that firmware
       written for earlier releases still decodes it.
   * - 12
     - ``GEN``
     - ``G1_LEN`` or ``G2_LEN`` 0 or above 27 with ``GEN_MODE`` other than
       3, or ``OVL_LEN`` above 20 in any mode (the register overlay applies
       in mode 3 too)
   * - 13
     - ``ROT``
     - ``ROT_STEP`` is 0 with ``NROT`` above 1
   * - 14
     - ``DUMP_ADDR``
     - ``DUMP`` is set and ``DUMP_ADDR`` is not 8-byte aligned
   * - 15
     - ``BRANCHES``
     - GPCDD with ``GPC_M`` below 2 or above 16
   * - 16
     - ``CANDS``
     - GPCDD with ``CAND_N`` 0 or above 64, or MCDD with ``CAND_N`` 0 or
       above 4
   * - 17
     - ``OVERLAY``
     - MCDD with ``OVL_LEN`` other than 10 and 20, or with ``P`` other
       than 1
   * - 18
     - ``SEG_DETECTOR``
     - GPCDD or MCDD with ``SEGMENT`` set
   * - 19
     - ``CODE_PLANES``
     - ``CODE_PLANES`` set with ``SEGMENT`` clear, or with ``HOFF`` other
       than 0
   * - 20
     - ``SLOT_KEEP``
     - ``SLOT_KEEP`` is 3, or nonzero with ``GEN_MODE`` other than 2
   * - 21
     - ``MEM_RATE``
     - ``GEN_MODE`` 3 with ``CHIP_RATE`` above 2^28
   * - 22
     - ``MEM_RANGE``
     - ``GEN_MODE`` 3 with ``MEM_BASE`` + floor(``GEN_LEN`` / 32) above
       8,191
   * - 23
     - ``MEM_OVL``
     - ``OVL_MEM`` set with ``GEN_MODE`` other than 3, or with ``OVL_MLEN``
       0 or above 2,048, or with ``OVL_BASE`` + floor((``OVL_MLEN`` − 1) /
       32) above 8,191
   * - 24
     - ``BOC_RATE``
     - ``BOC_K`` × ``CHIP_RATE`` above 2^27 + 2^16

When several checks fail, the one listed first is reported. For example, a
descriptor with ``NROT`` = 0 and ``RATE`` = 3 gives ``BINS``.
