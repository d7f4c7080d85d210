Tracking registers
~~~~~~~~~~~~~~~~~~

The tracking window sits at ``0xA000``. Channel c has a page of 128 bytes
at offset 128 × c (c = 0 to 23), and the common registers start at
``0xC00``. Offsets that the tables do not list give ``pslverr``, and so
does a write to a read-only register. Reserved bits read zero and ignore
writes. Every access is answered in the second cycle after the request.
:doc:`trk` gives the meaning of every field.

.. list-table::
   :header-rows: 1
   :widths: 12 20 7 7 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000 + 128c``
     - ``CTRL0 to CTRL23``
     - RW
     - 0
     - [0] ``STREAM``, 0 stream A, 1 stream B. [1] ``PILOT_WIPE``, the
       replica includes the overlay. [2] ``DATA_WIPE``, apply
       ``DATA_BITS``. [5:4] ``SLOT_SEL``, in mode 2 with both codes: 0
       both slots, 1 CM slots only, 2 CL slots only (3 acts as 0). [12:8]
       ``DUMP_MS``, epochs per dump, 1 to 20. [26:16] ``START_PERIOD``,
       overlay period of the start chip. [31:27] ``EPOCH_MS``, length of
       one epoch in ms, 0 acting as 1 (:doc:`boc`, Symbol-length dumps).
       ``STREAM``, ``PILOT_WIPE``, ``SLOT_SEL``, ``START_PERIOD`` and
       ``EPOCH_MS`` are taken at a start, the others at once.
   * - ``0x004 + 128c``
     - ``STATUS0 to STATUS23``
     - W1C
     - 0
     - Bits 8 to 11 clear when written with one, the others are read only.
       [1:0] ``STATE``: 0 ``IDLE``, 1 ``SEEK``, 2 ``ARMED``, 3 ``RUN``.
       [2] ``BITSYNC``. [7:3] ``BIT_EDGE``. [8] ``OVERRUN`` (W1C). [9]
       ``MISSED`` (W1C), a start was missed. [10] ``REFUSED`` (W1C), a
       start or hand-off was refused. [11] ``GAP`` (W1C). [15:12] ``GEN``,
       the generation. [31:16] ``OVR_COUNT``, overruns since core reset,
       stops at 65,535.
   * - ``0x008 + 128c``
     - ``CARR_FREQ0 to CARR_FREQ23``
     - RW
     - 0
     - [31:0] carrier frequency, signed, cycles per sample × 2^32
   * - ``0x00C + 128c``
     - ``CODE_FREQ0 to CODE_FREQ23``
     - RW
     - 0
     - [31:0] code frequency, unsigned, chip steps per sample × 2^32
   * - ``0x010 + 128c``
     - ``GEN_CTRL0 to GEN_CTRL23``
     - RW
     - 0
     - [1:0] ``GEN_MODE``, [8:4] ``G1_LEN``, [13:9] ``G2_LEN``, [18:14]
       ``OVL_LEN``, [19] ``OVL_EN``, as the descriptor's ``GEN_CTRL``.
       [21:20] ``L2C_SEL``: 0 both, 1 CM only, 2 CL only (3 acts as 1).
       [22] ``OVL_MEM``, [27:24] ``BOC_K``, [28] ``BOC_COS``, as in the
       descriptor (:doc:`boc`). Written only while the channel is
       ``IDLE``, like the seven registers below.
   * - ``0x014 + 128c``
     - ``GEN_LEN0 to GEN_LEN23``
     - RW
     - 0
     - [19:0] code length in indexes minus one
   * - ``0x018 + 128c``
     - ``G1_TAPS0 to G1_TAPS23``
     - RW
     - 0
     - [26:0] G1 feedback taps. In mode 3, [12:0] ``MEM_BASE``.
   * - ``0x01C + 128c``
     - ``G1_INIT0 to G1_INIT23``
     - RW
     - 0
     - [26:0] G1 initial state
   * - ``0x020 + 128c``
     - ``G2_TAPS0 to G2_TAPS23``
     - RW
     - 0
     - [26:0] G2 feedback taps. In mode 3, [12:0] ``OVL_BASE``.
   * - ``0x024 + 128c``
     - ``G2_INIT0 to G2_INIT23``
     - RW
     - 0
     - [26:0] G2 initial state
   * - ``0x028 + 128c``
     - ``G1_RESET0 to G1_RESET23``
     - RW
     - 0
     - [19:0] G1 short cycle in G1 shifts, 0 never. In mode 3, [11:0]
       ``OVL_MLEN``.
   * - ``0x02C + 128c``
     - ``OVERLAY0 to OVERLAY23``
     - RW
     - 0
     - [19:0] overlay bits, bit 0 first
   * - ``0x030 + 128c``
     - ``EPOCH_STEPS0 to EPOCH_STEPS23``
     - RW
     - 0
     - [19:0] chip steps per epoch, 0 for one epoch per code period
   * - ``0x034 + 128c``
     - ``SPACING0 to SPACING23``
     - RW
     - 0
     - [8:0] ``EL``, early and late offset. [24:16] ``V``, very early and
       very late offset. Both in chip steps × 256.
   * - ``0x038 + 128c``
     - ``DATA_BITS0 to DATA_BITS23``
     - RW
     - 0
     - [19:0] data bits of the next dump, bit e for its epoch e
   * - ``0x03C + 128c``
     - ``FREQ_TICK0 to FREQ_TICK23``
     - RO
     - 0
     - [31:0] low bits of the tick of the first sample stepped with the
       newest frequency word
   * - ``0x040 + 128c``
     - ``DUMP_SEQ0 to DUMP_SEQ23``
     - RO
     - 0
     - [15:0] ``SEQ``. [19:16] ``GEN``. [23:20] ``FLAGS``. [28:24] ``MS``,
       epochs in the dump. [29] ``JUMP``, a code jump slewed samples of
       this dump. Reading it marks the dump as read.
   * - ``0x044 + 128c``
     - ``DUMP_TICK_LO0 to DUMP_TICK_LO23``
     - RO
     - 0
     - [31:0] tick of the dump's last sample, bits [31:0]
   * - ``0x048 + 128c``
     - ``DUMP_TICK_HI0 to DUMP_TICK_HI23``
     - RO
     - 0
     - [15:0] tick bits [47:32]. [20:16] ``EPOCH``, number of the closing
       epoch.
   * - ``0x04C + 128c``
     - ``VE_I0 to VE_I23``
     - RO
     - 0
     - [31:0] very early sum, in-phase, signed
   * - ``0x050 + 128c``
     - ``VE_Q0 to VE_Q23``
     - RO
     - 0
     - [31:0] very early sum, quadrature
   * - ``0x054 + 128c``
     - ``E_I0 to E_I23``
     - RO
     - 0
     - [31:0] early sum, in-phase
   * - ``0x058 + 128c``
     - ``E_Q0 to E_Q23``
     - RO
     - 0
     - [31:0] early sum, quadrature
   * - ``0x05C + 128c``
     - ``P_I0 to P_I23``
     - RO
     - 0
     - [31:0] prompt sum, in-phase
   * - ``0x060 + 128c``
     - ``P_Q0 to P_Q23``
     - RO
     - 0
     - [31:0] prompt sum, quadrature
   * - ``0x064 + 128c``
     - ``L_I0 to L_I23``
     - RO
     - 0
     - [31:0] late sum, in-phase
   * - ``0x068 + 128c``
     - ``L_Q0 to L_Q23``
     - RO
     - 0
     - [31:0] late sum, quadrature
   * - ``0x06C + 128c``
     - ``VL_I0 to VL_I23``
     - RO
     - 0
     - [31:0] very late sum, in-phase
   * - ``0x070 + 128c``
     - ``VL_Q0 to VL_Q23``
     - RO
     - 0
     - [31:0] very late sum, quadrature
   * - ``0x074 + 128c``
     - ``REFUSE0 to REFUSE23``
     - RO
     - 0
     - [3:0] ``REASON`` of the channel's last refused start, hand-off or
       jump: 1 ``BUSY`` (start or hand-off to a channel not ``IDLE``), 2
       ``BOTH_CODES`` (hand-off to mode 2 with both codes), 3
       ``MEM_RANGE``, 4 ``MEM_OVL``, 5 ``BOC_RATE`` (:doc:`boc`, Checks),
       6 ``JUMP`` (a jump to a channel not in ``RUN`` or with a jump under
       way). [15:8] count of refusals since core reset, stopping at 255.
   * - ``0x078 + 128c``
     - ``JUMP_TICK0 to JUMP_TICK23``
     - RO
     - 0
     - [31:0] low bits of the tick of the first sample of the channel's
       last code jump
   * - ``0xC00``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``DUMP``, a dump closed. [1] ``OVERRUN``. [2] ``MISSED``. [3]
       ``REFUSED``. [4] ``GAP``. [5] ``EPOCH``, a measurement epoch
       completed.
   * - ``0xC04``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [5:0] one enable per ``IRQ_STATUS`` bit
   * - ``0xC08``
     - ``CMD``
     - WO
     - 0
     - [4:0] ``CHANNEL``. [9:8] ``OP``: 1 start, 2 stop, 3 code jump of one
       subcarrier half-period. [12] ``DIR`` of a jump: 0 toward VE (the
       code phase advances), 1 toward VL (it is held back). A channel
       above 23 or an ``OP`` of 0 is refused with ``pslverr``.
   * - ``0xC0C``
     - ``CMD_TICK_LO``
     - RW
     - 0
     - [31:0] start or stop tick, bits [31:0]
   * - ``0xC10``
     - ``CMD_TICK_HI``
     - RW
     - 0
     - [15:0] start or stop tick, bits [47:32]
   * - ``0xC14``
     - ``CMD_CHIP``
     - RW
     - 0
     - [19:0] start chip K
   * - ``0xC18``
     - ``CMD_CODE_PHASE``
     - RW
     - 0
     - [31:0] start code fraction f(0), chip steps × 2^32
   * - ``0xC1C``
     - ``CMD_CARR_PHASE``
     - RW
     - 0
     - [31:0] start carrier phase θ(0), cycles × 2^32
   * - ``0xC20``
     - ``RUNNING``
     - RO
     - 0
     - [23:0] channels in ``RUN``
   * - ``0xC24``
     - ``DUMP_READY``
     - RO
     - 0
     - [23:0] channels with a closed dump not yet read
   * - ``0xC28``
     - ``EPOCH_TICK_LO``
     - RO
     - 0
     - [31:0] tick of the last completed measurement epoch, bits [31:0]
   * - ``0xC2C``
     - ``EPOCH_TICK_HI``
     - RO
     - 0
     - [15:0] its bits [47:32]
   * - ``0xC30``
     - ``LATCH_VALID``
     - RO
     - 0
     - [23:0] bit n: channel n holds a latch not read yet. Set by a latch,
       cleared by a read of ``LATCH_CARRn`` that follows a read of
       ``LATCH_CHIPn`` made after the latch and, at the end of an epoch, for
       every channel that did not latch at it. A latch in the cycle of a
       read wins, and the read returns the older word.
   * - ``0xC80 + 4n``
     - ``LATCH_CHIP0 to LATCH_CHIP23``
     - RO
     - 0
     - [19:0] prompt index. [20] slot. [28:24] overlay period.
   * - ``0xD00 + 4n``
     - ``LATCH_CODE0 to LATCH_CODE23``
     - RO
     - 0
     - [31:0] code fraction f
   * - ``0xD80 + 4n``
     - ``LATCH_CYCLES0 to LATCH_CYCLES23``
     - RO
     - 0
     - [31:0] carrier cycle count C, signed
   * - ``0xE00 + 4n``
     - ``LATCH_CARR0 to LATCH_CARR23``
     - RO
     - 0
     - [31:0] carrier fraction θ. Reading it clears bit n of
       ``LATCH_VALID``.
   * - ``0xE80 + 4n``
     - ``LATCH_PERIOD0 to LATCH_PERIOD23``
     - RO
     - 0
     - [10:0] overlay period of the latched prompt, all bits
