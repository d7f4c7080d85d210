// APB4 slave of the block and master of the internal register bus.
// An access phase is registered and answered one access at a time: window 0
// goes to the control registers over a local request/ack pair, windows 1 to 11
// become one register bus request to their unit, windows 12 to 15 fail after
// one wait state. pready, pslverr and prdata are flops, so they sit at zero in reset.
module mgn_ctl_apb (
    input  wire        clk_core,
    input  wire        core_rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output reg  [31:0] prdata,
    output reg         pready,
    output reg         pslverr,
    output reg         ctl_loc_req,
    output reg         ctl_loc_write,
    output reg  [11:0] ctl_loc_addr,
    output reg  [31:0] ctl_loc_wdata,
    input  wire        ctl_loc_ack,
    input  wire [31:0] ctl_loc_rdata,
    input  wire        ctl_loc_err,
    output reg         ctl_rb_req_fe,
    output reg         ctl_rb_req_snap,
    output reg         ctl_rb_req_cgen,
    output reg         ctl_rb_req_wipe,
    output reg         ctl_rb_req_fft,
    output reg         ctl_rb_req_det,
    output reg         ctl_rb_req_pk,
    output reg         ctl_rb_req_icm,
    output reg         ctl_rb_req_gpc,
    output reg         ctl_rb_req_trk,
    output reg         ctl_rb_req_lpa,
    output reg         ctl_rb_write,
    output reg  [11:0] ctl_rb_addr,
    output reg  [31:0] ctl_rb_wdata,
    input  wire        fe_rb_ack,
    input  wire [31:0] fe_rb_rdata,
    input  wire        fe_rb_err,
    input  wire        snap_rb_ack,
    input  wire [31:0] snap_rb_rdata,
    input  wire        snap_rb_err,
    input  wire        cgen_rb_ack,
    input  wire [31:0] cgen_rb_rdata,
    input  wire        cgen_rb_err,
    input  wire        wipe_rb_ack,
    input  wire [31:0] wipe_rb_rdata,
    input  wire        wipe_rb_err,
    input  wire        fft_rb_ack,
    input  wire [31:0] fft_rb_rdata,
    input  wire        fft_rb_err,
    input  wire        det_rb_ack,
    input  wire [31:0] det_rb_rdata,
    input  wire        det_rb_err,
    input  wire        pk_rb_ack,
    input  wire [31:0] pk_rb_rdata,
    input  wire        pk_rb_err,
    input  wire        icm_rb_ack,
    input  wire [31:0] icm_rb_rdata,
    input  wire        icm_rb_err,
    input  wire        gpc_rb_ack,
    input  wire [31:0] gpc_rb_rdata,
    input  wire        gpc_rb_err,
    input  wire        trk_rb_ack,
    input  wire [31:0] trk_rb_rdata,
    input  wire        trk_rb_err,
    input  wire        lpa_rb_ack,
    input  wire [31:0] lpa_rb_rdata,
    input  wire        lpa_rb_err
);

  `include "mgn_defs.vh"

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_LOCAL = 2'd1;
  localparam [1:0] APB_UNIT = 2'd2;

  localparam integer TIMER_W = 5;

  reg  [        1:0] apb_state_q;
  reg  [        3:0] apb_window_q;
  reg  [TIMER_W-1:0] apb_timer_q;

  wire               apb_access;
  wire [        3:0] apb_window;
  wire               apb_partial;
  wire               apb_unit_hit;
  reg                unit_ack;
  reg  [       31:0] unit_rdata;
  reg                unit_err;

  assign apb_access   = psel & penable & ~pready;
  assign apb_window   = paddr[15:12];
  assign apb_partial  = pwrite & (pstrb != 4'hF);
  assign apb_unit_hit = (apb_window >= MGN_WIN_FE) & (apb_window <= MGN_WIN_LPA);

  // answer of the unit we asked
  always @(*) begin
    case (apb_window_q)
      MGN_WIN_FE: begin
        unit_ack   = fe_rb_ack;
        unit_rdata = fe_rb_rdata;
        unit_err   = fe_rb_err;
      end
      MGN_WIN_SNAP: begin
        unit_ack   = snap_rb_ack;
        unit_rdata = snap_rb_rdata;
        unit_err   = snap_rb_err;
      end
      MGN_WIN_CGEN: begin
        unit_ack   = cgen_rb_ack;
        unit_rdata = cgen_rb_rdata;
        unit_err   = cgen_rb_err;
      end
      MGN_WIN_WIPE: begin
        unit_ack   = wipe_rb_ack;
        unit_rdata = wipe_rb_rdata;
        unit_err   = wipe_rb_err;
      end
      MGN_WIN_FFT: begin
        unit_ack   = fft_rb_ack;
        unit_rdata = fft_rb_rdata;
        unit_err   = fft_rb_err;
      end
      MGN_WIN_DET: begin
        unit_ack   = det_rb_ack;
        unit_rdata = det_rb_rdata;
        unit_err   = det_rb_err;
      end
      MGN_WIN_PK: begin
        unit_ack   = pk_rb_ack;
        unit_rdata = pk_rb_rdata;
        unit_err   = pk_rb_err;
      end
      MGN_WIN_ICM: begin
        unit_ack   = icm_rb_ack;
        unit_rdata = icm_rb_rdata;
        unit_err   = icm_rb_err;
      end
      MGN_WIN_GPC: begin
        unit_ack   = gpc_rb_ack;
        unit_rdata = gpc_rb_rdata;
        unit_err   = gpc_rb_err;
      end
      MGN_WIN_TRK: begin
        unit_ack   = trk_rb_ack;
        unit_rdata = trk_rb_rdata;
        unit_err   = trk_rb_err;
      end
      MGN_WIN_LPA: begin
        unit_ack   = lpa_rb_ack;
        unit_rdata = lpa_rb_rdata;
        unit_err   = lpa_rb_err;
      end
      default: begin
        unit_ack   = 1'b0;
        unit_rdata = 32'd0;
        unit_err   = 1'b0;
      end
    endcase
  end

  // access sequencing
  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apb_state_q     <= APB_IDLE;
      apb_window_q    <= 4'd0;
      apb_timer_q     <= {TIMER_W{1'b0}};
      pready          <= 1'b0;
      pslverr         <= 1'b0;
      prdata          <= 32'd0;
      ctl_loc_req     <= 1'b0;
      ctl_loc_write   <= 1'b0;
      ctl_loc_addr    <= 12'd0;
      ctl_loc_wdata   <= 32'd0;
      ctl_rb_req_fe   <= 1'b0;
      ctl_rb_req_snap <= 1'b0;
      ctl_rb_req_cgen <= 1'b0;
      ctl_rb_req_wipe <= 1'b0;
      ctl_rb_req_fft  <= 1'b0;
      ctl_rb_req_det  <= 1'b0;
      ctl_rb_req_pk   <= 1'b0;
      ctl_rb_req_icm  <= 1'b0;
      ctl_rb_req_gpc  <= 1'b0;
      ctl_rb_req_trk  <= 1'b0;
      ctl_rb_req_lpa  <= 1'b0;
      ctl_rb_write    <= 1'b0;
      ctl_rb_addr     <= 12'd0;
      ctl_rb_wdata    <= 32'd0;
    end else begin
      pready          <= 1'b0;
      pslverr         <= 1'b0;
      prdata          <= 32'd0;
      ctl_loc_req     <= 1'b0;
      ctl_rb_req_fe   <= 1'b0;
      ctl_rb_req_snap <= 1'b0;
      ctl_rb_req_cgen <= 1'b0;
      ctl_rb_req_wipe <= 1'b0;
      ctl_rb_req_fft  <= 1'b0;
      ctl_rb_req_det  <= 1'b0;
      ctl_rb_req_pk   <= 1'b0;
      ctl_rb_req_icm  <= 1'b0;
      ctl_rb_req_gpc  <= 1'b0;
      ctl_rb_req_trk  <= 1'b0;
      ctl_rb_req_lpa  <= 1'b0;

      case (apb_state_q)
        APB_IDLE: begin
          if (apb_access) begin
            apb_window_q <= apb_window;
            if (apb_partial || (!apb_unit_hit && apb_window != MGN_WIN_CTL)) begin
              pready  <= 1'b1;
              pslverr <= 1'b1;
            end else if (apb_window == MGN_WIN_CTL) begin
              ctl_loc_req   <= 1'b1;
              ctl_loc_write <= pwrite;
              ctl_loc_addr  <= {paddr[11:2], 2'b00};
              ctl_loc_wdata <= pwdata;
              apb_state_q   <= APB_LOCAL;
            end else begin
              ctl_rb_req_fe   <= (apb_window == MGN_WIN_FE);
              ctl_rb_req_snap <= (apb_window == MGN_WIN_SNAP);
              ctl_rb_req_cgen <= (apb_window == MGN_WIN_CGEN);
              ctl_rb_req_wipe <= (apb_window == MGN_WIN_WIPE);
              ctl_rb_req_fft  <= (apb_window == MGN_WIN_FFT);
              ctl_rb_req_det  <= (apb_window == MGN_WIN_DET);
              ctl_rb_req_pk   <= (apb_window == MGN_WIN_PK);
              ctl_rb_req_icm  <= (apb_window == MGN_WIN_ICM);
              ctl_rb_req_gpc  <= (apb_window == MGN_WIN_GPC);
              ctl_rb_req_trk  <= (apb_window == MGN_WIN_TRK);
              ctl_rb_req_lpa  <= (apb_window == MGN_WIN_LPA);
              ctl_rb_write    <= pwrite;
              ctl_rb_addr     <= {paddr[11:2], 2'b00};
              ctl_rb_wdata    <= pwdata;
              apb_timer_q     <= {TIMER_W{1'b0}};
              apb_state_q     <= APB_UNIT;
            end
          end
        end

        APB_LOCAL: begin
          if (ctl_loc_ack) begin
            pready      <= 1'b1;
            pslverr     <= ctl_loc_err;
            prdata      <= ctl_loc_write ? 32'd0 : ctl_loc_rdata;
            apb_state_q <= APB_IDLE;
          end
        end

        APB_UNIT: begin
          apb_timer_q <= apb_timer_q + 1'b1;
          if (unit_ack) begin
            pready      <= 1'b1;
            pslverr     <= unit_err;
            prdata      <= ctl_rb_write ? 32'd0 : unit_rdata;
            apb_state_q <= APB_IDLE;
          end else if (apb_timer_q == MGN_RB_TIMEOUT[TIMER_W-1:0]) begin
            pready      <= 1'b1;
            pslverr     <= 1'b1;
            apb_state_q <= APB_IDLE;
          end
        end

        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

endmodule
