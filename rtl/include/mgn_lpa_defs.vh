// Loop-assist localparams, included inside the mgn_lpa module bodies after mgn_defs.vh

// dump record in the queue
localparam integer LPA_QUEUE_AW = 5;
localparam integer LPA_QUEUE_DEPTH = 32;
localparam integer LPA_DUMP_CH_LSB = 0;
localparam integer LPA_DUMP_GEN_LSB = 5;
localparam integer LPA_DUMP_MS_LSB = 9;
localparam integer LPA_DUMP_FLAGS_LSB = 14;
localparam integer LPA_DUMP_EI_LSB = 19;
localparam integer LPA_DUMP_EQ_LSB = 51;
localparam integer LPA_DUMP_PI_LSB = 83;
localparam integer LPA_DUMP_PQ_LSB = 115;
localparam integer LPA_DUMP_LI_LSB = 147;
localparam integer LPA_DUMP_LQ_LSB = 179;
localparam integer LPA_DUMP_CARR_LSB = 211;
localparam integer LPA_DUMP_CODE_LSB = 243;
localparam integer LPA_DUMP_EPOCH_LSB = 275;
localparam integer LPA_DUMP_BOC = 280;
localparam integer LPA_DUMP_VEI_LSB = 281;
localparam integer LPA_DUMP_VEQ_LSB = 313;
localparam integer LPA_DUMP_VLI_LSB = 345;
localparam integer LPA_DUMP_VLQ_LSB = 377;
localparam integer LPA_DUMP_LOST = 409;
localparam integer LPA_DUMP_W = 410;
localparam integer LPA_MS_W = 5;
localparam integer LPA_FLAGS_W = 5;

// dump flags
localparam integer LPA_FLAG_GAP = 0;
localparam integer LPA_FLAG_ALIGNED = 1;
localparam integer LPA_FLAG_JUMP = 4;

// discriminator widths
localparam integer LPA_NORM_W = 15;
localparam integer LPA_SHIFT_W = 5;
localparam integer LPA_SHIFT_MAX = 17;
localparam integer LPA_CORDIC_ITERS = 14;
localparam integer LPA_CORDIC_W = 18;
localparam integer LPA_ANGLE_W = 16;
localparam integer LPA_MAG_W = 17;
localparam integer LPA_COEF_W = 16;
localparam integer LPA_GAIN_W = 4;
localparam integer LPA_INT_W = 56;
localparam integer LPA_INT_FRAC = 24;
localparam integer LPA_DLL_FRAC = 15;
localparam integer LPA_DLL_MAX = 32767;

// lock detectors
localparam integer LPA_LOCK_W = 15;
localparam integer LPA_LOCK_START = 16384;
localparam integer LPA_CN_W = 16;
localparam integer LPA_CN_N_W = 9;
localparam integer LPA_CN_S1_W = 23;
localparam integer LPA_CN_S2_W = 38;
localparam integer LPA_CN_S3_W = 24;
localparam integer LPA_CN_LOG2W_MIN = 2;
localparam integer LPA_CN_LOG2W_MAX = 8;
localparam integer LPA_CN_LOG_FRAC = 12;
localparam integer LPA_CN_DB_SCALE = 12330;
localparam integer LPA_CN_DB_SCALE_W = 15;
localparam integer LPA_CN_DB_SHIFT = 16;
localparam integer LPA_CN_T_W = 13;

// bit sync
localparam integer LPA_BS_BINS = 20;
localparam integer LPA_BS_W = 8;
localparam integer LPA_EPOCH_W = 5;

// engine sequence states
localparam [4:0] LPA_SEQ_IDLE = 5'd0;
localparam [4:0] LPA_SEQ_READ = 5'd1;
localparam [4:0] LPA_SEQ_LOAD = 5'd2;
localparam [4:0] LPA_SEQ_NORM = 5'd3;
localparam [4:0] LPA_SEQ_P_START = 5'd4;
localparam [4:0] LPA_SEQ_P_WAIT = 5'd5;
localparam [4:0] LPA_SEQ_FLL_MUL = 5'd6;
localparam [4:0] LPA_SEQ_FLL_NORM = 5'd7;
localparam [4:0] LPA_SEQ_F_START = 5'd8;
localparam [4:0] LPA_SEQ_F_WAIT = 5'd9;
localparam [4:0] LPA_SEQ_E_START = 5'd10;
localparam [4:0] LPA_SEQ_E_WAIT = 5'd11;
localparam [4:0] LPA_SEQ_L_START = 5'd12;
localparam [4:0] LPA_SEQ_L_WAIT = 5'd13;
localparam [4:0] LPA_SEQ_D_START = 5'd14;
localparam [4:0] LPA_SEQ_D_WAIT = 5'd15;
localparam [4:0] LPA_SEQ_FILT = 5'd16;
localparam [4:0] LPA_SEQ_LOCK = 5'd17;
localparam [4:0] LPA_SEQ_LOCK_WAIT = 5'd18;
localparam [4:0] LPA_SEQ_BITSYNC = 5'd21;
localparam [4:0] LPA_SEQ_WRITE = 5'd22;
localparam integer LPA_SEQ_STEP_W = 3;

// per-channel state word in the state RAM
localparam integer LPA_ST_WC_LSB = 0;
localparam integer LPA_ST_WD_LSB = 56;
localparam integer LPA_ST_PREV_I_LSB = 112;
localparam integer LPA_ST_PREV_Q_LSB = 127;
localparam integer LPA_ST_PREV_VALID = 142;
localparam integer LPA_ST_PREV_MS_LSB = 143;
localparam integer LPA_ST_PREV_SIGN = 148;
localparam integer LPA_ST_CN_N_LSB = 149;
localparam integer LPA_ST_CN_SHIFT_LSB = 158;
localparam integer LPA_ST_CN_S1_LSB = 163;
localparam integer LPA_ST_CN_S2_LSB = 186;
localparam integer LPA_ST_CN_S3_LSB = 224;
localparam integer LPA_ST_W = 248;

// side-peak monitor: SPM_CFG fields, window word in the monitor RAM
localparam integer LPA_SPM_ON = 0;
localparam integer LPA_SPM_WINDOW_LSB = 8;
localparam integer LPA_SPM_MARGIN_LSB = 16;
localparam integer LPA_SPM_BYTE_W = 8;
localparam integer LPA_SPM_SHIFT_MAX = 19;
localparam integer LPA_SPM_FIRST_W = 13;
localparam integer LPA_SPM_POWER_W = 30;
localparam integer LPA_SPM_SUM_W = 37;
localparam integer LPA_SPM_CMP_W = 46;
localparam integer LPA_SPM_WD_VE_LSB = 0;
localparam integer LPA_SPM_WD_VL_LSB = 37;
localparam integer LPA_SPM_WD_P_LSB = 74;
localparam integer LPA_SPM_WD_N_LSB = 111;
localparam integer LPA_SPM_WD_SHIFT_LSB = 119;
localparam integer LPA_SPM_WD_GEN_LSB = 124;
localparam integer LPA_SPM_WD_W = 128;
localparam integer LPA_SPM_STATUS_W = 10;
localparam integer LPA_SPM_ST_DIR = 8;
localparam integer LPA_SPM_ST_OVERRIDE = 9;

// hand-off
localparam integer LPA_KEPT_REPORTS = 4;
localparam integer LPA_KEPT_JOBS = 2;
localparam integer LPA_PEAK_W = 3;
localparam integer LPA_MARGIN_W = 24;
localparam integer LPA_EPOCH_MOD = 10;
localparam integer LPA_HO_RESULT_W = 4;
localparam [3:0] LPA_HO_NONE = 4'd0;
localparam [3:0] LPA_HO_TAKEN = 4'd1;
localparam [3:0] LPA_HO_BUSY_CH = 4'd2;
localparam [3:0] LPA_HO_LATE = 4'd3;
localparam [3:0] LPA_HO_NO_REPORT = 4'd4;
localparam [3:0] LPA_HO_NO_PEAK = 4'd5;
localparam [3:0] LPA_HO_RANGE = 4'd6;
localparam [3:0] LPA_HO_MODE = 4'd7;
localparam [3:0] LPA_HO_CH_CONFIG = 4'd8;
localparam integer LPA_HO_ERR_W = 3;
localparam [2:0] LPA_HO_ERR_OK = 3'd0;
localparam [2:0] LPA_HO_ERR_BUSY = 3'd1;
localparam [2:0] LPA_HO_ERR_LATE = 3'd2;
localparam [2:0] LPA_HO_ERR_MODE = 3'd3;
localparam [2:0] LPA_HO_ERR_CONFIG = 3'd4;

// register offsets
localparam [11:0] LPA_REG_IRQ_STATUS = 12'h000;
localparam [11:0] LPA_REG_IRQ_ENABLE = 12'h004;
localparam [11:0] LPA_REG_OVERRIDE = 12'h008;
localparam [11:0] LPA_REG_PL_CFG = 12'h00C;
localparam [11:0] LPA_REG_LOCK_CFG = 12'h010;
localparam [11:0] LPA_REG_CN_CFG = 12'h014;
localparam [11:0] LPA_REG_LOCK_EVT = 12'h018;
localparam [11:0] LPA_REG_LOSS_EVT = 12'h01C;
localparam [11:0] LPA_REG_CNLOSS_EVT = 12'h020;
localparam [11:0] LPA_REG_BITSYNC_EVT = 12'h024;
localparam [11:0] LPA_REG_DROP_COUNT = 12'h028;
localparam [11:0] LPA_REG_STALE_COUNT = 12'h02C;
localparam [11:0] LPA_REG_GAP_COUNT = 12'h030;
localparam [11:0] LPA_REG_DUMP_COUNT = 12'h034;
localparam [11:0] LPA_REG_QUEUE = 12'h038;
localparam [11:0] LPA_REG_CTRL = 12'h03C;
localparam [11:0] LPA_REG_EPOCH_CTRL = 12'h040;
localparam [11:0] LPA_REG_EPOCH_PERIOD = 12'h044;
localparam [11:0] LPA_REG_EPOCH_START_LO = 12'h048;
localparam [11:0] LPA_REG_EPOCH_START_HI = 12'h04C;
localparam [11:0] LPA_REG_EPOCH_NEXT_LO = 12'h050;
localparam [11:0] LPA_REG_EPOCH_NEXT_HI = 12'h054;
localparam [11:0] LPA_REG_EPOCH_LAST_LO = 12'h058;
localparam [11:0] LPA_REG_EPOCH_LAST_HI = 12'h05C;
localparam [11:0] LPA_REG_EPOCH_COUNT = 12'h060;
localparam [11:0] LPA_REG_EPOCH_STATUS = 12'h064;
localparam [11:0] LPA_REG_HO_CTRL = 12'h080;
localparam [11:0] LPA_REG_HO_SEQ = 12'h084;
localparam [11:0] LPA_REG_HO_MARGIN = 12'h088;
localparam [11:0] LPA_REG_HO_RATIO = 12'h08C;
localparam [11:0] LPA_REG_HO_STATUS = 12'h090;
localparam [11:0] LPA_REG_HO_TICK_LO = 12'h094;
localparam [11:0] LPA_REG_HO_TICK_HI = 12'h098;
localparam [11:0] LPA_REG_HO_CHIP = 12'h09C;
localparam [11:0] LPA_REG_HO_CODE_PHASE = 12'h0A0;
localparam [11:0] LPA_REG_HO_CODE_FREQ = 12'h0A4;
localparam [11:0] LPA_REG_HO_CARR_FREQ = 12'h0A8;
localparam [11:0] LPA_REG_RPT_KEPT = 12'h0AC;
localparam [11:0] LPA_REG_RPT_SEQ = 12'h0B0;
localparam [11:0] LPA_REG_CARR_K = 12'h100;
localparam [11:0] LPA_REG_CARR_F = 12'h180;
localparam [11:0] LPA_REG_CODE_K = 12'h200;
localparam [11:0] LPA_REG_CH_STATUS = 12'h280;
localparam [11:0] LPA_REG_CH_LOCK = 12'h300;
localparam [11:0] LPA_REG_SPM_CFG = 12'h380;
localparam [11:0] LPA_REG_SPM_STATUS = 12'h400;

// register reset values
localparam [31:0] LPA_PL_CFG_RESET = 32'h1000_0800;
localparam [31:0] LPA_LOCK_CFG_RESET = 32'h0008_0503;
localparam [31:0] LPA_CN_CFG_RESET = 32'h1E00_2100;
localparam [31:0] LPA_EPOCH_PERIOD_RESET = 32'd2046;
localparam [23:0] LPA_HO_MARGIN_RESET = 24'd1000;
localparam [31:0] LPA_HO_RATIO_RESET = 32'd2788940;

// interrupt status bits
localparam integer LPA_IRQ_LOCK = 0;
localparam integer LPA_IRQ_LOSS = 1;
localparam integer LPA_IRQ_CN_LOSS = 2;
localparam integer LPA_IRQ_BITSYNC = 3;
localparam integer LPA_IRQ_HO_DONE = 4;
localparam integer LPA_IRQ_HO_ERR = 5;
localparam integer LPA_IRQ_EPOCH = 6;
localparam integer LPA_IRQ_BROKEN = 7;
localparam integer LPA_IRQ_DROP = 8;
localparam integer LPA_IRQ_SIDE_PEAK = 9;
localparam integer LPA_IRQ_BITS = 10;
