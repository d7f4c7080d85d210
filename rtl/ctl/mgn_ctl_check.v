// Push-time descriptor checks. The staged words hold still during a push
// because APB runs one access at a time, so the three stages read them
// directly. The verdict is the first failing check in reason table order.
module mgn_ctl_check (
    input  wire          clk_core,
    input  wire          core_rst_n,
    input  wire [1023:0] ctl_stage_desc,
    input  wire          ctl_push_start,
    output reg           ctl_check_done,
    output reg  [   7:0] ctl_check_reason
);

  `include "mgn_defs.vh"

  localparam integer BINS_W = 12;
  localparam integer POINTS_W = 17;
  localparam integer AREA_W = BINS_W + POINTS_W;
  localparam integer CELLS_W = AREA_W + MGN_PLANE_W;
  localparam integer PERIOD_W = 21;
  // the peak search keeps 13-bit points, so a segmented window is at most 8,192 cells wide
  localparam [15:0] SEG_WIN_MAX = 16'd8192;
  localparam [4:0] GEN_LEN_MAX = 5'd27;
  localparam [4:0] OVL_LEN_MAX = 5'd20;
  localparam [CELLS_W-1:0] CELLS_MAX = {{(CELLS_W - 32) {1'b0}}, MGN_CELLS_MAX[31:0]};
  localparam [CELLS_W-1:0] CELLS_SEG_MAX = {{(CELLS_W - 32) {1'b0}}, MGN_CELLS_SEG_MAX[31:0]};
  localparam [3:0] LOG2N_MIN = MGN_LOG2N_MIN[3:0];
  localparam [3:0] LOG2N_MAX = MGN_LOG2N_MAX[3:0];
  localparam [7:0] NROT_MAX = MGN_NROT_MAX[7:0];
  localparam [3:0] NSUB_MAX = MGN_NSUB_MAX[3:0];
  localparam [MGN_PLANE_W-1:0] PLANES_MAX = MGN_PLANES_MAX[MGN_PLANE_W-1:0];
  localparam [MGN_PLANE_W-1:0] PLANES_CODE_MAX = MGN_PLANES_CODE_MAX[MGN_PLANE_W-1:0];
  localparam [15:0] PASSES_MAX = MGN_PASSES_MAX[15:0];
  localparam [4:0] PREFILT_MAX = MGN_PREFILT_MAX[4:0];
  localparam [BINS_W-1:0] BINS_MAX = MGN_BINS_MAX[BINS_W-1:0];
  localparam integer BOC_PRODUCT_W = 32 + MGN_GEN_BOC_K_W;
  localparam [31:0] MEM_RATE_MAX = 32'h1000_0000;
  // two points per subcarrier half-period, plus 2^-11 of it for code Doppler
  localparam [BOC_PRODUCT_W-1:0] BOC_PRODUCT_MAX = {{(BOC_PRODUCT_W - 28) {1'b0}}, 28'h801_0000};
  localparam [15:0] CMEM_LAST = MGN_CMEM_WORDS[15:0] - 16'd1;
  localparam [MGN_CMEM_OVL_W-1:0] OVL_MLEN_MAX = MGN_CMEM_OVL_MAX[MGN_CMEM_OVL_W-1:0];


  wire                       segment;
  wire                       dump;
  wire [                2:0] dump_addr_low;
  wire [                3:0] log2n;
  wire [                7:0] nrot;
  wire [                3:0] nsub;
  wire [    MGN_PLANE_W-1:0] planes;
  wire                       code_planes;
  wire [                7:0] hoff;
  wire [                1:0] slot_keep;
  wire [               15:0] passes;
  wire [                4:0] prefilt;
  wire [               15:0] win_start;
  wire [               15:0] win_len;
  wire [                1:0] rate;
  wire [                2:0] detector;
  wire [               15:0] rot_step;
  wire [                1:0] gen_mode;
  wire [                4:0] g1_len;
  wire [                4:0] g2_len;
  wire [                4:0] ovl_len;
  wire [               16:0] points_n;
  wire [               16:0] half_n;
  wire [                7:0] segments;
  wire [       PERIOD_W-1:0] period_points;
  wire                       window_short_bad;
  wire                       window_seg_bad;
  wire [                4:0] gpc_m;
  wire [                6:0] cand_n;
  wire                       memory_code;
  wire                       overlay_memory;
  wire [               31:0] chip_rate;
  wire [               14:0] code_words;
  wire [    MGN_CMEM_AW-1:0] memory_base;
  wire [    MGN_CMEM_AW-1:0] overlay_base;
  wire [ MGN_CMEM_OVL_W-1:0] overlay_length;
  wire [ MGN_CMEM_OVL_W-1:0] overlay_words;
  wire [               15:0] memory_end;
  wire [               15:0] overlay_end;
  wire [MGN_GEN_BOC_K_W-1:0] boc_k;
  wire [  BOC_PRODUCT_W-1:0] boc_product;

  reg                        stage1_q;
  reg                        stage2_q;
  reg  [         BINS_W-1:0] bins_s1;
  reg  [       POINTS_W-1:0] points_s1;
  reg  [    MGN_PLANE_W-1:0] planes_s1;
  reg                        segment_s1;
  reg                        log2n_bad_s1;
  reg                        nrot_nsub_bad_s1;
  reg                        planes_bad_s1;
  reg                        passes_bad_s1;
  reg                        prefilt_bad_s1;
  reg                        window_bad_s1;
  reg                        rate_bad_s1;
  reg                        detector_bad_s1;
  reg                        gen_bad_s1;
  reg                        rot_bad_s1;
  reg                        dump_bad_s1;
  reg                        branches_bad_s1;
  reg                        cands_bad_s1;
  reg                        overlay_bad_s1;
  reg                        seg_detector_bad_s1;
  reg                        code_planes_bad_s1;
  reg                        slot_keep_bad_s1;
  reg                        mem_rate_bad_s1;
  reg                        mem_range_bad_s1;
  reg                        mem_ovl_bad_s1;
  reg  [  BOC_PRODUCT_W-1:0] boc_product_s1;
  reg                        boc_rate_bad_s2;
  reg  [         AREA_W-1:0] area_s2;

  wire [        CELLS_W-1:0] cells_s2;
  wire                       cells_bad_s2;
  wire                       bins_bad_s2;


  // fields
  assign segment = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_SEGMENT];
  assign dump = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_DUMP];
  assign dump_addr_low = ctl_stage_desc[32*MGN_DW_DUMP_ADDR+:3];
  assign log2n = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_LOG2N_LSB+:4];
  assign rate = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_RATE_LSB+:2];
  assign detector = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_DET_LSB+:3];
  assign nrot = ctl_stage_desc[32*MGN_DW_GRID+MGN_GRID_NROT_LSB+:8];
  assign nsub = ctl_stage_desc[32*MGN_DW_GRID+MGN_GRID_NSUB_LSB+:4];
  assign planes = ctl_stage_desc[32*MGN_DW_GRID+MGN_GRID_PLANES_LSB+:MGN_PLANE_W];
  assign code_planes = ctl_stage_desc[32*MGN_DW_GRID+MGN_GRID_CODE_PLANES];
  assign hoff = ctl_stage_desc[32*MGN_DW_GRID+MGN_GRID_HOFF_LSB+:8];
  assign slot_keep = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_SLOT_KEEP_LSB+:2];
  assign rot_step = ctl_stage_desc[32*MGN_DW_ROT+MGN_ROT_STEP_LSB+:16];
  assign passes = ctl_stage_desc[32*MGN_DW_PASS+MGN_PASS_COUNT_LSB+:16];
  assign prefilt = ctl_stage_desc[32*MGN_DW_PASS+MGN_PASS_PREFILT_LSB+:5];
  assign win_start = ctl_stage_desc[32*MGN_DW_WINDOW+MGN_WIN_START_LSB+:16];
  assign win_len = ctl_stage_desc[32*MGN_DW_WINDOW+MGN_WIN_LEN_LSB+:16];
  assign gen_mode = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_MODE_LSB+:2];
  assign g1_len = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_G1_LEN_LSB+:5];
  assign g2_len = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_G2_LEN_LSB+:5];
  assign ovl_len = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_OVL_LEN_LSB+:5];

  assign gpc_m = ctl_stage_desc[32*MGN_DW_PASS+MGN_PASS_GPC_M_LSB+:5];
  assign cand_n = ctl_stage_desc[32*MGN_DW_THRESH+MGN_THRESH_CAND_N_LSB+:7];

  // memory code and subcarrier fields
  assign memory_code = (gen_mode == MGN_GEN_MEM);
  assign overlay_memory = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_OVL_MEM];
  assign chip_rate = ctl_stage_desc[32*MGN_DW_CHIP_RATE+:32];
  assign code_words = ctl_stage_desc[32*MGN_DW_GEN_LEN+5+:15];
  assign memory_base = ctl_stage_desc[32*MGN_DW_G1_TAPS+:MGN_CMEM_AW];
  assign overlay_base = ctl_stage_desc[32*MGN_DW_G2_TAPS+:MGN_CMEM_AW];
  assign overlay_length = ctl_stage_desc[32*MGN_DW_G1_RESET+:MGN_CMEM_OVL_W];
  assign boc_k = ctl_stage_desc[32*MGN_DW_GEN_CTRL+MGN_GEN_BOC_K_LSB+:MGN_GEN_BOC_K_W];

  assign overlay_words = (overlay_length - {{(MGN_CMEM_OVL_W - 1) {1'b0}}, 1'b1}) >> 5;
  assign memory_end = {3'd0, memory_base} + {1'b0, code_words};
  assign overlay_end = {3'd0, overlay_base} + {4'd0, overlay_words};

  // K x CHIP_RATE as four shifted copies, so that no multiplier is built
  assign boc_product = ({BOC_PRODUCT_W{boc_k[0]}} & {4'd0, chip_rate}) +
      ({BOC_PRODUCT_W{boc_k[1]}} & {3'd0, chip_rate, 1'd0}) +
      ({BOC_PRODUCT_W{boc_k[2]}} & {2'd0, chip_rate, 2'd0}) +
      ({BOC_PRODUCT_W{boc_k[3]}} & {1'd0, chip_rate, 3'd0});

  assign points_n = 17'd1 << log2n;
  assign half_n = {1'b0, points_n[16:1]};
  assign segments = ctl_stage_desc[32*MGN_DW_CTRL+MGN_CTRL_SEGMENTS_LSB+:MGN_SEG_W];
  assign period_points = {{(PERIOD_W - MGN_SEG_W) {1'b0}}, segments} << (log2n - 4'd1);

  // A segmented window is whole rows of N/2 points inside one code period.
  assign window_short_bad = ({1'b0, win_start} >= points_n) | ({1'b0, win_len} > points_n);
  assign window_seg_bad = (segments < MGN_SEGMENTS_MIN[7:0]) |
      ({5'd0, win_start} >= period_points) | ({5'd0, win_len} > period_points) |
      (win_len == 16'd0) | (win_len > SEG_WIN_MAX) |
      (({1'b0, win_start} & (half_n - 17'd1)) != 17'd0) |
      (({1'b0, win_len} & (half_n - 17'd1)) != 17'd0);

  // stage 1: field ranges, bins
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stage1_q            <= 1'b0;
      bins_s1             <= {BINS_W{1'b0}};
      points_s1           <= {POINTS_W{1'b0}};
      planes_s1           <= {MGN_PLANE_W{1'b0}};
      segment_s1          <= 1'b0;
      log2n_bad_s1        <= 1'b0;
      nrot_nsub_bad_s1    <= 1'b0;
      planes_bad_s1       <= 1'b0;
      passes_bad_s1       <= 1'b0;
      prefilt_bad_s1      <= 1'b0;
      window_bad_s1       <= 1'b0;
      rate_bad_s1         <= 1'b0;
      detector_bad_s1     <= 1'b0;
      gen_bad_s1          <= 1'b0;
      rot_bad_s1          <= 1'b0;
      dump_bad_s1         <= 1'b0;
      branches_bad_s1     <= 1'b0;
      cands_bad_s1        <= 1'b0;
      overlay_bad_s1      <= 1'b0;
      seg_detector_bad_s1 <= 1'b0;
      code_planes_bad_s1  <= 1'b0;
      slot_keep_bad_s1    <= 1'b0;
      mem_rate_bad_s1     <= 1'b0;
      mem_range_bad_s1    <= 1'b0;
      mem_ovl_bad_s1      <= 1'b0;
      boc_product_s1      <= {BOC_PRODUCT_W{1'b0}};
    end else begin
      stage1_q <= ctl_push_start;
      if (ctl_push_start) begin
        bins_s1 <= nrot * nsub;
        points_s1 <= (win_len == 16'd0) ? points_n : {1'b0, win_len};
        planes_s1 <= planes;
        segment_s1 <= segment;
        log2n_bad_s1 <= (log2n < LOG2N_MIN) | (log2n > LOG2N_MAX);
        nrot_nsub_bad_s1 <= (nrot == 8'd0) | (nrot > NROT_MAX) | (nsub == 4'd0) | (nsub > NSUB_MAX) |
            (segment & (nsub != 4'd1));
        planes_bad_s1 <= (planes == {MGN_PLANE_W{1'b0}}) | (!code_planes & (planes > PLANES_MAX)) |
            (code_planes & (planes > PLANES_CODE_MAX));
        passes_bad_s1 <= (passes == 16'd0) | (passes > PASSES_MAX);
        prefilt_bad_s1 <= (prefilt == 5'd0) | (prefilt > PREFILT_MAX) | (segment & (prefilt != 5'd1));
        window_bad_s1 <= segment ? window_seg_bad : window_short_bad;
        rate_bad_s1 <= (rate == 2'd3);
        detector_bad_s1 <= (detector > MGN_DET_MCDD);
        gen_bad_s1 <= (!memory_code & ((g1_len == 5'd0) | (g1_len > GEN_LEN_MAX) |
            (g2_len == 5'd0) | (g2_len > GEN_LEN_MAX))) | (ovl_len > OVL_LEN_MAX);
        rot_bad_s1 <= (rot_step == 16'd0) & (nrot > 8'd1);
        dump_bad_s1 <= dump & (dump_addr_low != 3'd0);
        branches_bad_s1 <= (detector == MGN_DET_GPCDD) &
            ((gpc_m < 5'd2) | (gpc_m > MGN_GPC_M_MAX[4:0]));
        cands_bad_s1 <= ((detector == MGN_DET_GPCDD) &
            ((cand_n == 7'd0) | (cand_n > MGN_CANDS_MAX[6:0]))) |
            ((detector == MGN_DET_MCDD) & ((cand_n == 7'd0) | (cand_n > MGN_NH_CANDS_MAX[6:0])));
        overlay_bad_s1 <= (detector == MGN_DET_MCDD) &
            (((ovl_len != 5'd10) & (ovl_len != 5'd20)) | (prefilt != 5'd1));
        seg_detector_bad_s1 <= segment & ((detector == MGN_DET_GPCDD) | (detector == MGN_DET_MCDD));
        code_planes_bad_s1 <= code_planes & (!segment | (hoff != 8'd0));
        slot_keep_bad_s1 <= (slot_keep == 2'd3) |
            ((slot_keep != MGN_SLOT_KEEP_ALL) & (gen_mode != MGN_GEN_CMCL));
        mem_rate_bad_s1 <= memory_code & (chip_rate > MEM_RATE_MAX);
        mem_range_bad_s1 <= memory_code & (memory_end > CMEM_LAST);
        mem_ovl_bad_s1 <= overlay_memory & (!memory_code |
            (overlay_length == {MGN_CMEM_OVL_W{1'b0}}) | (overlay_length > OVL_MLEN_MAX) |
            (overlay_end > CMEM_LAST));
        boc_product_s1 <= boc_product;
      end
    end
  end

  // stage 2: bins x points, subcarrier rate
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stage2_q        <= 1'b0;
      area_s2         <= {AREA_W{1'b0}};
      boc_rate_bad_s2 <= 1'b0;
    end else begin
      stage2_q <= stage1_q;
      if (stage1_q) begin
        area_s2         <= bins_s1 * points_s1;
        boc_rate_bad_s2 <= (boc_product_s1 > BOC_PRODUCT_MAX);
      end
    end
  end

  // stage 3: cells, verdict
  // The stage 1 flags hold until the next push, so stage 3 reads them as is.
  assign bins_bad_s2 = nrot_nsub_bad_s1 | (bins_s1 > BINS_MAX);
  assign cells_s2 = area_s2 * planes_s1;
  assign cells_bad_s2 = segment_s1 ? (cells_s2 > CELLS_SEG_MAX) : (cells_s2 > CELLS_MAX);

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctl_check_done   <= 1'b0;
      ctl_check_reason <= MGN_REF_NONE;
    end else begin
      ctl_check_done <= stage2_q;
      if (stage2_q) begin
        if (log2n_bad_s1) ctl_check_reason <= MGN_REF_LOG2N;
        else if (bins_bad_s2) ctl_check_reason <= MGN_REF_BINS;
        else if (planes_bad_s1) ctl_check_reason <= MGN_REF_PLANES;
        else if (passes_bad_s1) ctl_check_reason <= MGN_REF_PASSES;
        else if (prefilt_bad_s1) ctl_check_reason <= MGN_REF_PREFILT;
        else if (window_bad_s1) ctl_check_reason <= MGN_REF_WINDOW;
        else if (cells_bad_s2) ctl_check_reason <= MGN_REF_CELLS;
        else if (rate_bad_s1) ctl_check_reason <= MGN_REF_RATE;
        else if (detector_bad_s1) ctl_check_reason <= MGN_REF_DETECTOR;
        else if (gen_bad_s1) ctl_check_reason <= MGN_REF_GEN;
        else if (rot_bad_s1) ctl_check_reason <= MGN_REF_ROT;
        else if (dump_bad_s1) ctl_check_reason <= MGN_REF_DUMP_ADDR;
        else if (branches_bad_s1) ctl_check_reason <= MGN_REF_BRANCHES;
        else if (cands_bad_s1) ctl_check_reason <= MGN_REF_CANDS;
        else if (overlay_bad_s1) ctl_check_reason <= MGN_REF_OVERLAY;
        else if (seg_detector_bad_s1) ctl_check_reason <= MGN_REF_SEG_DETECTOR;
        else if (code_planes_bad_s1) ctl_check_reason <= MGN_REF_CODE_PLANES;
        else if (slot_keep_bad_s1) ctl_check_reason <= MGN_REF_SLOT_KEEP;
        else if (mem_rate_bad_s1) ctl_check_reason <= MGN_REF_MEM_RATE;
        else if (mem_range_bad_s1) ctl_check_reason <= MGN_REF_MEM_RANGE;
        else if (mem_ovl_bad_s1) ctl_check_reason <= MGN_REF_MEM_OVL;
        else if (boc_rate_bad_s2) ctl_check_reason <= MGN_REF_BOC_RATE;
        else ctl_check_reason <= MGN_REF_NONE;
      end
    end
  end

endmodule
