// Accumulator with the array valid taken from a delay line of the issue
// valid of non-lane rows, as the skew lines and the stages give it. Like the
// sideband line of tad_acc, ours resets to zero and shifts every cycle.
// Every other input is left free.
module tad_acc_env (
    clk,
    rst_n,
    tad_opf_row_valid,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_row_lane,
    tad_opf_issue_pass_end,
    tad_ppu_lane_wr_valid,
    tad_ppu_lane_wr_idx,
    tad_ppu_lane_wr_data,
    tad_ppu_lane_wr_res,
    tad_ppu_bias0,
    tad_ppu_bias0_res,
    tad_ppu_bias1,
    tad_ppu_bias1_res,
    tad_acc_seed,
    tad_acc_seed_res,
    tad_acc_seed_ue,
    tad_acc_stage_due,
    tad_array_sum,
    tad_array_sum_res,
    tad_acc_ppu_valid,
    tad_acc_ppu_data,
    tad_acc_ppu_res,
    tad_acc_ppu_psel,
    tad_acc_ppu_end,
    tad_csr_inj_arm,
    tad_csr_inj_target,
    tad_csr_inj_double,
    tad_csr_inj_bit0,
    tad_csr_inj_bit1,
    tad_csr_inj_addr,
    tad_acc_inj_done,
    tad_acc_ce,
    tad_acc_ue,
    tad_acc_err_addr,
    tad_acc_err_syn,
    tad_acc_alm_residue,
    tad_acc_alm_transport,
    tad_res_st_invert,
    tad_acc_st_all
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tad_opf_row_valid;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_psel;
  input wire tad_opf_row_end;
  input wire tad_opf_row_lane;
  input wire tad_opf_issue_pass_end;
  input wire tad_ppu_lane_wr_valid;
  input wire [7:0] tad_ppu_lane_wr_idx;
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_wr_data;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_lane_wr_res;
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_bias0;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_bias0_res;
  input wire [TAD_CHANNELS*32-1:0] tad_ppu_bias1;
  input wire [TAD_CHANNELS*2-1:0] tad_ppu_bias1_res;
  output wire [TAD_CHANNELS*32-1:0] tad_acc_seed;
  output wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  output wire [TAD_CHANNELS-1:0] tad_acc_seed_ue;
  output wire [TAD_STAGES-1:0] tad_acc_stage_due;
  input wire [TAD_CHANNELS*32-1:0] tad_array_sum;
  input wire [TAD_CHANNELS*2-1:0] tad_array_sum_res;
  output wire tad_acc_ppu_valid;
  output wire [TAD_CHANNELS*32-1:0] tad_acc_ppu_data;
  output wire [TAD_CHANNELS*2-1:0] tad_acc_ppu_res;
  output wire tad_acc_ppu_psel;
  output wire tad_acc_ppu_end;
  input wire tad_csr_inj_arm;
  input wire tad_csr_inj_target;
  input wire tad_csr_inj_double;
  input wire [6:0] tad_csr_inj_bit0;
  input wire [6:0] tad_csr_inj_bit1;
  input wire [31:0] tad_csr_inj_addr;
  output wire tad_acc_inj_done;
  output wire tad_acc_ce;
  output wire tad_acc_ue;
  output wire [15:0] tad_acc_err_addr;
  output wire [6:0] tad_acc_err_syn;
  output wire tad_acc_alm_residue;
  output wire tad_acc_alm_transport;
  input wire tad_res_st_invert;
  output wire tad_acc_st_all;

  // Array valid line, entry k is the row issued k cycles ago
  reg [TAD_ARRAY_OUT:1] tad_acc_env_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_acc_env_valid <= {TAD_ARRAY_OUT{1'b0}};
    else
      tad_acc_env_valid <= {
        tad_acc_env_valid[TAD_ARRAY_OUT-1:1], tad_opf_row_valid && !tad_opf_row_lane
      };
  end

  tad_acc u_acc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_opf_row_valid     (tad_opf_row_valid),
      .tad_opf_row_first     (tad_opf_row_first),
      .tad_opf_row_last      (tad_opf_row_last),
      .tad_opf_row_idx       (tad_opf_row_idx),
      .tad_opf_row_psel      (tad_opf_row_psel),
      .tad_opf_row_end       (tad_opf_row_end),
      .tad_opf_row_lane      (tad_opf_row_lane),
      .tad_opf_issue_pass_end(tad_opf_issue_pass_end),
      .tad_ppu_lane_wr_valid (tad_ppu_lane_wr_valid),
      .tad_ppu_lane_wr_idx   (tad_ppu_lane_wr_idx),
      .tad_ppu_lane_wr_data  (tad_ppu_lane_wr_data),
      .tad_ppu_lane_wr_res   (tad_ppu_lane_wr_res),
      .tad_ppu_bias0         (tad_ppu_bias0),
      .tad_ppu_bias0_res     (tad_ppu_bias0_res),
      .tad_ppu_bias1         (tad_ppu_bias1),
      .tad_ppu_bias1_res     (tad_ppu_bias1_res),
      .tad_acc_seed          (tad_acc_seed),
      .tad_acc_seed_res      (tad_acc_seed_res),
      .tad_acc_seed_ue       (tad_acc_seed_ue),
      .tad_acc_stage_due     (tad_acc_stage_due),
      .tad_array_valid       (tad_acc_env_valid[TAD_ARRAY_OUT]),
      .tad_array_sum         (tad_array_sum),
      .tad_array_sum_res     (tad_array_sum_res),
      .tad_acc_ppu_valid     (tad_acc_ppu_valid),
      .tad_acc_ppu_data      (tad_acc_ppu_data),
      .tad_acc_ppu_res       (tad_acc_ppu_res),
      .tad_acc_ppu_psel      (tad_acc_ppu_psel),
      .tad_acc_ppu_end       (tad_acc_ppu_end),
      .tad_csr_inj_arm       (tad_csr_inj_arm),
      .tad_csr_inj_target    (tad_csr_inj_target),
      .tad_csr_inj_double    (tad_csr_inj_double),
      .tad_csr_inj_bit0      (tad_csr_inj_bit0),
      .tad_csr_inj_bit1      (tad_csr_inj_bit1),
      .tad_csr_inj_addr      (tad_csr_inj_addr),
      .tad_acc_inj_done      (tad_acc_inj_done),
      .tad_acc_ce            (tad_acc_ce),
      .tad_acc_ue            (tad_acc_ue),
      .tad_acc_err_addr      (tad_acc_err_addr),
      .tad_acc_err_syn       (tad_acc_err_syn),
      .tad_acc_alm_residue   (tad_acc_alm_residue),
      .tad_acc_alm_transport (tad_acc_alm_transport),
      .tad_res_st_invert     (tad_res_st_invert),
      .tad_acc_st_all        (tad_acc_st_all)
  );

endmodule
