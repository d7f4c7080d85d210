// Tracking unit widths, states, register offsets and field positions.
// Included inside module bodies after mgn_defs.vh: localparams and two read macros.

// lane shape
localparam integer TRK_SLOT_W = 2;
localparam integer TRK_LANE_W = 3;

// channel states
localparam [1:0] TRK_IDLE = 2'd0;
localparam [1:0] TRK_SEEK = 2'd1;
localparam [1:0] TRK_ARMED = 2'd2;
localparam [1:0] TRK_RUN = 2'd3;

// stream buffer
localparam integer TRK_BUF_DEPTH = 8;
localparam integer TRK_BUF_AW = 3;
localparam integer TRK_PTR_W = 5;
localparam integer TRK_ENTRY_W = 1 + MGN_TICK_W + 2 * MGN_SAMPLE_W;

// arithmetic
localparam integer TRK_SIN_W = 8;
localparam integer TRK_SIN_INDEX_W = 6;
localparam integer TRK_PROD_W = 16;
localparam integer TRK_WIPED_W = 10;
localparam integer TRK_TAPS = 5;
localparam integer TRK_SUMS = 2 * TRK_TAPS;
localparam integer TRK_SPACING_W = 9;
localparam integer TRK_HIST = 5;
localparam integer TRK_EPOCH_W = 21;
localparam integer TRK_EPOCH_STEPS_W = 20;
localparam integer TRK_MS_W = 5;
localparam integer TRK_MS_MAX = 20;
localparam integer TRK_DATA_W = 20;
localparam integer TRK_SEQ_W = 16;
localparam integer TRK_OVR_W = 16;
localparam integer TRK_FLAGS_W = 5;
localparam integer TRK_PERIOD_W = MGN_OVL_PERIOD_W;
localparam integer TRK_EPOCH_MS_MAX = 20;

// tap order in the sum vectors: VE, E, P, L, VL
localparam integer TRK_TAP_VE = 0;
localparam integer TRK_TAP_E = 1;
localparam integer TRK_TAP_P = 2;
localparam integer TRK_TAP_L = 3;
localparam integer TRK_TAP_VL = 4;

// dump flag bits
localparam integer TRK_FLAG_GAP = 0;
localparam integer TRK_FLAG_ALIGNED = 1;
localparam integer TRK_FLAG_DATA = 2;
localparam integer TRK_FLAG_PILOT = 3;
localparam integer TRK_FLAG_JUMP = 4;

// dump fields carried from the lane to the port
localparam integer TRK_META_GEN_LSB = 0;
localparam integer TRK_META_FLAGS_LSB = 4;
localparam integer TRK_META_MS_LSB = 9;
localparam integer TRK_META_BOC = 14;
localparam integer TRK_META_DUMP_MS_LSB = 15;
localparam integer TRK_META_TICK_LSB = 20;
localparam integer TRK_META_EPOCH_LSB = 68;
localparam integer TRK_META_W = 73;

// channel page words (offset / 4)
localparam [4:0] TRK_W_CTRL = 5'd0;
localparam [4:0] TRK_W_STATUS = 5'd1;
localparam [4:0] TRK_W_CARR_FREQ = 5'd2;
localparam [4:0] TRK_W_CODE_FREQ = 5'd3;
localparam [4:0] TRK_W_GEN_CTRL = 5'd4;
localparam [4:0] TRK_W_GEN_LEN = 5'd5;
localparam [4:0] TRK_W_G1_TAPS = 5'd6;
localparam [4:0] TRK_W_G1_INIT = 5'd7;
localparam [4:0] TRK_W_G2_TAPS = 5'd8;
localparam [4:0] TRK_W_G2_INIT = 5'd9;
localparam [4:0] TRK_W_G1_RESET = 5'd10;
localparam [4:0] TRK_W_OVERLAY = 5'd11;
localparam [4:0] TRK_W_EPOCH_STEPS = 5'd12;
localparam [4:0] TRK_W_SPACING = 5'd13;
localparam [4:0] TRK_W_DATA_BITS = 5'd14;
localparam [4:0] TRK_W_FREQ_TICK = 5'd15;
localparam [4:0] TRK_W_DUMP_SEQ = 5'd16;
localparam [4:0] TRK_W_DUMP_TICK_LO = 5'd17;
localparam [4:0] TRK_W_DUMP_TICK_HI = 5'd18;
localparam [4:0] TRK_W_SUM_FIRST = 5'd19;
localparam [4:0] TRK_W_SUM_LAST = 5'd28;
localparam [4:0] TRK_W_REFUSE = 5'd29;
localparam [4:0] TRK_W_JUMP_TICK = 5'd30;

// read selectors beyond the page: latch registers of the common area
localparam [5:0] TRK_SEL_LATCH_CHIP = 6'd32;
localparam [5:0] TRK_SEL_LATCH_CODE = 6'd33;
localparam [5:0] TRK_SEL_LATCH_CYCLES = 6'd34;
localparam [5:0] TRK_SEL_LATCH_CARR = 6'd35;
localparam [5:0] TRK_SEL_LATCH_PERIOD = 6'd36;

// CTRL fields
localparam integer TRK_CTRL_STREAM = 0;
localparam integer TRK_CTRL_PILOT = 1;
localparam integer TRK_CTRL_DATA = 2;
localparam integer TRK_CTRL_SLOT_LSB = 4;
localparam integer TRK_CTRL_MS_LSB = 8;
localparam integer TRK_CTRL_PERIOD_LSB = 16;
localparam integer TRK_CTRL_EPOCH_MS_LSB = 27;
localparam [31:0] TRK_CTRL_MASK = 32'hFFFF_1F37;

// STATUS fields
localparam integer TRK_ST_OVERRUN = 8;
localparam integer TRK_ST_MISSED = 9;
localparam integer TRK_ST_REFUSED = 10;
localparam integer TRK_ST_GAP = 11;

// GEN_CTRL extension
localparam integer TRK_GEN_L2C_LSB = 20;
localparam [1:0] TRK_L2C_BOTH = 2'd0;

// SPACING fields
localparam integer TRK_SPACING_EL_LSB = 0;
localparam integer TRK_SPACING_V_LSB = 16;

// common registers
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_IRQ_STATUS = 12'hC00;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_IRQ_ENABLE = 12'hC04;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD = 12'hC08;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD_TICK_LO = 12'hC0C;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD_TICK_HI = 12'hC10;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD_CHIP = 12'hC14;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD_CODE_PHASE = 12'hC18;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_CMD_CARR_PHASE = 12'hC1C;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_RUNNING = 12'hC20;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_DUMP_READY = 12'hC24;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_EPOCH_TICK_LO = 12'hC28;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_EPOCH_TICK_HI = 12'hC2C;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_VALID = 12'hC30;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_CHIP = 12'hC80;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_CODE = 12'hD00;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_CYCLES = 12'hD80;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_CARR = 12'hE00;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_LATCH_PERIOD = 12'hE80;
localparam [MGN_RB_ADDR_W-1:0] TRK_REG_COMMON = 12'hC00;
localparam integer TRK_PAGE_BYTES = 128;

// command ops
localparam [1:0] TRK_OP_START = 2'd1;
localparam [1:0] TRK_OP_STOP = 2'd2;
localparam [1:0] TRK_OP_JUMP = 2'd3;
localparam integer TRK_CMD_DIR = 12;

// interrupt status bits
localparam integer TRK_IRQ_DUMP = 0;
localparam integer TRK_IRQ_OVERRUN = 1;
localparam integer TRK_IRQ_MISSED = 2;
localparam integer TRK_IRQ_REFUSED = 3;
localparam integer TRK_IRQ_GAP = 4;
localparam integer TRK_IRQ_EPOCH = 5;
localparam integer TRK_IRQ_BITS = 6;

// hand-off answers
localparam integer TRK_HO_ERR_W = 3;
localparam [2:0] TRK_HO_OK = 3'd0;
localparam [2:0] TRK_HO_BUSY = 3'd1;
localparam [2:0] TRK_HO_MISSED = 3'd2;
localparam [2:0] TRK_HO_MODE = 3'd3;
localparam [2:0] TRK_HO_CONFIG = 3'd4;

// REFUSE reasons
localparam integer TRK_REFUSE_W = 4;
localparam integer TRK_REFUSE_COUNT_W = 8;
localparam [3:0] TRK_REFUSE_NONE = 4'd0;
localparam [3:0] TRK_REFUSE_BUSY = 4'd1;
localparam [3:0] TRK_REFUSE_BOTH = 4'd2;
localparam [3:0] TRK_REFUSE_MEM_RANGE = 4'd3;
localparam [3:0] TRK_REFUSE_MEM_OVL = 4'd4;
localparam [3:0] TRK_REFUSE_BOC_RATE = 4'd5;
localparam [3:0] TRK_REFUSE_JUMP = 4'd6;

// code jump and subcarrier rate limits, chip steps x 2^32
localparam [32:0] TRK_JUMP_SLEW_MAX = 33'h0_0800_0000;
// two samples per subcarrier half-period, plus 2^-11 of it for code Doppler
localparam [35:0] TRK_BOC_RATE_MAX = 36'h0_8010_0000;
localparam integer TRK_JUMP_DELAY = 3;

// Reads of the three-entry per-channel arrays (and the six-entry bank
// arrays) name every index value, so that an index of 3 (or 6, 7), which the
// slot counters never produce, still reads a defined entry.
`ifndef MGN_TRK_PICK
`define MGN_TRK_PICK
`define TRK_PICK3(array, index) ((index) == 2'd0 ? array[0] : ((index) == 2'd1 ? array[1] : array[2]))
`define TRK_PICK6(array, index) ((index) == 3'd0 ? array[0] : ((index) == 3'd1 ? array[1] : \
    ((index) == 3'd2 ? array[2] : ((index) == 3'd3 ? array[3] : ((index) == 3'd4 ? array[4] : array[5])))))
`endif
