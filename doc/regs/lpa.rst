Loop-assist registers
~~~~~~~~~~~~~~~~~~~~~

The loop-assist window sits at ``0xB000``. Offsets that the tables do not
list give ``pslverr`` on every access, and so does a write to a read-only
register. Every access is answered in the next cycle. Counters saturate at
their largest value and are cleared only by a core reset.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``LOCK``, a channel gained phase lock. [1] ``LOSS``, a channel
       lost phase lock. [2] ``CN_LOSS``, a channel's C/N0 lock cleared.
       [3] ``BITSYNC``, a bit-sync decision. [4] ``HO_DONE``, a hand-off was
       taken. [5] ``HO_ERR``, a hand-off ended with any other result.
       [6] ``EPOCH``, a measurement epoch completed. [7] ``BROKEN``, the
       time base was broken by a stream gap. [8] ``DROP``, a dump found the
       queue full. [9] ``SIDE_PEAK``, the side-peak monitor of a channel
       raised an event.
   * - ``0x004``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [9:0] enables, bit for bit as ``IRQ_STATUS``
   * - ``0x008``
     - ``OVERRIDE``
     - RW
     - 0
     - [23:0] channel c is under firmware control when bit c is set. A
       change of a bit increments that channel's generation.
   * - ``0x00C``
     - ``PL_CFG``
     - RW
     - ``0x10000800``
     - [14:0] ``PL_ON``, lock average below which phase lock is gained.
       [30:16] ``PL_OFF``, lock average above which it is lost.
   * - ``0x010``
     - ``LOCK_CFG``
     - RW
     - ``0x00080503``
     - [2:0] ``PL_SHIFT``, lock average time constant in dumps as a power
       of two. [11:8] ``CN_LOG2W``, C/N0 window of 2^n dumps, read as 2 when
       below 2 and as 8 when above 8. [23:16] ``BS_MIN``, bit-sync count
       needed for a decision, read as 1 when 0.
   * - ``0x014``
     - ``CN_CFG``
     - RW
     - ``0x1E002100``
     - [15:0] ``CN_ON``, C/N0 in dB-Hz at or above which C/N0 lock is
       gained. [31:16] ``CN_OFF``, C/N0 in dB-Hz below which it is lost.
       Both unsigned Q8.8 (the reset values are 33.0 and 30.0 dB-Hz).
   * - ``0x018``
     - ``LOCK_EVT``
     - W1C
     - 0
     - [23:0] channel c gained phase lock
   * - ``0x01C``
     - ``LOSS_EVT``
     - W1C
     - 0
     - [23:0] channel c lost phase lock
   * - ``0x020``
     - ``CNLOSS_EVT``
     - W1C
     - 0
     - [23:0] channel c lost C/N0 lock
   * - ``0x024``
     - ``BITSYNC_EVT``
     - W1C
     - 0
     - [23:0] channel c reached a bit-sync decision
   * - ``0x028``
     - ``DROP_COUNT``
     - RO
     - 0
     - [15:0] dumps dropped because the queue was full
   * - ``0x02C``
     - ``STALE_COUNT``
     - RO
     - 0
     - [15:0] dumps dropped because their generation was stale
   * - ``0x030``
     - ``GAP_COUNT``
     - RO
     - 0
     - [15:0] dumps not used because of a stream gap inside them
   * - ``0x034``
     - ``DUMP_COUNT``
     - RO
     - 0
     - [31:0] dumps taken out of the queue, stale ones included
   * - ``0x038``
     - ``QUEUE``
     - RO
     - 0
     - [5:0] dumps in the queue. [13:8] largest level seen since reset.
   * - ``0x03C``
     - ``CTRL``
     - RW
     - 0
     - [0] ``HOLD``: while set, the engine takes no dump from the queue, so
       dumps pile up and the 33rd is dropped. Clearing it lets the engine
       drain the queue.
   * - ``0x040``
     - ``EPOCH_CTRL``
     - RW
     - 0
     - [0] ``EN``: a write from 0 to 1 arms the time base at
       ``EPOCH_START``, 0 disarms it
   * - ``0x044``
     - ``EPOCH_PERIOD``
     - RW
     - ``0x7FE``
     - [31:0] epoch period in units of 10 ticks (2,046 is 1 ms), 0 read as
       1
   * - ``0x048``
     - ``EPOCH_START_LO``
     - RW
     - 0
     - [31:0] first epoch tick, bits [31:0], before rounding up to 9
       modulo 10
   * - ``0x04C``
     - ``EPOCH_START_HI``
     - RW
     - 0
     - [15:0] first epoch tick, bits [47:32]
   * - ``0x050``
     - ``EPOCH_NEXT_LO``
     - RO
     - 0
     - [31:0] ``lpa_epoch_tick`` bits [31:0]
   * - ``0x054``
     - ``EPOCH_NEXT_HI``
     - RO
     - 0
     - [15:0] ``lpa_epoch_tick`` bits [47:32]
   * - ``0x058``
     - ``EPOCH_LAST_LO``
     - RO
     - 0
     - [31:0] tick of the last completed epoch, bits [31:0]
   * - ``0x05C``
     - ``EPOCH_LAST_HI``
     - RO
     - 0
     - [15:0] tick of the last completed epoch, bits [47:32]
   * - ``0x060``
     - ``EPOCH_COUNT``
     - RO
     - 0
     - [31:0] epochs completed since reset
   * - ``0x064``
     - ``EPOCH_STATUS``
     - W1C
     - 0
     - [0] ``BROKEN``, W1C: a stream gap since it was last cleared.
       [1] ``ARMED``, read only: ``lpa_epoch_arm``.
   * - ``0x080``
     - ``HO_CTRL``
     - RW
     - 0
     - [4:0] ``CH``, channel. [10:8] ``PEAK``, peak index in the report.
       [31] reads zero. Writing 1 there (``GO``) starts the command.
   * - ``0x084``
     - ``HO_SEQ``
     - RW
     - 0
     - [31:0] sequence number of the report to hand off from
   * - ``0x088``
     - ``HO_MARGIN``
     - RW
     - ``0x3E8``
     - [23:0] ticks from the command to the earliest start
   * - ``0x08C``
     - ``HO_RATIO``
     - RW
     - ``0x2A8E4C``
     - [31:0] code chips per carrier cycle, unsigned × 2^32 (the reset
       value is 1/1540, for L1)
   * - ``0x090``
     - ``HO_STATUS``
     - RO
     - 0
     - [0] ``BUSY``. [7:4] ``RESULT`` of the last command: 0 none, 1
       ``TAKEN``, 2 ``BUSY_CH``, 3 ``LATE``, 4 ``NO_REPORT``, 5
       ``NO_PEAK``, 6 ``RANGE``, 7 ``MODE`` (the channel is set to mode 2
       with both codes), 8 ``CH_CONFIG`` (the channel's memory or BOC
       settings refuse a start, reason in its ``REFUSE`` register).
       [12:8] channel of the last command.
   * - ``0x094``
     - ``HO_TICK_LO``
     - RO
     - 0
     - [31:0] start tick of the last computed hand-off, bits [31:0]
   * - ``0x098``
     - ``HO_TICK_HI``
     - RO
     - 0
     - [15:0] start tick, bits [47:32]
   * - ``0x09C``
     - ``HO_CHIP``
     - RO
     - 0
     - [19:0] chip at the start tick
   * - ``0x0A0``
     - ``HO_CODE_PHASE``
     - RO
     - 0
     - [31:0] chip fraction at the start tick, × 2^32
   * - ``0x0A4``
     - ``HO_CODE_FREQ``
     - RO
     - 0
     - [31:0] code NCO word loaded
   * - ``0x0A8``
     - ``HO_CARR_FREQ``
     - RO
     - 0
     - [31:0] carrier NCO word loaded
   * - ``0x0AC``
     - ``RPT_KEPT``
     - RO
     - 0
     - [3:0] kept report k is complete, [7:4] kept report k has its job
       fields
   * - ``0x0B0`` + 4k
     - ``RPT_SEQ0`` to ``RPT_SEQ3``
     - RO
     - 0
     - [31:0] sequence number of kept report k

Each channel c (0 to 23) has its own coefficients and status.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x100`` + 4c
     - ``CARR_K0`` to ``CARR_K23``
     - RW
     - 0
     - [15:0] ``CK1``, PLL proportional. [31:16] ``CK2``, PLL integral.
       Both signed.
   * - ``0x180`` + 4c
     - ``CARR_F0`` to ``CARR_F23``
     - RW
     - 0
     - [15:0] ``CKF``, FLL integral, signed. [19:16] ``CG``, carrier
       filter shift. [27:24] ``DG``, code filter shift. Other bits read
       zero.
   * - ``0x200`` + 4c
     - ``CODE_K0`` to ``CODE_K23``
     - RW
     - 0
     - [15:0] ``DK1``, DLL proportional. [31:16] ``DK2``, DLL integral.
       Both signed.
   * - ``0x280`` + 4c
     - ``CH_STATUS0`` to ``CH_STATUS23``
     - RO
     - 0
     - [0] ``PLOCK``. [1] ``CLOCK``. [2] ``BITSYNC``. [3] ``SEEN``, the
       channel has been reseeded since reset. [8:4] ``BS_MS``.
       [15:12] generation last seen. [31:16] ``CN0``, C/N0 estimate in
       dB-Hz, unsigned Q8.8.
   * - ``0x300`` + 4c
     - ``CH_LOCK0`` to ``CH_LOCK23``
     - RO
     - 0
     - [14:0] phase-lock average A
   * - ``0x380`` + 4c
     - ``SPM_CFG0`` to ``SPM_CFG23``
     - RW
     - 0
     - Side-peak monitor. [0] ``ON``. [15:8] ``WINDOW``, dumps per window,
       0 acting as 1. [23:16] ``MARGIN``: a side sum S wins against the
       prompt sum S_P when 256 × S > (256 + ``MARGIN``) × S_P.
   * - ``0x400`` + 4c
     - ``SPM_STATUS0`` to ``SPM_STATUS23``
     - RO
     - 0
     - [7:0] ``EVENTS``, side-peak events since core reset, stopping at
       255. [8] ``DIR`` of the last event: 0 VE won, 1 VL won. [9]
       ``OVERRIDE``: the last event came under override and asked for no
       jump.
