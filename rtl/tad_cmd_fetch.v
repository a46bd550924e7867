// Ring, descriptor fetch and job control of the command processor.
// It keeps the ring head, fetches the descriptor at the head, has it checked,
// lets the engines run the job and then holds the job end for the safety
// window. Every failure, from a descriptor read to a software abort, goes
// through one drain: the compute units are flushed and the DMA aborted until
// all three report idle, and the job then ends with the first cause seen.
module tad_cmd_fetch (
    clk,
    rst_n,
    tad_csr_enable,
    tad_csr_ring_base,
    tad_csr_ring_size,
    tad_csr_ring_tail,
    tad_csr_abort,
    tad_csr_resume,
    tad_csr_skip,
    tad_spm_filled,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
    tad_cmd_df_valid,
    tad_dma_df_ready,
    tad_cmd_df_addr,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_opf_idle,
    tad_ppu_idle,
    tad_dma_idle,
    tad_cmd_chk_done,
    tad_cmd_chk_cause,
    tad_cmd_work_done,
    tad_cmd_desc,
    tad_cmd_chk_start,
    tad_cmd_job_start,
    tad_cmd_job_run,
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_fetch_owed,
    tad_cmd_abort_pending,
    tad_cmd_flag_err,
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
    tad_cmd_job_state
);

  `include "tad_defs.vh"
  `include "tad_desc.vh"

  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_FETCH_REQ = 3'd1;
  localparam [2:0] JOB_FETCH_DATA = 3'd2;
  localparam [2:0] JOB_CHECK = 3'd3;
  localparam [2:0] JOB_RUN = 3'd4;
  localparam [2:0] JOB_HOLD = 3'd5;
  localparam [2:0] JOB_ABORT = 3'd6;
  localparam [2:0] JOB_END = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire tad_csr_enable;
  input wire [39:0] tad_csr_ring_base;
  input wire [15:0] tad_csr_ring_size;
  input wire [15:0] tad_csr_ring_tail;
  input wire tad_csr_abort;
  input wire tad_csr_resume;
  input wire tad_csr_skip;
  input wire tad_spm_filled;
  input wire tad_safe_abort_req;
  input wire [4:0] tad_safe_abort_cause;
  input wire tad_safe_fatal;
  output reg tad_cmd_df_valid;
  input wire tad_dma_df_ready;
  output reg [39:0] tad_cmd_df_addr;
  input wire tad_dma_df_beat_valid;
  input wire [127:0] tad_dma_df_beat;
  input wire tad_dma_df_beat_last;
  input wire [1:0] tad_dma_df_resp;
  input wire [1:0] tad_dma_rd_resp;
  input wire [39:0] tad_dma_rd_err_addr;
  input wire [1:0] tad_dma_wr_resp;
  input wire [39:0] tad_dma_wr_err_addr;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_dma_idle;
  input wire tad_cmd_chk_done;
  input wire [4:0] tad_cmd_chk_cause;
  input wire tad_cmd_work_done;
  output reg [TAD_DESC_BITS-1:0] tad_cmd_desc;
  output reg tad_cmd_chk_start;
  output wire tad_cmd_job_start;
  output wire tad_cmd_job_run;
  output reg [15:0] tad_cmd_ring_head;
  output wire [15:0] tad_cmd_cur_index;
  output wire tad_cmd_busy;
  output wire tad_cmd_fetch_owed;
  output wire tad_cmd_abort_pending;
  output wire tad_cmd_flag_err;
  output reg tad_cmd_idle;
  output reg tad_cmd_halted;
  output wire tad_cmd_aborting;
  output reg tad_cmd_job_done;
  output reg tad_cmd_job_irq;
  output reg tad_cmd_job_error;
  output reg [4:0] tad_cmd_job_cause;
  output reg [15:0] tad_cmd_job_index;
  output reg [15:0] tad_cmd_job_tag;
  output reg [39:0] tad_cmd_job_addr;
  output reg [31:0] tad_cmd_job_detail;
  output wire [2:0] tad_cmd_job_state;

  reg [2:0] job_state;
  reg enable_q;
  reg [2:0] beat_count;
  reg [4:0] hold_count;
  reg [1:0] drain_count;
  reg desc_held;
  reg desc_bad;
  reg [15:0] job_index;
  reg head_reset;
  reg job_open;
  reg fetch_owed;
  reg job_open_next;
  reg fetch_owed_next;
  wire job_open_now;
  wire fetch_owed_now;
  reg end_ready;
  reg err_valid;
  reg [4:0] err_cause;
  reg [39:0] err_addr;
  reg [1:0] err_detail;

  reg event_valid;
  reg [4:0] event_cause;
  reg [39:0] event_addr;
  reg [1:0] event_detail;

  wire enable_rise = tad_csr_enable && !enable_q;
  wire [15:0] head_inc = tad_cmd_ring_head + 16'd1;
  wire [15:0] head_next = (head_inc >= tad_csr_ring_size) ? 16'd0 : head_inc;
  wire in_job = (job_state != JOB_IDLE) || job_open_now;
  wire can_start = enable_q && tad_csr_enable && tad_spm_filled && !tad_cmd_halted &&
      !tad_safe_fatal && !job_open_now && (tad_cmd_ring_head != tad_csr_ring_tail);
  wire beat_bad = tad_dma_df_beat_valid && tad_dma_df_resp[1];
  wire check_pass = tad_cmd_chk_done && (tad_cmd_chk_cause == TAD_ERR_NONE);
  wire check_fail = tad_cmd_chk_done && (tad_cmd_chk_cause != TAD_ERR_NONE);
  wire fail_now = event_valid || err_valid;
  wire rd_raise = err_valid && (err_cause == TAD_ERR_RD_SLVERR) && (tad_dma_rd_resp == TAD_RESP_DECERR);
  wire wr_raise = err_valid && (err_cause == TAD_ERR_WR_SLVERR) && (tad_dma_wr_resp == TAD_RESP_DECERR);
  wire job_end = (job_state == JOB_END) && end_ready;

  assign tad_cmd_job_start = (job_state == JOB_CHECK) && check_pass && !fail_now;
  assign tad_cmd_job_run = (job_state == JOB_RUN) && job_open_now;
  assign tad_cmd_busy = job_open_now;
  assign tad_cmd_cur_index = job_open_now ? job_index : tad_cmd_ring_head;
  assign tad_cmd_fetch_owed = fetch_owed_now;
  assign tad_cmd_abort_pending = err_valid && in_job;
  assign tad_cmd_aborting = (job_state == JOB_ABORT) && err_valid &&
      (!fetch_owed_now || tad_safe_fatal);
  assign tad_cmd_job_state = job_state;

  // Both flags live in two flops, voted with the job state
  tad_safe_cmd_flags u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_job_open_q(job_open),
      .tad_cmd_fetch_owed_q(fetch_owed),
      .tad_cmd_job_open_next(job_open_next),
      .tad_cmd_fetch_owed_next(fetch_owed_next),
      .tad_cmd_state_open(job_state != JOB_IDLE),
      .tad_cmd_state_fetch(job_state == JOB_FETCH_DATA),
      .tad_safe_job_open(job_open_now),
      .tad_safe_fetch_owed(fetch_owed_now),
      .tad_safe_flag_err(tad_cmd_flag_err)
  );

  // Next flag values: a job opens with its fetch request and closes with its
  // report, and a fetch is owed from the request taken to its last beat. A
  // job that ends in the fatal state may leave beats owed, and its end
  // drops them, because no job can start before a reset.
  always @(*) begin
    job_open_next = job_open_now;
    if ((job_state == JOB_IDLE) && can_start) begin
      job_open_next = 1'b1;
    end
    if (job_end) begin
      job_open_next = 1'b0;
    end
  end

  always @(*) begin
    fetch_owed_next = fetch_owed_now;
    if (tad_cmd_df_valid && tad_dma_df_ready) begin
      fetch_owed_next = 1'b1;
    end
    if (fetch_owed_now && tad_dma_df_beat_valid && tad_dma_df_beat_last) begin
      fetch_owed_next = 1'b0;
    end
    if (job_end) begin
      fetch_owed_next = 1'b0;
    end
  end

  // Failure events of this cycle, safety first. The DMA holds each side's
  // error record from the cycle after its first error response.
  always @(*) begin
    event_valid  = 1'b0;
    event_cause  = TAD_ERR_NONE;
    event_addr   = 40'd0;
    event_detail = TAD_RESP_OKAY;
    if (in_job) begin
      if (tad_safe_abort_req) begin
        event_valid = 1'b1;
        event_cause = tad_safe_abort_cause;
      end else if (tad_dma_rd_resp[1]) begin
        event_valid  = 1'b1;
        event_cause  = tad_dma_rd_resp[0] ? TAD_ERR_RD_DECERR : TAD_ERR_RD_SLVERR;
        event_addr   = tad_dma_rd_err_addr;
        event_detail = tad_dma_rd_resp;
      end else if (tad_dma_wr_resp[1]) begin
        event_valid  = 1'b1;
        event_cause  = tad_dma_wr_resp[0] ? TAD_ERR_WR_DECERR : TAD_ERR_WR_SLVERR;
        event_addr   = tad_dma_wr_err_addr;
        event_detail = tad_dma_wr_resp;
      end else if (beat_bad && fetch_owed_now) begin
        event_valid  = 1'b1;
        event_cause  = TAD_ERR_DESC_RD;
        event_addr   = tad_cmd_df_addr;
        event_detail = tad_dma_df_resp;
      end else if (tad_csr_abort) begin
        event_valid = 1'b1;
        event_cause = TAD_ERR_ABORT;
      end else if ((job_state == JOB_CHECK) && check_fail) begin
        event_valid = 1'b1;
        event_cause = tad_cmd_chk_cause;
        event_addr  = tad_cmd_df_addr;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state          <= JOB_IDLE;
      enable_q           <= 1'b0;
      beat_count         <= 3'd0;
      hold_count         <= 5'd0;
      drain_count        <= 2'd0;
      desc_held          <= 1'b0;
      desc_bad           <= 1'b0;
      job_index          <= 16'd0;
      head_reset         <= 1'b0;
      job_open           <= 1'b0;
      fetch_owed         <= 1'b0;
      end_ready          <= 1'b0;
      err_valid          <= 1'b0;
      err_cause          <= TAD_ERR_NONE;
      err_addr           <= 40'd0;
      err_detail         <= TAD_RESP_OKAY;
      tad_cmd_df_valid   <= 1'b0;
      tad_cmd_df_addr    <= 40'd0;
      tad_cmd_chk_start  <= 1'b0;
      tad_cmd_ring_head  <= 16'd0;
      tad_cmd_idle       <= 1'b1;
      tad_cmd_halted     <= 1'b0;
      tad_cmd_job_done   <= 1'b0;
      tad_cmd_job_irq    <= 1'b0;
      tad_cmd_job_error  <= 1'b0;
      tad_cmd_job_cause  <= TAD_ERR_NONE;
      tad_cmd_job_index  <= 16'd0;
      tad_cmd_job_tag    <= 16'd0;
      tad_cmd_job_addr   <= 40'd0;
      tad_cmd_job_detail <= 32'd0;
    end else begin
      enable_q <= tad_csr_enable;
      tad_cmd_chk_start <= 1'b0;
      tad_cmd_job_done <= 1'b0;
      tad_cmd_idle <= !in_job && tad_dma_idle && tad_opf_idle && tad_ppu_idle;

      // First failure of the job. A later DECERR of the failing transfer
      // raises an SLVERR record, and keeps its address.
      if (event_valid && !err_valid) begin
        err_valid  <= 1'b1;
        err_cause  <= event_cause;
        err_addr   <= event_addr;
        err_detail <= event_detail;
      end else if (in_job && rd_raise) begin
        err_cause  <= TAD_ERR_RD_DECERR;
        err_detail <= TAD_RESP_DECERR;
      end else if (in_job && wr_raise) begin
        err_cause  <= TAD_ERR_WR_DECERR;
        err_detail <= TAD_RESP_DECERR;
      end

      // Counts restart outside their own state
      if (job_state != JOB_HOLD) begin
        hold_count <= TAD_JOB_END_HOLD[4:0];
      end
      if (!tad_cmd_aborting) begin
        drain_count <= 2'd0;
      end
      end_ready  <= 1'b0;
      job_open   <= job_open_next;
      fetch_owed <= fetch_owed_next;

      // Descriptor request and its beats
      if (tad_cmd_df_valid && tad_dma_df_ready) begin
        tad_cmd_df_valid <= 1'b0;
        beat_count <= 3'd0;
      end
      // The descriptor counts as read only if no beat had an error response
      if (fetch_owed_now && tad_dma_df_beat_valid) begin
        beat_count <= beat_count + 3'd1;
        if (beat_bad) begin
          desc_bad <= 1'b1;
        end
        if (tad_dma_df_beat_last) begin
          desc_held <= !desc_bad && !beat_bad;
        end
      end

      case (job_state)
        // An open job seen here has lost its state to an upset. It starts no
        // fetch and waits for the abort request of the lockstep, which sees
        // the same state within four cycles.
        JOB_IDLE: begin
          if (job_open_now) begin
            if (fail_now) begin
              job_state <= JOB_ABORT;
            end
          end else begin
            err_valid <= 1'b0;
            if (can_start) begin
              desc_held <= 1'b0;
              desc_bad <= 1'b0;
              job_index <= tad_cmd_ring_head;
              tad_cmd_df_valid <= 1'b1;
              tad_cmd_df_addr <= tad_csr_ring_base + {17'd0, tad_cmd_ring_head, 7'd0};
              job_state <= JOB_FETCH_REQ;
            end
          end
        end

        // An abort during the fetch waits for the last beat. Either state
        // with no fetch on offer or owed is an upset and waits for its cause.
        // In the fatal state no beat may come, so the abort goes on at once.
        JOB_FETCH_REQ: begin
          if (tad_safe_fatal && fail_now) begin
            tad_cmd_df_valid <= 1'b0;
            job_state <= JOB_ABORT;
          end else if (tad_cmd_df_valid) begin
            if (tad_dma_df_ready) begin
              job_state <= JOB_FETCH_DATA;
            end
          end else if (fail_now) begin
            job_state <= JOB_ABORT;
          end
        end
        JOB_FETCH_DATA: begin
          if (tad_safe_fatal && fail_now) begin
            job_state <= JOB_ABORT;
          end else if (!fetch_owed_now) begin
            if (fail_now) begin
              job_state <= JOB_ABORT;
            end
          end else if (tad_dma_df_beat_valid && tad_dma_df_beat_last) begin
            if (fail_now) begin
              job_state <= JOB_ABORT;
            end else begin
              tad_cmd_chk_start <= 1'b1;
              job_state <= JOB_CHECK;
            end
          end
        end

        JOB_CHECK: begin
          if (fail_now) begin
            job_state <= JOB_ABORT;
          end else if (check_pass) begin
            job_state <= JOB_RUN;
          end
        end

        JOB_RUN: begin
          if (fail_now) begin
            job_state <= JOB_ABORT;
          end else if (tad_cmd_work_done) begin
            job_state <= JOB_HOLD;
          end
        end

        // Safety window before the job is reported
        JOB_HOLD: begin
          hold_count <= hold_count - 5'd1;
          if (fail_now) begin
            job_state <= JOB_ABORT;
          end else if (hold_count == 5'd1) begin
            end_ready <= 1'b1;
            job_state <= JOB_END;
          end
        end

        // The idles are sampled only from the third cycle, once the flush
        // and DMA abort have reached the units. In the fatal state the job
        // ends without them, because the bus is then completed by the burst
        // tracker and the units wait for a reset. An abort state reached with
        // no cause recorded is an upset, so the drain waits for the cause, and
        // like the abort of a fetch it waits for the last descriptor beat.
        JOB_ABORT: begin
          if (tad_cmd_aborting) begin
            if (drain_count != 2'd3) begin
              drain_count <= drain_count + 2'd1;
            end else if ((tad_opf_idle && tad_ppu_idle && tad_dma_idle) || tad_safe_fatal) begin
              end_ready <= 1'b1;
              job_state <= JOB_END;
            end
          end
        end

        // An event in the cycle of the end still fails the job. An end that
        // did not follow a full hold or a drain is an upset, and it is
        // turned into an abort once the cause arrives.
        JOB_END: begin
          if (end_ready) begin
            tad_cmd_job_done  <= 1'b1;
            tad_cmd_job_irq   <= desc_held && tad_cmd_desc[TAD_D_IRQ_BIT];
            tad_cmd_job_error <= fail_now;
            tad_cmd_job_index <= job_index;
            tad_cmd_job_tag   <= desc_held ? tad_cmd_desc[TAD_D_TAG_LSB+:16] : 16'd0;
            if (err_valid) begin
              tad_cmd_job_cause  <= err_cause;
              tad_cmd_job_addr   <= err_addr;
              tad_cmd_job_detail <= {30'd0, err_detail};
            end else begin
              tad_cmd_job_cause  <= event_cause;
              tad_cmd_job_addr   <= event_addr;
              tad_cmd_job_detail <= {30'd0, event_detail};
            end
            job_state <= JOB_IDLE;
          end else if (fail_now) begin
            job_state <= JOB_ABORT;
          end
        end

        default: job_state <= JOB_IDLE;
      endcase

      // With no job open, any other state is an upset. Going back to idle at
      // once puts the primary in step with its copy again.
      if (!job_open_now && (job_state != JOB_IDLE)) begin
        job_state <= JOB_IDLE;
      end

      // Ring head and halt. A job that was open when ENABLE rose leaves the
      // head where the rise put it, because the ring has been restarted.
      if ((job_state == JOB_IDLE) && !job_open_now && can_start) begin
        head_reset <= 1'b0;
      end else if (enable_rise) begin
        head_reset <= 1'b1;
      end
      if (enable_rise) begin
        tad_cmd_ring_head <= 16'd0;
      end else if (job_end && !fail_now && !head_reset) begin
        tad_cmd_ring_head <= head_next;
      end else if (tad_cmd_halted && tad_csr_skip) begin
        tad_cmd_ring_head <= head_next;
      end
      if (job_end && fail_now) begin
        tad_cmd_halted <= 1'b1;
      end else if (tad_cmd_halted && tad_csr_resume) begin
        tad_cmd_halted <= 1'b0;
      end
    end
  end

  // Descriptor words, not reset: nothing reads them before a fetch, and a
  // job that the fatal state ends without its beats reports tag 0
  always @(posedge clk) begin
    if (fetch_owed_now && tad_dma_df_beat_valid) begin
      tad_cmd_desc[{beat_count, 7'd0}+:128] <= tad_dma_df_beat;
    end
  end

endmodule
