// AXI4-Lite register block. It holds the control, ring, interrupt, error
// log, injection and scrub registers, turns write-one bits into pulses for
// tad_cmd and tad_safe, and keeps the 64-bit counters. Reads go through a
// three-stage pipeline so that the counter mux is registered.
module tad_csr (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    tad_csr_enable,
    tad_csr_ring_base,
    tad_csr_ring_size,
    tad_csr_ring_tail,
    tad_csr_doorbell,
    tad_csr_abort,
    tad_csr_resume,
    tad_csr_skip,
    tad_csr_selftest,
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_idle,
    tad_cmd_halted,
    tad_cmd_aborting,
    tad_cmd_job_done,
    tad_cmd_job_irq,
    tad_cmd_job_error,
    tad_cmd_job_cause,
    tad_cmd_job_index,
    tad_cmd_job_tag,
    tad_cmd_job_addr,
    tad_cmd_job_detail,
    tad_spm_filled,
    tad_csr_inj_arm,
    tad_csr_inj_target,
    tad_csr_inj_double,
    tad_csr_inj_bit0,
    tad_csr_inj_bit1,
    tad_csr_inj_addr,
    tad_spm_inj_done,
    tad_acc_inj_done,
    tad_csr_inj_new,
    tad_csr_scrub_en,
    tad_csr_scrub_interval,
    tad_spm_scrub_row,
    tad_spm_scrub_read,
    tad_spm_scrub_sweep,
    tad_spm_scrub_ce_count,
    tad_spm_scrub_ue_count,
    tad_spm_scrub_ue_addr,
    tad_spm_scrub_full,
    tad_safe_alarm,
    tad_safe_fatal,
    tad_safe_drained,
    tad_csr_alarm_clear,
    tad_safe_log_valid,
    tad_safe_log_cause,
    tad_safe_log_addr,
    tad_safe_log_detail,
    tad_cmd_ev_busy,
    tad_opf_ev_issue,
    tad_opf_ev_active,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_dma_ev_rd_beat,
    tad_dma_ev_wr_beat,
    tad_safe_ev_ecc_ce,
    tad_safe_ev_ecc_ue,
    tad_safe_ev_residue,
    tad_safe_ev_transport,
    tad_safe_ev_lockstep,
    tad_res_st_busy,
    tad_res_st_done,
    tad_res_st_pass,
    tad_res_st_fired,
    tad_res_st_irq
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"


  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;
  // control to tad_cmd
  output wire tad_csr_enable;
  output wire [39:0] tad_csr_ring_base;
  output wire [15:0] tad_csr_ring_size;
  output wire [15:0] tad_csr_ring_tail;
  output wire tad_csr_doorbell;
  output wire tad_csr_abort;
  output wire tad_csr_resume;
  output wire tad_csr_skip;
  output wire tad_csr_selftest;
  // status and job results from tad_cmd
  input wire [15:0] tad_cmd_ring_head;
  input wire [15:0] tad_cmd_cur_index;
  input wire tad_cmd_busy;
  input wire tad_cmd_idle;
  input wire tad_cmd_halted;
  input wire tad_cmd_aborting;
  input wire tad_cmd_job_done;
  input wire tad_cmd_job_irq;
  input wire tad_cmd_job_error;
  input wire [4:0] tad_cmd_job_cause;
  input wire [15:0] tad_cmd_job_index;
  input wire [15:0] tad_cmd_job_tag;
  input wire [39:0] tad_cmd_job_addr;
  input wire [31:0] tad_cmd_job_detail;
  input wire tad_spm_filled;
  // ECC error injection
  output wire tad_csr_inj_arm;
  output wire tad_csr_inj_target;
  output wire tad_csr_inj_double;
  output wire [6:0] tad_csr_inj_bit0;
  output wire [6:0] tad_csr_inj_bit1;
  output wire [31:0] tad_csr_inj_addr;
  input wire tad_spm_inj_done;
  input wire tad_acc_inj_done;
  output wire tad_csr_inj_new;
  // background scrub
  output wire tad_csr_scrub_en;
  output wire [TAD_SCRUB_INTERVAL_BITS-1:0] tad_csr_scrub_interval;
  input wire [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  input wire tad_spm_scrub_read;
  input wire tad_spm_scrub_sweep;
  input wire [2:0] tad_spm_scrub_ce_count;
  input wire [2:0] tad_spm_scrub_ue_count;
  input wire [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;
  input wire tad_spm_scrub_full;
  // alarms from tad_safe
  input wire [TAD_ALM_BITS-1:0] tad_safe_alarm;
  input wire tad_safe_fatal;
  input wire tad_safe_drained;
  output wire [TAD_ALM_BITS-1:0] tad_csr_alarm_clear;
  input wire tad_safe_log_valid;
  input wire [4:0] tad_safe_log_cause;
  input wire [39:0] tad_safe_log_addr;
  input wire [31:0] tad_safe_log_detail;
  // counter events
  input wire tad_cmd_ev_busy;
  input wire tad_opf_ev_issue;
  input wire tad_opf_ev_active;
  input wire tad_opf_ev_stall_a;
  input wire tad_opf_ev_stall_b;
  input wire tad_opf_ev_stall_param;
  input wire tad_opf_ev_stall_spacing;
  input wire tad_opf_ev_stall_credit;
  input wire tad_dma_ev_rd_beat;
  input wire tad_dma_ev_wr_beat;
  input wire tad_safe_ev_ecc_ce;
  input wire tad_safe_ev_ecc_ue;
  input wire tad_safe_ev_residue;
  input wire tad_safe_ev_transport;
  input wire tad_safe_ev_lockstep;
  // self-test
  input wire tad_res_st_busy;
  input wire tad_res_st_done;
  input wire tad_res_st_pass;
  input wire [TAD_ST_BITS-1:0] tad_res_st_fired;
  input wire tad_res_st_irq;

  localparam [31:0] BUILD_VALUE = (1 << TAD_BUILD_SCRUB) | (TAD_L << 24) |
      ((TAD_SPM_BYTES >> 10) << 8) | TAD_CHANNELS;
  localparam [11:0] CNT_END = TAD_CSR_CNT_BASE + 8 * TAD_CNT_NUM;
  localparam CNT_INDEX_BITS = $clog2(TAD_CNT_NUM);
  localparam [TAD_ALM_BITS-1:0] ALARM_MASK = (1 << TAD_ALM_CE) | (1 << TAD_ALM_UE) |
      (1 << TAD_ALM_ECC_CE) | (1 << TAD_ALM_ECC_UE) | (1 << TAD_ALM_RESIDUE) |
      (1 << TAD_ALM_TRANSPORT) | (1 << TAD_ALM_LOCKSTEP) | (1 << TAD_ALM_SELFTEST) |
      (1 << TAD_ALM_WATCHDOG) | (1 << TAD_ALM_SCRUB_UE);

  // Byte strobes apply to RW fields only
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] data;
    input [3:0] strobe;
    reg [31:0] mask;
    begin
      mask  = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      merge = (old_value & ~mask) | (data & mask);
    end
  endfunction

  // AXI4-Lite write side
  reg tad_csr_aw_held;
  reg [11:0] tad_csr_aw_addr;
  reg tad_csr_w_held;
  reg [31:0] tad_csr_w_data;
  reg [3:0] tad_csr_w_strb;
  reg tad_csr_bvalid;

  // AXI4-Lite read side
  reg tad_csr_ar_held;
  reg tad_csr_rd_valid_s1;
  reg [11:0] tad_csr_rd_addr_s1;
  reg tad_csr_rd_valid_s2;
  reg [31:0] tad_csr_rd_word_s2;
  reg tad_csr_rd_cnt_s2;
  reg tad_csr_rd_high_s2;
  reg tad_csr_rvalid;
  reg [31:0] tad_csr_rdata;
  reg [31:0] tad_csr_cnt_shadow;

  // Registers
  reg tad_csr_enable_q;
  reg [31:7] tad_csr_ring_base_lo;
  reg [7:0] tad_csr_ring_base_hi;
  reg [15:0] tad_csr_ring_size_q;
  reg [15:0] tad_csr_ring_tail_q;
  reg [TAD_IRQ_BITS-1:0] tad_csr_irq_status;
  reg [TAD_IRQ_BITS-1:0] tad_csr_irq_enable;
  reg [15:0] tad_csr_last_index;
  reg [15:0] tad_csr_last_tag;
  reg [4:0] tad_csr_last_cause;
  reg tad_csr_err_valid;
  reg tad_csr_err_overflow;
  reg [4:0] tad_csr_err_cause;
  reg [15:0] tad_csr_err_index;
  reg [39:0] tad_csr_err_addr;
  reg [31:0] tad_csr_err_detail;
  reg tad_csr_inj_arm_q;
  reg tad_csr_inj_target_q;
  reg tad_csr_inj_double_q;
  reg [6:0] tad_csr_inj_bit0_q;
  reg [6:0] tad_csr_inj_bit1_q;
  reg [31:0] tad_csr_inj_addr_q;
  reg tad_csr_inj_new_q;
  reg tad_csr_scrub_en_q;
  reg [TAD_SCRUB_INTERVAL_BITS-1:0] tad_csr_scrub_interval_q;
  reg [31:0] tad_csr_scrub_sweeps;
  reg tad_csr_scrub_ue_valid;
  reg [TAD_SPM_WORD_AW-1:0] tad_csr_scrub_ue_word;

  // Pulses and edge detection
  reg tad_csr_doorbell_q;
  reg tad_csr_abort_q;
  reg tad_csr_resume_q;
  reg tad_csr_skip_q;
  reg tad_csr_selftest_q;
  reg tad_csr_cntclr_q;
  reg [TAD_ALM_BITS-1:0] tad_csr_alarm_clear_q;
  reg tad_csr_alarm_ce_prev;
  reg tad_csr_alarm_ue_prev;
  reg tad_csr_fatal_prev;

  wire tad_csr_aw_fire;
  wire tad_csr_w_fire;
  wire tad_csr_b_fire;
  wire tad_csr_ar_fire;
  wire tad_csr_r_fire;
  wire tad_csr_wr_fire;
  wire tad_csr_wr_ctrl;
  wire tad_csr_wr_irq_status;
  wire tad_csr_wr_err_info;
  wire tad_csr_wr_inj_ctrl;
  wire tad_csr_wr_scrub_ue;
  reg [31:0] tad_csr_wr_old;
  wire [31:0] tad_csr_wr_merged;
  wire [31:0] tad_csr_inj_ctrl_word;
  wire [31:0] tad_csr_status_word;
  wire [31:0] tad_csr_err_info_word;
  wire [31:0] tad_csr_scrub_ctrl_word;
  wire [29:0] tad_csr_scrub_ue_byte;
  wire [31:0] tad_csr_scrub_ue_status;
  wire tad_csr_scrub_report;
  wire tad_csr_scrub_ue_clear;
  wire [TAD_IRQ_BITS-1:0] tad_csr_irq_set;
  wire [TAD_IRQ_BITS-1:0] tad_csr_irq_clear;
  wire tad_csr_job_failed;
  wire tad_csr_log_clear;
  wire tad_csr_log_open;
  wire [TAD_CNT_NUM-1:0] tad_csr_cnt_event;
  wire [31:0] tad_csr_cnt_rd_lo;
  wire [31:0] tad_csr_cnt_rd_hi;
  wire tad_csr_rd_cnt_s1;
  wire [11:0] tad_csr_rd_cnt_offset_s1;
  reg [31:0] tad_csr_rd_word_s1;

  // Handshakes. Every ready is low while the synchronized reset is asserted.
  assign tad_csr_aw_fire = s_axil_awvalid && s_axil_awready;
  assign tad_csr_w_fire = s_axil_wvalid && s_axil_wready;
  assign tad_csr_b_fire = tad_csr_bvalid && s_axil_bready;
  assign tad_csr_ar_fire = s_axil_arvalid && s_axil_arready;
  assign tad_csr_r_fire = tad_csr_rvalid && s_axil_rready;

  assign s_axil_awready = rst_n && !tad_csr_aw_held;
  assign s_axil_wready = rst_n && !tad_csr_w_held;
  assign s_axil_bvalid = tad_csr_bvalid;
  assign s_axil_bresp = TAD_RESP_OKAY;
  assign s_axil_arready = rst_n && !tad_csr_ar_held;
  assign s_axil_rvalid = tad_csr_rvalid;
  assign s_axil_rdata = tad_csr_rdata;
  assign s_axil_rresp = TAD_RESP_OKAY;

  // Write address and data, held until the response is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_aw_held <= 1'b0;
      tad_csr_aw_addr <= 12'd0;
      tad_csr_w_held  <= 1'b0;
      tad_csr_w_data  <= 32'd0;
      tad_csr_w_strb  <= 4'd0;
      tad_csr_bvalid  <= 1'b0;
    end else begin
      if (tad_csr_aw_fire) begin
        tad_csr_aw_held <= 1'b1;
        tad_csr_aw_addr <= {s_axil_awaddr[11:2], 2'b00};
      end else if (tad_csr_b_fire) begin
        tad_csr_aw_held <= 1'b0;
      end
      if (tad_csr_w_fire) begin
        tad_csr_w_held <= 1'b1;
        tad_csr_w_data <= s_axil_wdata;
        tad_csr_w_strb <= s_axil_wstrb;
      end else if (tad_csr_b_fire) begin
        tad_csr_w_held <= 1'b0;
      end
      if (tad_csr_wr_fire) begin
        tad_csr_bvalid <= 1'b1;
      end else if (tad_csr_b_fire) begin
        tad_csr_bvalid <= 1'b0;
      end
    end
  end

  // Write decode
  assign tad_csr_wr_fire = tad_csr_aw_held && tad_csr_w_held && !tad_csr_bvalid;
  assign tad_csr_wr_ctrl = tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_CTRL);
  assign tad_csr_wr_irq_status = tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_IRQ_STATUS);
  assign tad_csr_wr_err_info = tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_ERR_INFO);
  assign tad_csr_wr_inj_ctrl = tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_INJ_CTRL);
  assign tad_csr_wr_scrub_ue = tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_SCRUB_UE);

  // Old value of the addressed RW register, for the strobe merge
  always @(*) begin
    case (tad_csr_aw_addr)
      TAD_CSR_CTRL: tad_csr_wr_old = {31'd0, tad_csr_enable_q};
      TAD_CSR_RING_BASE_LO: tad_csr_wr_old = {tad_csr_ring_base_lo, 7'd0};
      TAD_CSR_RING_BASE_HI: tad_csr_wr_old = {24'd0, tad_csr_ring_base_hi};
      TAD_CSR_RING_SIZE: tad_csr_wr_old = {16'd0, tad_csr_ring_size_q};
      TAD_CSR_RING_TAIL: tad_csr_wr_old = {16'd0, tad_csr_ring_tail_q};
      TAD_CSR_IRQ_ENABLE: tad_csr_wr_old = {{(32 - TAD_IRQ_BITS) {1'b0}}, tad_csr_irq_enable};
      TAD_CSR_INJ_CTRL: tad_csr_wr_old = tad_csr_inj_ctrl_word;
      TAD_CSR_INJ_ADDR: tad_csr_wr_old = tad_csr_inj_addr_q;
      TAD_CSR_SCRUB_CTRL: tad_csr_wr_old = tad_csr_scrub_ctrl_word;
      default: tad_csr_wr_old = 32'd0;
    endcase
  end

  assign tad_csr_wr_merged = merge(tad_csr_wr_old, tad_csr_w_data, tad_csr_w_strb);

  // Control and ring registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_enable_q <= 1'b0;
      tad_csr_ring_base_lo <= 25'd0;
      tad_csr_ring_base_hi <= 8'd0;
      tad_csr_ring_size_q <= 16'd0;
      tad_csr_ring_tail_q <= 16'd0;
      tad_csr_irq_enable <= {TAD_IRQ_BITS{1'b0}};
      tad_csr_inj_addr_q <= 32'd0;
      tad_csr_scrub_en_q <= 1'b0;
      tad_csr_scrub_interval_q <= {TAD_SCRUB_INTERVAL_BITS{1'b0}};
    end else if (tad_csr_wr_fire) begin
      case (tad_csr_aw_addr)
        TAD_CSR_CTRL: tad_csr_enable_q <= tad_csr_wr_merged[TAD_CTRL_ENABLE];
        TAD_CSR_RING_BASE_LO: tad_csr_ring_base_lo <= tad_csr_wr_merged[31:7];
        TAD_CSR_RING_BASE_HI: tad_csr_ring_base_hi <= tad_csr_wr_merged[7:0];
        TAD_CSR_RING_SIZE: tad_csr_ring_size_q <= tad_csr_wr_merged[15:0];
        TAD_CSR_RING_TAIL: begin
          if (tad_csr_wr_merged[15:0] < tad_csr_ring_size_q) begin
            tad_csr_ring_tail_q <= tad_csr_wr_merged[15:0];
          end
        end
        TAD_CSR_IRQ_ENABLE: tad_csr_irq_enable <= tad_csr_wr_merged[TAD_IRQ_BITS-1:0];
        TAD_CSR_INJ_ADDR: tad_csr_inj_addr_q <= tad_csr_wr_merged;
        TAD_CSR_SCRUB_CTRL: begin
          tad_csr_scrub_en_q <= tad_csr_wr_merged[TAD_SCRUB_ENABLE];
          tad_csr_scrub_interval_q <=
              tad_csr_wr_merged[TAD_SCRUB_INTERVAL_LSB+:TAD_SCRUB_INTERVAL_BITS];
        end
        default: begin
        end
      endcase
    end
  end

  // Write-one pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_doorbell_q <= 1'b0;
      tad_csr_abort_q <= 1'b0;
      tad_csr_resume_q <= 1'b0;
      tad_csr_skip_q <= 1'b0;
      tad_csr_selftest_q <= 1'b0;
      tad_csr_cntclr_q <= 1'b0;
      tad_csr_alarm_clear_q <= {TAD_ALM_BITS{1'b0}};
    end else begin
      tad_csr_doorbell_q <= tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_RING_TAIL) &&
          (tad_csr_wr_merged[15:0] < tad_csr_ring_size_q);
      tad_csr_abort_q <= tad_csr_wr_ctrl && tad_csr_w_data[TAD_CTRL_ABORT];
      tad_csr_resume_q <= tad_csr_wr_ctrl && tad_csr_w_data[TAD_CTRL_RESUME];
      tad_csr_skip_q <= tad_csr_wr_ctrl && tad_csr_w_data[TAD_CTRL_SKIP];
      tad_csr_selftest_q <= tad_csr_wr_ctrl && tad_csr_w_data[TAD_CTRL_SELFTEST];
      tad_csr_cntclr_q <= tad_csr_wr_ctrl && tad_csr_w_data[TAD_CTRL_CNTCLR];
      if (tad_csr_wr_fire && (tad_csr_aw_addr == TAD_CSR_ALARM)) begin
        tad_csr_alarm_clear_q <= tad_csr_w_data[TAD_ALM_BITS-1:0] & ALARM_MASK;
      end else begin
        tad_csr_alarm_clear_q <= {TAD_ALM_BITS{1'b0}};
      end
    end
  end

  // Error injection. A software write wins over the done of the target.
  // The done of an injection taken in the cycle of the write comes with
  // tad_csr_inj_new and is dropped, so it cannot clear the ARM just written.
  // The targets release their own block in that cycle too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_inj_new_q <= 1'b0;
    end else begin
      tad_csr_inj_new_q <= tad_csr_wr_inj_ctrl;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_inj_arm_q <= 1'b0;
      tad_csr_inj_target_q <= 1'b0;
      tad_csr_inj_double_q <= 1'b0;
      tad_csr_inj_bit0_q <= 7'd0;
      tad_csr_inj_bit1_q <= 7'd0;
    end else if (tad_csr_wr_inj_ctrl) begin
      tad_csr_inj_arm_q <= tad_csr_wr_merged[TAD_INJ_ARM];
      tad_csr_inj_target_q <= tad_csr_wr_merged[TAD_INJ_TARGET];
      tad_csr_inj_double_q <= tad_csr_wr_merged[TAD_INJ_DOUBLE];
      tad_csr_inj_bit0_q <= tad_csr_wr_merged[TAD_INJ_BIT0_LSB+:7];
      tad_csr_inj_bit1_q <= tad_csr_wr_merged[TAD_INJ_BIT1_LSB+:7];
    end else if ((tad_spm_inj_done || tad_acc_inj_done) && !tad_csr_inj_new_q) begin
      tad_csr_inj_arm_q <= 1'b0;
    end
  end

  // Interrupt status, a hardware set wins over a clear in the same cycle
  assign tad_csr_job_failed = tad_cmd_job_done && tad_cmd_job_error;
  assign tad_csr_irq_clear = tad_csr_wr_irq_status ? tad_csr_w_data[TAD_IRQ_BITS-1:0] :
      {TAD_IRQ_BITS{1'b0}};

  assign tad_csr_irq_set[TAD_IRQ_DONE] = tad_cmd_job_done && tad_cmd_job_irq && !tad_cmd_job_error;
  assign tad_csr_irq_set[TAD_IRQ_ERROR] = tad_csr_job_failed;
  assign tad_csr_irq_set[TAD_IRQ_ALARM_CE] = tad_safe_alarm[TAD_ALM_CE] && !tad_csr_alarm_ce_prev;
  assign tad_csr_irq_set[TAD_IRQ_ALARM_UE] = tad_safe_alarm[TAD_ALM_UE] && !tad_csr_alarm_ue_prev;
  assign tad_csr_irq_set[TAD_IRQ_FATAL] = tad_safe_fatal && !tad_csr_fatal_prev;
  assign tad_csr_irq_set[TAD_IRQ_STDONE] = tad_res_st_irq;
  assign tad_csr_irq_set[TAD_IRQ_SCRUB_UE] = tad_csr_scrub_report;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_irq_status <= {TAD_IRQ_BITS{1'b0}};
      tad_csr_alarm_ce_prev <= 1'b0;
      tad_csr_alarm_ue_prev <= 1'b0;
      tad_csr_fatal_prev <= 1'b0;
    end else begin
      tad_csr_irq_status <= (tad_csr_irq_status & ~tad_csr_irq_clear) | tad_csr_irq_set;
      tad_csr_alarm_ce_prev <= tad_safe_alarm[TAD_ALM_CE];
      tad_csr_alarm_ue_prev <= tad_safe_alarm[TAD_ALM_UE];
      tad_csr_fatal_prev <= tad_safe_fatal;
    end
  end

  assign irq = |(tad_csr_irq_status & tad_csr_irq_enable);

  // Last job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_last_index <= 16'd0;
      tad_csr_last_tag   <= 16'd0;
      tad_csr_last_cause <= TAD_ERR_NONE;
    end else if (tad_cmd_job_done) begin
      tad_csr_last_index <= tad_cmd_job_index;
      tad_csr_last_tag   <= tad_cmd_job_tag;
      tad_csr_last_cause <= tad_cmd_job_error ? tad_cmd_job_cause : TAD_ERR_NONE;
    end
  end

  // First-error log. A clear in the same cycle as a new error empties the
  // log first, so the new error becomes the first one and VALID stays set.
  // A safety entry goes ahead of a job error of the same cycle, and that
  // job error then sets OVERFLOW even when it reports the same event.
  assign tad_csr_log_clear = tad_csr_wr_err_info && tad_csr_w_data[TAD_ERRI_VALID];
  assign tad_csr_log_open  = !tad_csr_err_valid || tad_csr_log_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_err_valid <= 1'b0;
      tad_csr_err_overflow <= 1'b0;
      tad_csr_err_cause <= TAD_ERR_NONE;
      tad_csr_err_index <= 16'd0;
      tad_csr_err_addr <= 40'd0;
      tad_csr_err_detail <= 32'd0;
    end else if (tad_csr_log_open) begin
      if (tad_safe_log_valid) begin
        tad_csr_err_valid <= 1'b1;
        tad_csr_err_overflow <= tad_csr_job_failed;
        tad_csr_err_cause <= tad_safe_log_cause;
        tad_csr_err_index <= tad_cmd_cur_index;
        tad_csr_err_addr <= tad_safe_log_addr;
        tad_csr_err_detail <= tad_safe_log_detail;
      end else if (tad_csr_job_failed) begin
        tad_csr_err_valid <= 1'b1;
        tad_csr_err_overflow <= 1'b0;
        tad_csr_err_cause <= tad_cmd_job_cause;
        tad_csr_err_index <= tad_cmd_job_index;
        tad_csr_err_addr <= tad_cmd_job_addr;
        tad_csr_err_detail <= tad_cmd_job_detail;
      end else begin
        tad_csr_err_valid <= 1'b0;
        tad_csr_err_overflow <= 1'b0;
      end
    end else if (tad_safe_log_valid || tad_csr_job_failed) begin
      tad_csr_err_overflow <= 1'b1;
    end
  end

  // Scrub sweeps and report log. As in the error log, a clear of VALID in
  // the cycle of a report empties the log first, so the report is kept.
  assign tad_csr_scrub_report   = |tad_spm_scrub_ue_count;
  assign tad_csr_scrub_ue_clear = tad_csr_wr_scrub_ue && tad_csr_w_data[TAD_SCRUB_UE_VALID];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_scrub_sweeps <= 32'd0;
    end else if (tad_spm_scrub_sweep) begin
      tad_csr_scrub_sweeps <= tad_csr_scrub_sweeps + 32'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_scrub_ue_valid <= 1'b0;
      tad_csr_scrub_ue_word  <= {TAD_SPM_WORD_AW{1'b0}};
    end else if (tad_csr_scrub_report && (!tad_csr_scrub_ue_valid || tad_csr_scrub_ue_clear)) begin
      tad_csr_scrub_ue_valid <= 1'b1;
      tad_csr_scrub_ue_word  <= tad_spm_scrub_ue_addr;
    end else if (tad_csr_scrub_ue_clear) begin
      tad_csr_scrub_ue_valid <= 1'b0;
    end
  end

  // Counters
  // The rows of the self-test are not work of a job, so they count nowhere
  wire tad_csr_job_rows = !tad_res_st_busy;

  assign tad_csr_cnt_event[TAD_CNT_BUSY] = tad_cmd_ev_busy;
  assign tad_csr_cnt_event[TAD_CNT_ROWS] = tad_opf_ev_issue && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_MAC_ACTIVE] = tad_opf_ev_active && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_STALL_A] = tad_opf_ev_stall_a && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_STALL_B] = tad_opf_ev_stall_b && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_STALL_PARAM] = tad_opf_ev_stall_param && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_STALL_SPACING] = tad_opf_ev_stall_spacing && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_STALL_CREDIT] = tad_opf_ev_stall_credit && tad_csr_job_rows;
  assign tad_csr_cnt_event[TAD_CNT_DMA_RD_BYTES] = tad_dma_ev_rd_beat;
  assign tad_csr_cnt_event[TAD_CNT_DMA_WR_BYTES] = tad_dma_ev_wr_beat;
  assign tad_csr_cnt_event[TAD_CNT_JOBS] = tad_cmd_job_done;
  assign tad_csr_cnt_event[TAD_CNT_ECC_CE] = tad_safe_ev_ecc_ce;
  assign tad_csr_cnt_event[TAD_CNT_ECC_UE] = tad_safe_ev_ecc_ue;
  assign tad_csr_cnt_event[TAD_CNT_RESIDUE] = tad_safe_ev_residue;
  assign tad_csr_cnt_event[TAD_CNT_TRANSPORT] = tad_safe_ev_transport;
  assign tad_csr_cnt_event[TAD_CNT_LOCKSTEP] = tad_safe_ev_lockstep;
  assign tad_csr_cnt_event[TAD_CNT_SCRUB_READS] = tad_spm_scrub_read;
  assign tad_csr_cnt_event[TAD_CNT_SCRUB_CE] = |tad_spm_scrub_ce_count;
  assign tad_csr_cnt_event[TAD_CNT_SCRUB_UE] = tad_csr_scrub_report;

  tad_csr_cnt u_cnt (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tad_csr_cnt_event         (tad_csr_cnt_event),
      .tad_csr_cnt_scrub_ce_count(tad_spm_scrub_ce_count),
      .tad_csr_cnt_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_csr_cnt_clear         (tad_csr_cntclr_q),
      .tad_csr_cnt_rd_en         (tad_csr_rd_valid_s1),
      .tad_csr_cnt_rd_index      (tad_csr_rd_cnt_offset_s1[CNT_INDEX_BITS+2:3]),
      .tad_csr_cnt_rd_lo         (tad_csr_cnt_rd_lo),
      .tad_csr_cnt_rd_hi         (tad_csr_cnt_rd_hi)
  );

  // Register read mux
  assign tad_csr_status_word = {
    23'd0,
    tad_safe_drained,
    tad_cmd_aborting,
    tad_res_st_pass && tad_res_st_done,
    tad_res_st_done,
    tad_spm_filled,
    tad_safe_fatal,
    tad_cmd_halted,
    tad_cmd_busy,
    tad_cmd_idle
  };
  assign tad_csr_err_info_word = {
    tad_csr_err_index, 6'd0, tad_csr_err_overflow, tad_csr_err_valid, 3'd0, tad_csr_err_cause
  };
  assign tad_csr_inj_ctrl_word = {
    9'd0,
    tad_csr_inj_bit1_q,
    1'b0,
    tad_csr_inj_bit0_q,
    5'd0,
    tad_csr_inj_double_q,
    tad_csr_inj_target_q,
    tad_csr_inj_arm_q
  };
  assign tad_csr_scrub_ctrl_word = {tad_csr_scrub_interval_q, 15'd0, tad_csr_scrub_en_q};
  assign tad_csr_scrub_ue_byte = {{(27 - TAD_SPM_WORD_AW) {1'b0}}, tad_csr_scrub_ue_word, 3'b000};
  assign tad_csr_scrub_ue_status = {
    tad_csr_scrub_ue_valid, tad_spm_scrub_full, tad_csr_scrub_ue_byte
  };

  always @(*) begin
    case (tad_csr_rd_addr_s1)
      TAD_CSR_ID: tad_csr_rd_word_s1 = TAD_ID_VALUE;
      TAD_CSR_BUILD: tad_csr_rd_word_s1 = BUILD_VALUE;
      TAD_CSR_CTRL: tad_csr_rd_word_s1 = {31'd0, tad_csr_enable_q};
      TAD_CSR_STATUS: tad_csr_rd_word_s1 = tad_csr_status_word;
      TAD_CSR_RING_BASE_LO: tad_csr_rd_word_s1 = {tad_csr_ring_base_lo, 7'd0};
      TAD_CSR_RING_BASE_HI: tad_csr_rd_word_s1 = {24'd0, tad_csr_ring_base_hi};
      TAD_CSR_RING_SIZE: tad_csr_rd_word_s1 = {16'd0, tad_csr_ring_size_q};
      TAD_CSR_RING_HEAD: tad_csr_rd_word_s1 = {16'd0, tad_cmd_ring_head};
      TAD_CSR_RING_TAIL: tad_csr_rd_word_s1 = {16'd0, tad_csr_ring_tail_q};
      TAD_CSR_IRQ_STATUS: tad_csr_rd_word_s1 = {{(32 - TAD_IRQ_BITS) {1'b0}}, tad_csr_irq_status};
      TAD_CSR_IRQ_ENABLE: tad_csr_rd_word_s1 = {{(32 - TAD_IRQ_BITS) {1'b0}}, tad_csr_irq_enable};
      TAD_CSR_LAST_JOB: tad_csr_rd_word_s1 = {tad_csr_last_tag, tad_csr_last_index};
      TAD_CSR_ERR_INFO: tad_csr_rd_word_s1 = tad_csr_err_info_word;
      TAD_CSR_ERR_ADDR_LO: tad_csr_rd_word_s1 = tad_csr_err_addr[31:0];
      TAD_CSR_ERR_ADDR_HI: tad_csr_rd_word_s1 = {24'd0, tad_csr_err_addr[39:32]};
      TAD_CSR_ERR_DETAIL: tad_csr_rd_word_s1 = tad_csr_err_detail;
      TAD_CSR_ALARM:
      tad_csr_rd_word_s1 = {{(32 - TAD_ALM_BITS) {1'b0}}, tad_safe_alarm & ALARM_MASK};
      TAD_CSR_LAST_CAUSE: tad_csr_rd_word_s1 = {27'd0, tad_csr_last_cause};
      TAD_CSR_SELFTEST_FIRED:
      tad_csr_rd_word_s1 = {{(32 - TAD_ST_BITS) {1'b0}}, tad_res_st_fired & TAD_ST_REACHED};
      TAD_CSR_INJ_CTRL: tad_csr_rd_word_s1 = tad_csr_inj_ctrl_word;
      TAD_CSR_INJ_ADDR: tad_csr_rd_word_s1 = tad_csr_inj_addr_q;
      TAD_CSR_SCRUB_CTRL: tad_csr_rd_word_s1 = tad_csr_scrub_ctrl_word;
      TAD_CSR_SCRUB_ROW: tad_csr_rd_word_s1 = {{(32 - TAD_SPM_ROW_AW) {1'b0}}, tad_spm_scrub_row};
      TAD_CSR_SCRUB_SWEEPS: tad_csr_rd_word_s1 = tad_csr_scrub_sweeps;
      TAD_CSR_SCRUB_UE: tad_csr_rd_word_s1 = tad_csr_scrub_ue_status;
      default: tad_csr_rd_word_s1 = 32'd0;
    endcase
  end

  assign tad_csr_rd_cnt_s1 = (tad_csr_rd_addr_s1 >= TAD_CSR_CNT_BASE) &&
      (tad_csr_rd_addr_s1 < CNT_END);
  assign tad_csr_rd_cnt_offset_s1 = tad_csr_rd_addr_s1 - TAD_CSR_CNT_BASE;

  // Read pipeline: address, selected word, read data. Reading a low
  // counter word loads the high word of the same sample into the shadow.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_csr_ar_held <= 1'b0;
      tad_csr_rd_valid_s1 <= 1'b0;
      tad_csr_rd_addr_s1 <= 12'd0;
      tad_csr_rd_valid_s2 <= 1'b0;
      tad_csr_rd_word_s2 <= 32'd0;
      tad_csr_rd_cnt_s2 <= 1'b0;
      tad_csr_rd_high_s2 <= 1'b0;
      tad_csr_rvalid <= 1'b0;
      tad_csr_rdata <= 32'd0;
      tad_csr_cnt_shadow <= 32'd0;
    end else begin
      if (tad_csr_ar_fire) begin
        tad_csr_ar_held <= 1'b1;
        tad_csr_rd_addr_s1 <= {s_axil_araddr[11:2], 2'b00};
      end else if (tad_csr_r_fire) begin
        tad_csr_ar_held <= 1'b0;
      end
      tad_csr_rd_valid_s1 <= tad_csr_ar_fire;

      tad_csr_rd_valid_s2 <= tad_csr_rd_valid_s1;
      if (tad_csr_rd_valid_s1) begin
        tad_csr_rd_word_s2 <= tad_csr_rd_word_s1;
        tad_csr_rd_cnt_s2  <= tad_csr_rd_cnt_s1;
        tad_csr_rd_high_s2 <= tad_csr_rd_addr_s1[2];
      end

      if (tad_csr_rd_valid_s2) begin
        tad_csr_rvalid <= 1'b1;
        if (!tad_csr_rd_cnt_s2) begin
          tad_csr_rdata <= tad_csr_rd_word_s2;
        end else if (tad_csr_rd_high_s2) begin
          tad_csr_rdata <= tad_csr_cnt_shadow;
        end else begin
          tad_csr_rdata <= tad_csr_cnt_rd_lo;
          tad_csr_cnt_shadow <= tad_csr_cnt_rd_hi;
        end
      end else if (tad_csr_r_fire) begin
        tad_csr_rvalid <= 1'b0;
      end
    end
  end

  // Outputs
  assign tad_csr_enable = tad_csr_enable_q;
  assign tad_csr_ring_base = {tad_csr_ring_base_hi, tad_csr_ring_base_lo, 7'd0};
  assign tad_csr_ring_size = tad_csr_ring_size_q;
  assign tad_csr_ring_tail = tad_csr_ring_tail_q;
  assign tad_csr_doorbell = tad_csr_doorbell_q;
  assign tad_csr_abort = tad_csr_abort_q;
  assign tad_csr_resume = tad_csr_resume_q;
  assign tad_csr_skip = tad_csr_skip_q;
  assign tad_csr_selftest = tad_csr_selftest_q;
  assign tad_csr_inj_arm = tad_csr_inj_arm_q;
  assign tad_csr_inj_target = tad_csr_inj_target_q;
  assign tad_csr_inj_double = tad_csr_inj_double_q;
  assign tad_csr_inj_bit0 = tad_csr_inj_bit0_q;
  assign tad_csr_inj_bit1 = tad_csr_inj_bit1_q;
  assign tad_csr_inj_addr = tad_csr_inj_addr_q;
  assign tad_csr_inj_new = tad_csr_inj_new_q;
  assign tad_csr_scrub_en = tad_csr_scrub_en_q;
  assign tad_csr_scrub_interval = tad_csr_scrub_interval_q;
  assign tad_csr_alarm_clear = tad_csr_alarm_clear_q;

  // Protection and byte-offset bits are not used
  wire [9:0] tad_csr_unused = {
    s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]
  };
  wire [11:0] tad_csr_unused_offset = tad_csr_rd_cnt_offset_s1;

endmodule
