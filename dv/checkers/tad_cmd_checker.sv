// Assertions on tad_cmd, bound from outside the RTL
module tad_cmd_checker (
    input logic clk,
    input logic rst_n,
    input logic tad_csr_enable,
    input logic tad_csr_skip,
    input logic [15:0] tad_cmd_ring_head,
    input logic tad_cmd_halted,
    input logic tad_cmd_aborting,
    input logic tad_cmd_flush,
    input logic tad_cmd_dma_abort,
    input logic tad_cmd_job_done,
    input logic tad_cmd_job_error,
    input logic [4:0] tad_cmd_job_cause,
    input logic [15:0] tad_cmd_job_index,
    input logic [15:0] tad_cmd_job_tag,
    input logic tad_dma_df_beat_valid,
    input logic [1:0] tad_dma_df_resp,
    input logic [1:0] tad_dma_rd_resp,
    input logic [1:0] tad_dma_wr_resp,
    input logic tad_cmd_df_valid,
    input logic tad_dma_df_ready,
    input logic tad_cmd_job_start,
    input logic tad_cmd_chk_ares,
    input logic tad_cmd_chk_bres,
    input logic tad_cmd_chk_cres,
    input logic tad_cmd_chk_b_once,
    input logic [1:0] tad_cmd_cfg_mode,
    input logic [1:0] tad_cmd_sem_a_free,
    input logic [1:0] tad_cmd_sem_a_full,
    input logic [1:0] tad_cmd_sem_b_free,
    input logic [1:0] tad_cmd_sem_b_full,
    input logic [1:0] tad_cmd_sem_c_free,
    input logic [1:0] tad_cmd_sem_c_full,
    input logic tad_cmd_load_a_take,
    input logic tad_cmd_load_b_take,
    input logic tad_cmd_seq_a_take,
    input logic tad_cmd_seq_b_take,
    input logic tad_cmd_seq_c_take,
    input logic tad_cmd_store_c_take,
    input logic tad_opf_a_release,
    input logic tad_opf_b_release,
    input logic tad_ppu_c_done,
    input logic tad_cmd_tile_valid,
    input logic tad_opf_tile_ready,
    input logic tad_cmd_tile_last_run,
    input logic tad_cmd_tile_c_done,
    input logic [19:0] tad_cmd_tile_a_base,
    input logic [19:0] tad_cmd_tile_b_base,
    input logic [19:0] tad_cmd_tile_c_base,
    input logic tad_cmd_rd_valid,
    input logic tad_dma_rd_ready,
    input logic tad_dma_rd_done,
    input logic [39:0] tad_cmd_rd_dram,
    input logic [19:0] tad_cmd_rd_spm,
    input logic tad_cmd_wr_valid,
    input logic tad_dma_wr_ready,
    input logic [39:0] tad_cmd_wr_dram,
    input logic [19:0] tad_cmd_wr_spm,
    input logic tad_cmd_idle,
    input logic [2:0] tad_cmd_job_state,
    input logic tad_cmd_busy,
    input logic tad_cmd_abort_pending,
    input logic tad_cmd_flag_err,
    input logic tad_cmd_hold_err,
    input logic tad_safe_abort_req
);

  // Slots COMPUTE holds: taken minus handed back, per job
  int  a_hold;
  int  b_hold;
  int  c_hold;
  int  jobs_open;
  bit  enable_q;
  bit  df_valid_q;

  wire tile_fire = tad_cmd_tile_valid && tad_opf_tile_ready;

  // A job opens with its descriptor request, which the fatal state can withdraw
  wire fetch_start = tad_cmd_df_valid && !df_valid_q;

  // An element-wise tile's last command frees its A and B bands with one release
  wire job_ew = (tad_cmd_cfg_mode == 2'd2);
  wire a_freed = tad_opf_a_release && !(job_ew && tad_cmd_chk_ares);
  wire b_freed = job_ew ? (tad_opf_a_release && !tad_cmd_chk_bres) : tad_opf_b_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_hold <= 0;
      b_hold <= 0;
      c_hold <= 0;
      jobs_open <= 0;
      enable_q <= 1'b0;
      df_valid_q <= 1'b0;
    end else begin
      enable_q   <= tad_csr_enable;
      df_valid_q <= tad_cmd_df_valid;
      if (tad_cmd_job_start) begin
        a_hold <= 0;
        b_hold <= 0;
        c_hold <= 0;
      end else begin
        a_hold <= a_hold + int'(tad_cmd_seq_a_take) - int'(a_freed);
        b_hold <= b_hold + int'(tad_cmd_seq_b_take) - int'(b_freed);
        c_hold <= c_hold + int'(tad_cmd_seq_c_take) - int'(tad_ppu_c_done && !tad_cmd_chk_cres);
      end
      jobs_open <= jobs_open + int'(fetch_start) - int'(tad_cmd_job_done);
    end
  end

  // Semaphore counts stay within the two slots
  sem_a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_sem_a_free <= 2 && tad_cmd_sem_a_full <= 2 &&
      tad_cmd_sem_a_free + tad_cmd_sem_a_full <= 2);
  sem_b_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_sem_b_free <= 2 && tad_cmd_sem_b_full <= 2 &&
      tad_cmd_sem_b_free + tad_cmd_sem_b_full <= 2);
  sem_c_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_sem_c_free <= 2 && tad_cmd_sem_c_full <= 2 &&
      tad_cmd_sem_c_free + tad_cmd_sem_c_full <= 2);

  // Nothing is taken from an empty count
  take_a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_load_a_take |-> tad_cmd_sem_a_free != 0);
  take_b_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_load_b_take |-> tad_cmd_sem_b_free != 0);
  take_c_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_seq_c_take |-> tad_cmd_sem_c_free != 0);
  take_a_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_seq_a_take |-> tad_cmd_sem_a_full != 0);
  take_b_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_seq_b_take |-> tad_cmd_sem_b_full != 0);
  take_c_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_store_c_take |-> tad_cmd_sem_c_full != 0);

  // A tile command goes out only with its slots held
  tile_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tile_fire && !tad_cmd_chk_ares |-> a_hold >= 1);
  tile_holds_b :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tile_fire && !tad_cmd_chk_bres |-> b_hold >= 1);
  tile_holds_c :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tile_fire && tad_cmd_tile_last_run && !tad_cmd_chk_cres |-> c_hold >= 1);
  holds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_hold <= 2 && b_hold <= 2 && c_hold <= 2 && a_hold >= 0 && b_hold >= 0 && c_hold >= 0);
  c_done_is_last_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_tile_valid && tad_cmd_tile_c_done |-> tad_cmd_tile_last_run);

  // One job at a time
  one_job :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open >= 0 && jobs_open <= 1);
  fetch_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> jobs_open == 0);
  report_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_job_done |-> jobs_open == 1);

  // A job flag upset is voted away at once, and the drain belongs to an open job
  flag_err_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_flag_err |=> !tad_cmd_flag_err);

  // A parity error of the held check results is reported once
  hold_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_hold_err |=> !tad_cmd_hold_err);

  aborting_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_aborting |-> tad_cmd_busy);

  // The job result is consistent
  error_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_job_done |-> tad_cmd_job_error == (tad_cmd_job_cause != 5'd0));

  // The head moves only at a good job end, a skip while halted or a rising enable
  head_moves :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_ring_head != $past(
      tad_cmd_ring_head
  ) |-> (tad_cmd_job_done && !tad_cmd_job_error) || $past(
      tad_csr_skip && tad_cmd_halted
  ) || $past(
      tad_csr_enable && !enable_q
  ));

  // The end reports the index the job was fetched from. A job that was open
  // when ENABLE rose leaves the head at zero, and a job whose descriptor had
  // an error response reports tag 0.
  logic [15:0] start_index;
  bit rose_in_job;
  bit desc_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_index <= 16'd0;
      rose_in_job <= 1'b0;
      desc_bad <= 1'b0;
    end else begin
      if (fetch_start) begin
        start_index <= tad_cmd_ring_head;
        desc_bad <= 1'b0;
      end else if (tad_dma_df_beat_valid && tad_dma_df_resp[1] && jobs_open == 1) begin
        desc_bad <= 1'b1;
      end
      if (tad_cmd_job_done) begin
        rose_in_job <= 1'b0;
      end else if (tad_csr_enable && !enable_q && (jobs_open == 1 || fetch_start)) begin
        rose_in_job <= 1'b1;
      end
    end
  end

  end_own_index :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_job_done |-> tad_cmd_job_index == start_index)
  else $error("job end reports index %0d, fetched from %0d", tad_cmd_job_index, start_index);
  end_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_job_done && rose_in_job |-> tad_cmd_ring_head == 16'd0);
  desc_error_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_job_done && desc_bad |-> tad_cmd_job_tag == 16'd0);

  // An error record of the DMA fails the open job in the cycle it is seen
  dma_error_fails_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tad_dma_rd_resp[1] || tad_dma_wr_resp[1]) && tad_cmd_busy |=> tad_cmd_abort_pending || tad_cmd_job_done);

  // Offers are held until taken, and nothing is offered during a drain
  tile_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tad_cmd_tile_valid && !tad_opf_tile_ready |=> tad_cmd_aborting || (tad_cmd_tile_valid &&
      $stable(
      {tad_cmd_tile_a_base, tad_cmd_tile_b_base, tad_cmd_tile_c_base}
  )));
  rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tad_cmd_rd_valid && !tad_dma_rd_ready |=> tad_cmd_aborting || (tad_cmd_rd_valid && $stable(
      {tad_cmd_rd_dram, tad_cmd_rd_spm}
  )));
  wr_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_aborting)
      tad_cmd_wr_valid && !tad_dma_wr_ready |=> tad_cmd_aborting || (tad_cmd_wr_valid && $stable(
      {tad_cmd_wr_dram, tad_cmd_wr_spm}
  )));
  quiet_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_aborting && $past(
      tad_cmd_aborting
  ) |-> !tad_cmd_tile_valid && !tad_cmd_rd_valid && !tad_cmd_wr_valid);
  drain_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_flush == tad_cmd_aborting && tad_cmd_dma_abort == tad_cmd_aborting);


  // Abort drain, slot return and end hold
  localparam logic [2:0] JOB_RUN = 3'd4;
  localparam logic [2:0] JOB_HOLD = 3'd5;
  localparam logic [2:0] JOB_ABORT = 3'd6;
  localparam int ABORT_LIMIT = 4096 + 2;
  localparam int PENDING_LIMIT = 4096 + 6;

  int abort_age;
  int pending_age;
  bit aborted;
  bit alarm_in_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age <= 0;
      pending_age <= 0;
      aborted <= 1'b0;
      alarm_in_job <= 1'b0;
    end else begin
      abort_age   <= (tad_cmd_job_state == JOB_ABORT) ? abort_age + 1 : 0;
      pending_age <= tad_cmd_abort_pending ? pending_age + 1 : 0;
      if (tad_cmd_job_state == JOB_ABORT) begin
        aborted <= 1'b1;
      end else if (tad_cmd_job_state == JOB_RUN) begin
        aborted <= 1'b0;
      end
      if (tad_cmd_job_done) begin
        alarm_in_job <= 1'b0;
      end else if (tad_safe_abort_req && (tad_cmd_job_state == JOB_RUN || tad_cmd_job_state == JOB_HOLD)) begin
        alarm_in_job <= 1'b1;
      end
    end
  end

  // The watchdog makes the engine fatal, and the drain then ends at once
  abort_drain_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) abort_age <= ABORT_LIMIT);

  // The watchdog also bounds the wait of an abort for its last descriptor
  // beat: the fatal state follows it, and the job then ends in a few cycles
  abort_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_abort_pending |-> pending_age <= PENDING_LIMIT);

  // An aborted job leaves every slot free by the time the engine is idle
  abort_returns_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted && tad_cmd_idle |->
      tad_cmd_sem_a_free == 2 && tad_cmd_sem_a_full == 0 &&
      tad_cmd_sem_b_free == 2 && tad_cmd_sem_b_full == 0 &&
      tad_cmd_sem_c_free == 2 && tad_cmd_sem_c_full == 0)
  else $error("slots after abort: A free %0d full %0d, B free %0d full %0d, C free %0d full %0d",
      tad_cmd_sem_a_free, tad_cmd_sem_a_full, tad_cmd_sem_b_free, tad_cmd_sem_b_full,
      tad_cmd_sem_c_free, tad_cmd_sem_c_full);

  // Reads owed by the DMA, which its abort drops
  int rd_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed <= 0;
    end else if (tad_cmd_dma_abort) begin
      rd_owed <= 0;
    end else begin
      rd_owed <= rd_owed + int'(tad_cmd_rd_valid && tad_dma_rd_ready) - int'(tad_dma_rd_done);
    end
  end

  // The slot proof holds for jobs that start with no read owed, because a
  // read done left from the job before would fill a slot of the new one
  job_starts_clean :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cmd_job_start |-> rd_owed == 0)
  else $error("job start with %0d reads owed", rd_owed);

  // A safety abort while the job runs or holds its end fails the job
  end_hold_fails_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_cmd_job_done && alarm_in_job |-> tad_cmd_job_error);

endmodule

bind tad_cmd tad_cmd_checker u_tad_cmd_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tad_csr_enable       (tad_csr_enable),
    .tad_csr_skip         (tad_csr_skip),
    .tad_cmd_ring_head    (tad_cmd_ring_head),
    .tad_cmd_halted       (tad_cmd_halted),
    .tad_cmd_aborting     (tad_cmd_aborting),
    .tad_cmd_flush        (tad_cmd_flush),
    .tad_cmd_dma_abort    (tad_cmd_dma_abort),
    .tad_cmd_job_done     (tad_cmd_job_done),
    .tad_cmd_job_error    (tad_cmd_job_error),
    .tad_cmd_job_cause    (tad_cmd_job_cause),
    .tad_cmd_job_index    (tad_cmd_job_index),
    .tad_cmd_job_tag      (tad_cmd_job_tag),
    .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
    .tad_dma_df_resp      (tad_dma_df_resp),
    .tad_dma_rd_resp      (tad_dma_rd_resp),
    .tad_dma_wr_resp      (tad_dma_wr_resp),
    .tad_cmd_df_valid     (tad_cmd_df_valid),
    .tad_dma_df_ready     (tad_dma_df_ready),
    .tad_cmd_job_start    (tad_cmd_job_start),
    .tad_cmd_chk_ares     (tad_cmd_chk_ares),
    .tad_cmd_chk_bres     (tad_cmd_chk_bres),
    .tad_cmd_chk_cres     (tad_cmd_chk_cres),
    .tad_cmd_chk_b_once   (tad_cmd_chk_b_once),
    .tad_cmd_cfg_mode     (tad_cmd_cfg_mode),
    .tad_cmd_sem_a_free   (tad_cmd_sem_a_free),
    .tad_cmd_sem_a_full   (tad_cmd_sem_a_full),
    .tad_cmd_sem_b_free   (tad_cmd_sem_b_free),
    .tad_cmd_sem_b_full   (tad_cmd_sem_b_full),
    .tad_cmd_sem_c_free   (tad_cmd_sem_c_free),
    .tad_cmd_sem_c_full   (tad_cmd_sem_c_full),
    .tad_cmd_load_a_take  (tad_cmd_load_a_take),
    .tad_cmd_load_b_take  (tad_cmd_load_b_take),
    .tad_cmd_seq_a_take   (tad_cmd_seq_a_take),
    .tad_cmd_seq_b_take   (tad_cmd_seq_b_take),
    .tad_cmd_seq_c_take   (tad_cmd_seq_c_take),
    .tad_cmd_store_c_take (tad_cmd_store_c_take),
    .tad_opf_a_release    (tad_opf_a_release),
    .tad_opf_b_release    (tad_opf_b_release),
    .tad_ppu_c_done       (tad_ppu_c_done),
    .tad_cmd_tile_valid   (tad_cmd_tile_valid),
    .tad_opf_tile_ready   (tad_opf_tile_ready),
    .tad_cmd_tile_last_run(tad_cmd_tile_last_run),
    .tad_cmd_tile_c_done  (tad_cmd_tile_c_done),
    .tad_cmd_tile_a_base  (tad_cmd_tile_a_base),
    .tad_cmd_tile_b_base  (tad_cmd_tile_b_base),
    .tad_cmd_tile_c_base  (tad_cmd_tile_c_base),
    .tad_cmd_rd_valid     (tad_cmd_rd_valid),
    .tad_dma_rd_ready     (tad_dma_rd_ready),
    .tad_dma_rd_done      (tad_dma_rd_done),
    .tad_cmd_rd_dram      (tad_cmd_rd_dram),
    .tad_cmd_rd_spm       (tad_cmd_rd_spm),
    .tad_cmd_wr_valid     (tad_cmd_wr_valid),
    .tad_dma_wr_ready     (tad_dma_wr_ready),
    .tad_cmd_wr_dram      (tad_cmd_wr_dram),
    .tad_cmd_wr_spm       (tad_cmd_wr_spm),
    .tad_cmd_idle         (tad_cmd_idle),
    .tad_cmd_job_state    (tad_cmd_job_state),
    .tad_cmd_busy         (tad_cmd_busy),
    .tad_cmd_abort_pending(tad_cmd_abort_pending),
    .tad_cmd_flag_err     (tad_cmd_flag_err),
    .tad_cmd_hold_err     (tad_cmd_hold_err),
    .tad_safe_abort_req   (tad_safe_abort_req)
);
