Snapshot registers
~~~~~~~~~~~~~~~~~~

The snapshot window sits at ``0x2000``. Offsets that the table does not
list give ``pslverr``. Reserved bits read zero and ignore writes. Every
access is answered in the cycle after the request. A 48-bit tick is read
as ``_LO`` then ``_HI``: reading ``_LO`` copies bits [47:32] of that tick
into a holding register, which the following ``_HI`` read returns, so the
two halves always belong together.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: a write that sets it from 0 to 1 arms capture,
       clearing it stops capture. [1] ``MODE``: 0 circular, 1 one-shot. [2]
       ``STREAM``: 0 stream A, 1 stream B. ``MODE`` and ``STREAM`` are
       latched when capture is armed.
   * - ``0x004``
     - ``THRESH``
     - RW
     - ``0x10``
     - [7:0] magnitude threshold, unsigned
   * - ``0x008``
     - ``STATUS``
     - RO
     - 0
     - [0] ``RUN``, capture is armed and not stopped. [1] ``SESSION``, a
       session exists. [2] ``WRAPPED``, the session has written word 32,767
       at least once. [3] ``FULL``, one-shot capture stopped full. [5:4]
       ``RATE`` of the session. [6] ``STREAM`` of the session. [31:16]
       ``TAG``, sessions started since reset, modulo 2^16.
   * - ``0x00C``
     - ``EVENTS``
     - W1C
     - 0
     - [0] ``FULL``, one-shot capture filled the store. [1] ``RD0_ERR``,
       reader 0 ended a window with an error. [2] ``RD1_ERR``, the same for
       reader 1. [3] ``RESTART``, a session restarted on a gap or tick
       jump. A new event wins over a clearing write in the same cycle.
   * - ``0x010``
     - ``SESSION_TICK_LO``
     - RO
     - 0
     - [31:0] T0, the tick of sample 0 of the session
   * - ``0x014``
     - ``SESSION_TICK_HI``
     - RO
     - 0
     - [15:0] T0 bits [47:32]
   * - ``0x018``
     - ``WRAP_TICK_LO``
     - RO
     - 0
     - [31:0] tick of lane 0 at the newest write of word 0
   * - ``0x01C``
     - ``WRAP_TICK_HI``
     - RO
     - 0
     - [15:0] bits [47:32] of the same
   * - ``0x020``
     - ``LAST_TICK_LO``
     - RO
     - 0
     - [31:0] tick of lane 7 of the newest written word
   * - ``0x024``
     - ``LAST_TICK_HI``
     - RO
     - 0
     - [15:0] bits [47:32] of the same
   * - ``0x028``
     - ``WR_PTR``
     - RO
     - 0
     - [14:0] address of the next word capture will write. [16]
       ``WRITTEN``, at least one word of the session is written.
   * - ``0x030``
     - ``RD0_STATUS``
     - RO
     - 0
     - [0] ``BUSY``. [1] ``WAIT``, the reader is waiting for capture. It is
       set while capture runs and the reader either waits in setup for the
       first sample of a session after an arming or waits to read a word
       that capture has not yet written. [5:4] ``ERR``, error code of the
       last window that ended with an error. [31:8] ``REMAIN``, samples of
       the window not yet delivered. It is loaded with the length when the
       idle reader takes a request (0 for a window of length 0), drops by
       one for each delivered sample, keeps the undelivered count when the
       window ends with an error, and is cleared by a cancel.
   * - ``0x034``
     - ``RD1_STATUS``
     - RO
     - 0
     - As ``RD0_STATUS``, for reader 1
   * - ``0x040``
     - ``RD1_TICK_LO``
     - RW
     - 0
     - [31:0] window start tick for a register request
   * - ``0x044``
     - ``RD1_TICK_HI``
     - RW
     - 0
     - [15:0] bits [47:32] of the same
   * - ``0x048``
     - ``RD1_LEN``
     - RW
     - 0
     - [23:0] window length in samples
   * - ``0x04C``
     - ``RD1_CTRL``
     - RW
     - 0
     - [0] ``SINK``, reader 1 output is taken internally
   * - ``0x050``
     - ``RD1_CMD``
     - W1P
     - 0
     - [0] ``START``, request a window and clear ``RD1_COUNT`` and
       ``RD1_SIG``. [1] ``CANCEL``. Reads return zero.
   * - ``0x054``
     - ``RD1_COUNT``
     - RO
     - 0
     - [23:0] samples delivered by reader 1 since the last ``START``
   * - ``0x058``
     - ``RD1_SIG``
     - RO
     - 0
     - [31:0] signature of those samples
