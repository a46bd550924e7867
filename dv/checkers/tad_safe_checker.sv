// Invariants of tad_safe: the burst tracker and the scrub report
module tad_safe_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tad_safe_fatal,
    input logic        tad_safe_burst_w_held,
    input logic        tad_safe_burst_len_empty,
    input logic [ 9:0] tad_safe_burst_wbeats,
    input logic [ 3:0] tad_safe_burst_b_owed,
    input logic [ 4:0] tad_safe_burst_r_owed,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_wlast,
    input logic [ 7:0] m_axi_awlen,
    input logic [15:0] m_axi_wstrb,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_rlast,
    input logic        tad_safe_drained,
    input logic        tad_spm_scrub_ue,
    input logic        tad_spm_ce,
    input logic        tad_spm_ue,
    input logic        tad_acc_ce,
    input logic        tad_acc_ue,
    input logic        tad_res_alm_residue,
    input logic        tad_res_alm_transport,
    input logic [ 6:0] tad_safe_lock_mismatch,
    input logic        tad_safe_burst_mismatch,
    input logic        tad_cmd_flag_err,
    input logic        tad_cmd_hold_err,
    input logic        tad_safe_wdog_expire,
    input logic        tad_safe_abort_req,
    input logic        tad_safe_log_valid,
    input logic [ 4:0] tad_safe_ev,
    input logic        tad_safe_alarm_scrub_ue,
    input logic        alarm_ue
);

  // Bus counts of our own: W beats, responses and read bursts owed
  int w_owed;
  int b_owed;
  int r_owed;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_owed <= 0;
      b_owed <= 0;
      r_owed <= 0;
    end else begin
      w_owed <= w_owed + (aw_fire ? int'(m_axi_awlen) + 1 : 0) - int'(w_fire);
      b_owed <= b_owed + int'(aw_fire) - int'(m_axi_bvalid && m_axi_bready);
      r_owed <= r_owed + int'(m_axi_arvalid && m_axi_arready)
                - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Fatal state
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_fatal |=> tad_safe_fatal);

  a_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_fatal && m_axi_awvalid |-> $past(
      m_axi_awvalid && !m_axi_awready
  ));
  a_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_fatal && m_axi_arvalid |-> $past(
      m_axi_arvalid && !m_axi_arready
  ));

  a_fatal_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_fatal |-> m_axi_bready && m_axi_rready);

  a_fatal_aw_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  a_fatal_ar_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);

  // Owed beats go out, and a beat that is not a stalled one carries no strobe
  a_fatal_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_fatal && w_owed > 0 |-> m_axi_wvalid);
  a_fatal_w_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && m_axi_wvalid |-> w_owed > 0 || $past(m_axi_wvalid && !m_axi_wready));
  a_fatal_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && m_axi_wvalid && !$past(m_axi_wvalid && !m_axi_wready) |->
                   m_axi_wstrb == '0);

  a_zero_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && !tad_safe_burst_w_held && m_axi_wvalid |-> m_axi_wstrb == '0);

  // Every accepted burst missing beats is sent on. The one-cycle grace covers
  // a head burst whose beats all ran ahead of its AW, which is popped in the
  // next cycle with no beat offered.
  a_fatal_w_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_fatal && !tad_safe_burst_len_empty |->
                   ##[0:1] (m_axi_wvalid || tad_safe_burst_len_empty));

  // A write beat always belongs to an accepted burst or to the AW on the bus
  a_w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid |-> !tad_safe_burst_len_empty
                   || (m_axi_awvalid && tad_safe_burst_wbeats <= {2'b00, m_axi_awlen}));

  // Drained means nothing in flight, and only in the fatal state
  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_drained |-> tad_safe_fatal && tad_safe_burst_len_empty
                   && tad_safe_burst_wbeats == '0 && tad_safe_burst_b_owed == '0
                   && tad_safe_burst_r_owed == '0 && !m_axi_wvalid);

  // Drained follows an empty bus, with two cycles for an address that was stalled
  a_drained_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_safe_drained |-> w_owed == 0 && b_owed == 0 && r_owed == 0 &&
                   !m_axi_awvalid && !m_axi_arvalid);
  a_drained_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(tad_safe_fatal && w_owed == 0 && b_owed == 0 && r_owed == 0 &&
                         !m_axi_awvalid && !m_axi_arvalid) &&
                   !$past(m_axi_awvalid && !m_axi_awready, 2) &&
                   !$past(m_axi_arvalid && !m_axi_arready, 2) |-> tad_safe_drained);

  // Drained stays once reached, because no new address goes out
  a_drained_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) tad_safe_drained |=> tad_safe_drained);

  // Scrub report
  // Alone means with no other abort source in the cycle, whether or not the
  // self-test masks that source.
  wire other_abort = tad_spm_ue || tad_acc_ue || tad_res_alm_residue || tad_res_alm_transport ||
      (|tad_safe_lock_mismatch) || tad_safe_burst_mismatch || tad_cmd_flag_err ||
      tad_cmd_hold_err;
  wire scrub_alone = tad_spm_scrub_ue && !other_abort;

  a_scrub_ue_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_alone |=> !tad_safe_abort_req);
  a_scrub_ue_no_log :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_alone && !tad_safe_wdog_expire |=> !tad_safe_log_valid);
  a_scrub_ue_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_alone && !tad_spm_ce && !tad_acc_ce |=> tad_safe_ev == '0);
  a_scrub_ue_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tad_spm_scrub_ue |=> tad_safe_alarm_scrub_ue && alarm_ue);

endmodule
