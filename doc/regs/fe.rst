Front end registers
~~~~~~~~~~~~~~~~~~~

The front-end window sits at ``0x1000``. Offsets that the table does not
list give ``pslverr`` on every access, and so does a write to an RO
register. Reserved bits read zero and ignore writes. Every access takes one
register bus cycle. Stream B has the same registers as stream A, 0x100
higher. The behavior behind each field is described in the front-end design
document. The notch settings and the notch frequencies are in the
interference monitor window.

.. list-table::
   :header-rows: 1
   :widths: 12 20 7 7 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``STATUS``
     - W1C
     - 0
     - [0] ``GAP_A``, [1] ``GAP_B``, a gap-flagged sample left the stream.
       [2] ``OVF``, the FIFO overflowed. [3] ``HIST_A``, [4] ``HIST_B``, a
       histogram window is held in the read-out registers, and writing 1
       releases them.
   * - ``0x004``
     - ``OVF_COUNT``
     - RO
     - 0
     - [31:0] overflows since the core reset, saturating
   * - ``0x008``
     - ``DROP_COUNT``
     - RO
     - 0
     - [31:0] entries dropped in overflows since the core reset, saturating
   * - ``0x00C``
     - ``TICK_LO``
     - RO
     - 0
     - [31:0] ``fe_tick`` bits [31:0]. Reading it also latches bits [47:32]
       into ``TICK_HI``.
   * - ``0x010``
     - ``TICK_HI``
     - RO
     - 0
     - [15:0] ``fe_tick`` bits [47:32] as latched by the last ``TICK_LO``
       read
   * - ``0x100``
     - ``A_CTRL``
     - RW
     - 0x1
     - [0] ``ENABLE``. [2:1] ``RATE``: 0 2.046, 1 4.092, 2 20.46 Msps, 3 no
       output. [4:3] ``BAND``: 0 L1, 1 L2, 2 L5. Every write restarts the
       stream, and a write that changes ``RATE`` or ``BAND`` also empties
       the stream's tone table in the interference monitor.
   * - ``0x104``
     - ``A_IF_FREQ``
     - RW
     - 0
     - [31:0] IF removed by the mixer, cycles per 20.46 MHz sample × 2^32.
       Every write restarts the stream, and a write that changes the value
       also empties the stream's tone table in the interference monitor.
   * - ``0x108``
     - ``A_DC_CTRL``
     - RW
     - 0
     - [3:0] ``SHIFT``: DC loop shift, 0 turns the removal off. Every write
       clears the DC accumulators.
   * - ``0x10C``
     - ``A_DC_I``
     - RO
     - 0
     - [31:0] I DC accumulator, signed, 2^-16 level, sign-extended from 22
       bits
   * - ``0x110``
     - ``A_DC_Q``
     - RO
     - 0
     - [31:0] Q DC accumulator, as ``DC_I``
   * - ``0x114``
     - ``A_HIST_WIN``
     - RW
     - 0
     - [19:0] histogram window in samples, 0 stops the histograms. Every
       write restarts the window in progress.
   * - ``0x118``
     - ``A_GAP_COUNT``
     - RO
     - 0
     - [31:0] gap-flagged output samples since the core reset, saturating
   * - ``0x11C``
     - ``A_MISS_COUNT``
     - RO
     - 0
     - [31:0] entries with the stream's valid low since the core reset,
       saturating
   * - ``0x120``
     - ``A_HIST_FILL``
     - RO
     - 0
     - [19:0] samples counted so far in the histogram window in progress
   * - ``0x140 + 4i``
     - ``A_HIST_I0`` to ``A_HIST_I15``
     - RO
     - 0
     - [19:0] I samples with code i − 8 in the held window
   * - ``0x180 + 4i``
     - ``A_HIST_Q0`` to ``A_HIST_Q15``
     - RO
     - 0
     - [19:0] Q samples with code i − 8 in the held window
   * - ``0x200``
     - ``B_CTRL``
     - RW
     - 0x1
     - [0] ``ENABLE``. [2:1] ``RATE``: 0 2.046, 1 4.092, 2 20.46 Msps, 3 no
       output. [4:3] ``BAND``: 0 L1, 1 L2, 2 L5. Every write restarts the
       stream, and a write that changes ``RATE`` or ``BAND`` also empties
       the stream's tone table in the interference monitor.
   * - ``0x204``
     - ``B_IF_FREQ``
     - RW
     - 0
     - [31:0] IF removed by the mixer, cycles per 20.46 MHz sample × 2^32.
       Every write restarts the stream, and a write that changes the value
       also empties the stream's tone table in the interference monitor.
   * - ``0x208``
     - ``B_DC_CTRL``
     - RW
     - 0
     - [3:0] ``SHIFT``: DC loop shift, 0 turns the removal off. Every write
       clears the DC accumulators.
   * - ``0x20C``
     - ``B_DC_I``
     - RO
     - 0
     - [31:0] I DC accumulator, signed, 2^-16 level, sign-extended from 22
       bits
   * - ``0x210``
     - ``B_DC_Q``
     - RO
     - 0
     - [31:0] Q DC accumulator, as ``DC_I``
   * - ``0x214``
     - ``B_HIST_WIN``
     - RW
     - 0
     - [19:0] histogram window in samples, 0 stops the histograms. Every
       write restarts the window in progress.
   * - ``0x218``
     - ``B_GAP_COUNT``
     - RO
     - 0
     - [31:0] gap-flagged output samples since the core reset, saturating
   * - ``0x21C``
     - ``B_MISS_COUNT``
     - RO
     - 0
     - [31:0] entries with the stream's valid low since the core reset,
       saturating
   * - ``0x220``
     - ``B_HIST_FILL``
     - RO
     - 0
     - [19:0] samples counted so far in the histogram window in progress
   * - ``0x240 + 4i``
     - ``B_HIST_I0`` to ``B_HIST_I15``
     - RO
     - 0
     - [19:0] I samples with code i − 8 in the held window
   * - ``0x280 + 4i``
     - ``B_HIST_Q0`` to ``B_HIST_Q15``
     - RO
     - 0
     - [19:0] Q samples with code i − 8 in the held window
