// Confirmation unit constants

// candidates
localparam integer GPC_CANDS = 64;
localparam integer GPC_CAND_IDX_W = 6;
localparam integer GPC_CAND_W = 27;
localparam integer GPC_TABLE_W = GPC_CANDS * GPC_CAND_W;
localparam integer GPC_NH_CANDS = 4;

// candidate entry fields
localparam integer GPC_CAND_POINT_LSB = 0;
localparam integer GPC_CAND_BIN_LSB = 13;
localparam integer GPC_CAND_PLANE_LSB = 20;

// peak list from the peak search
localparam integer GPC_PEAKS = 8;
localparam integer GPC_PEAK_W = 60;
localparam integer GPC_PEAK_LIST_W = GPC_PEAKS * GPC_PEAK_W;

// peak list entry fields
localparam integer GPC_PEAK_POINT_LSB = 32;
localparam integer GPC_PEAK_BIN_LSB = 45;
localparam integer GPC_PEAK_PLANE_LSB = 52;
localparam integer GPC_PEAK_VALID = 59;

// tap FIFO: entry {cand, pass mod 16, im, re}
localparam integer GPC_FIFO_ADDR_W = 9;
localparam integer GPC_FIFO_W = 6 + 4 + 16 + 16;
localparam integer GPC_FIFO_READY_MAX = 192;

// lag products
localparam integer GPC_M_MAX = 16;
localparam integer GPC_NH_HIST = 20;
localparam integer GPC_NH_LAGS = 19;
localparam integer GPC_HIST_ADDR_W = 10;
localparam integer GPC_HIST_DEPTH = 1024;
localparam integer GPC_LAG_ADDR_W = 11;
localparam integer GPC_LAG_DEPTH = 2048;
localparam integer GPC_SUM_W = 32;

// combination
localparam integer GPC_DFT_SHIFT = 18;
localparam integer GPC_NH_SHIFT = 4;
localparam integer GPC_DFT_IN_MAX = 19;
localparam integer GPC_POWER_W = 64;

// per-candidate results: {phase, k, next, stat}
localparam integer GPC_RES_W = 144;
localparam integer GPC_RES_STAT_LSB = 0;
localparam integer GPC_RES_NEXT_LSB = 64;
localparam integer GPC_RES_K_LSB = 128;
localparam integer GPC_RES_PHASE_LSB = 133;
