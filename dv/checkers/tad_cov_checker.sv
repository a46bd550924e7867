// Functional cover points of the test plan, bound to tad_top
module tad_cov_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tad_cmd_job_start,
    input logic [127:0] tad_cmd_desc_head,
    input logic         tad_cmd_job_done,
    input logic         tad_cmd_job_error,
    input logic [  4:0] tad_cmd_job_cause,
    input logic [  2:0] tad_cmd_job_state,
    input logic         tad_safe_log_valid,
    input logic [  4:0] tad_safe_log_cause,
    input logic         tad_csr_abort,
    input logic         tad_safe_abort_req,
    input logic [ 15:0] tad_safe_alarm,
    input logic         tad_spm_ce,
    input logic         tad_spm_ue,
    input logic         tad_acc_ce,
    input logic         tad_acc_ue,
    input logic         tad_res_alm_residue,
    input logic         tad_res_alm_transport,
    input logic         tad_safe_lock_cmd_mismatch,
    input logic         tad_safe_lock_dma_mismatch,
    input logic         tad_safe_lock_agen_mismatch,
    input logic         tad_safe_lock_wb_mismatch,
    input logic         tad_safe_lock_issue_mismatch,
    input logic         tad_safe_lock_bload_mismatch,
    input logic         tad_safe_lock_pix_mismatch,
    input logic         tad_safe_burst_mismatch,
    input logic         tad_res_st_busy,
    input logic         tad_res_st_fail,
    input logic         tad_res_st_lock_step,
    input logic         tad_dma_spm_req,
    input logic         tad_spm_dma_gnt,
    input logic         tad_opf_spma_req,
    input logic         tad_spm_a_gnt,
    input logic         tad_opf_spmb_req,
    input logic         tad_spm_b_gnt,
    input logic         tad_ppu_wb_req,
    input logic         tad_spm_wb_gnt,
    input logic [  3:0] m_axi_rid,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"
  `include "tad_desc.vh"

  // Sampled values
  logic [7:0] opcode;
  logic [3:0] a_format;
  logic [3:0] out_format;
  logic       a_resident;
  logic [4:0] cause;
  logic       abort_by_safety;
  logic [2:0] abort_state;
  logic [3:0] winner;
  logic       read_side;
  logic [1:0] response;

  assign opcode = tad_cmd_desc_head[TAD_D_OPCODE_LSB+:8];
  assign a_format = tad_cmd_desc_head[TAD_D_AFMT_LSB+:4];
  assign out_format = tad_cmd_desc_head[TAD_D_OFMT_LSB+:4];
  assign a_resident = tad_cmd_desc_head[TAD_D_ARES_BIT];

  // Job type, operand format and output format
  covergroup cg_job_int;
    type_point: coverpoint opcode {bins gemm = {TAD_OP_GEMM}; bins conv = {TAD_OP_CONV};}
    operand_point: coverpoint a_format {bins int4 = {TAD_FMT_INT4}; bins int8 = {TAD_FMT_INT8};}
    output_point: coverpoint out_format {
      bins int4 = {TAD_FMT_INT4};
      bins int8 = {TAD_FMT_INT8};
      bins int32 = {TAD_FMT_INT32};
    }
    job_cross: cross type_point, operand_point, output_point;
  endgroup

  covergroup cg_job_float;
    type_point: coverpoint opcode {bins gemm = {TAD_OP_GEMM}; bins conv = {TAD_OP_CONV};}
    operand_point: coverpoint a_format {
      bins e4m3 = {TAD_FMT_E4M3};
      bins e5m2 = {TAD_FMT_E5M2};
      bins bf16 = {TAD_FMT_BF16};
      bins fp16 = {TAD_FMT_FP16};
    }
    output_point: coverpoint out_format {
      bins bf16 = {TAD_FMT_BF16};
      bins fp16 = {TAD_FMT_FP16};
      bins e4m3 = {TAD_FMT_E4M3};
      bins e5m2 = {TAD_FMT_E5M2};
      bins fp32 = {TAD_FMT_FP32};
    }
    job_cross: cross type_point, operand_point, output_point;
  endgroup

  // Depthwise and element-wise jobs take INT8 operands only
  covergroup cg_job_lane;
    type_point: coverpoint opcode {bins dwconv = {TAD_OP_DWCONV}; bins eltwise = {TAD_OP_ELTWISE};}
    output_point: coverpoint out_format {
      bins int4 = {TAD_FMT_INT4};
      bins int8 = {TAD_FMT_INT8};
      bins int32 = {TAD_FMT_INT32};
    }
    job_cross: cross type_point, output_point;
  endgroup

  covergroup cg_job_copy;
    direction_point: coverpoint a_resident {
      bins dram_to_scratchpad = {1'b0};
      bins scratchpad_to_dram = {1'b1};
    }
  endgroup

  // Causes entering the error log, from job ends and safety events
  covergroup cg_error_cause;
    cause_point: coverpoint cause {
      bins opcode = {TAD_ERR_OPCODE};
      bins format = {TAD_ERR_FORMAT};
      bins align = {TAD_ERR_ALIGN};
      bins range = {TAD_ERR_RANGE};
      bins shape = {TAD_ERR_SHAPE};
      bins unsupported = {TAD_ERR_UNSUPPORTED};
      bins rd_slverr = {TAD_ERR_RD_SLVERR};
      bins rd_decerr = {TAD_ERR_RD_DECERR};
      bins wr_slverr = {TAD_ERR_WR_SLVERR};
      bins wr_decerr = {TAD_ERR_WR_DECERR};
      bins ecc_ue = {TAD_ERR_ECC_UE};
      bins residue = {TAD_ERR_RESIDUE};
      bins transport = {TAD_ERR_TRANSPORT};
      bins lockstep = {TAD_ERR_LOCKSTEP};
      bins abort = {TAD_ERR_ABORT};
      bins desc_rd = {TAD_ERR_DESC_RD};
      bins watchdog = {TAD_ERR_WATCHDOG};
    }
  endgroup

  // Software and safety aborts in every job state of tad_cmd
  covergroup cg_abort;
    source_point: coverpoint abort_by_safety {bins software = {1'b0}; bins safety = {1'b1};}
    state_point: coverpoint abort_state {
      bins idle = {3'd0};
      bins fetch_request = {3'd1};
      bins fetch_data = {3'd2};
      bins check = {3'd3};
      bins run = {3'd4};
      bins hold = {3'd5};
      bins abort = {3'd6};
      bins finish = {3'd7};
    }
    abort_cross: cross source_point, state_point;
  endgroup

  // Alarm sources outside the self-test, and the alarm bits they set
  covergroup cg_alarm;
    spm_ce_point: coverpoint tad_spm_ce {bins fired = {1'b1};}
    spm_ue_point: coverpoint tad_spm_ue {bins fired = {1'b1};}
    acc_ce_point: coverpoint tad_acc_ce {bins fired = {1'b1};}
    acc_ue_point: coverpoint tad_acc_ue {bins fired = {1'b1};}
    residue_point: coverpoint tad_res_alm_residue {bins fired = {1'b1};}
    transport_point: coverpoint tad_res_alm_transport {bins fired = {1'b1};}
    lock_cmd_point: coverpoint tad_safe_lock_cmd_mismatch {bins fired = {1'b1};}
    lock_dma_point: coverpoint tad_safe_lock_dma_mismatch {bins fired = {1'b1};}
    lock_agen_point: coverpoint tad_safe_lock_agen_mismatch {bins fired = {1'b1};}
    lock_wb_point: coverpoint tad_safe_lock_wb_mismatch {bins fired = {1'b1};}
    lock_issue_point: coverpoint tad_safe_lock_issue_mismatch {bins fired = {1'b1};}
    lock_bload_point: coverpoint tad_safe_lock_bload_mismatch {bins fired = {1'b1};}
    lock_pix_point: coverpoint tad_safe_lock_pix_mismatch {bins fired = {1'b1};}
    burst_point: coverpoint tad_safe_burst_mismatch {bins fired = {1'b1};}
    selftest_point: coverpoint tad_res_st_fail {bins fired = {1'b1};}
    watchdog_point: coverpoint tad_safe_alarm[TAD_ALM_WATCHDOG] {bins fired = {1'b1};}
    scrub_ue_point: coverpoint tad_safe_alarm[TAD_ALM_SCRUB_UE] {bins fired = {1'b1};}
  endgroup

  // Scratchpad grants while all four ports request
  covergroup cg_spm_contention;
    winner_point: coverpoint winner {
      bins dma = {4'b0001};
      bins a_port = {4'b0010};
      bins b_port = {4'b0100};
      bins write_back = {4'b1000};
      bins none = {4'b0000};
      bins several = {4'b0011, 4'b0101, 4'b0110, 4'b0111, 4'b1001, 4'b1010, 4'b1011, 4'b1100,
                      4'b1101, 4'b1110, 4'b1111};
    }
  endgroup

  // Response codes on data reads, descriptor reads and writes
  covergroup cg_axi_response;
    side_point: coverpoint read_side {bins write = {1'b0}; bins read = {1'b1};}
    response_point: coverpoint response {
      bins okay = {TAD_RESP_OKAY};
      bins slverr = {TAD_RESP_SLVERR};
      bins decerr = {TAD_RESP_DECERR};
    }
    response_cross: cross side_point, response_point;
  endgroup

  covergroup cg_desc_response;
    response_point: coverpoint m_axi_rresp {
      bins okay = {TAD_RESP_OKAY};
      bins slverr = {TAD_RESP_SLVERR};
      bins decerr = {TAD_RESP_DECERR};
    }
  endgroup

  cg_job_int job_int_group = new();
  cg_job_float job_float_group = new();
  cg_job_lane job_lane_group = new();
  cg_job_copy job_copy_group = new();
  cg_error_cause error_cause_group = new();
  cg_abort abort_group = new();
  cg_alarm alarm_group = new();
  cg_spm_contention spm_contention_group = new();
  cg_axi_response axi_response_group = new();
  cg_desc_response desc_response_group = new();

  logic safe_abort_q;
  logic integer_job;
  logic float_job;
  logic array_job;
  logic in_selftest;

  assign integer_job = a_format == TAD_FMT_INT4 || a_format == TAD_FMT_INT8;
  assign float_job = a_format >= TAD_FMT_E4M3 && a_format <= TAD_FMT_FP16;
  assign array_job = opcode == TAD_OP_GEMM || opcode == TAD_OP_CONV;
  assign in_selftest = tad_res_st_busy || tad_res_st_lock_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) safe_abort_q <= 1'b0;
    else safe_abort_q <= tad_safe_abort_req;
  end

  // Sampling
  always @(posedge clk) begin
    if (rst_n) begin
      if (tad_cmd_job_start) begin
        if (array_job && integer_job) job_int_group.sample();
        if (array_job && float_job) job_float_group.sample();
        if (opcode == TAD_OP_DWCONV || opcode == TAD_OP_ELTWISE) job_lane_group.sample();
        if (opcode == TAD_OP_COPY) job_copy_group.sample();
      end

      if (tad_cmd_job_done && tad_cmd_job_error) begin
        cause = tad_cmd_job_cause;
        error_cause_group.sample();
      end
      if (tad_safe_log_valid) begin
        cause = tad_safe_log_cause;
        error_cause_group.sample();
      end

      abort_state = tad_cmd_job_state;
      if (tad_csr_abort) begin
        abort_by_safety = 1'b0;
        abort_group.sample();
      end
      if (tad_safe_abort_req && !safe_abort_q) begin
        abort_by_safety = 1'b1;
        abort_group.sample();
      end

      if (!in_selftest) alarm_group.sample();

      if (tad_dma_spm_req && tad_opf_spma_req && tad_opf_spmb_req && tad_ppu_wb_req) begin
        winner = {tad_spm_wb_gnt, tad_spm_b_gnt, tad_spm_a_gnt, tad_spm_dma_gnt};
        spm_contention_group.sample();
      end

      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rid == TAD_ARID_DESC) begin
          desc_response_group.sample();
        end else begin
          read_side = 1'b1;
          response = m_axi_rresp;
          axi_response_group.sample();
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        read_side = 1'b0;
        response = m_axi_bresp;
        axi_response_group.sample();
      end
    end
  end

endmodule
