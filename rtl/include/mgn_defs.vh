// Mindelo-GNSS shared widths, encodings and field positions.
// Included inside every module body; holds localparams only.

// time and samples
localparam integer MGN_TICK_W = 48;
localparam integer MGN_RAW_W = 4;
localparam integer MGN_MODE_W = 2;
localparam integer MGN_SAMPLE_W = 8;
localparam integer MGN_SNAP_W = 2;

// stream rates (fe stream setting and job field)
localparam [1:0] MGN_RATE_2M = 2'd0;
localparam [1:0] MGN_RATE_4M = 2'd1;
localparam [1:0] MGN_RATE_20M = 2'd2;

// bands
localparam [1:0] MGN_BAND_L1 = 2'd0;
localparam [1:0] MGN_BAND_L2 = 2'd1;
localparam [1:0] MGN_BAND_L5 = 2'd2;

// detectors
localparam [2:0] MGN_DET_COH = 3'd0;
localparam [2:0] MGN_DET_PCND = 3'd1;
localparam [2:0] MGN_DET_PCDD = 3'd2;
localparam [2:0] MGN_DET_GPCDD = 3'd3;
localparam [2:0] MGN_DET_MCDD = 3'd4;

// grid and FFT limits
localparam integer MGN_LOG2N_MIN = 8;
localparam integer MGN_LOG2N_MAX = 13;
localparam integer MGN_NMAX = 8192;
localparam integer MGN_POINT_W = 13;
localparam integer MGN_BIN_W = 7;
localparam integer MGN_BINS_MAX = 128;
localparam integer MGN_NROT_MAX = 128;
localparam integer MGN_NSUB_MAX = 8;
localparam integer MGN_PLANE_W = 7;
localparam integer MGN_PLANES_MAX = 20;
localparam integer MGN_PLANES_CODE_MAX = 75;
localparam integer MGN_PASS_W = 11;
localparam integer MGN_PASSES_MAX = 2000;
localparam integer MGN_PREFILT_MAX = 20;
localparam integer MGN_CELLS_MAX = 32768;
localparam integer MGN_CELLS_SEG_MAX = 16384;
localparam integer MGN_SEG_W = 8;
localparam integer MGN_SEGMENTS_MIN = 2;
localparam integer MGN_EXP_W = 6;
localparam integer MGN_DATA_W = 16;

// internal register bus
localparam integer MGN_RB_ADDR_W = 12;
localparam integer MGN_RB_DATA_W = 32;
localparam integer MGN_RB_TIMEOUT = 16;

// APB windows, paddr[15:12]
localparam integer MGN_PADDR_W = 16;
localparam [3:0] MGN_WIN_CTL = 4'h0;
localparam [3:0] MGN_WIN_FE = 4'h1;
localparam [3:0] MGN_WIN_SNAP = 4'h2;
localparam [3:0] MGN_WIN_CGEN = 4'h3;
localparam [3:0] MGN_WIN_WIPE = 4'h4;
localparam [3:0] MGN_WIN_FFT = 4'h5;
localparam [3:0] MGN_WIN_DET = 4'h6;
localparam [3:0] MGN_WIN_PK = 4'h7;
localparam [3:0] MGN_WIN_ICM = 4'h8;
localparam [3:0] MGN_WIN_GPC = 4'h9;
localparam [3:0] MGN_WIN_TRK = 4'hA;
localparam [3:0] MGN_WIN_LPA = 4'hB;

// AXI master
localparam integer MGN_AXI_ADDR_W = 32;
localparam integer MGN_AXI_DATA_W = 64;
localparam integer MGN_AXI_ID_W = 4;
localparam integer MGN_AXI_MAX_BURSTS = 4;
localparam integer MGN_AXI_MAX_BEATS = 16;

// job queue
localparam integer MGN_QUEUE_DEPTH = 16;
localparam integer MGN_DESC_WORDS = 32;
localparam integer MGN_DESC_W = MGN_DESC_WORDS * 32;

// descriptor word indexes
localparam integer MGN_DW_CTRL = 0;
localparam integer MGN_DW_GRID = 1;
localparam integer MGN_DW_ROT = 2;
localparam integer MGN_DW_PASS = 3;
localparam integer MGN_DW_WINDOW = 4;
localparam integer MGN_DW_TICK_LO = 5;
localparam integer MGN_DW_TICK_HI = 6;
localparam integer MGN_DW_SPP_LO = 7;
localparam integer MGN_DW_SPP_HI = 8;
localparam integer MGN_DW_POINT_RATE = 9;
localparam integer MGN_DW_CARR_FREQ = 10;
localparam integer MGN_DW_CARR_RATE = 11;
localparam integer MGN_DW_CARR_PHASE = 12;
localparam integer MGN_DW_SUB_FREQ = 13;
localparam integer MGN_DW_ROT_FREQ = 14;
localparam integer MGN_DW_CODE_SLIP = 15;
localparam integer MGN_DW_GEN_CTRL = 16;
localparam integer MGN_DW_GEN_LEN = 17;
localparam integer MGN_DW_G1_TAPS = 18;
localparam integer MGN_DW_G1_INIT = 19;
localparam integer MGN_DW_G2_TAPS = 20;
localparam integer MGN_DW_G2_INIT = 21;
localparam integer MGN_DW_G1_RESET = 22;
localparam integer MGN_DW_OVERLAY = 23;
localparam integer MGN_DW_CHIP_RATE = 24;
localparam integer MGN_DW_CODE_PHASE = 25;
localparam integer MGN_DW_SCALE = 26;
localparam integer MGN_DW_DET_SCALE = 27;
localparam integer MGN_DW_THRESH = 28;
localparam integer MGN_DW_DUMP_ADDR = 29;
localparam integer MGN_DW_EXCL = 30;
localparam integer MGN_DW_SUB_SLIP = 31;

// CTRL word fields
localparam integer MGN_CTRL_STREAM = 0;
localparam integer MGN_CTRL_BAND_LSB = 1;
localparam integer MGN_CTRL_RATE_LSB = 3;
localparam integer MGN_CTRL_DET_LSB = 5;
localparam integer MGN_CTRL_DUMP = 8;
localparam integer MGN_CTRL_EXCISE = 9;
localparam integer MGN_CTRL_SEGMENT = 10;
localparam integer MGN_CTRL_PCDD_REAL = 11;
localparam integer MGN_CTRL_LOG2N_LSB = 12;
localparam integer MGN_CTRL_SEGMENTS_LSB = 16;
localparam integer MGN_CTRL_TAG_LSB = 24;

// GRID word fields
localparam integer MGN_GRID_NROT_LSB = 0;
localparam integer MGN_GRID_NSUB_LSB = 8;
localparam integer MGN_GRID_PLANES_LSB = 16;
localparam integer MGN_GRID_CODE_PLANES = 23;
localparam integer MGN_GRID_HOFF_LSB = 24;

// ROT word fields (signed 16-bit each)
localparam integer MGN_ROT_FIRST_LSB = 0;
localparam integer MGN_ROT_STEP_LSB = 16;

// PASS word fields
localparam integer MGN_PASS_COUNT_LSB = 0;
localparam integer MGN_PASS_PREFILT_LSB = 16;
localparam integer MGN_PASS_GPC_M_LSB = 24;
localparam integer MGN_GPC_M_W = 5;
localparam integer MGN_GPC_M_MAX = 16;

// THRESH word fields
localparam integer MGN_THRESH_LSB = 0;
localparam integer MGN_THRESH_CAND_N_LSB = 16;
localparam integer MGN_THRESH_CAND_SRC = 23;
localparam integer MGN_CAND_N_W = 7;
localparam integer MGN_CANDS_MAX = 64;
localparam integer MGN_NH_CANDS_MAX = 4;

// WINDOW word fields
localparam integer MGN_WIN_START_LSB = 0;
localparam integer MGN_WIN_LEN_LSB = 16;

// GEN_CTRL word fields
localparam integer MGN_GEN_MODE_LSB = 0;
localparam integer MGN_GEN_G1_LEN_LSB = 4;
localparam integer MGN_GEN_G2_LEN_LSB = 9;
localparam integer MGN_GEN_OVL_LEN_LSB = 14;
localparam integer MGN_GEN_OVL_EN = 19;
localparam integer MGN_GEN_SLOT_KEEP_LSB = 20;
localparam integer MGN_GEN_OVL_MEM = 22;
localparam integer MGN_GEN_BOC_K_LSB = 24;
localparam integer MGN_GEN_BOC_K_W = 4;
localparam integer MGN_GEN_BOC_COS = 28;
localparam [1:0] MGN_SLOT_KEEP_ALL = 2'd0;
localparam [1:0] MGN_SLOT_KEEP_CM = 2'd1;
localparam [1:0] MGN_SLOT_KEEP_CL = 2'd2;

// generator modes
localparam [1:0] MGN_GEN_GOLD = 2'd0;
localparam [1:0] MGN_GEN_SINGLE = 2'd1;
localparam [1:0] MGN_GEN_CMCL = 2'd2;
localparam [1:0] MGN_GEN_MEM = 2'd3;

// code memory: one 8192x32 macro in mgn_cgen, chip i of a memory code is
// bit (i mod 32) of word MEM_BASE + i / 32
localparam integer MGN_CMEM_WORDS = 8192;
localparam integer MGN_CMEM_AW = 13;
localparam integer MGN_CMEM_DW = 32;
localparam integer MGN_CMEM_OVL_MAX = 2048;
localparam integer MGN_CMEM_OVL_W = 12;
localparam integer MGN_CMEM_HELD = 3;
// word number of a chip index or overlay period within its code or overlay
localparam integer MGN_CMEM_WORD_W = 15;

// code memory requesters, in round-robin order
localparam integer MGN_CMEM_REQ_ACQ = 0;
localparam integer MGN_CMEM_REQ_LANE0 = 1;
localparam integer MGN_CMEM_REQ_APB = 9;
localparam integer MGN_CMEM_REQS = 10;

// memory-mode meaning of the generator words (GEN_MODE 3)
//   G1_TAPS [12:0] MEM_BASE, G2_TAPS [12:0] OVL_BASE, G1_RESET [11:0] OVL_MLEN
localparam integer MGN_OVL_PERIOD_W = 11;

// subcarrier: BOC_K half-periods per chip, sub-chip phase taken to 8 bits
localparam integer MGN_BOC_PHASE_W = 8;
localparam integer MGN_BOC_K_MAX = 15;

// SCALE word fields: 2-bit shift per radix-2^2 stage, forward and inverse
localparam integer MGN_SCALE_FWD_LSB = 0;
localparam integer MGN_SCALE_INV_LSB = 16;

// EXCL word fields (peak exclusion zone)
localparam integer MGN_EXCL_POINTS_LSB = 0;
localparam integer MGN_EXCL_BINS_LSB = 16;

// job status codes (report)
localparam [7:0] MGN_ST_OK = 8'd0;
localparam [7:0] MGN_ST_ABORTED = 8'd1;
localparam [7:0] MGN_ST_LAPPED = 8'd2;
localparam [7:0] MGN_ST_NODATA = 8'd3;
localparam [7:0] MGN_ST_GAP = 8'd4;
localparam [7:0] MGN_ST_CONFIG = 8'd5;

// push refusal reason codes
localparam [7:0] MGN_REF_NONE = 8'd0;
localparam [7:0] MGN_REF_FULL = 8'd1;
localparam [7:0] MGN_REF_LOG2N = 8'd2;
localparam [7:0] MGN_REF_CELLS = 8'd3;
localparam [7:0] MGN_REF_BINS = 8'd4;
localparam [7:0] MGN_REF_PLANES = 8'd5;
localparam [7:0] MGN_REF_PASSES = 8'd6;
localparam [7:0] MGN_REF_PREFILT = 8'd7;
localparam [7:0] MGN_REF_WINDOW = 8'd8;
localparam [7:0] MGN_REF_RATE = 8'd9;
localparam [7:0] MGN_REF_DETECTOR = 8'd10;
localparam [7:0] MGN_REF_UNSUPPORTED = 8'd11;
localparam [7:0] MGN_REF_GEN = 8'd12;
localparam [7:0] MGN_REF_ROT = 8'd13;
localparam [7:0] MGN_REF_DUMP_ADDR = 8'd14;
localparam [7:0] MGN_REF_BRANCHES = 8'd15;
localparam [7:0] MGN_REF_CANDS = 8'd16;
localparam [7:0] MGN_REF_OVERLAY = 8'd17;
localparam [7:0] MGN_REF_SEG_DETECTOR = 8'd18;
localparam [7:0] MGN_REF_CODE_PLANES = 8'd19;
localparam [7:0] MGN_REF_SLOT_KEEP = 8'd20;
localparam [7:0] MGN_REF_MEM_RATE = 8'd21;
localparam [7:0] MGN_REF_MEM_RANGE = 8'd22;
localparam [7:0] MGN_REF_MEM_OVL = 8'd23;
localparam [7:0] MGN_REF_BOC_RATE = 8'd24;

// report record
localparam integer MGN_RPT_WORDS = 32;
localparam integer MGN_RPT_BYTES = MGN_RPT_WORDS * 8;
localparam integer MGN_RPT_PEAKS = 8;
localparam integer MGN_RPT_EXC_FIRST = 24;
localparam integer MGN_RPT_EXC_LAST = 27;
localparam integer MGN_RPT_GPC_FIRST = 28;
localparam integer MGN_RPT_GPC_LAST = 31;

// interrupt status bits
localparam integer MGN_IRQ_REPORT = 0;
localparam integer MGN_IRQ_REFUSED = 1;
localparam integer MGN_IRQ_AXI_ERR = 2;
localparam integer MGN_IRQ_HELD = 3;
localparam integer MGN_IRQ_GAP_A = 4;
localparam integer MGN_IRQ_GAP_B = 5;
localparam integer MGN_IRQ_OVF = 6;
localparam integer MGN_IRQ_SNAP = 7;
localparam integer MGN_IRQ_HIST = 8;
localparam integer MGN_IRQ_QUEUE_EMPTY = 9;
localparam integer MGN_IRQ_ICM = 10;
localparam integer MGN_IRQ_TRK = 11;
localparam integer MGN_IRQ_LPA = 12;
localparam integer MGN_IRQ_BITS = 13;

// 2-bit snapshot sample: bit 1 sign (1 = negative), bit 0 magnitude (1 = 3)
localparam integer MGN_SNAP_SIGN = 1;
localparam integer MGN_SNAP_MAG = 0;

// frame kinds
localparam [1:0] MGN_FRAME_CODE = 2'd0;
localparam [1:0] MGN_FRAME_FWD = 2'd1;
localparam [1:0] MGN_FRAME_INV = 2'd2;

// tracking
localparam integer MGN_CHANNELS = 24;
localparam integer MGN_LANES = 8;
localparam integer MGN_LANE_CHANNELS = 3;
localparam integer MGN_CH_W = 5;
localparam integer MGN_GEN_W = 4;
localparam integer MGN_CORR_W = 32;
localparam integer MGN_NCO_W = 32;
localparam integer MGN_CHIP_W = 20;

// tones and notches
localparam integer MGN_TONES = 4;
localparam integer MGN_NOTCHES = 4;
