// Post-processor. Last-pass rows from the accumulator are requantized, or
// for float jobs converted, in one lane per channel on a fixed six-cycle
// pipe, packed into 256-bit
// scratchpad writes at the pixel address kept by counters, and queued in
// the output buffer until the write-back port grants them. Depthwise and
// element-wise rows are summed in element lanes beside the requantizer and
// either written back to the accumulator or handed to the requantizer.
module tad_ppu (
    clk,
    rst_n,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_osigned,
    tad_cmd_cfg_act,
    tad_cmd_cfg_ozp,
    tad_cmd_cfg_cmin,
    tad_cmd_cfg_cmax,
    tad_cmd_cfg_fsat,
    tad_cmd_cfg_mode,
    tad_cmd_cfg_ew_op,
    tad_cmd_cfg_ew_sa,
    tad_cmd_cfg_ew_sb,
    tad_cmd_cfg_ew_za,
    tad_cmd_cfg_ew_zb,
    tad_cmd_cfg_ew_shift,
    tad_cmd_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_opf_param_valid,
    tad_opf_param_half,
    tad_opf_param_index,
    tad_opf_param_data,
    tad_opf_param_res,
    tad_ppu_bias0,
    tad_ppu_bias0_res,
    tad_ppu_bias1,
    tad_ppu_bias1_res,
    tad_opf_tinfo_valid,
    tad_ppu_tinfo_ready,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_pixels,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_acc_ppu_valid,
    tad_acc_ppu_data,
    tad_acc_ppu_res,
    tad_acc_ppu_psel,
    tad_acc_ppu_end,
    tad_opf_lane_valid,
    tad_opf_lane_first,
    tad_opf_lane_last,
    tad_opf_lane_idx,
    tad_opf_lane_psel,
    tad_opf_lane_end,
    tad_opf_lane_wsel,
    tad_opf_lane_base,
    tad_opf_lane_row,
    tad_opf_lane_row_res,
    tad_opf_lane_check,
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_lane_w_word,
    tad_opf_lane_w_res,
    tad_opf_lane_w_check,
    tad_acc_seed,
    tad_acc_seed_res,
    tad_acc_seed_ue,
    tad_ppu_credit,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_ppu_wb_data,
    tad_ppu_wb_res,
    tad_ppu_wb_mask,
    tad_spm_wb_gnt,
    tad_ppu_c_done,
    tad_ppu_wr_valid_s7,
    tad_ppu_wr_count_s7,
    tad_ppu_wr_mask_s7,
    tad_ppu_wr_addr_s7,
    tad_ppu_wr_cdone_s7,
    tad_ppu_wb_empty,
    tad_ppu_row_take,
    tad_ppu_in_end,
    tad_ppu_cur_pix,
    tad_ppu_head_c_done,
    tad_ppu_head_nvalid,
    tad_ppu_fill,
    tad_ppu_tinfo_empty,
    tad_cmd_flush,
    tad_ppu_idle,
    tad_ppu_lane_wr_valid,
    tad_ppu_lane_wr_idx,
    tad_ppu_lane_wr_data,
    tad_ppu_lane_wr_res,
    tad_ppu_alm_residue,
    tad_ppu_alm_transport,
    tad_ppu_alm_lane_transport,
    tad_res_st_invert,
    tad_ppu_st_all,
    tad_ppu_st_elem
);

  `include "tad_defs.vh"
  `include "tad_selftest.vh"

  localparam BANKS = TAD_CHANNELS / 8;
  localparam BANK_BITS = $clog2(BANKS);

  input wire clk;
  input wire rst_n;
  // job configuration
  input wire [3:0] tad_cmd_cfg_ofmt;
  input wire tad_cmd_cfg_osigned;
  input wire [1:0] tad_cmd_cfg_act;
  input wire [7:0] tad_cmd_cfg_ozp;
  input wire [7:0] tad_cmd_cfg_cmin;
  input wire [7:0] tad_cmd_cfg_cmax;
  input wire tad_cmd_cfg_fsat;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire [2:0] tad_cmd_cfg_ew_op;
  input wire [15:0] tad_cmd_cfg_ew_sa;
  input wire [15:0] tad_cmd_cfg_ew_sb;
  input wire [7:0] tad_cmd_cfg_ew_za;
  input wire [7:0] tad_cmd_cfg_ew_zb;
  input wire [5:0] tad_cmd_cfg_ew_shift;
  input wire tad_cmd_cfg_asigned;
  input wire tad_cmd_cfg_bsigned;
  // parameter table load
  input wire tad_opf_param_valid;
  input wire tad_opf_param_half;
  input wire [2:0] tad_opf_param_index;
  input wire [255:0] tad_opf_param_data;
  input wire [15:0] tad_opf_param_res;
  output wire [TAD_CHANNELS*32-1:0] tad_ppu_bias0;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_bias0_res;
  output wire [TAD_CHANNELS*32-1:0] tad_ppu_bias1;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_bias1_res;
  // tile information
  input wire tad_opf_tinfo_valid;
  output wire tad_ppu_tinfo_ready;
  input wire [19:0] tad_opf_tinfo_c_base;
  input wire [19:0] tad_opf_tinfo_c_pix_stride;
  input wire [19:0] tad_opf_tinfo_c_line_stride;
  input wire [8:0] tad_opf_tinfo_out_w;
  input wire [8:0] tad_opf_tinfo_pixels;
  input wire [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  input wire tad_opf_tinfo_c_done;
  // last-pass rows from tad_acc
  input wire tad_acc_ppu_valid;
  input wire [TAD_CHANNELS*32-1:0] tad_acc_ppu_data;
  input wire [TAD_CHANNELS*2-1:0] tad_acc_ppu_res;
  input wire tad_acc_ppu_psel;
  input wire tad_acc_ppu_end;
  input wire tad_opf_lane_valid;
  input wire tad_opf_lane_first;
  input wire tad_opf_lane_last;
  input wire [7:0] tad_opf_lane_idx;
  input wire tad_opf_lane_psel;
  input wire tad_opf_lane_end;
  input wire tad_opf_lane_wsel;
  input wire [4:0] tad_opf_lane_base;
  input wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  input wire [TAD_ROW_WORDS*2-1:0] tad_opf_lane_row_res;
  input wire [1:0] tad_opf_lane_check;
  input wire tad_opf_lane_w_valid;
  input wire tad_opf_lane_w_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  input wire [1:0] tad_opf_lane_w_byte;
  input wire [31:0] tad_opf_lane_w_word;
  input wire [1:0] tad_opf_lane_w_res;
  input wire [1:0] tad_opf_lane_w_check;
  input wire [TAD_CHANNELS*32-1:0] tad_acc_seed;
  input wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  input wire [TAD_CHANNELS-1:0] tad_acc_seed_ue;
  // credits and write-back
  output wire tad_ppu_credit;
  output wire tad_ppu_wb_req;
  output wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  output wire [255:0] tad_ppu_wb_data;
  output wire [15:0] tad_ppu_wb_res;
  output wire [3:0] tad_ppu_wb_mask;
  input wire tad_spm_wb_gnt;
  output wire tad_ppu_c_done;
  // buffer write and write-back state, seen by the lockstep copy
  output reg tad_ppu_wr_valid_s7;
  output wire [BANK_BITS:0] tad_ppu_wr_count_s7;
  output reg [3:0] tad_ppu_wr_mask_s7;
  output reg [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  output reg tad_ppu_wr_cdone_s7;
  output wire tad_ppu_wb_empty;
  // row take and pixel address state, seen by the lockstep copy
  output wire tad_ppu_row_take;
  output wire tad_ppu_in_end;
  output wire [19:0] tad_ppu_cur_pix;
  output wire tad_ppu_head_c_done;
  output wire [TAD_CH_BITS:0] tad_ppu_head_nvalid;
  output wire tad_ppu_fill;
  output wire tad_ppu_tinfo_empty;
  // abort
  input wire tad_cmd_flush;
  output wire tad_ppu_idle;
  output wire tad_ppu_lane_wr_valid;
  output wire [7:0] tad_ppu_lane_wr_idx;
  output wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_wr_data;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_lane_wr_res;
  // alarms
  output wire tad_ppu_alm_residue;
  output wire tad_ppu_alm_transport;
  output wire tad_ppu_alm_lane_transport;
  // self-test
  input wire tad_res_st_invert;
  output wire tad_ppu_st_all;
  output wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;

  localparam NARROW_WORDS = TAD_CHANNELS / 8;
  localparam INT4_WORDS = TAD_CHANNELS / 16;
  localparam HALF_WORDS = (TAD_CHANNELS / 4 > 4) ? 4 : TAD_CHANNELS / 4;
  localparam HALF_ENTRIES = (2 * TAD_CHANNELS + 31) / 32;
  localparam ROW_WORDS64 = 4;
  localparam LANE_STAGES = 6;
  localparam LOC_BITS = TAD_SPM_ROW_AW + 2;
  localparam NVALID_BITS = TAD_CH_BITS + 1;

  // Rows issued before a flush still arrive for up to TAD_ARRAY_OUT + 1
  // cycles after it. The window is a few cycles longer than that in case the
  // issuer sees the flush late, and a new job cannot issue that soon.
  localparam DISCARD_CYCLES = TAD_PASS_SPACING;
  localparam DISCARD_BITS = $clog2(DISCARD_CYCLES + 1);
  localparam [5:0] SHIFT_MAX = 6'd47;

  // Exact FP32 value of a signed 8-bit integer
  function [31:0] int8_to_fp32;
    input [7:0] value;
    reg [7:0] magnitude;
    reg [2:0] top;
    reg [22:0] fraction;
    integer i;
    begin
      magnitude = value[7] ? 8'd0 - value : value;
      top = 3'd0;
      for (i = 0; i < 8; i = i + 1) begin
        if (magnitude[i]) top = i[2:0];
      end
      fraction = {magnitude, 15'd0} << (5'd8 - {2'b00, top});
      int8_to_fp32 = (magnitude == 8'd0) ? 32'd0 : {value[7], 8'd127 + {5'd0, top}, fraction};
    end
  endfunction

  integer k;

  // Job configuration, registered because it is static through a job and
  // fans out to every lane
  reg tad_ppu_cfg_int4;
  reg tad_ppu_cfg_pass;
  reg tad_ppu_cfg_wide;
  reg tad_ppu_cfg_half;
  reg tad_ppu_cfg_float;
  reg [3:0] tad_ppu_cfg_ofmt;
  reg tad_ppu_cfg_fsat;
  reg tad_ppu_cfg_osigned;
  reg [1:0] tad_ppu_cfg_act;
  reg [7:0] tad_ppu_cfg_ozp;
  reg [7:0] tad_ppu_cfg_cmin;
  reg [7:0] tad_ppu_cfg_cmax;
  reg [31:0] tad_ppu_cfg_cmin_fp;
  reg [31:0] tad_ppu_cfg_cmax_fp;
  reg tad_ppu_cfg_clamp_cross;
  wire [BANK_BITS:0] tad_ppu_cfg_entries;
  wire [2:0] tad_ppu_cfg_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_cfg_int4 <= 1'b0;
      tad_ppu_cfg_pass <= 1'b0;
      tad_ppu_cfg_wide <= 1'b0;
      tad_ppu_cfg_half <= 1'b0;
      tad_ppu_cfg_float <= 1'b0;
      tad_ppu_cfg_ofmt <= TAD_FMT_INT8;
      tad_ppu_cfg_fsat <= 1'b0;
      tad_ppu_cfg_osigned <= 1'b0;
      tad_ppu_cfg_act <= TAD_ACT_NONE;
      tad_ppu_cfg_ozp <= 8'd0;
      tad_ppu_cfg_cmin <= 8'd0;
      tad_ppu_cfg_cmax <= 8'd0;
      tad_ppu_cfg_cmin_fp <= 32'd0;
      tad_ppu_cfg_cmax_fp <= 32'd0;
      tad_ppu_cfg_clamp_cross <= 1'b0;
    end else begin
      tad_ppu_cfg_int4 <= tad_cmd_cfg_ofmt == TAD_FMT_INT4;
      tad_ppu_cfg_pass <= (tad_cmd_cfg_ofmt != TAD_FMT_INT4) && (tad_cmd_cfg_ofmt != TAD_FMT_INT8);
      tad_ppu_cfg_wide <= (tad_cmd_cfg_ofmt == TAD_FMT_INT32) || (tad_cmd_cfg_ofmt == TAD_FMT_FP32);
      tad_ppu_cfg_half <= (tad_cmd_cfg_ofmt == TAD_FMT_BF16) || (tad_cmd_cfg_ofmt == TAD_FMT_FP16);
      tad_ppu_cfg_float <= (tad_cmd_cfg_ofmt == TAD_FMT_E4M3) || (tad_cmd_cfg_ofmt == TAD_FMT_E5M2)
          || (tad_cmd_cfg_ofmt == TAD_FMT_BF16) || (tad_cmd_cfg_ofmt == TAD_FMT_FP16)
          || (tad_cmd_cfg_ofmt == TAD_FMT_FP32);
      tad_ppu_cfg_ofmt <= tad_cmd_cfg_ofmt;
      tad_ppu_cfg_fsat <= tad_cmd_cfg_fsat;
      tad_ppu_cfg_osigned <= tad_cmd_cfg_osigned;
      tad_ppu_cfg_act <= tad_cmd_cfg_act;
      tad_ppu_cfg_ozp <= tad_cmd_cfg_ozp;
      tad_ppu_cfg_cmin <= tad_cmd_cfg_cmin;
      tad_ppu_cfg_cmax <= tad_cmd_cfg_cmax;
      tad_ppu_cfg_cmin_fp <= int8_to_fp32(tad_cmd_cfg_cmin);
      tad_ppu_cfg_cmax_fp <= int8_to_fp32(tad_cmd_cfg_cmax);
      tad_ppu_cfg_clamp_cross <= $signed(tad_cmd_cfg_cmin) > $signed(tad_cmd_cfg_cmax);
    end
  end

  assign tad_ppu_cfg_entries = tad_ppu_cfg_wide ? BANKS[BANK_BITS:0]
      : tad_ppu_cfg_half ? HALF_ENTRIES[BANK_BITS:0] : {{BANK_BITS{1'b0}}, 1'b1};
  assign tad_ppu_cfg_words = tad_ppu_cfg_int4 ? INT4_WORDS[2:0]
      : tad_ppu_cfg_half ? HALF_WORDS[2:0] : NARROW_WORDS[2:0];

  // parameter table
  wire [TAD_CHANNELS*16-1:0] tad_ppu_param_scale0;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_param_scale0_res;
  wire [TAD_CHANNELS*6-1:0] tad_ppu_param_shift0;
  wire [TAD_CHANNELS*16-1:0] tad_ppu_param_scale1;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_param_scale1_res;
  wire [TAD_CHANNELS*6-1:0] tad_ppu_param_shift1;
  wire tad_ppu_param_alm_transport;

  tad_ppu_param u_param (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tad_opf_param_valid        (tad_opf_param_valid),
      .tad_opf_param_half         (tad_opf_param_half),
      .tad_opf_param_index        (tad_opf_param_index),
      .tad_opf_param_data         (tad_opf_param_data),
      .tad_opf_param_res          (tad_opf_param_res),
      .tad_ppu_bias0              (tad_ppu_bias0),
      .tad_ppu_bias0_res          (tad_ppu_bias0_res),
      .tad_ppu_bias1              (tad_ppu_bias1),
      .tad_ppu_bias1_res          (tad_ppu_bias1_res),
      .tad_ppu_param_scale0       (tad_ppu_param_scale0),
      .tad_ppu_param_scale0_res   (tad_ppu_param_scale0_res),
      .tad_ppu_param_shift0       (tad_ppu_param_shift0),
      .tad_ppu_param_scale1       (tad_ppu_param_scale1),
      .tad_ppu_param_scale1_res   (tad_ppu_param_scale1_res),
      .tad_ppu_param_shift1       (tad_ppu_param_shift1),
      .tad_ppu_param_alm_transport(tad_ppu_param_alm_transport)
  );

  // flush window
  reg tad_ppu_flush_q;
  reg [DISCARD_BITS-1:0] tad_ppu_discard_count;
  wire tad_ppu_discard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_flush_q <= 1'b0;
      tad_ppu_discard_count <= {DISCARD_BITS{1'b0}};
    end else begin
      tad_ppu_flush_q <= tad_cmd_flush;
      if (tad_cmd_flush && !tad_ppu_flush_q) begin
        tad_ppu_discard_count <= DISCARD_CYCLES[DISCARD_BITS-1:0];
      end else if (tad_ppu_discard_count != {DISCARD_BITS{1'b0}}) begin
        tad_ppu_discard_count <= tad_ppu_discard_count - {{(DISCARD_BITS - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign tad_ppu_discard = tad_cmd_flush || (tad_ppu_discard_count != {DISCARD_BITS{1'b0}});

  // element lane configuration
  reg tad_ppu_cfg_ew;
  reg [2:0] tad_ppu_cfg_ew_op;
  reg tad_ppu_cfg_asigned;
  reg tad_ppu_cfg_bsigned;
  reg [15:0] tad_ppu_cfg_ew_sa;
  reg [15:0] tad_ppu_cfg_ew_sb;
  reg [7:0] tad_ppu_cfg_ew_za;
  reg [7:0] tad_ppu_cfg_ew_zb;
  reg [5:0] tad_ppu_cfg_ew_shift;
  wire [1:0] tad_ppu_cfg_ew_sa_res;
  wire [1:0] tad_ppu_cfg_ew_sb_res;
  wire [1:0] tad_ppu_cfg_ew_za_res;
  wire [1:0] tad_ppu_cfg_ew_zb_res;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_cfg_ew <= 1'b0;
      tad_ppu_cfg_ew_op <= TAD_EW_ADD;
      tad_ppu_cfg_asigned <= 1'b0;
      tad_ppu_cfg_bsigned <= 1'b0;
      tad_ppu_cfg_ew_sa <= 16'd0;
      tad_ppu_cfg_ew_sb <= 16'd0;
      tad_ppu_cfg_ew_za <= 8'd0;
      tad_ppu_cfg_ew_zb <= 8'd0;
      tad_ppu_cfg_ew_shift <= 6'd0;
    end else begin
      tad_ppu_cfg_ew <= tad_cmd_cfg_mode == TAD_MODE_EW;
      tad_ppu_cfg_ew_op <= tad_cmd_cfg_ew_op;
      tad_ppu_cfg_asigned <= tad_cmd_cfg_asigned;
      tad_ppu_cfg_bsigned <= tad_cmd_cfg_bsigned;
      tad_ppu_cfg_ew_sa <= tad_cmd_cfg_ew_sa;
      tad_ppu_cfg_ew_sb <= tad_cmd_cfg_ew_sb;
      tad_ppu_cfg_ew_za <= tad_cmd_cfg_ew_za;
      tad_ppu_cfg_ew_zb <= tad_cmd_cfg_ew_zb;
      tad_ppu_cfg_ew_shift <= (tad_cmd_cfg_ew_shift > SHIFT_MAX) ? SHIFT_MAX : tad_cmd_cfg_ew_shift;
    end
  end

  tad_res_elem_cfg u_elem_cfg_res (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_cmd_cfg_asigned  (tad_cmd_cfg_asigned),
      .tad_cmd_cfg_bsigned  (tad_cmd_cfg_bsigned),
      .tad_cmd_cfg_ew_sa    (tad_cmd_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb    (tad_cmd_cfg_ew_sb),
      .tad_cmd_cfg_ew_za    (tad_cmd_cfg_ew_za),
      .tad_cmd_cfg_ew_zb    (tad_cmd_cfg_ew_zb),
      .tad_ppu_cfg_ew_sa_res(tad_ppu_cfg_ew_sa_res),
      .tad_ppu_cfg_ew_sb_res(tad_ppu_cfg_ew_sb_res),
      .tad_ppu_cfg_ew_za_res(tad_ppu_cfg_ew_za_res),
      .tad_ppu_cfg_ew_zb_res(tad_ppu_cfg_ew_zb_res)
  );

  // depthwise tap weights
  wire [TAD_CHANNELS*8-1:0] tad_ppu_weight0;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_weight0_res;
  wire [TAD_CHANNELS*8-1:0] tad_ppu_weight1;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_weight1_res;
  wire tad_ppu_weight_alm_transport;
  wire tad_ppu_weight_st_word;

  tad_ppu_weight u_weight (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .tad_opf_lane_w_valid        (tad_opf_lane_w_valid),
      .tad_opf_lane_w_half         (tad_opf_lane_w_half),
      .tad_opf_lane_w_ch           (tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte         (tad_opf_lane_w_byte),
      .tad_opf_lane_w_word         (tad_opf_lane_w_word),
      .tad_opf_lane_w_res          (tad_opf_lane_w_res),
      .tad_opf_lane_w_check        (tad_opf_lane_w_check),
      .tad_res_st_invert           (tad_res_st_invert),
      .tad_ppu_weight0             (tad_ppu_weight0),
      .tad_ppu_weight0_res         (tad_ppu_weight0_res),
      .tad_ppu_weight1             (tad_ppu_weight1),
      .tad_ppu_weight1_res         (tad_ppu_weight1_res),
      .tad_ppu_weight_alm_transport(tad_ppu_weight_alm_transport),
      .tad_ppu_weight_st_word      (tad_ppu_weight_st_word)
  );

  // lane bus sideband check
  wire tad_ppu_lane_side_bad_s2;

  tad_safe_lane_chk u_lane_chk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tad_opf_lane_valid      (tad_opf_lane_valid),
      .tad_opf_lane_first      (tad_opf_lane_first),
      .tad_opf_lane_last       (tad_opf_lane_last),
      .tad_opf_lane_idx        (tad_opf_lane_idx),
      .tad_opf_lane_psel       (tad_opf_lane_psel),
      .tad_opf_lane_end        (tad_opf_lane_end),
      .tad_opf_lane_wsel       (tad_opf_lane_wsel),
      .tad_opf_lane_base       (tad_opf_lane_base),
      .tad_opf_lane_check      (tad_opf_lane_check),
      .tad_res_st_invert       (tad_res_st_invert),
      .tad_ppu_lane_side_bad_s2(tad_ppu_lane_side_bad_s2)
  );

  // element lane row control
  reg [TAD_ELEM_LAT:1] tad_ppu_elem_valid_pipe;
  reg [TAD_ELEM_LAT:1] tad_ppu_elem_last_pipe;
  reg [TAD_ELEM_LAT:1] tad_ppu_elem_psel_pipe;
  reg [TAD_ELEM_LAT:1] tad_ppu_elem_end_pipe;
  reg [TAD_ACC_AW-1:0] tad_ppu_elem_idx_pipe[1:TAD_ELEM_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_elem_valid_pipe <= {TAD_ELEM_LAT{1'b0}};
      tad_ppu_elem_last_pipe  <= {TAD_ELEM_LAT{1'b0}};
      tad_ppu_elem_psel_pipe  <= {TAD_ELEM_LAT{1'b0}};
      tad_ppu_elem_end_pipe   <= {TAD_ELEM_LAT{1'b0}};
      for (k = 1; k <= TAD_ELEM_LAT; k = k + 1) begin
        tad_ppu_elem_idx_pipe[k] <= {TAD_ACC_AW{1'b0}};
      end
    end else begin
      // Lane rows in flight at a flush still write the accumulator, as
      // array rows do; a last-pass row meets the discard window at the input.
      tad_ppu_elem_valid_pipe <= {tad_ppu_elem_valid_pipe[TAD_ELEM_LAT-1:1], tad_opf_lane_valid};
      tad_ppu_elem_last_pipe <= {tad_ppu_elem_last_pipe[TAD_ELEM_LAT-1:1], tad_opf_lane_last};
      tad_ppu_elem_psel_pipe <= {tad_ppu_elem_psel_pipe[TAD_ELEM_LAT-1:1], tad_opf_lane_psel};
      tad_ppu_elem_end_pipe <= {tad_ppu_elem_end_pipe[TAD_ELEM_LAT-1:1], tad_opf_lane_end};
      tad_ppu_elem_idx_pipe[1] <= tad_opf_lane_idx;
      for (k = 2; k <= TAD_ELEM_LAT; k = k + 1) begin
        tad_ppu_elem_idx_pipe[k] <= tad_ppu_elem_idx_pipe[k-1];
      end
    end
  end

  // element lanes
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_word_bad_s2;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_byte_bad_s2;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_weight_bad_s2;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_prod_bad_s5;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_seed_bad_s5;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_diff_bad_s8;
  wire [TAD_CHANNELS-1:0] tad_ppu_elem_sum_bad_s8;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_elem_y_s7;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_elem_y_res_s7;

  genvar n;
  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_elem
      tad_ppu_elem #(
          .LANE(n)
      ) u_elem (
          .clk                       (clk),
          .tad_ppu_cfg_ew            (tad_ppu_cfg_ew),
          .tad_ppu_cfg_ew_op         (tad_ppu_cfg_ew_op),
          .tad_ppu_cfg_asigned       (tad_ppu_cfg_asigned),
          .tad_ppu_cfg_bsigned       (tad_ppu_cfg_bsigned),
          .tad_ppu_cfg_ew_sa         (tad_ppu_cfg_ew_sa),
          .tad_ppu_cfg_ew_sa_res     (tad_ppu_cfg_ew_sa_res),
          .tad_ppu_cfg_ew_sb         (tad_ppu_cfg_ew_sb),
          .tad_ppu_cfg_ew_sb_res     (tad_ppu_cfg_ew_sb_res),
          .tad_ppu_cfg_ew_za         (tad_ppu_cfg_ew_za),
          .tad_ppu_cfg_ew_za_res     (tad_ppu_cfg_ew_za_res),
          .tad_ppu_cfg_ew_zb         (tad_ppu_cfg_ew_zb),
          .tad_ppu_cfg_ew_zb_res     (tad_ppu_cfg_ew_zb_res),
          .tad_opf_lane_first        (tad_opf_lane_first),
          .tad_opf_lane_base         (tad_opf_lane_base),
          .tad_opf_lane_wsel         (tad_opf_lane_wsel),
          .tad_opf_lane_row          (tad_opf_lane_row),
          .tad_opf_lane_row_res      (tad_opf_lane_row_res),
          .tad_ppu_weight0           (tad_ppu_weight0[n*8+:8]),
          .tad_ppu_weight0_res       (tad_ppu_weight0_res[n*2+:2]),
          .tad_ppu_weight1           (tad_ppu_weight1[n*8+:8]),
          .tad_ppu_weight1_res       (tad_ppu_weight1_res[n*2+:2]),
          .tad_acc_seed              (tad_acc_seed[n*32+:32]),
          .tad_acc_seed_res          (tad_acc_seed_res[n*2+:2]),
          .tad_acc_seed_ue           (tad_acc_seed_ue[n]),
          .tad_res_st_invert         (tad_res_st_invert),
          .tad_ppu_elem_word_bad_s2  (tad_ppu_elem_word_bad_s2[n]),
          .tad_ppu_elem_byte_bad_s2  (tad_ppu_elem_byte_bad_s2[n]),
          .tad_ppu_elem_weight_bad_s2(tad_ppu_elem_weight_bad_s2[n]),
          .tad_ppu_elem_prod_bad_s5  (tad_ppu_elem_prod_bad_s5[n]),
          .tad_ppu_elem_seed_bad_s5  (tad_ppu_elem_seed_bad_s5[n]),
          .tad_ppu_elem_diff_bad_s8  (tad_ppu_elem_diff_bad_s8[n]),
          .tad_ppu_elem_sum_bad_s8   (tad_ppu_elem_sum_bad_s8[n]),
          .tad_ppu_elem_y_s7         (tad_ppu_elem_y_s7[n*32+:32]),
          .tad_ppu_elem_y_res_s7     (tad_ppu_elem_y_res_s7[n*2+:2])
      );
    end
  endgenerate

  // A lane result of a middle pass goes back to the accumulator, and one of
  // a last pass takes the requantizer input in place of an accumulator row
  wire tad_ppu_elem_last_s7;
  wire tad_ppu_in_valid;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_in_data;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_in_res;
  wire tad_ppu_in_psel;

  assign tad_ppu_lane_wr_valid = tad_ppu_elem_valid_pipe[TAD_ELEM_LAT]
      && !tad_ppu_elem_last_pipe[TAD_ELEM_LAT];
  assign tad_ppu_lane_wr_idx = tad_ppu_elem_idx_pipe[TAD_ELEM_LAT];
  assign tad_ppu_lane_wr_data = tad_ppu_elem_y_s7;
  assign tad_ppu_lane_wr_res = tad_ppu_elem_y_res_s7;

  assign tad_ppu_elem_last_s7 = tad_ppu_elem_valid_pipe[TAD_ELEM_LAT]
      && tad_ppu_elem_last_pipe[TAD_ELEM_LAT];
  assign tad_ppu_in_valid = tad_acc_ppu_valid || tad_ppu_elem_last_s7;
  assign tad_ppu_in_data = tad_ppu_elem_last_s7 ? tad_ppu_elem_y_s7 : tad_acc_ppu_data;
  assign tad_ppu_in_res = tad_ppu_elem_last_s7 ? tad_ppu_elem_y_res_s7 : tad_acc_ppu_res;
  assign tad_ppu_in_psel = tad_ppu_elem_last_s7 ? tad_ppu_elem_psel_pipe[TAD_ELEM_LAT]
                                                : tad_acc_ppu_psel;
  assign tad_ppu_in_end = tad_ppu_elem_last_s7 ? tad_ppu_elem_end_pipe[TAD_ELEM_LAT]
                                               : tad_acc_ppu_end;

  // element lane alarms and self-test pulses
  wire tad_ppu_elem_alm_transport;
  wire tad_ppu_elem_alm_residue;

  tad_res_elem_alarm u_elem_alarm (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .tad_ppu_elem_valid_s2       (tad_ppu_elem_valid_pipe[2]),
      .tad_ppu_elem_valid_s5       (tad_ppu_elem_valid_pipe[5]),
      .tad_ppu_elem_valid_s7       (tad_ppu_elem_valid_pipe[TAD_ELEM_LAT]),
      .tad_ppu_elem_word_bad_s2    (tad_ppu_elem_word_bad_s2),
      .tad_ppu_elem_byte_bad_s2    (tad_ppu_elem_byte_bad_s2),
      .tad_ppu_elem_weight_bad_s2  (tad_ppu_elem_weight_bad_s2),
      .tad_ppu_elem_seed_bad_s5    (tad_ppu_elem_seed_bad_s5),
      .tad_ppu_elem_prod_bad_s5    (tad_ppu_elem_prod_bad_s5),
      .tad_ppu_elem_diff_bad_s8    (tad_ppu_elem_diff_bad_s8),
      .tad_ppu_elem_sum_bad_s8     (tad_ppu_elem_sum_bad_s8),
      .tad_ppu_weight_alm_transport(tad_ppu_weight_alm_transport),
      .tad_ppu_weight_st_word      (tad_ppu_weight_st_word),
      .tad_ppu_lane_side_bad_s2    (tad_ppu_lane_side_bad_s2),
      .tad_ppu_elem_alm_transport  (tad_ppu_elem_alm_transport),
      .tad_ppu_elem_alm_residue    (tad_ppu_elem_alm_residue),
      .tad_ppu_st_elem             (tad_ppu_st_elem)
  );

  // tile information FIFO and pixel address counters
  assign tad_ppu_row_take = tad_ppu_in_valid && !tad_ppu_discard;

  tad_ppu_pix u_pix (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tad_cmd_flush              (tad_cmd_flush),
      .tad_opf_tinfo_valid        (tad_opf_tinfo_valid),
      .tad_ppu_tinfo_ready        (tad_ppu_tinfo_ready),
      .tad_opf_tinfo_c_base       (tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride (tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w        (tad_opf_tinfo_out_w),
      .tad_opf_tinfo_nvalid       (tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done       (tad_opf_tinfo_c_done),
      .tad_ppu_row_take           (tad_ppu_row_take),
      .tad_ppu_in_end             (tad_ppu_in_end),
      .tad_ppu_cur_pix            (tad_ppu_cur_pix),
      .tad_ppu_head_c_done        (tad_ppu_head_c_done),
      .tad_ppu_head_nvalid        (tad_ppu_head_nvalid),
      .tad_ppu_fill               (tad_ppu_fill),
      .tad_ppu_tinfo_empty        (tad_ppu_tinfo_empty)
  );

  // row control through the lane stages
  reg [LANE_STAGES:1] tad_ppu_valid_pipe;
  reg [LOC_BITS-1:0] tad_ppu_loc_pipe[1:LANE_STAGES];
  reg [NVALID_BITS-1:0] tad_ppu_nvalid_pipe[1:LANE_STAGES];
  reg [LANE_STAGES:1] tad_ppu_cdone_pipe;
  reg [LANE_STAGES:1] tad_ppu_fill_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_valid_pipe <= {LANE_STAGES{1'b0}};
      tad_ppu_cdone_pipe <= {LANE_STAGES{1'b0}};
      tad_ppu_fill_pipe  <= {LANE_STAGES{1'b0}};
      for (k = 1; k <= LANE_STAGES; k = k + 1) begin
        tad_ppu_loc_pipe[k] <= {LOC_BITS{1'b0}};
        tad_ppu_nvalid_pipe[k] <= {NVALID_BITS{1'b0}};
      end
    end else begin
      if (tad_cmd_flush) begin
        tad_ppu_valid_pipe <= {LANE_STAGES{1'b0}};
      end else begin
        tad_ppu_valid_pipe <= {tad_ppu_valid_pipe[LANE_STAGES-1:1], tad_ppu_row_take};
      end
      tad_ppu_cdone_pipe <= {
        tad_ppu_cdone_pipe[LANE_STAGES-1:1], tad_ppu_in_end && tad_ppu_head_c_done
      };
      tad_ppu_fill_pipe <= {tad_ppu_fill_pipe[LANE_STAGES-1:1], tad_ppu_fill};
      tad_ppu_loc_pipe[1] <= tad_ppu_cur_pix[TAD_SPM_ROW_AW+4:3];
      tad_ppu_nvalid_pipe[1] <= tad_ppu_head_nvalid;
      for (k = 2; k <= LANE_STAGES; k = k + 1) begin
        tad_ppu_loc_pipe[k] <= tad_ppu_loc_pipe[k-1];
        tad_ppu_nvalid_pipe[k] <= tad_ppu_nvalid_pipe[k-1];
      end
    end
  end

  // lanes
  wire [TAD_CHANNELS*16-1:0] tad_ppu_scale;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_scale_res;
  wire [TAD_CHANNELS*6-1:0] tad_ppu_shift;
  wire [TAD_CHANNELS-1:0] tad_ppu_lane_bad_s1;
  wire [TAD_CHANNELS-1:0] tad_ppu_lane_mul_bad_s4;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_y_s6;

  // element-wise jobs requantize with a scale of one and their own shift
  assign tad_ppu_scale = tad_ppu_cfg_ew ? {TAD_CHANNELS{16'd1}}
      : tad_ppu_in_psel ? tad_ppu_param_scale1 : tad_ppu_param_scale0;
  assign tad_ppu_scale_res = tad_ppu_cfg_ew ? {TAD_CHANNELS{2'd1}}
      : tad_ppu_in_psel ? tad_ppu_param_scale1_res : tad_ppu_param_scale0_res;
  assign tad_ppu_shift = tad_ppu_cfg_ew ? {TAD_CHANNELS{tad_ppu_cfg_ew_shift}}
      : tad_ppu_in_psel ? tad_ppu_param_shift1 : tad_ppu_param_shift0;

  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_lane
      tad_ppu_lane u_lane (
          .clk                    (clk),
          .tad_ppu_cfg_pass       (tad_ppu_cfg_pass),
          .tad_ppu_cfg_int4       (tad_ppu_cfg_int4),
          .tad_ppu_cfg_osigned    (tad_ppu_cfg_osigned),
          .tad_ppu_cfg_act        (tad_ppu_cfg_act),
          .tad_ppu_cfg_ozp        (tad_ppu_cfg_ozp),
          .tad_ppu_cfg_cmin       (tad_ppu_cfg_cmin),
          .tad_ppu_cfg_cmax       (tad_ppu_cfg_cmax),
          .tad_ppu_cfg_float      (tad_ppu_cfg_float),
          .tad_ppu_cfg_ofmt       (tad_ppu_cfg_ofmt),
          .tad_ppu_cfg_fsat       (tad_ppu_cfg_fsat),
          .tad_ppu_cfg_cmin_fp    (tad_ppu_cfg_cmin_fp),
          .tad_ppu_cfg_cmax_fp    (tad_ppu_cfg_cmax_fp),
          .tad_ppu_cfg_clamp_cross(tad_ppu_cfg_clamp_cross),
          .tad_ppu_lane_x         (tad_ppu_in_data[n*32+:32]),
          .tad_ppu_lane_x_res     (tad_ppu_in_res[n*2+:2]),
          .tad_ppu_lane_scale     (tad_ppu_scale[n*16+:16]),
          .tad_ppu_lane_scale_res (tad_ppu_scale_res[n*2+:2]),
          .tad_ppu_lane_shift     (tad_ppu_shift[n*6+:6]),
          .tad_res_st_invert      (tad_res_st_invert),
          .tad_ppu_lane_bad_s1    (tad_ppu_lane_bad_s1[n]),
          .tad_ppu_lane_mul_bad_s4(tad_ppu_lane_mul_bad_s4[n]),
          .tad_ppu_lane_y_s6      (tad_ppu_lane_y_s6[n*32+:32])
      );
    end
  endgenerate

  // alarms
  reg  tad_ppu_alm_transport_s2;
  wire tad_ppu_addr_alm_s8;
  reg  tad_ppu_alm_residue_s5;
  reg  tad_ppu_st_all_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_alm_transport_s2 <= 1'b0;
      tad_ppu_alm_residue_s5   <= 1'b0;
      tad_ppu_st_all_s5        <= 1'b0;
    end else begin
      tad_ppu_alm_transport_s2 <= tad_ppu_valid_pipe[1] && (|tad_ppu_lane_bad_s1);
      tad_ppu_alm_residue_s5   <= tad_ppu_valid_pipe[4] && (|tad_ppu_lane_mul_bad_s4);
      tad_ppu_st_all_s5        <= tad_ppu_valid_pipe[4] && (&tad_ppu_lane_mul_bad_s4);
    end
  end

  assign tad_ppu_alm_transport = tad_ppu_alm_transport_s2 || tad_ppu_param_alm_transport
      || tad_ppu_addr_alm_s8;
  assign tad_ppu_alm_lane_transport = tad_ppu_elem_alm_transport;
  assign tad_ppu_alm_residue = tad_ppu_alm_residue_s5 || tad_ppu_elem_alm_residue;
  assign tad_ppu_st_all = tad_ppu_st_all_s5;

  // pack the row into buffer entries
  wire [1:0] tad_ppu_pack_offset;
  wire [255:0] tad_ppu_pack_narrow;
  wire [255:0] tad_ppu_pack_placed;
  wire [3:0] tad_ppu_pack_mask;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_pack_wide;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_pack_data;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_pack_res;
  wire [LOC_BITS-1:0] tad_ppu_loc_s6;
  wire [NVALID_BITS-1:0] tad_ppu_nvalid_s6;

  assign tad_ppu_loc_s6 = tad_ppu_loc_pipe[LANE_STAGES];
  assign tad_ppu_nvalid_s6 = tad_ppu_nvalid_pipe[LANE_STAGES];

  wire [TAD_CHANNELS*16-1:0] tad_ppu_pack_halves;
  wire [ TAD_CHANNELS*8-1:0] tad_ppu_pack_bytes;
  wire [ TAD_CHANNELS*4-1:0] tad_ppu_pack_nibbles;

  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_pack
      wire tad_ppu_pack_on;

      // channels at or past nvalid write zero
      assign tad_ppu_pack_on = n < tad_ppu_nvalid_s6;
      assign tad_ppu_pack_wide[n*32+:32] = tad_ppu_pack_on ? tad_ppu_lane_y_s6[n*32+:32] : 32'd0;
      assign tad_ppu_pack_halves[n*16+:16] = tad_ppu_pack_on ? tad_ppu_lane_y_s6[n*32+:16] : 16'd0;
      assign tad_ppu_pack_bytes[n*8+:8] = tad_ppu_pack_on ? tad_ppu_lane_y_s6[n*32+:8] : 8'd0;
      assign tad_ppu_pack_nibbles[n*4+:4] = tad_ppu_pack_on ? tad_ppu_lane_y_s6[n*32+:4] : 4'd0;
    end
  endgenerate

  assign tad_ppu_pack_narrow = tad_ppu_cfg_int4 ? {{(256 - TAD_CHANNELS * 4) {1'b0}}, tad_ppu_pack_nibbles}
      : {{(256 - TAD_CHANNELS * 8) {1'b0}}, tad_ppu_pack_bytes};

  // A row narrower than 32 bytes goes to the 64-bit words at its own
  // address bits 4:3; a full row ignores them.
  assign tad_ppu_pack_offset = (tad_ppu_cfg_words < ROW_WORDS64[2:0]) ? tad_ppu_loc_s6[1:0] : 2'd0;
  assign tad_ppu_pack_placed = tad_ppu_pack_narrow << {tad_ppu_pack_offset, 6'd0};
  assign tad_ppu_pack_mask = tad_ppu_cfg_wide ? 4'hf
      : (tad_ppu_cfg_words == 3'd4) ? 4'hf
      : tad_ppu_fill_pipe[LANE_STAGES] ? (4'hf << tad_ppu_pack_offset)
      : (tad_ppu_cfg_words == 3'd2) ? (4'h3 << tad_ppu_pack_offset)
      : (4'h1 << tad_ppu_pack_offset);

  // A 16-bit row fills whole 32-byte entries on both builds, so it is never
  // placed within an entry.
  assign tad_ppu_pack_data = tad_ppu_cfg_wide ? tad_ppu_pack_wide
      : tad_ppu_cfg_half ? {{(TAD_CHANNELS * 16) {1'b0}}, tad_ppu_pack_halves}
      : {{(TAD_CHANNELS * 32 - 256) {1'b0}}, tad_ppu_pack_placed};

  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_res
      tad_res_gen u_res (
          .tad_res_word   (tad_ppu_pack_data[n*32+:32]),
          .tad_res_gen_res(tad_ppu_pack_res[n*2+:2])
      );
    end
  endgenerate

  // buffer write stage
  reg [TAD_CHANNELS*32-1:0] tad_ppu_wr_data_s7;
  reg [ TAD_CHANNELS*2-1:0] tad_ppu_wr_res_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_wr_valid_s7 <= 1'b0;
      tad_ppu_wr_mask_s7  <= 4'd0;
      tad_ppu_wr_addr_s7  <= {TAD_SPM_ROW_AW{1'b0}};
      tad_ppu_wr_cdone_s7 <= 1'b0;
    end else begin
      tad_ppu_wr_valid_s7 <= tad_ppu_valid_pipe[LANE_STAGES] && !tad_cmd_flush;
      tad_ppu_wr_mask_s7  <= tad_ppu_pack_mask;
      tad_ppu_wr_addr_s7  <= tad_ppu_loc_s6[LOC_BITS-1:2];
      tad_ppu_wr_cdone_s7 <= tad_ppu_cdone_pipe[LANE_STAGES];
    end
  end

  always @(posedge clk) begin
    tad_ppu_wr_data_s7 <= tad_ppu_pack_data;
    tad_ppu_wr_res_s7  <= tad_ppu_pack_res;
  end

  // row address parity from the pixel counters to the buffer write
  tad_safe_row_parity #(
      .STAGES(LANE_STAGES)
  ) u_row_parity (
      .clk                (clk),
      .rst_n              (rst_n),
      .tad_ppu_loc        (tad_ppu_cur_pix[TAD_SPM_ROW_AW+4:3]),
      .tad_ppu_loc_s6     (tad_ppu_loc_s6[1:0]),
      .tad_ppu_wr_valid_s7(tad_ppu_wr_valid_s7),
      .tad_ppu_wr_addr_s7 (tad_ppu_wr_addr_s7),
      .tad_ppu_addr_alm_s8(tad_ppu_addr_alm_s8)
  );

  // output buffer and write-back
  assign tad_ppu_wr_count_s7 = tad_ppu_cfg_entries;

  tad_ppu_wb u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .tad_cmd_flush      (tad_cmd_flush),
      .tad_ppu_wr_valid_s7(tad_ppu_wr_valid_s7),
      .tad_ppu_wr_count_s7(tad_ppu_wr_count_s7),
      .tad_ppu_wr_data_s7 (tad_ppu_wr_data_s7),
      .tad_ppu_wr_res_s7  (tad_ppu_wr_res_s7),
      .tad_ppu_wr_mask_s7 (tad_ppu_wr_mask_s7),
      .tad_ppu_wr_addr_s7 (tad_ppu_wr_addr_s7),
      .tad_ppu_wr_cdone_s7(tad_ppu_wr_cdone_s7),
      .tad_ppu_wb_req     (tad_ppu_wb_req),
      .tad_ppu_wb_addr    (tad_ppu_wb_addr),
      .tad_ppu_wb_data    (tad_ppu_wb_data),
      .tad_ppu_wb_res     (tad_ppu_wb_res),
      .tad_ppu_wb_mask    (tad_ppu_wb_mask),
      .tad_spm_wb_gnt     (tad_spm_wb_gnt),
      .tad_ppu_credit     (tad_ppu_credit),
      .tad_ppu_c_done     (tad_ppu_c_done),
      .tad_ppu_wb_empty   (tad_ppu_wb_empty)
  );

  assign tad_ppu_idle = tad_ppu_wb_empty && !tad_ppu_wr_valid_s7
      && (tad_ppu_valid_pipe == {LANE_STAGES{1'b0}})
      && (tad_ppu_elem_valid_pipe == {TAD_ELEM_LAT{1'b0}})
      && tad_ppu_tinfo_empty
      && (tad_ppu_discard_count == {DISCARD_BITS{1'b0}});

endmodule
