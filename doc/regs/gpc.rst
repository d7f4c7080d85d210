Confirmation registers
~~~~~~~~~~~~~~~~~~~~~~

The confirmation window sits at ``0x9000``. Offsets that the table does
not list give ``pslverr`` on every access, and so does a write to a
read-only register. ``CTRL`` and the candidate table are latched at job
start, so writes during a job affect only the next one. The result
registers show candidate ``RES_SEL`` of the last GPCDD or MCDD job that
finished. They read zero from job start until that job finishes, and for
a candidate at or above the job's ``CAND_N``. A result read is answered
within four cycles, every other access in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``STATUS``
     - RO
     - ``0x1``
     - [0] ``IDLE``. [1] ``RESULT_VALID``, the results of a GPCDD or MCDD
       job are shown. [2] ``LAG_SAT`` and [3] ``DFT_SAT`` of that job.
   * - ``0x004``
     - ``CTRL``
     - RW
     - 0
     - [3:0] ``LAG_SHIFT``, the right shift G of every lag product
   * - ``0x008``
     - ``STALLS``
     - RO
     - 0
     - [31:0] cycles of the running or last job in which
       ``gpc_tap_ready`` was low, held at 2^32 - 1
   * - ``0x00C``
     - ``TAPPED``
     - RO
     - 0
     - [31:0] centre outputs taken in the running or last job
   * - ``0x010``
     - ``RES_SEL``
     - RW
     - 0
     - [5:0] candidate shown by the result registers
   * - ``0x014``
     - ``RES_INFO``
     - RO
     - 0
     - [0] ``DATA``. [1] ``AMB_LO``. [2] ``AMB_HI``. [3] lower cell seen.
       [4] upper cell seen. [5] centre cell seen. [12:8] ``K``.
       [20:16] ``PHASE``.
   * - ``0x018``
     - ``RES_STAT_LO``
     - RO
     - 0
     - [31:0] ``STAT`` bits [31:0]
   * - ``0x01C``
     - ``RES_STAT_HI``
     - RO
     - 0
     - [31:0] ``STAT`` bits [63:32]
   * - ``0x020``
     - ``RES_NEXT_LO``
     - RO
     - 0
     - [31:0] ``NEXT`` bits [31:0]
   * - ``0x024``
     - ``RES_NEXT_HI``
     - RO
     - 0
     - [31:0] ``NEXT`` bits [63:32]
   * - ``0x028``
     - ``RES_CENTRE``
     - RO
     - 0
     - [31:0] ``CENTRE``
   * - ``0x02C``
     - ``RES_LOWER``
     - RO
     - 0
     - [31:0] ``LOWER``
   * - ``0x030``
     - ``RES_UPPER``
     - RO
     - 0
     - [31:0] ``UPPER``
   * - ``0x100 + 4n``
     - ``CAND0`` to ``CAND63``
     - RW
     - 0
     - Candidate n: [12:0] ``POINT``, [22:16] ``BIN``, [30:24] ``PLANE``
