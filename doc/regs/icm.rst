Interference monitor registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interference monitor window sits at ``0x8000``. Offsets that the table
does not list give ``pslverr`` on every access, and so does a write to an
RO register. Reserved bits read zero and ignore writes. Every access is
answered in the cycle after the request. Stream B's tone registers are
those of stream A, 0x40 higher, and entry t of a stream is 16 bytes above
entry t − 1. The behavior behind each field is described in the
interference monitor design document.

.. list-table::
   :header-rows: 1
   :widths: 12 20 7 12 49

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: run sweeps. With the snapshot source one sweep runs
       and the bit clears when it ends. [2:1] ``SOURCE``: 0 stream A tap,
       1 stream B tap, 2 snapshot reader 1, 3 none. [3] ``SNAP_STREAM``:
       the stream whose table a snapshot sweep updates. [7:4] ``LOG2K``:
       group length K = 2^LOG2K, 10 to 13, smaller values act as 10 and
       larger as 13. Every write ends the sweep in progress.
   * - ``0x004``
     - ``STATUS``
     - W1C
     - 0
     - [0] ``NEW_A``, [1] ``LOST_A``, [2] ``NEW_B``, [3] ``LOST_B``: a tone
       entered or left the stream's table. [4] ``SWEEP``: a sweep updated a
       table. [5] ``SNAP_ERR``: reader 1 ended a sweep with an error.
       [6] ``OVERRUN``: a tap sample found the input FIFO full.
   * - ``0x008``
     - ``IRQ_EN``
     - RW
     - 0
     - [6:0] interrupt enable of each ``STATUS`` bit
   * - ``0x00C``
     - ``THRESH``
     - RW
     - ``0x04000000``
     - [31:0] peak power threshold, unsigned
   * - ``0x010``
     - ``TONE_CFG``
     - RW
     - ``0x0201``
     - [3:0] ``MATCH``: largest bin distance of a match. [15:8]
       ``AGE_MAX``: sweeps without a match that an entry survives.
   * - ``0x014``
     - ``NOTCH_CFG``
     - RW
     - ``0xC6``
     - [3:0] ``SHIFT``: notch bandwidth shift k, 1 to 8, 0 acts as 1 and
       larger values as 8. [8:4] ``STEP``: the frequency moves by 2^STEP
       per sample. [16] ``ENGAGE_A``, [17] ``ENGAGE_B``: notches of the
       stream follow its table. [18] ``FREEZE_A``, [19] ``FREEZE_B``: no
       adaptation on the stream.
   * - ``0x018``
     - ``EXC_CFG``
     - RW
     - ``0x00100180``
     - [15:0] ``HALF``: half-width of an excision range in spectrum bins,
       unsigned Q8.8. [28:16] ``MAX``: widest range applied, in bins, 0
       applies none.
   * - ``0x01C``
     - ``SNAP_TICK_LO``
     - RW
     - 0
     - [31:0] start tick of a snapshot sweep, bits [31:0]
   * - ``0x020``
     - ``SNAP_TICK_HI``
     - RW
     - 0
     - [15:0] start tick of a snapshot sweep, bits [47:32]
   * - ``0x024``
     - ``CMD``
     - WO
     - 0
     - [0] ``CLEAR_A``, [1] ``CLEAR_B``: writing 1 empties the stream's
       tone table. Reads give 0.
   * - ``0x028``
     - ``SWEEP_COUNT``
     - RO
     - 0
     - [31:0] sweeps that updated a table since the core reset, saturating
   * - ``0x02C``
     - ``SWEEP_INFO``
     - RO
     - 0
     - [4:0] ``SHIFT``: normalization shift s of the last completed sweep.
       [10:8] ``PEAKS``: its peaks, 0 to 4. [17:16] ``SOURCE``: its source.
       [20] ``BUSY``: a sweep is running.
   * - ``0x100 + 16t``
     - ``A_TONE_FREQ0`` to ``A_TONE_FREQ3``
     - RO
     - 0
     - [31:0] frequency of entry t, cycles per sample × 2^32, signed
   * - ``0x104 + 16t``
     - ``A_TONE_POWER0`` to ``A_TONE_POWER3``
     - RO
     - 0
     - [31:0] power P of the entry's last match
   * - ``0x108 + 16t``
     - ``A_TONE_INFO0`` to ``A_TONE_INFO3``
     - RO
     - 0
     - [0] ``VALID``. [15:8] ``AGE``. [25:16] ``BIN``.
   * - ``0x10C + 16t``
     - ``A_NOTCH_FREQ0`` to ``A_NOTCH_FREQ3``
     - RO
     - 0
     - [31:0] current frequency of notch t, as ``A_TONE_FREQ``
   * - ``0x140 + 16t``
     - ``B_TONE_FREQ0`` to ``B_TONE_FREQ3``
     - RO
     - 0
     - As ``A_TONE_FREQ``
   * - ``0x144 + 16t``
     - ``B_TONE_POWER0`` to ``B_TONE_POWER3``
     - RO
     - 0
     - As ``A_TONE_POWER``
   * - ``0x148 + 16t``
     - ``B_TONE_INFO0`` to ``B_TONE_INFO3``
     - RO
     - 0
     - As ``A_TONE_INFO``
   * - ``0x14C + 16t``
     - ``B_NOTCH_FREQ0`` to ``B_NOTCH_FREQ3``
     - RO
     - 0
     - As ``A_NOTCH_FREQ``
