Peak search registers
~~~~~~~~~~~~~~~~~~~~~

The peak search window sits at ``0x7000``. Offsets that the table does not
list give ``pslverr`` on every access, and so does a write to a read-only
register. Every access is answered in the next cycle. The result registers
show the last finished job and are cleared at job start.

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
     - [0] ``IDLE``. [1] ``RESULT_VALID``, ``pk_done`` has pulsed since the
       last job start. [2] ``DECISION`` of that result.
   * - ``0x004``
     - ``PSNR``
     - RO
     - 0
     - [15:0] PSNR, signed Q8.8 dB
   * - ``0x008``
     - ``PEAKS``
     - RO
     - 0
     - [3:0] peaks in the list, 0 to 8. During a job this follows the
       running list.
   * - ``0x00C``
     - ``RPT_IDX``
     - RW
     - 0
     - [4:0] report word shown by ``RPT_LO`` and ``RPT_HI``
   * - ``0x010``
     - ``RPT_LO``
     - RO
     - 0
     - [31:0] bits [31:0] of report word ``RPT_IDX``, as ``pk_rpt_word``
   * - ``0x014``
     - ``RPT_HI``
     - RO
     - 0
     - [31:0] bits [63:32] of report word ``RPT_IDX``
