Correlation engine registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The correlation engine window sits at ``0x5000``. Every register is read
only, so a write gives ``pslverr``, and offsets that the table does not list
give ``pslverr`` too. Every access is answered in the cycle after the
request. The counters and measured values clear at job start and keep their
values after the job ends, until the next start.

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
     - [0] ``IDLE``, as ``fft_idle``. [1] ``BUSY``, a job is running in
       the engine. [2] ``CODE_READY``, the code spectrum is complete.
       [4:3] ``HALF_READY``, signal spectrum half 1 and half 0 are
       complete.
   * - ``0x004``
     - ``FWD_FRAMES``
     - RO
     - 0
     - [31:0] Code and forward frames completed in the job
   * - ``0x008``
     - ``INV_FRAMES``
     - RO
     - 0
     - [31:0] Inverse frames sent to the grid in the job
   * - ``0x00C``
     - ``EXPONENTS``
     - RO
     - 0
     - [7:0] exponent e_out of the last inverse frame, before the clamp to
       ``fft_out_exp``. [15:8] code spectrum exponent e_C. [23:16]
       exponent e_X' of the last signal spectrum as read. [27:24]
       normalization shift n of that spectrum. The exponents are signed.
   * - ``0x010``
     - ``SAT_COUNT``
     - RO
     - 0
     - [31:0] as ``fft_sat_count``
   * - ``0x014``
     - ``FRAME_SAT``
     - RO
     - 0
     - [31:0] Saturations of the last completed frame of any kind
   * - ``0x018``
     - ``PASS_COUNT``
     - RO
     - 0
     - [31:0] Passes completed in the job
   * - ``0x01C``
     - ``PASS_FIRST``
     - RO
     - 0
     - [31:0] Core cycles from job start to the first pass completion
   * - ``0x020``
     - ``PASS_LAST``
     - RO
     - 0
     - [31:0] Core cycles between the last two pass completions
   * - ``0x024``
     - ``PASS_MAX``
     - RO
     - 0
     - [31:0] Longest interval between two pass completions in the job
