// Row issue control. A row of the head command is issued when its A row is
// in the FIFO, its B half (and, where needed, parameter half) is loaded, the
// pass-spacing interlock allows it and the output buffer has credits for it.
// The interlock counts the previous pass's rows issued in the last
// TAD_PASS_SPACING - 1 cycles; because rows of a pass issue in order, row q
// may go once fewer than pixels - q of them remain in that window.
// Element-wise rows wait for no B or parameter half.
module tad_opf_issue (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_mode,
    tad_opf_issue_head_avail,
    tad_opf_issue_pixels,
    tad_opf_issue_pass_count,
    tad_opf_issue_first_run,
    tad_opf_issue_last_run,
    tad_opf_issue_head_psel,
    tad_opf_issue_c_base,
    tad_opf_issue_c_pix_stride,
    tad_opf_issue_c_line_stride,
    tad_opf_issue_out_w,
    tad_opf_issue_nvalid,
    tad_opf_issue_c_done,
    tad_opf_aret_ready,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_ppu_credit,
    tad_ppu_tinfo_ready,
    tad_opf_issue_fire,
    tad_opf_issue_lane,
    tad_opf_issue_bsel,
    tad_opf_issue_psel,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_opf_row_valid,
    tad_opf_row_lane,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_tinfo_valid,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_pixels,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_opf_ev_issue,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_opf_issue_busy
);

  `include "tad_defs.vh"

  localparam WINDOW = TAD_PASS_SPACING - 1;
  localparam COUNT_BITS = $clog2(WINDOW + 1);
  localparam CREDIT_BITS = TAD_OBUF_AW + 1;
  localparam [CREDIT_BITS-1:0] CREDIT_FULL = TAD_OBUF_DEPTH;
  localparam [CREDIT_BITS-1:0] NEED_NIBBLE = (TAD_CHANNELS / 2 + 31) / 32;
  localparam [CREDIT_BITS-1:0] NEED_BYTE = (TAD_CHANNELS + 31) / 32;
  localparam [CREDIT_BITS-1:0] NEED_HALF = (2 * TAD_CHANNELS + 31) / 32;
  localparam [CREDIT_BITS-1:0] NEED_WORD = (4 * TAD_CHANNELS + 31) / 32;
  localparam [6:0] DRAIN = TAD_PPU_OUT;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_ofmt;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire tad_opf_issue_head_avail;
  input wire [8:0] tad_opf_issue_pixels;
  input wire [15:0] tad_opf_issue_pass_count;
  input wire tad_opf_issue_first_run;
  input wire tad_opf_issue_last_run;
  input wire tad_opf_issue_head_psel;
  input wire [19:0] tad_opf_issue_c_base;
  input wire [19:0] tad_opf_issue_c_pix_stride;
  input wire [19:0] tad_opf_issue_c_line_stride;
  input wire [8:0] tad_opf_issue_out_w;
  input wire [TAD_CH_BITS:0] tad_opf_issue_nvalid;
  input wire tad_opf_issue_c_done;
  input wire tad_opf_aret_ready;
  input wire [1:0] tad_opf_bload_b_loaded;
  input wire [1:0] tad_opf_bload_p_loaded;
  input wire tad_ppu_credit;
  input wire tad_ppu_tinfo_ready;
  output wire tad_opf_issue_fire;
  output wire tad_opf_issue_lane;
  output reg tad_opf_issue_bsel;
  output wire tad_opf_issue_psel;
  output wire tad_opf_issue_pass_end;
  output wire tad_opf_issue_cmd_end;
  output reg tad_opf_row_valid;
  output reg tad_opf_row_lane;
  output reg tad_opf_row_first;
  output reg tad_opf_row_last;
  output reg [TAD_ACC_AW-1:0] tad_opf_row_idx;
  output reg tad_opf_row_psel;
  output reg tad_opf_row_end;
  output reg tad_opf_tinfo_valid;
  output reg [19:0] tad_opf_tinfo_c_base;
  output reg [19:0] tad_opf_tinfo_c_pix_stride;
  output reg [19:0] tad_opf_tinfo_c_line_stride;
  output reg [8:0] tad_opf_tinfo_out_w;
  output reg [8:0] tad_opf_tinfo_pixels;
  output reg [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  output reg tad_opf_tinfo_c_done;
  output reg tad_opf_ev_issue;
  output reg tad_opf_ev_stall_a;
  output reg tad_opf_ev_stall_b;
  output reg tad_opf_ev_stall_param;
  output reg tad_opf_ev_stall_spacing;
  output reg tad_opf_ev_stall_credit;
  output wire tad_opf_issue_busy;

  reg tad_opf_issue_active;
  reg [8:0] tad_opf_issue_q;
  reg [15:0] tad_opf_issue_pass;
  reg [CREDIT_BITS-1:0] tad_opf_issue_credits;
  reg [6:0] tad_opf_issue_drain;

  // Pass-spacing window
  reg [WINDOW-1:0] tad_opf_issue_window;
  reg [WINDOW-1:0] tad_opf_issue_window_par;
  reg [COUNT_BITS-1:0] tad_opf_issue_window_count[0:1];
  reg [9:0] tad_opf_issue_prev_pixels;

  wire tad_opf_issue_last_row;
  wire tad_opf_issue_last_pass;
  wire tad_opf_issue_first_cmd_pass;
  wire tad_opf_issue_to_ppu;
  wire tad_opf_issue_ew;
  wire tad_opf_issue_a_ok;
  wire tad_opf_issue_b_ok;
  wire tad_opf_issue_p_ok;
  wire tad_opf_issue_s_ok;
  wire tad_opf_issue_c_ok;
  wire [9:0] tad_opf_issue_lead;
  reg [CREDIT_BITS-1:0] tad_opf_issue_need;
  wire [CREDIT_BITS:0] tad_opf_issue_credits_next;

  always @* begin
    case (tad_cmd_cfg_ofmt)
      TAD_FMT_INT4: tad_opf_issue_need = NEED_NIBBLE;
      TAD_FMT_BF16, TAD_FMT_FP16: tad_opf_issue_need = NEED_HALF;
      TAD_FMT_INT32, TAD_FMT_FP32: tad_opf_issue_need = NEED_WORD;
      default: tad_opf_issue_need = NEED_BYTE;
    endcase
  end

  assign tad_opf_issue_last_row = (tad_opf_issue_q == tad_opf_issue_pixels - 9'd1);
  assign tad_opf_issue_last_pass = (tad_opf_issue_pass == tad_opf_issue_pass_count - 16'd1);
  assign tad_opf_issue_first_cmd_pass = tad_opf_issue_first_run && (tad_opf_issue_pass == 16'd0);
  assign tad_opf_issue_to_ppu = tad_opf_issue_last_run && tad_opf_issue_last_pass;
  assign tad_opf_issue_lane = (tad_cmd_cfg_mode != TAD_MODE_ARRAY);
  assign tad_opf_issue_ew = (tad_cmd_cfg_mode == TAD_MODE_EW);

  // Issue conditions
  assign tad_opf_issue_lead = {1'b0, tad_opf_issue_q}
      + {{(10 - COUNT_BITS) {1'b0}}, tad_opf_issue_window_count[!tad_opf_issue_bsel]};
  assign tad_opf_issue_a_ok = tad_opf_aret_ready;
  assign tad_opf_issue_b_ok = tad_opf_issue_ew || tad_opf_bload_b_loaded[tad_opf_issue_bsel];
  assign tad_opf_issue_p_ok = tad_opf_issue_ew
      || !(tad_opf_issue_first_cmd_pass || tad_opf_issue_to_ppu)
      || tad_opf_bload_p_loaded[tad_opf_issue_head_psel];
  assign tad_opf_issue_s_ok = ({1'b0, tad_opf_issue_q} >= tad_opf_issue_prev_pixels)
      || (tad_opf_issue_lead < tad_opf_issue_prev_pixels);
  assign tad_opf_issue_c_ok = !tad_opf_issue_to_ppu
      || ((tad_opf_issue_credits >= tad_opf_issue_need) && !tad_opf_tinfo_valid);

  assign tad_opf_issue_fire = tad_opf_issue_active && !tad_cmd_flush && tad_opf_issue_a_ok
      && tad_opf_issue_b_ok && tad_opf_issue_p_ok && tad_opf_issue_s_ok && tad_opf_issue_c_ok;
  assign tad_opf_issue_psel = tad_opf_issue_head_psel;
  assign tad_opf_issue_pass_end = tad_opf_issue_fire && tad_opf_issue_last_row;
  assign tad_opf_issue_cmd_end = tad_opf_issue_pass_end && tad_opf_issue_last_pass;
  assign tad_opf_issue_busy = tad_opf_issue_active || tad_opf_tinfo_valid
      || (tad_opf_issue_drain != 7'd0);

  assign tad_opf_issue_credits_next = {1'b0, tad_opf_issue_credits}
      - ((tad_opf_issue_fire && tad_opf_issue_to_ppu) ? {1'b0, tad_opf_issue_need} : {(CREDIT_BITS + 1) {1'b0}})
      + {{CREDIT_BITS{1'b0}}, tad_ppu_credit};

  // Command and row position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_issue_active <= 1'b0;
      tad_opf_issue_q <= 9'd0;
      tad_opf_issue_pass <= 16'd0;
      tad_opf_issue_bsel <= 1'b0;
      tad_opf_issue_credits <= CREDIT_FULL;
      tad_opf_issue_drain <= 7'd0;
      tad_opf_tinfo_valid <= 1'b0;
    end else begin
      if (tad_opf_issue_fire) tad_opf_issue_drain <= DRAIN;
      else if (tad_opf_issue_drain != 7'd0) tad_opf_issue_drain <= tad_opf_issue_drain - 7'd1;

      if (tad_cmd_flush) begin
        tad_opf_issue_active <= 1'b0;
        tad_opf_issue_q <= 9'd0;
        tad_opf_issue_pass <= 16'd0;
        tad_opf_issue_bsel <= 1'b0;
        tad_opf_issue_credits <= CREDIT_FULL;
        tad_opf_tinfo_valid <= 1'b0;
      end else begin
        if (tad_opf_issue_credits_next > {1'b0, CREDIT_FULL}) tad_opf_issue_credits <= CREDIT_FULL;
        else tad_opf_issue_credits <= tad_opf_issue_credits_next[CREDIT_BITS-1:0];

        if (tad_opf_tinfo_valid && tad_ppu_tinfo_ready) tad_opf_tinfo_valid <= 1'b0;

        if (!tad_opf_issue_active) begin
          if (tad_opf_issue_head_avail) begin
            tad_opf_issue_active <= 1'b1;
            tad_opf_issue_q <= 9'd0;
            tad_opf_issue_pass <= 16'd0;
            if (tad_opf_issue_last_run) tad_opf_tinfo_valid <= 1'b1;
          end
        end else if (tad_opf_issue_fire) begin
          if (tad_opf_issue_last_row) begin
            tad_opf_issue_q <= 9'd0;
            tad_opf_issue_pass <= tad_opf_issue_pass + 16'd1;
            tad_opf_issue_bsel <= !tad_opf_issue_bsel;
            if (tad_opf_issue_last_pass) tad_opf_issue_active <= 1'b0;
          end else begin
            tad_opf_issue_q <= tad_opf_issue_q + 9'd1;
          end
        end
      end
    end
  end

  // Tile information
  always @(posedge clk) begin
    if (!tad_opf_issue_active) begin
      tad_opf_tinfo_c_base <= tad_opf_issue_c_base;
      tad_opf_tinfo_c_pix_stride <= tad_opf_issue_c_pix_stride;
      tad_opf_tinfo_c_line_stride <= tad_opf_issue_c_line_stride;
      tad_opf_tinfo_out_w <= tad_opf_issue_out_w;
      tad_opf_tinfo_pixels <= tad_opf_issue_pixels;
      tad_opf_tinfo_nvalid <= tad_opf_issue_nvalid;
      tad_opf_tinfo_c_done <= tad_opf_issue_c_done;
    end
  end

  // Spacing window
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tad_opf_issue_window_count[k] <= {COUNT_BITS{1'b0}};
        end else begin
          tad_opf_issue_window_count[k] <= tad_opf_issue_window_count[k]
              + {{(COUNT_BITS - 1) {1'b0}}, tad_opf_issue_fire && (tad_opf_issue_bsel == k)}
              - {{(COUNT_BITS - 1) {1'b0}}, tad_opf_issue_window[WINDOW-1]
                 && (tad_opf_issue_window_par[WINDOW-1] == k)};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_issue_window <= {WINDOW{1'b0}};
      tad_opf_issue_window_par <= {WINDOW{1'b0}};
      tad_opf_issue_prev_pixels <= 10'd0;
    end else begin
      tad_opf_issue_window <= {tad_opf_issue_window[WINDOW-2:0], tad_opf_issue_fire};
      tad_opf_issue_window_par <= {tad_opf_issue_window_par[WINDOW-2:0], tad_opf_issue_bsel};
      if (tad_cmd_flush) tad_opf_issue_prev_pixels <= 10'd0;
      else if (tad_opf_issue_pass_end) tad_opf_issue_prev_pixels <= {1'b0, tad_opf_issue_pixels};
    end
  end

  // Row sideband and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_row_valid <= 1'b0;
      tad_opf_row_lane <= 1'b0;
      tad_opf_row_first <= 1'b0;
      tad_opf_row_last <= 1'b0;
      tad_opf_row_idx <= {TAD_ACC_AW{1'b0}};
      tad_opf_row_psel <= 1'b0;
      tad_opf_row_end <= 1'b0;
      tad_opf_ev_issue <= 1'b0;
      tad_opf_ev_stall_a <= 1'b0;
      tad_opf_ev_stall_b <= 1'b0;
      tad_opf_ev_stall_param <= 1'b0;
      tad_opf_ev_stall_spacing <= 1'b0;
      tad_opf_ev_stall_credit <= 1'b0;
    end else begin
      tad_opf_row_valid <= tad_opf_issue_fire;
      tad_opf_row_lane <= tad_opf_issue_fire && tad_opf_issue_lane;
      tad_opf_row_first <= tad_opf_issue_fire && tad_opf_issue_first_cmd_pass;
      tad_opf_row_last <= tad_opf_issue_fire && tad_opf_issue_to_ppu;
      tad_opf_row_idx <= tad_opf_issue_q[TAD_ACC_AW-1:0];
      tad_opf_row_psel <= tad_opf_issue_head_psel;
      tad_opf_row_end <= tad_opf_issue_fire && tad_opf_issue_to_ppu && tad_opf_issue_last_row;
      tad_opf_ev_issue <= tad_opf_issue_fire;
      tad_opf_ev_stall_a <= tad_opf_issue_active && !tad_cmd_flush && !tad_opf_issue_a_ok;
      tad_opf_ev_stall_b <= tad_opf_issue_active && !tad_cmd_flush && tad_opf_issue_a_ok
          && !tad_opf_issue_b_ok;
      tad_opf_ev_stall_param <= tad_opf_issue_active && !tad_cmd_flush && tad_opf_issue_a_ok
          && tad_opf_issue_b_ok && !tad_opf_issue_p_ok;
      tad_opf_ev_stall_spacing <= tad_opf_issue_active && !tad_cmd_flush && tad_opf_issue_a_ok
          && tad_opf_issue_b_ok && tad_opf_issue_p_ok && !tad_opf_issue_s_ok;
      tad_opf_ev_stall_credit <= tad_opf_issue_active && !tad_cmd_flush && tad_opf_issue_a_ok
          && tad_opf_issue_b_ok && tad_opf_issue_p_ok && tad_opf_issue_s_ok
          && !tad_opf_issue_c_ok;
    end
  end

endmodule
