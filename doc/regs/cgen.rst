Code generator registers
~~~~~~~~~~~~~~~~~~~~~~~~

The code generator window sits at ``0x3000``. Offsets that the table does
not list give ``pslverr``. Reserved bits read zero and ignore writes. Every
access is answered in the cycle after the request, except ``MEM_DATA``,
which waits for its turn at the code memory and is answered within 13
cycles (:doc:`boc`, Code memory access). The other read-only registers
show the acquisition generator.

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
     - 0
     - [0] ``READY``, as ``cgen_acq_ready``. [1] ``SEEK``, a seek is
       running. [2] ``JOB``, generator fields have been latched since reset.
       [5:4] ``MODE``, the latched ``GEN_MODE``. [7:6] ``L2C_SEL``, the
       selection of the job (0 when ``SLOT_KEEP`` is nonzero). [9:8]
       ``SLOT_KEEP``, the latched field.
   * - ``0x004``
     - ``CHIP``
     - RO
     - 0
     - [19:0] ``INDEX``, current chip index. [20] ``SLOT``, 1 in a CL slot
       of mode 2 with both codes. [21] ``CHIP``, the current chip. [22]
       ``OVL``, the current overlay bit. [28:24] ``PERIOD``, overlay
       period, low five bits (all of it in ``PERIOD``).
   * - ``0x008``
     - ``G1_STATE``
     - RO
     - 0
     - [26:0] G1 state, stage k in bit k−1
   * - ``0x00C``
     - ``G2_STATE``
     - RO
     - 0
     - [26:0] G2 state
   * - ``0x010``
     - ``L2C_SEL``
     - RW
     - 0
     - [1:0] mode 2 output for the next job: 0 both, 1 CM only, 2 CL only
       (3 acts as 1)
   * - ``0x014``
     - ``PERIOD``
     - RO
     - 0
     - [10:0] overlay period of the acquisition generator
   * - ``0x020``
     - ``MEM_ADDR``
     - RW
     - 0
     - [12:0] code memory word of the next ``MEM_DATA`` access. Every
       ``MEM_DATA`` read or write increments it, modulo 8,192.
   * - ``0x024``
     - ``MEM_DATA``
     - RW
     - none
     - [31:0] a write stores the word at ``MEM_ADDR``, a read returns it.
       The memory is not cleared by a reset, so the register has no reset
       value.
   * - ``0x028``
     - ``MEM_WAIT``
     - W1C
     - 0
     - Longest code memory wait seen since the field was cleared, in cycles
       from the request to the data, each field stopping at 255: [7:0]
       ``ACQ`` (W1C), acquisition. [15:8] ``LANE`` (W1C), lane channel
       reads. [23:16] ``SEEK`` (W1C), lane seek fetches. [31:24] ``APB``
       (W1C), APB accesses. A write with any bit of a field set clears that
       field.
