// Descriptor checks and derived job values.
// A start pulse decodes the descriptor held by the fetch unit, forms the
// region sizes and loop steps with one shared shift-and-add multiplier and
// then evaluates the checks over a few register stages, reporting the first
// failing cause in table order. Every derived value stays registered until
// the next start, so the engines read them as constants while the job runs.
module tad_cmd_check (
    clk,
    rst_n,
    tad_cmd_chk_start,
    tad_cmd_chk_abort,
    tad_cmd_job_run,
    tad_cmd_desc,
    tad_cmd_chk_done,
    tad_cmd_chk_cause,
    tad_cmd_chk_copy,
    tad_cmd_chk_mode,
    tad_cmd_chk_ares,
    tad_cmd_chk_bres,
    tad_cmd_chk_cres,
    tad_cmd_chk_a_addr,
    tad_cmd_chk_b_addr,
    tad_cmd_chk_c_addr,
    tad_cmd_chk_a_pix,
    tad_cmd_chk_a_line,
    tad_cmd_chk_c_pix,
    tad_cmd_chk_c_line,
    tad_cmd_chk_in_h,
    tad_cmd_chk_in_w,
    tad_cmd_chk_in_c,
    tad_cmd_chk_out_h,
    tad_cmd_chk_out_w,
    tad_cmd_chk_out_c,
    tad_cmd_chk_kernel,
    tad_cmd_chk_tile_rows,
    tad_cmd_chk_chunks,
    tad_cmd_chk_passes,
    tad_cmd_chk_run,
    tad_cmd_chk_kb,
    tad_cmd_chk_gs,
    tad_cmd_chk_gbytes,
    tad_cmd_chk_cb,
    tad_cmd_chk_ab,
    tad_cmd_chk_a_rowbytes,
    tad_cmd_chk_c_rowbytes,
    tad_cmd_chk_a_lines_form,
    tad_cmd_chk_b_once,
    tad_cmd_chk_b_whole,
    tad_cmd_chk_groups_bytes,
    tad_cmd_chk_a_stg,
    tad_cmd_chk_a_slot,
    tad_cmd_chk_b_stg,
    tad_cmd_chk_b_slot,
    tad_cmd_chk_c_stg,
    tad_cmd_chk_c_slot,
    tad_cmd_chk_b_run_bytes,
    tad_cmd_chk_b_param_off,
    tad_cmd_chk_span,
    tad_cmd_chk_vr_step,
    tad_cmd_chk_va_init,
    tad_cmd_chk_va_step,
    tad_cmd_chk_coff_step,
    tad_cmd_chk_copy_len,
    tad_cmd_chk_copy_lines,
    tad_cmd_chk_copy_planes,
    tad_cmd_chk_hold_err
);

  `include "tad_defs.vh"
  `include "tad_desc.vh"

  localparam [3:0] CHK_IDLE = 4'd0;
  localparam [3:0] CHK_DECODE = 4'd1;
  localparam [3:0] CHK_PREP = 4'd2;
  localparam [3:0] CHK_LOAD = 4'd3;
  localparam [3:0] CHK_MUL = 4'd4;
  localparam [3:0] CHK_SUM1 = 4'd5;
  localparam [3:0] CHK_SUM2 = 4'd6;
  localparam [3:0] CHK_SUM3 = 4'd7;
  localparam [3:0] CHK_EVAL = 4'd8;
  localparam [3:0] CHK_DONE = 4'd9;

  localparam PROD_COUNT = 19;
  localparam PROD_BITS = 56;
  localparam HALF_BITS = PROD_BITS / 2;
  localparam CLIP_BITS = 24;
  localparam REGION_BITS = CLIP_BITS + 3;
  localparam [7:0] DW_TAPS_MAX = 8'd32;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_chk_start;
  input wire tad_cmd_chk_abort;
  input wire tad_cmd_job_run;
  input wire [TAD_DESC_BITS-1:0] tad_cmd_desc;
  output reg tad_cmd_chk_done;
  output reg [4:0] tad_cmd_chk_cause;
  output reg tad_cmd_chk_copy;
  output reg [1:0] tad_cmd_chk_mode;
  output reg tad_cmd_chk_ares;
  output reg tad_cmd_chk_bres;
  output reg tad_cmd_chk_cres;
  output reg [39:0] tad_cmd_chk_a_addr;
  output reg [39:0] tad_cmd_chk_b_addr;
  output reg [39:0] tad_cmd_chk_c_addr;
  output reg [31:0] tad_cmd_chk_a_pix;
  output reg [31:0] tad_cmd_chk_a_line;
  output reg [31:0] tad_cmd_chk_c_pix;
  output reg [31:0] tad_cmd_chk_c_line;
  output reg [15:0] tad_cmd_chk_in_h;
  output reg [15:0] tad_cmd_chk_in_w;
  output reg [15:0] tad_cmd_chk_in_c;
  output reg [15:0] tad_cmd_chk_out_h;
  output wire [8:0] tad_cmd_chk_out_w;
  output reg [15:0] tad_cmd_chk_out_c;
  output reg [31:0] tad_cmd_chk_kernel;
  output wire [8:0] tad_cmd_chk_tile_rows;
  output wire [11:0] tad_cmd_chk_chunks;
  output wire [15:0] tad_cmd_chk_passes;
  output reg [15:0] tad_cmd_chk_run;
  output wire [31:0] tad_cmd_chk_kb;
  output wire [31:0] tad_cmd_chk_gs;
  output reg [19:0] tad_cmd_chk_gbytes;
  output wire [19:0] tad_cmd_chk_cb;
  output wire [19:0] tad_cmd_chk_ab;
  output wire [19:0] tad_cmd_chk_a_rowbytes;
  output wire [19:0] tad_cmd_chk_c_rowbytes;
  output reg tad_cmd_chk_a_lines_form;
  output reg tad_cmd_chk_b_once;
  output reg tad_cmd_chk_b_whole;
  output wire [19:0] tad_cmd_chk_groups_bytes;
  output wire [19:0] tad_cmd_chk_a_stg;
  output wire [19:0] tad_cmd_chk_a_slot;
  output wire [19:0] tad_cmd_chk_b_stg;
  output wire [19:0] tad_cmd_chk_b_slot;
  output wire [19:0] tad_cmd_chk_c_stg;
  output wire [19:0] tad_cmd_chk_c_slot;
  output wire [19:0] tad_cmd_chk_b_run_bytes;
  output wire [19:0] tad_cmd_chk_b_param_off;
  output reg [7:0] tad_cmd_chk_span;
  output wire [12:0] tad_cmd_chk_vr_step;
  output wire [47:0] tad_cmd_chk_va_init;
  output wire [47:0] tad_cmd_chk_va_step;
  output wire [39:0] tad_cmd_chk_coff_step;
  output wire [19:0] tad_cmd_chk_copy_len;
  output wire [15:0] tad_cmd_chk_copy_lines;
  output wire [15:0] tad_cmd_chk_copy_planes;
  output wire tad_cmd_chk_hold_err;

  // Raw descriptor fields
  wire [7:0] desc_op = tad_cmd_desc[TAD_D_OPCODE_LSB+:8];
  wire [2:0] desc_ew_op = tad_cmd_desc[TAD_D_EWOP_LSB+:3];
  wire [3:0] desc_afmt = tad_cmd_desc[TAD_D_AFMT_LSB+:4];
  wire [3:0] desc_bfmt = tad_cmd_desc[TAD_D_BFMT_LSB+:4];
  wire [3:0] desc_ofmt = tad_cmd_desc[TAD_D_OFMT_LSB+:4];
  wire [15:0] desc_in_h = tad_cmd_desc[TAD_D_INH_LSB+:16];
  wire [15:0] desc_in_w = tad_cmd_desc[TAD_D_INW_LSB+:16];
  wire [15:0] desc_out_h = tad_cmd_desc[TAD_D_OUTH_LSB+:16];
  wire [15:0] desc_out_w = tad_cmd_desc[TAD_D_OUTW_LSB+:16];
  wire [8:0] desc_tile = tad_cmd_desc[TAD_D_TILE_LSB+:9];
  wire [31:0] desc_w13 = tad_cmd_desc[TAD_D_APIX_LSB+:32];
  wire [31:0] desc_w14 = tad_cmd_desc[TAD_D_ALINE_LSB+:32];
  wire [31:0] desc_w15 = tad_cmd_desc[TAD_D_CPIX_LSB+:32];
  wire [31:0] desc_w16 = tad_cmd_desc[TAD_D_CLINE_LSB+:32];
  wire [15:0] desc_brun = tad_cmd_desc[TAD_D_BRUN_LSB+:16];

  wire desc_gemm = (desc_op == TAD_OP_GEMM);
  wire desc_dw = (desc_op == TAD_OP_DWCONV);
  wire desc_ew = (desc_op == TAD_OP_ELTWISE);
  wire desc_in_h_shape = desc_gemm || desc_ew;
  wire desc_lane = desc_dw || desc_ew;

  // Decoded job, registered in CHK_DECODE
  reg job_spatial;
  reg job_dw;
  reg job_ew;
  reg job_bad_op;
  reg fmt_bad;
  reg [3:0] elem_shift;
  reg [3:0] obits_shift;
  reg [15:0] groups;
  reg [7:0] taps;
  reg [23:0] chunks_full;
  // N below 2^16 keeps Cb below 2^19
  reg [23:0] cb_full;
  reg [7:0] fit_w_const;
  reg [8:0] t_eff;
  reg tile_over;
  reg [15:0] out_w_full;
  reg [3:0] pb;
  reg [3:0] pr;
  reg [23:0] copy_len;
  reg [15:0] copy_lines;
  reg [15:0] copy_planes;
  reg [19:0] a_stg;
  reg [19:0] a_slot;
  reg [19:0] b_stg;
  reg [19:0] b_slot;
  reg [19:0] c_stg;
  reg [19:0] c_slot;
  reg [15:0] brun;
  reg [31:0] copy_src_line;
  reg [31:0] copy_src_plane;
  reg [31:0] copy_dst_line;
  reg [31:0] copy_dst_plane;

  wire [3:0] kh = tad_cmd_chk_kernel[3:0];
  wire [3:0] kw = tad_cmd_chk_kernel[7:4];
  wire [3:0] sh = tad_cmd_chk_kernel[11:8];
  wire [3:0] sw = tad_cmd_chk_kernel[15:12];
  wire [3:0] dh = tad_cmd_chk_kernel[19:16];
  wire [3:0] dw = tad_cmd_chk_kernel[23:20];
  wire [3:0] pt = tad_cmd_chk_kernel[27:24];
  wire [3:0] pl = tad_cmd_chk_kernel[31:28];

  // Products
  reg [3:0] chk_state;
  reg [4:0] mul_idx;
  reg [15:0] mul_m;
  reg [PROD_BITS-1:0] mul_mc;
  reg [PROD_BITS-1:0] mul_acc;
  reg mul_carry;
  reg [PROD_BITS-1:0] prod[0:PROD_COUNT-1];
  reg [15:0] sel_m;
  reg [39:0] sel_mc;
  reg sel_use;

  // The accumulator adds in two halves, and the low half's carry reaches the
  // high half a cycle later, so the pending carry is folded in as the
  // product is stored
  wire [PROD_BITS-1:0] mul_acc_full = {
    mul_acc[PROD_BITS-1:HALF_BITS] + {{(HALF_BITS - 1) {1'b0}}, mul_carry}, mul_acc[HALF_BITS-1:0]
  };

  // Padded output pixel: whole channel groups, rounded up to 32 bytes
  wire [31:0] cb_groups = ({16'd0, tad_cmd_chk_out_c} + (TAD_CHANNELS - 1)) >> TAD_CH_BITS;
  wire [31:0] cb_bits = (cb_groups << TAD_CH_BITS) << obits_shift;
  wire [31:0] cb_bytes = ((cb_bits + 32'd255) >> 8) << 5;
  wire unused_cb_bytes = |cb_bytes[31:24];

  wire [4:0] sel_idx = (chk_state == CHK_LOAD) ? 5'd0 : mul_idx + 5'd1;
  // An element-wise group is two passes, A then B
  wire [19:0] passes_full = job_ew ? 20'd2 : prod[0][19:0];
  wire [16:0] span_sum = prod[1][16:0] + {9'd0, tad_cmd_chk_span};
  wire [15:0] span_clip = (span_sum > {1'b0, tad_cmd_chk_in_h}) ? tad_cmd_chk_in_h : span_sum[15:0];
  wire [15:0] tile_pix = prod[2][15:0];
  wire [31:0] band_pix = prod[8][31:0];

  assign tad_cmd_chk_out_w = out_w_full[8:0];
  assign tad_cmd_chk_copy_len = copy_len[19:0];
  assign tad_cmd_chk_copy_lines = copy_lines;
  assign tad_cmd_chk_copy_planes = copy_planes;
  // Lane jobs read one chunk per pass
  assign tad_cmd_chk_chunks = (job_dw || job_ew) ? 12'd1 : chunks_full[11:0];
  assign tad_cmd_chk_cb = cb_full[19:0];
  assign tad_cmd_chk_tile_rows = t_eff;
  assign tad_cmd_chk_passes = passes_full[15:0];
  assign tad_cmd_chk_kb = (job_dw || job_ew) ? 32'd32 : {7'd0, passes_full, 5'd0};
  assign tad_cmd_chk_gs = (tad_cmd_chk_kb + 32'd8) << TAD_CH_BITS;
  assign tad_cmd_chk_ab = {3'd0, chunks_full[11:0], 5'd0};
  assign tad_cmd_chk_a_stg = a_stg;
  assign tad_cmd_chk_a_slot = a_slot;
  assign tad_cmd_chk_b_stg = b_stg;
  assign tad_cmd_chk_b_slot = b_slot;
  assign tad_cmd_chk_c_stg = c_stg;
  assign tad_cmd_chk_c_slot = c_slot;
  assign tad_cmd_chk_b_run_bytes = job_dw ? 20'd32 : {tad_cmd_chk_run[14:0], 5'd0};
  assign tad_cmd_chk_b_param_off = tad_cmd_chk_b_run_bytes << TAD_CH_BITS;
  assign tad_cmd_chk_groups_bytes = prod[7][19:0];
  assign tad_cmd_chk_vr_step = prod[12][12:0];
  assign tad_cmd_chk_va_step = prod[14][47:0];
  assign tad_cmd_chk_coff_step = prod[15][39:0];
  assign tad_cmd_chk_va_init = -prod[16][47:0];
  assign tad_cmd_chk_c_rowbytes = prod[17][19:0];
  assign tad_cmd_chk_a_rowbytes = prod[18][19:0];

  // The region sums only decide whether a region passes the scratchpad end,
  // so a term of 2^24 or more counts as 2^24 and the adders stay narrow
  function [REGION_BITS-1:0] clip;
    input [PROD_BITS-1:0] value;
    begin
      clip = (value[PROD_BITS-1:CLIP_BITS] != 0) ? (1 << CLIP_BITS) : {3'd0, value[CLIP_BITS-1:0]};
    end
  endfunction

  function [15:0] dec_sat;
    input [15:0] value;
    begin
      dec_sat = (value == 16'd0) ? 16'd0 : value - 16'd1;
    end
  endfunction

  // Operands of product sel_idx, small operand first
  always @(*) begin
    sel_m   = 16'd0;
    sel_mc  = 40'd0;
    sel_use = 1'b1;
    case (sel_idx)
      5'd0: begin
        sel_m  = {8'd0, taps};
        sel_mc = {28'd0, tad_cmd_chk_chunks};
      end
      5'd1: begin
        sel_m  = {12'd0, sh};
        sel_mc = {31'd0, (t_eff == 9'd0) ? 9'd0 : t_eff - 9'd1};
      end
      5'd2: begin
        sel_m  = {7'd0, t_eff};
        sel_mc = {24'd0, out_w_full};
      end
      5'd3: begin
        sel_m  = tad_cmd_chk_copy ? dec_sat(copy_planes) : dec_sat(tad_cmd_chk_in_h);
        sel_mc = {8'd0, tad_cmd_chk_copy ? copy_src_plane : tad_cmd_chk_a_line};
      end
      5'd4: begin
        sel_m  = tad_cmd_chk_copy ? dec_sat(copy_lines) : dec_sat(tad_cmd_chk_in_w);
        sel_mc = {8'd0, tad_cmd_chk_copy ? copy_src_line : tad_cmd_chk_a_pix};
      end
      5'd5: begin
        sel_m  = tad_cmd_chk_copy ? dec_sat(copy_planes) : dec_sat(tad_cmd_chk_out_h);
        sel_mc = {8'd0, tad_cmd_chk_copy ? copy_dst_plane : tad_cmd_chk_c_line};
      end
      5'd6: begin
        sel_m  = tad_cmd_chk_copy ? dec_sat(copy_lines) : dec_sat(out_w_full);
        sel_mc = {8'd0, tad_cmd_chk_copy ? copy_dst_line : tad_cmd_chk_c_pix};
      end
      5'd7: begin
        sel_m  = groups;
        sel_mc = {8'd0, tad_cmd_chk_gs};
      end
      5'd8: begin
        sel_m  = tad_cmd_chk_in_w;
        sel_mc = {24'd0, span_clip};
      end
      5'd9: begin
        sel_m  = tile_pix;
        sel_mc = {20'd0, tad_cmd_chk_cb};
      end
      5'd10: begin
        sel_m  = {12'd0, sh};
        sel_mc = {24'd0, dec_sat(tad_cmd_chk_out_h)};
      end
      5'd11: begin
        sel_m  = {12'd0, sw};
        sel_mc = {24'd0, dec_sat(out_w_full)};
      end
      5'd12: begin
        sel_m  = {12'd0, sh};
        sel_mc = {31'd0, t_eff};
      end
      5'd13: begin
        sel_m  = (band_pix[31:16] != 16'd0) ? 16'hffff : band_pix[15:0];
        sel_mc = {20'd0, tad_cmd_chk_ab};
      end
      5'd14: begin
        sel_m  = prod[12][15:0];
        sel_mc = {8'd0, tad_cmd_chk_a_line};
      end
      5'd15: begin
        sel_m  = {7'd0, t_eff};
        sel_mc = {8'd0, tad_cmd_chk_c_line};
      end
      5'd16: begin
        sel_m  = {12'd0, pt};
        sel_mc = {8'd0, tad_cmd_chk_a_line};
      end
      5'd17: begin
        sel_m  = out_w_full;
        sel_mc = {20'd0, tad_cmd_chk_cb};
      end
      5'd18: begin
        sel_m  = tad_cmd_chk_in_w;
        sel_mc = {20'd0, tad_cmd_chk_ab};
      end
      default: ;
    endcase

    // Products the job does not use run as a zero multiplier in one cycle
    case (sel_idx)
      5'd3, 5'd4: sel_use = tad_cmd_chk_ares || (job_ew && tad_cmd_chk_bres);
      5'd5, 5'd6: sel_use = tad_cmd_chk_cres;
      5'd8, 5'd12, 5'd13, 5'd14, 5'd16, 5'd18: begin
        sel_use = (!tad_cmd_chk_ares || (job_ew && !tad_cmd_chk_bres)) && !tad_cmd_chk_copy;
      end
      5'd9, 5'd17: sel_use = !tad_cmd_chk_cres && !tad_cmd_chk_copy;
      5'd10, 5'd11: sel_use = job_spatial;
      default: sel_use = !tad_cmd_chk_copy;
    endcase
    if (!sel_use) begin
      sel_m = 16'd0;
    end
  end

  // Sums and flags of the evaluation
  reg [REGION_BITS-1:0] a_part;
  reg [REGION_BITS-1:0] c_part;
  reg [REGION_BITS-1:0] a_start;
  reg [REGION_BITS-1:0] b_start;
  reg [REGION_BITS-1:0] c_start;
  reg [REGION_BITS-1:0] a_end;
  reg [REGION_BITS-1:0] c_end;
  reg [REGION_BITS-1:0] b_end;
  reg [20:0] a_stg_end;
  reg [20:0] b_stg_end;
  reg [20:0] c_stg_end;
  reg [31:0] b_slot_need;
  reg [17:0] fit_h;
  reg [17:0] fit_w;
  reg [17:0] room_h;
  reg [17:0] room_w;
  reg bad_align;
  reg bad_range;
  reg bad_shape;
  reg bad_unsup;

  wire spm_used_a = tad_cmd_chk_ares || !tad_cmd_chk_copy;
  wire spm_used_c = tad_cmd_chk_cres || !tad_cmd_chk_copy;

  // Alignment of the fields the job uses
  wire [4:0] align_a = tad_cmd_chk_ares ? 5'h1f : 5'h0f;
  wire [4:0] align_b = tad_cmd_chk_bres ? 5'h1f : 5'h0f;
  wire [4:0] align_c = tad_cmd_chk_cres ? 5'h1f : 5'h0f;
  wire align_fail_a = ((tad_cmd_chk_a_addr[4:0] & align_a) != 5'd0) ||
      (((tad_cmd_chk_copy ? copy_src_line[4:0] : tad_cmd_chk_a_pix[4:0]) & align_a) != 5'd0) ||
      (((tad_cmd_chk_copy || job_spatial ? (tad_cmd_chk_copy ? copy_src_plane[4:0] :
      tad_cmd_chk_a_line[4:0]) : 5'd0) & align_a) != 5'd0) ||
      (!tad_cmd_chk_ares && !tad_cmd_chk_copy && ((a_stg[4:0] | a_slot[4:0]) != 5'd0));
  wire align_fail_b = !tad_cmd_chk_copy && ((tad_cmd_chk_bres ? (tad_cmd_chk_b_addr[4:0] != 5'd0) :
      ((tad_cmd_chk_b_addr[3:0] != 4'd0) || ((b_stg[4:0] | b_slot[4:0]) != 5'd0))) ||
      (job_ew && (((tad_cmd_chk_a_pix[4:0] | tad_cmd_chk_a_line[4:0]) & align_b) != 5'd0)));
  wire align_fail_c = ((tad_cmd_chk_c_addr[4:0] & align_c) != 5'd0) ||
      (((tad_cmd_chk_copy ? copy_dst_line[4:0] : tad_cmd_chk_c_pix[4:0]) & align_c) != 5'd0) ||
      (((tad_cmd_chk_copy || job_spatial ? (tad_cmd_chk_copy ? copy_dst_plane[4:0] :
      tad_cmd_chk_c_line[4:0]) : 5'd0) & align_c) != 5'd0) ||
      (!tad_cmd_chk_cres && !tad_cmd_chk_copy && ((c_stg[4:0] | c_slot[4:0]) != 5'd0));
  wire align_fail_len = tad_cmd_chk_copy && (copy_len[3:0] != 4'd0);

  // Zero sizes
  wire zero_gemm = (tad_cmd_chk_in_h == 16'd0) || (tad_cmd_chk_in_c == 16'd0) ||
      (tad_cmd_chk_out_c == 16'd0) || (t_eff == 9'd0);
  wire zero_conv = (tad_cmd_chk_in_w == 16'd0) || (tad_cmd_chk_out_h == 16'd0) ||
      (out_w_full == 16'd0) || (kh == 4'd0) || (kw == 4'd0) || (sh == 4'd0) ||
      (sw == 4'd0) || (dh == 4'd0) || (dw == 4'd0);
  wire zero_copy = (copy_len == 24'd0) || (copy_lines == 16'd0) || (copy_planes == 16'd0);

  // Sequencer, multiplier and job flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state                <= CHK_IDLE;
      mul_idx                  <= 5'd0;
      mul_m                    <= 16'd0;
      mul_mc                   <= {PROD_BITS{1'b0}};
      mul_acc                  <= {PROD_BITS{1'b0}};
      mul_carry                <= 1'b0;
      tad_cmd_chk_done         <= 1'b0;
      tad_cmd_chk_cause        <= TAD_ERR_NONE;
      tad_cmd_chk_copy         <= 1'b0;
      tad_cmd_chk_ares         <= 1'b0;
      tad_cmd_chk_bres         <= 1'b0;
      tad_cmd_chk_cres         <= 1'b0;
      tad_cmd_chk_b_once       <= 1'b0;
      tad_cmd_chk_b_whole      <= 1'b0;
      tad_cmd_chk_a_lines_form <= 1'b0;
      job_spatial              <= 1'b0;
      job_dw                   <= 1'b0;
      job_ew                   <= 1'b0;
      job_bad_op               <= 1'b0;
      tad_cmd_chk_mode         <= TAD_MODE_ARRAY;
    end else if (tad_cmd_chk_abort) begin
      // An abort drops a check in flight. Left running, it would report done
      // into the check of the next descriptor, which then starts on stale values.
      chk_state        <= CHK_IDLE;
      tad_cmd_chk_done <= 1'b0;
    end else begin
      tad_cmd_chk_done <= 1'b0;
      case (chk_state)
        CHK_IDLE: begin
          if (tad_cmd_chk_start) begin
            chk_state <= CHK_DECODE;
          end
        end
        CHK_DECODE: begin
          job_spatial <= (desc_op == TAD_OP_CONV) || desc_lane;
          job_dw <= desc_dw;
          job_ew <= desc_ew;
          job_bad_op <= (desc_op == 8'd0) || (desc_op > TAD_OP_COPY) ||
              (desc_ew && (desc_ew_op > TAD_EW_MIN));
          tad_cmd_chk_mode <= desc_dw ? TAD_MODE_DW : desc_ew ? TAD_MODE_EW : TAD_MODE_ARRAY;
          tad_cmd_chk_copy <= (desc_op == TAD_OP_COPY);
          tad_cmd_chk_ares <= tad_cmd_desc[TAD_D_ARES_BIT];
          tad_cmd_chk_bres <= tad_cmd_desc[TAD_D_BRES_BIT];
          tad_cmd_chk_cres <= tad_cmd_desc[TAD_D_CRES_BIT];
          chk_state <= CHK_PREP;
        end
        CHK_PREP: chk_state <= CHK_LOAD;
        CHK_LOAD: begin
          mul_idx <= 5'd0;
          mul_m <= sel_m;
          mul_mc <= {16'd0, sel_mc};
          mul_acc <= {PROD_BITS{1'b0}};
          mul_carry <= 1'b0;
          chk_state <= CHK_MUL;
        end

        // One product per index, each loading the next when its multiplier runs out
        CHK_MUL: begin
          if (mul_m == 16'd0) begin
            mul_idx <= mul_idx + 5'd1;
            mul_m <= sel_m;
            mul_mc <= {16'd0, sel_mc};
            mul_acc <= {PROD_BITS{1'b0}};
            mul_carry <= 1'b0;
            if (mul_idx == PROD_COUNT - 1) begin
              chk_state <= CHK_SUM1;
            end
          end else begin
            {mul_carry, mul_acc[HALF_BITS-1:0]} <= {1'b0, mul_acc[HALF_BITS-1:0]} +
                (mul_m[0] ? {1'b0, mul_mc[HALF_BITS-1:0]} : {(HALF_BITS + 1) {1'b0}});
            mul_acc[PROD_BITS-1:HALF_BITS] <= mul_acc[PROD_BITS-1:HALF_BITS] +
                (mul_m[0] ? mul_mc[PROD_BITS-1:HALF_BITS] : {HALF_BITS{1'b0}}) +
                {{(HALF_BITS - 1) {1'b0}}, mul_carry};
            mul_mc <= {mul_mc[PROD_BITS-2:0], 1'b0};
            mul_m <= {1'b0, mul_m[15:1]};
          end
        end

        CHK_SUM1: chk_state <= CHK_SUM2;
        CHK_SUM2: begin
          tad_cmd_chk_b_whole <= ({4'd0, tad_cmd_chk_run} == passes_full);
          tad_cmd_chk_b_once <= !tad_cmd_chk_bres && !job_ew && (prod[7] <= {36'd0, b_slot});
          tad_cmd_chk_a_lines_form <= (tad_cmd_chk_in_w == 16'd1) ||
              (tad_cmd_chk_a_pix == {12'd0, tad_cmd_chk_ab});
          chk_state <= CHK_SUM3;
        end
        CHK_SUM3: chk_state <= CHK_EVAL;
        CHK_EVAL: chk_state <= CHK_DONE;

        // First failing check in table order
        CHK_DONE: begin
          tad_cmd_chk_done <= 1'b1;
          if (job_bad_op) begin
            tad_cmd_chk_cause <= TAD_ERR_OPCODE;
          end else if (!tad_cmd_chk_copy && fmt_bad) begin
            tad_cmd_chk_cause <= TAD_ERR_FORMAT;
          end else if (bad_align) begin
            tad_cmd_chk_cause <= TAD_ERR_ALIGN;
          end else if (bad_range) begin
            tad_cmd_chk_cause <= TAD_ERR_RANGE;
          end else if (bad_shape) begin
            tad_cmd_chk_cause <= TAD_ERR_SHAPE;
          end else if (bad_unsup) begin
            tad_cmd_chk_cause <= TAD_ERR_UNSUPPORTED;
          end else begin
            tad_cmd_chk_cause <= TAD_ERR_NONE;
          end
          chk_state <= CHK_IDLE;
        end

        default: chk_state <= CHK_IDLE;
      endcase
    end
  end

  // Decoded fields, products and sums; nothing reads them before CHK_DONE
  always @(posedge clk) begin
    case (chk_state)
      // GEMM takes the geometry of a 1x1 convolution, and ELTWISE that of a
      // 1x1 convolution whose output is its input shape with N = C
      CHK_DECODE: begin
        tad_cmd_chk_a_addr <= tad_cmd_desc[TAD_D_AADDR_LSB+:40];
        tad_cmd_chk_b_addr <= tad_cmd_desc[TAD_D_BADDR_LSB+:40];
        tad_cmd_chk_c_addr <= tad_cmd_desc[TAD_D_CADDR_LSB+:40];
        tad_cmd_chk_a_pix <= desc_w13;
        tad_cmd_chk_a_line <= desc_gemm ? desc_w13 : desc_w14;
        tad_cmd_chk_c_pix <= desc_w15;
        tad_cmd_chk_c_line <= desc_gemm ? desc_w15 : desc_w16;
        tad_cmd_chk_in_h <= desc_in_h;
        tad_cmd_chk_in_w <= desc_gemm ? 16'd1 : desc_in_w;
        tad_cmd_chk_in_c <= tad_cmd_desc[TAD_D_INC_LSB+:16];
        tad_cmd_chk_out_h <= desc_in_h_shape ? desc_in_h : desc_out_h;
        out_w_full <= desc_gemm ? 16'd1 : desc_ew ? desc_in_w : desc_out_w;
        tad_cmd_chk_out_c <= desc_ew ? tad_cmd_desc[TAD_D_INC_LSB+:16] :
            tad_cmd_desc[TAD_D_OUTC_LSB+:16];
        tad_cmd_chk_kernel <= desc_in_h_shape ? 32'h0011_1111 : tad_cmd_desc[TAD_D_KH_LSB+:32];
        pb <= desc_in_h_shape ? 4'd0 : tad_cmd_desc[TAD_D_PB_LSB+:4];
        pr <= desc_in_h_shape ? 4'd0 : tad_cmd_desc[TAD_D_PR_LSB+:4];
        tile_over <= (desc_tile > TAD_TILE_MAX);
        t_eff <= ({7'd0, desc_tile} > (desc_in_h_shape ? desc_in_h : desc_out_h)) ?
            (desc_in_h_shape ? desc_in_h[8:0] : desc_out_h[8:0]) : desc_tile;
        brun <= desc_brun;
        copy_len <= tad_cmd_desc[TAD_D_CPYLEN_LSB+:24];
        copy_lines <= tad_cmd_desc[TAD_D_CPYLINES_LSB+:16];
        copy_planes <= tad_cmd_desc[TAD_D_CPYPLANES_LSB+:16];
        copy_src_line <= desc_w13;
        copy_src_plane <= desc_w14;
        copy_dst_line <= desc_w15;
        copy_dst_plane <= desc_w16;
        a_stg <= tad_cmd_desc[TAD_D_ASTG_LSB+:20];
        a_slot <= tad_cmd_desc[TAD_D_ASLOT_LSB+:20];
        b_stg <= tad_cmd_desc[TAD_D_BSTG_LSB+:20];
        b_slot <= tad_cmd_desc[TAD_D_BSLOT_LSB+:20];
        c_stg <= tad_cmd_desc[TAD_D_CSTG_LSB+:20];
        c_slot <= tad_cmd_desc[TAD_D_CSLOT_LSB+:20];

        // Formats: pairing, row elements and output size
        fmt_bad <= 1'b1;
        if (desc_lane) begin
          fmt_bad <= (desc_afmt != TAD_FMT_INT8) || (desc_bfmt != TAD_FMT_INT8) ||
              !((desc_ofmt == TAD_FMT_INT4) || (desc_ofmt == TAD_FMT_INT8) ||
              (desc_ofmt == TAD_FMT_INT32));
        end else if (desc_afmt == desc_bfmt) begin
          case (desc_afmt)
            TAD_FMT_INT4, TAD_FMT_INT8: begin
              fmt_bad <= !((desc_ofmt == TAD_FMT_INT4) || (desc_ofmt == TAD_FMT_INT8) ||
                  (desc_ofmt == TAD_FMT_INT32));
            end
            TAD_FMT_E4M3, TAD_FMT_E5M2, TAD_FMT_BF16, TAD_FMT_FP16: begin
              fmt_bad <= !((desc_ofmt == TAD_FMT_BF16) || (desc_ofmt == TAD_FMT_FP16) ||
                  (desc_ofmt == TAD_FMT_E4M3) || (desc_ofmt == TAD_FMT_E5M2) ||
                  (desc_ofmt == TAD_FMT_FP32));
            end
            default: ;
          endcase
        end
        case (desc_afmt)
          TAD_FMT_INT4: elem_shift <= 4'd6;
          TAD_FMT_BF16, TAD_FMT_FP16: elem_shift <= 4'd4;
          default: elem_shift <= 4'd5;
        endcase
        case (desc_ofmt)
          TAD_FMT_INT4: obits_shift <= 4'd2;
          TAD_FMT_BF16, TAD_FMT_FP16: obits_shift <= 4'd4;
          TAD_FMT_INT32, TAD_FMT_FP32: obits_shift <= 4'd5;
          default: obits_shift <= 4'd3;
        endcase
      end

      // Row, group and kernel constants
      CHK_PREP: begin
        chunks_full <= ({8'd0, tad_cmd_chk_in_c} + ((24'd1 << elem_shift) - 24'd1)) >> elem_shift;
        cb_full <= cb_bytes[23:0];
        tad_cmd_chk_gbytes <= (TAD_CHANNELS << obits_shift) >> 3;
        groups <= (tad_cmd_chk_out_c + (TAD_CHANNELS - 1)) >> TAD_CH_BITS;
        taps <= kh * kw;
        tad_cmd_chk_span <= {4'd0, kh - 4'd1} * {4'd0, dh} + 8'd1;
        fit_w_const <= {4'd0, kw - 4'd1} * {4'd0, dw} + 8'd1;
      end

      CHK_MUL: begin
        if (mul_m == 16'd0) begin
          prod[mul_idx] <= mul_acc_full;
        end
      end

      CHK_SUM1: begin
        if (job_ew) begin
          tad_cmd_chk_run <= 16'd1;
        end else if (job_dw || (brun == 16'd0) || ({4'd0, brun} >= passes_full)) begin
          tad_cmd_chk_run <= passes_full[15:0];
        end else begin
          tad_cmd_chk_run <= brun;
        end
      end

      CHK_EVAL: begin
        bad_align <= align_fail_a || align_fail_b || align_fail_c || align_fail_len;
        bad_range <= (spm_used_a && (tad_cmd_chk_ares ? (a_end > TAD_SPM_BYTES) :
            (a_stg_end > TAD_SPM_BYTES))) ||
            (!tad_cmd_chk_copy && (tad_cmd_chk_bres ? (b_end > TAD_SPM_BYTES) :
            (b_stg_end > TAD_SPM_BYTES))) ||
            (spm_used_c && (tad_cmd_chk_cres ? (c_end > TAD_SPM_BYTES) :
            (c_stg_end > TAD_SPM_BYTES)));
        if (tad_cmd_chk_copy) begin
          bad_shape <= zero_copy;
        end else begin
          bad_shape <= zero_gemm || (job_spatial && zero_conv) ||
              tile_over || (tile_pix > TAD_TILE_MAX) || (prod[2][PROD_BITS-1:16] != 0) ||
              (passes_full[19:16] != 4'd0) || (chunks_full[23:12] != 12'd0) ||
              (job_spatial && (fit_h > room_h)) || (job_spatial && (fit_w > room_w)) ||
              (job_dw && ((tad_cmd_chk_out_c != tad_cmd_chk_in_c) || (taps > DW_TAPS_MAX))) ||
              (!tad_cmd_chk_ares && ((band_pix[31:16] != 16'd0) || (prod[13] > {36'd0, a_slot}))) ||
              (!tad_cmd_chk_bres && (b_slot_need > {12'd0, b_slot})) ||
              (!tad_cmd_chk_cres && ((prod[9] > {36'd0, c_slot}) ||
              (tad_cmd_chk_c_pix != {12'd0, tad_cmd_chk_cb})));
        end
        bad_unsup <= tad_cmd_chk_copy && (tad_cmd_chk_ares == tad_cmd_chk_cres);
      end

      default: ;
    endcase
  end

  // Region ends and slot needs
  // These stages run every cycle with no enable. Their sources are constant
  // from the end of the products, and SUM1 to SUM3 give each stage its
  // cycle. An enable by state would let synthesis share one adder between
  // stages and put the state decode in front of it.
  always @(posedge clk) begin
    a_part <= clip(prod[3]) + clip(prod[4]);
    c_part <= clip(prod[5]) + clip(prod[6]);
    b_start <= (job_ew ? a_part : clip(prod[7])) + clip({16'd0, tad_cmd_chk_b_addr});
    a_stg_end <= {1'b0, a_stg} + {a_slot, 1'b0};
    b_stg_end <= {1'b0, b_stg} + {b_slot, 1'b0};
    c_stg_end <= {1'b0, c_stg} + {c_slot, 1'b0};
    fit_h <= prod[10][17:0] + {10'd0, tad_cmd_chk_span};
    fit_w <= prod[11][17:0] + {10'd0, fit_w_const};
    room_h <= {2'd0, tad_cmd_chk_in_h} + {14'd0, pt} + {14'd0, pb};
    room_w <= {2'd0, tad_cmd_chk_in_w} + {14'd0, pl} + {14'd0, pr};

    a_start <= a_part + clip({16'd0, tad_cmd_chk_a_addr});
    c_start <= c_part + clip({16'd0, tad_cmd_chk_c_addr});
    // An element-wise B slot holds a band like an A slot
    if (job_ew) begin
      b_slot_need <= (prod[13][PROD_BITS-1:32] != 0) ? 32'hffff_ffff : prod[13][31:0];
    end else begin
      b_slot_need <= ({12'd0, tad_cmd_chk_b_run_bytes} + 32'd8) << TAD_CH_BITS;
    end

    a_end <= a_start + {3'd0, tad_cmd_chk_copy ? copy_len : {4'd0, tad_cmd_chk_ab}};
    b_end <= b_start + (job_ew ? {7'd0, tad_cmd_chk_ab} : {REGION_BITS{1'b0}});
    c_end <= c_start + {3'd0, tad_cmd_chk_copy ? copy_len : {4'd0, tad_cmd_chk_cb}};
  end

  // Parity groups of the held results, 128 bits each
  wire [127:0] held_addr = {8'd0, tad_cmd_chk_a_addr, tad_cmd_chk_b_addr, tad_cmd_chk_c_addr};
  wire [127:0] held_stride = {
    tad_cmd_chk_a_pix, tad_cmd_chk_a_line, tad_cmd_chk_c_pix, tad_cmd_chk_c_line
  };
  wire [127:0] held_shape = {
    tad_cmd_chk_in_h,
    tad_cmd_chk_in_w,
    tad_cmd_chk_in_c,
    tad_cmd_chk_out_h,
    out_w_full,
    tad_cmd_chk_out_c,
    tad_cmd_chk_kernel
  };
  wire [127:0] held_job = {
    11'd0,
    tad_cmd_chk_cause,
    tad_cmd_chk_copy,
    tad_cmd_chk_mode,
    tad_cmd_chk_ares,
    tad_cmd_chk_bres,
    tad_cmd_chk_cres,
    job_dw,
    job_ew,
    tad_cmd_chk_run,
    tad_cmd_chk_gbytes,
    tad_cmd_chk_span,
    tad_cmd_chk_a_lines_form,
    tad_cmd_chk_b_once,
    tad_cmd_chk_b_whole,
    t_eff,
    chunks_full,
    cb_full
  };
  wire [127:0] held_staging = {8'd0, a_stg, a_slot, b_stg, b_slot, c_stg, c_slot};
  wire [127:0] held_copy = {32'd0, copy_len, copy_lines, copy_planes, prod[0][19:0], prod[7][19:0]};
  wire [127:0] held_steps = {27'd0, prod[12][12:0], prod[14][47:0], prod[15][39:0]};
  wire [127:0] held_rows = {40'd0, prod[16][47:0], prod[17][19:0], prod[18][19:0]};

  tad_safe_chk_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_chk_start(tad_cmd_chk_start),
      .tad_cmd_chk_done(tad_cmd_chk_done),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_chk_held({
        held_rows, held_steps, held_copy, held_staging, held_job, held_shape, held_stride, held_addr
      }),
      .tad_safe_hold_err(tad_cmd_chk_hold_err)
  );

endmodule
