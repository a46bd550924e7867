// Slot semaphores of the command processor
module tad_sem_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"

  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_FETCH_REQ = 3'd1;
  localparam [2:0] JOB_FETCH_DATA = 3'd2;
  localparam [2:0] JOB_CHECK = 3'd3;
  localparam [2:0] JOB_RUN = 3'd4;
  localparam [2:0] JOB_HOLD = 3'd5;
  localparam [2:0] JOB_ABORT = 3'd6;
  localparam [2:0] JOB_END = 3'd7;

  logic tad_csr_enable;
  logic [39:0] tad_csr_ring_base;
  logic [15:0] tad_csr_ring_size;
  logic [15:0] tad_csr_ring_tail;
  logic tad_csr_doorbell;
  logic tad_csr_abort;
  logic tad_csr_resume;
  logic tad_csr_skip;
  logic tad_spm_filled;
  logic tad_safe_abort_req;
  logic [4:0] tad_safe_abort_cause;
  logic tad_safe_fatal;
  logic tad_opf_tile_ready;
  logic tad_opf_a_release;
  logic tad_opf_b_release;
  logic tad_ppu_c_done;
  logic tad_opf_idle;
  logic tad_ppu_idle;
  logic tad_dma_rd_ready;
  logic tad_dma_rd_done;
  logic [1:0] tad_dma_rd_resp;
  logic [39:0] tad_dma_rd_err_addr;
  logic tad_dma_wr_ready;
  logic tad_dma_wr_done;
  logic [1:0] tad_dma_wr_resp;
  logic [39:0] tad_dma_wr_err_addr;
  logic tad_dma_df_ready;
  logic tad_dma_df_beat_valid;
  logic [127:0] tad_dma_df_beat;
  logic tad_dma_df_beat_last;
  logic [1:0] tad_dma_df_resp;
  logic tad_dma_idle;
  logic [15:0] tad_cmd_ring_head;
  logic [15:0] tad_cmd_cur_index;
  logic tad_cmd_busy;
  logic tad_cmd_idle;
  logic tad_cmd_halted;
  logic tad_cmd_aborting;
  logic tad_cmd_fetch_owed;
  logic tad_cmd_abort_pending;
  logic tad_cmd_flag_err;
  logic tad_cmd_hold_err;
  logic tad_cmd_job_done;
  logic tad_cmd_job_irq;
  logic tad_cmd_job_error;
  logic [4:0] tad_cmd_job_cause;
  logic [15:0] tad_cmd_job_index;
  logic [15:0] tad_cmd_job_tag;
  logic [39:0] tad_cmd_job_addr;
  logic [31:0] tad_cmd_job_detail;
  logic [3:0] tad_cmd_cfg_afmt;
  logic tad_cmd_cfg_asigned;
  logic tad_cmd_cfg_bsigned;
  logic [3:0] tad_cmd_cfg_ofmt;
  logic tad_cmd_cfg_osigned;
  logic [1:0] tad_cmd_cfg_act;
  logic [7:0] tad_cmd_cfg_ozp;
  logic [7:0] tad_cmd_cfg_cmin;
  logic [7:0] tad_cmd_cfg_cmax;
  logic tad_cmd_cfg_fsat;
  logic [7:0] tad_cmd_cfg_padv;
  logic [1:0] tad_cmd_cfg_mode;
  logic [2:0] tad_cmd_cfg_ew_op;
  logic [15:0] tad_cmd_cfg_ew_sa;
  logic [15:0] tad_cmd_cfg_ew_sb;
  logic [7:0] tad_cmd_cfg_ew_za;
  logic [7:0] tad_cmd_cfg_ew_zb;
  logic [5:0] tad_cmd_cfg_ew_shift;
  logic [1:0] tad_cmd_cfg_ew_sa_res;
  logic [1:0] tad_cmd_cfg_ew_sb_res;
  logic [1:0] tad_cmd_cfg_ew_za_res;
  logic [1:0] tad_cmd_cfg_ew_zb_res;
  logic [4:0] tad_cmd_tile_lane_base;
  logic tad_cmd_tile_valid;
  logic [19:0] tad_cmd_tile_a_base;
  logic [19:0] tad_cmd_tile_a_pix_stride;
  logic [19:0] tad_cmd_tile_a_line_stride;
  logic [15:0] tad_cmd_tile_band_row0;
  logic [15:0] tad_cmd_tile_in_h;
  logic [15:0] tad_cmd_tile_in_w;
  logic [15:0] tad_cmd_tile_in_c;
  logic [15:0] tad_cmd_tile_oh0;
  logic [8:0] tad_cmd_tile_rows;
  logic [8:0] tad_cmd_tile_out_w;
  logic [8:0] tad_cmd_tile_pixels;
  logic [3:0] tad_cmd_tile_kh;
  logic [3:0] tad_cmd_tile_kw;
  logic [3:0] tad_cmd_tile_sh;
  logic [3:0] tad_cmd_tile_sw;
  logic [3:0] tad_cmd_tile_dh;
  logic [3:0] tad_cmd_tile_dw;
  logic [3:0] tad_cmd_tile_pt;
  logic [3:0] tad_cmd_tile_pl;
  logic [11:0] tad_cmd_tile_chunks;
  logic [15:0] tad_cmd_tile_pass_count;
  logic [3:0] tad_cmd_tile_kr0;
  logic [3:0] tad_cmd_tile_kc0;
  logic [11:0] tad_cmd_tile_chunk0;
  logic [19:0] tad_cmd_tile_b_base;
  logic [19:0] tad_cmd_tile_b_ch_stride;
  logic [19:0] tad_cmd_tile_param_addr;
  logic tad_cmd_tile_load_params;
  logic tad_cmd_tile_first_run;
  logic tad_cmd_tile_last_run;
  logic [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  logic [19:0] tad_cmd_tile_c_base;
  logic [19:0] tad_cmd_tile_c_pix_stride;
  logic [19:0] tad_cmd_tile_c_line_stride;
  logic tad_cmd_tile_a_release;
  logic tad_cmd_tile_b_release;
  logic tad_cmd_tile_c_done;
  logic tad_cmd_flush;
  logic tad_cmd_rd_valid;
  logic [39:0] tad_cmd_rd_dram;
  logic [19:0] tad_cmd_rd_spm;
  logic [19:0] tad_cmd_rd_len;
  logic [15:0] tad_cmd_rd_lines;
  logic [15:0] tad_cmd_rd_planes;
  logic [31:0] tad_cmd_rd_dram_lstride;
  logic [31:0] tad_cmd_rd_dram_pstride;
  logic [19:0] tad_cmd_rd_spm_lstride;
  logic [19:0] tad_cmd_rd_spm_pstride;
  logic tad_cmd_wr_valid;
  logic [39:0] tad_cmd_wr_dram;
  logic [19:0] tad_cmd_wr_spm;
  logic [19:0] tad_cmd_wr_len;
  logic [15:0] tad_cmd_wr_lines;
  logic [15:0] tad_cmd_wr_planes;
  logic [31:0] tad_cmd_wr_dram_lstride;
  logic [31:0] tad_cmd_wr_dram_pstride;
  logic [19:0] tad_cmd_wr_spm_lstride;
  logic [19:0] tad_cmd_wr_spm_pstride;
  logic tad_cmd_df_valid;
  logic [39:0] tad_cmd_df_addr;
  logic tad_cmd_dma_abort;
  logic tad_cmd_ev_busy;
  logic [2:0] tad_cmd_job_state;

  logic past_valid = 1'b0;
  logic [3:0] rd_owed;
  logic [3:0] wr_owed;
  logic [3:0] a_owed;
  logic [3:0] b_owed;
  // As wide as COMPUTE's count of tiles owed a c_done, so that both wrap alike
  logic [15:0] c_owed;
  logic tile_fire;
  logic aborted;
  logic [1:0] free_count[0:2];
  logic [1:0] full_count[0:2];
  logic [5:0] slot_events;
  logic slots_idle;
  logic clean;
  logic job_ew;
  logic stream_a;
  logic stream_b;
  logic stream_c;
  logic [2:0] queue_count;
  logic [3:0] queue_a;
  logic [3:0] queue_b;
  logic [3:0] queue_none;
  logic read_a;
  logic read_b;
  logic read_none;
  logic param_owed;
  logic [7:0] slots_a;
  logic [7:0] slots_b;
  logic [16:0] slots_c;
  logic owed_none;
  logic copy;

  tad_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_doorbell(tad_csr_doorbell),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_hold_err(tad_cmd_hold_err),
      .tad_cmd_job_done(tad_cmd_job_done),
      .tad_cmd_job_irq(tad_cmd_job_irq),
      .tad_cmd_job_error(tad_cmd_job_error),
      .tad_cmd_job_cause(tad_cmd_job_cause),
      .tad_cmd_job_index(tad_cmd_job_index),
      .tad_cmd_job_tag(tad_cmd_job_tag),
      .tad_cmd_job_addr(tad_cmd_job_addr),
      .tad_cmd_job_detail(tad_cmd_job_detail),
      .tad_spm_filled(tad_spm_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_cmd_cfg_afmt(tad_cmd_cfg_afmt),
      .tad_cmd_cfg_asigned(tad_cmd_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_cmd_cfg_bsigned),
      .tad_cmd_cfg_ofmt(tad_cmd_cfg_ofmt),
      .tad_cmd_cfg_osigned(tad_cmd_cfg_osigned),
      .tad_cmd_cfg_act(tad_cmd_cfg_act),
      .tad_cmd_cfg_ozp(tad_cmd_cfg_ozp),
      .tad_cmd_cfg_cmin(tad_cmd_cfg_cmin),
      .tad_cmd_cfg_cmax(tad_cmd_cfg_cmax),
      .tad_cmd_cfg_fsat(tad_cmd_cfg_fsat),
      .tad_cmd_cfg_padv(tad_cmd_cfg_padv),
      .tad_cmd_cfg_mode(tad_cmd_cfg_mode),
      .tad_cmd_cfg_ew_op(tad_cmd_cfg_ew_op),
      .tad_cmd_cfg_ew_sa(tad_cmd_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb(tad_cmd_cfg_ew_sb),
      .tad_cmd_cfg_ew_za(tad_cmd_cfg_ew_za),
      .tad_cmd_cfg_ew_zb(tad_cmd_cfg_ew_zb),
      .tad_cmd_cfg_ew_shift(tad_cmd_cfg_ew_shift),
      .tad_cmd_cfg_ew_sa_res(tad_cmd_cfg_ew_sa_res),
      .tad_cmd_cfg_ew_sb_res(tad_cmd_cfg_ew_sb_res),
      .tad_cmd_cfg_ew_za_res(tad_cmd_cfg_ew_za_res),
      .tad_cmd_cfg_ew_zb_res(tad_cmd_cfg_ew_zb_res),
      .tad_cmd_tile_lane_base(tad_cmd_tile_lane_base),
      .tad_cmd_tile_valid(tad_cmd_tile_valid),
      .tad_opf_tile_ready(tad_opf_tile_ready),
      .tad_cmd_tile_a_base(tad_cmd_tile_a_base),
      .tad_cmd_tile_a_pix_stride(tad_cmd_tile_a_pix_stride),
      .tad_cmd_tile_a_line_stride(tad_cmd_tile_a_line_stride),
      .tad_cmd_tile_band_row0(tad_cmd_tile_band_row0),
      .tad_cmd_tile_in_h(tad_cmd_tile_in_h),
      .tad_cmd_tile_in_w(tad_cmd_tile_in_w),
      .tad_cmd_tile_in_c(tad_cmd_tile_in_c),
      .tad_cmd_tile_oh0(tad_cmd_tile_oh0),
      .tad_cmd_tile_rows(tad_cmd_tile_rows),
      .tad_cmd_tile_out_w(tad_cmd_tile_out_w),
      .tad_cmd_tile_pixels(tad_cmd_tile_pixels),
      .tad_cmd_tile_kh(tad_cmd_tile_kh),
      .tad_cmd_tile_kw(tad_cmd_tile_kw),
      .tad_cmd_tile_sh(tad_cmd_tile_sh),
      .tad_cmd_tile_sw(tad_cmd_tile_sw),
      .tad_cmd_tile_dh(tad_cmd_tile_dh),
      .tad_cmd_tile_dw(tad_cmd_tile_dw),
      .tad_cmd_tile_pt(tad_cmd_tile_pt),
      .tad_cmd_tile_pl(tad_cmd_tile_pl),
      .tad_cmd_tile_chunks(tad_cmd_tile_chunks),
      .tad_cmd_tile_pass_count(tad_cmd_tile_pass_count),
      .tad_cmd_tile_kr0(tad_cmd_tile_kr0),
      .tad_cmd_tile_kc0(tad_cmd_tile_kc0),
      .tad_cmd_tile_chunk0(tad_cmd_tile_chunk0),
      .tad_cmd_tile_b_base(tad_cmd_tile_b_base),
      .tad_cmd_tile_b_ch_stride(tad_cmd_tile_b_ch_stride),
      .tad_cmd_tile_param_addr(tad_cmd_tile_param_addr),
      .tad_cmd_tile_load_params(tad_cmd_tile_load_params),
      .tad_cmd_tile_first_run(tad_cmd_tile_first_run),
      .tad_cmd_tile_last_run(tad_cmd_tile_last_run),
      .tad_cmd_tile_nvalid(tad_cmd_tile_nvalid),
      .tad_cmd_tile_c_base(tad_cmd_tile_c_base),
      .tad_cmd_tile_c_pix_stride(tad_cmd_tile_c_pix_stride),
      .tad_cmd_tile_c_line_stride(tad_cmd_tile_c_line_stride),
      .tad_cmd_tile_a_release(tad_cmd_tile_a_release),
      .tad_cmd_tile_b_release(tad_cmd_tile_b_release),
      .tad_cmd_tile_c_done(tad_cmd_tile_c_done),
      .tad_opf_a_release(tad_opf_a_release),
      .tad_opf_b_release(tad_opf_b_release),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_cmd_rd_valid(tad_cmd_rd_valid),
      .tad_dma_rd_ready(tad_dma_rd_ready),
      .tad_cmd_rd_dram(tad_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_cmd_rd_spm),
      .tad_cmd_rd_len(tad_cmd_rd_len),
      .tad_cmd_rd_lines(tad_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_cmd_rd_spm_pstride),
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_cmd_wr_valid(tad_cmd_wr_valid),
      .tad_dma_wr_ready(tad_dma_wr_ready),
      .tad_cmd_wr_dram(tad_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_cmd_wr_spm),
      .tad_cmd_wr_len(tad_cmd_wr_len),
      .tad_cmd_wr_lines(tad_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_cmd_wr_spm_pstride),
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_cmd_dma_abort(tad_cmd_dma_abort),
      .tad_dma_idle(tad_dma_idle),
      .tad_cmd_ev_busy(tad_cmd_ev_busy),
      .tad_cmd_job_state(tad_cmd_job_state)
  );

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign free_count[0] = u_cmd.u_sem_a.tad_cmd_sem_free;
  assign free_count[1] = u_cmd.u_sem_b.tad_cmd_sem_free;
  assign free_count[2] = u_cmd.u_sem_c.tad_cmd_sem_free;
  assign full_count[0] = u_cmd.u_sem_a.tad_cmd_sem_full;
  assign full_count[1] = u_cmd.u_sem_b.tad_cmd_sem_full;
  assign full_count[2] = u_cmd.u_sem_c.tad_cmd_sem_full;

  assign slots_idle = (free_count[0] == 2'd2) && (full_count[0] == 2'd0) && (free_count[1] == 2'd2) &&
      (full_count[1] == 2'd0) && (free_count[2] == 2'd2) && (full_count[2] == 2'd0);

  // Job mode, as the engines see it
  assign job_ew = (u_cmd.tad_cmd_chk_mode == TAD_MODE_EW);
  assign stream_a = !u_cmd.tad_cmd_chk_ares;
  assign stream_b = !u_cmd.tad_cmd_chk_bres && !u_cmd.tad_cmd_chk_b_once;
  assign stream_c = !u_cmd.tad_cmd_chk_cres;

  // Reads in flight by what they fill: on offer, in the LOAD queue, or a
  // parameter read still to be issued for a B run already taken
  assign queue_count = u_cmd.u_load.queue_wr - u_cmd.u_load.queue_rd;
  always @(*) begin
    queue_a = 4'd0;
    queue_b = 4'd0;
    queue_none = 4'd0;
    for (int entry = 0; entry < 8; entry++) begin
      if (3'(entry) < queue_count) begin
        case (u_cmd.u_load.queue[3'(u_cmd.u_load.queue_rd + 3'(entry))])
          2'b01: queue_a = queue_a + 4'd1;
          2'b11: queue_b = queue_b + 4'd1;
          default: queue_none = queue_none + 4'd1;
        endcase
      end
    end
  end
  assign read_a = tad_cmd_rd_valid && !u_cmd.u_load.rd_is_b && u_cmd.u_load.rd_fills;
  assign read_b = tad_cmd_rd_valid && u_cmd.u_load.rd_is_b && u_cmd.u_load.rd_fills;
  assign read_none = tad_cmd_rd_valid && !u_cmd.u_load.rd_fills;
  assign param_owed = (u_cmd.u_load.load_state == 3'd5);

  // Every slot of an operand, wherever it is: free, being filled, full,
  // held by COMPUTE, in a tile command, or in tad_opf until its release
  assign slots_a = 8'(free_count[0]) + 8'(read_a) + 8'(queue_a) + 8'(full_count[0])
      + 8'(u_cmd.u_seq.a_held) + 8'(stream_a && tad_cmd_tile_valid && tad_cmd_tile_a_release)
      + (stream_a ? 8'(a_owed) : 8'd0);
  assign slots_b = 8'(free_count[1]) + 8'(read_b) + 8'(queue_b) + 8'(param_owed)
      + 8'(full_count[1]) + 8'(u_cmd.u_seq.b_held) + 8'(u_cmd.u_seq.b_rest_held)
      + 8'(stream_b && tad_cmd_tile_valid && (job_ew ? tad_cmd_tile_a_release : tad_cmd_tile_b_release))
      + (!stream_b ? 8'd0 : job_ew ? 8'(a_owed) : 8'(b_owed));
  assign slots_c = 17'(free_count[2]) + 17'(u_cmd.u_seq.c_held) + 17'(u_cmd.u_seq.c_pending)
      + 17'(full_count[2]) + 17'(tad_cmd_wr_valid) + 17'(u_cmd.u_store.outstanding);

  assign copy = u_cmd.tad_cmd_chk_copy;
  assign owed_none = (wr_owed == 4'd0) && (a_owed == 4'd0) && (b_owed == 4'd0) && (c_owed == 16'd0);

  // What the units owe the command processor
  assign tile_fire = tad_cmd_tile_valid && tad_opf_tile_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed <= 4'd0;
      wr_owed <= 4'd0;
      a_owed <= 4'd0;
      b_owed <= 4'd0;
      c_owed <= 16'd0;
      aborted <= 1'b0;
      clean <= 1'b1;
    end else begin
      // A job that starts with a read owed ends the proof, because LOAD
      // restarts its queue and would take the old read's done as a fill
      if (u_cmd.tad_cmd_job_start && (rd_owed != 4'd0)) begin
        clean <= 1'b0;
      end
      rd_owed <= rd_owed + {3'd0, tad_cmd_rd_valid && tad_dma_rd_ready} - {3'd0, tad_dma_rd_done};
      wr_owed <= wr_owed + {3'd0, tad_cmd_wr_valid && tad_dma_wr_ready} - {3'd0, tad_dma_wr_done};
      a_owed <= a_owed + {3'd0, tile_fire && tad_cmd_tile_a_release} - {3'd0, tad_opf_a_release};
      b_owed <= b_owed + {3'd0, tile_fire && tad_cmd_tile_b_release} - {3'd0, tad_opf_b_release};
      c_owed <= c_owed + 16'(tile_fire && tad_cmd_tile_c_done) - 16'(tad_ppu_c_done);
      if (tad_cmd_job_state == JOB_ABORT) begin
        aborted <= 1'b1;
      end else if (tad_cmd_job_state == JOB_RUN) begin
        aborted <= 1'b0;
      end
    end
  end

  // Slot events of the current job: each pair taken and given back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_events <= 6'd0;
    end else if (u_cmd.tad_cmd_job_start) begin
      slot_events <= 6'd0;
    end else begin
      slot_events <= slot_events | {u_cmd.tad_cmd_load_a_take, u_cmd.tad_cmd_a_release,
                                    u_cmd.tad_cmd_load_b_take, u_cmd.tad_cmd_b_release,
                                    u_cmd.tad_cmd_seq_c_take, u_cmd.tad_cmd_store_c_free};
    end
  end

  // Environment
  // The safety unit stays fatal until reset
  always @(posedge clk) begin
    if (rst_n && past_valid && $past(rst_n && tad_safe_fatal)) begin
      assume (tad_safe_fatal);
    end
  end

  always @(*) begin
    // one reset in the first cycle
    assume (rst_n == past_valid);

    // a done, release or c_done answers only a transfer or tile command that was handed over
    assume (!(tad_dma_rd_done && (rd_owed == 4'd0)));
    assume (!(tad_dma_wr_done && (wr_owed == 4'd0)));
    assume (!(tad_opf_a_release && (a_owed == 4'd0)));
    assume (!(tad_opf_b_release && (b_owed == 4'd0)));
    assume (!(tad_ppu_c_done && (c_owed == 16'd0)));

    // a unit reports idle only once it owes nothing
    assume (!(tad_opf_idle && ((a_owed != 4'd0) || (b_owed != 4'd0))));
    assume (!(tad_ppu_idle && (c_owed != 16'd0)));
    assume (!(tad_dma_idle && ((rd_owed != 4'd0) || (wr_owed != 4'd0))));
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
`ifdef FV_BOUNDS
      // no count goes below zero or above the two slots
      if (clean) begin
        for (int operand = 0; operand < 3; operand++) begin
          assert (free_count[operand] <= 2'd2);
          assert (full_count[operand] <= 2'd2);
        end
      end

      // Strengthening for the induction. The job flags and the check
      // follow the job state, and while a clean job runs every operand
      // still has its two slots somewhere.
      assert (!tad_cmd_df_valid || (tad_cmd_job_state == JOB_FETCH_REQ));
      assert (u_cmd.u_fetch.job_open == u_cmd.u_fetch.u_flags.tad_safe_job_open_dup);
      assert (u_cmd.u_fetch.fetch_owed == u_cmd.u_fetch.u_flags.tad_safe_fetch_owed_dup);
      assert (!u_cmd.u_fetch.fetch_owed || (tad_cmd_job_state == JOB_FETCH_DATA) ||
              (tad_safe_fatal && ((tad_cmd_job_state == JOB_ABORT) || (tad_cmd_job_state == JOB_END))));
      assert (u_cmd.u_fetch.job_open == (tad_cmd_job_state != JOB_IDLE));
      assert (u_cmd.u_fetch.end_ready == (tad_cmd_job_state == JOB_END));
      if (tad_cmd_job_state == JOB_ABORT) begin
        assert (u_cmd.u_fetch.err_valid);
      end
      if (u_cmd.tad_cmd_chk_start) begin
        assert (tad_cmd_job_state == JOB_CHECK);
      end
      if (u_cmd.tad_cmd_chk_done) begin
        assert (u_cmd.u_check.chk_state == 4'd0);
        assert ((tad_cmd_job_state == JOB_CHECK) || (tad_cmd_job_state == JOB_ABORT));
      end
      if (u_cmd.u_check.chk_state != 4'd0) begin
        assert ((tad_cmd_job_state == JOB_CHECK) || (tad_cmd_job_state == JOB_ABORT));
      end
      if ((tad_cmd_job_state == JOB_ABORT) && (u_cmd.u_fetch.drain_count != 2'd0)) begin
        assert (u_cmd.u_check.chk_state == 4'd0);
      end

      // The check's job flags agree once it has passed its mode step
      assert (u_cmd.u_check.job_ew == job_ew);
      assert (u_cmd.tad_cmd_chk_mode != 2'd3);
      assert (!copy || (u_cmd.tad_cmd_chk_mode == 2'd0));
      if ((u_cmd.u_check.chk_state == 4'd0) || (u_cmd.u_check.chk_state >= 4'd7)) begin
        if (u_cmd.tad_cmd_chk_done || (tad_cmd_job_state == JOB_RUN)) begin
          assert (!u_cmd.tad_cmd_chk_b_once || (!u_cmd.tad_cmd_chk_bres && !job_ew));
        end
      end
      if (u_cmd.u_check.chk_state == 4'd9) begin
        assert (u_cmd.u_check.bad_unsup == (copy && (u_cmd.tad_cmd_chk_ares == u_cmd.tad_cmd_chk_cres)));
      end
      if ((u_cmd.tad_cmd_chk_done && (u_cmd.tad_cmd_chk_cause == 5'd0)) || (tad_cmd_job_state == JOB_RUN)) begin
        assert (!(copy && (u_cmd.tad_cmd_chk_ares == u_cmd.tad_cmd_chk_cres)));
      end
      if (u_cmd.u_check.chk_state >= 4'd7) begin
        assert (!u_cmd.tad_cmd_chk_b_once || (!u_cmd.tad_cmd_chk_bres && !job_ew));
      end

      // Between clean jobs nothing but reads is owed, unless the engine is fatal
      if (clean) begin
        for (int operand = 0; operand < 3; operand++) begin
          assert ((free_count[operand] + full_count[operand]) <= 3'd2);
        end
        if ((tad_cmd_job_state == JOB_FETCH_REQ) || (tad_cmd_job_state == JOB_FETCH_DATA) ||
            (tad_cmd_job_state == JOB_CHECK) || (tad_cmd_job_state == JOB_HOLD) ||
            (((tad_cmd_job_state == JOB_IDLE) || (tad_cmd_job_state == JOB_END)) && !tad_safe_fatal)) begin
          assert (owed_none);
        end
      end
      if (clean && (tad_cmd_job_state != JOB_RUN)) begin
        assert (!tad_cmd_tile_valid || (tad_cmd_job_state == JOB_ABORT));
        assert (!tad_cmd_wr_valid || (tad_cmd_job_state == JOB_ABORT));
      end

      // Engines against the job mode
      if (clean && (tad_cmd_job_state == JOB_RUN)) begin
        if (copy) begin
          assert (!u_cmd.u_seq.seq_active && !tad_cmd_tile_valid && !u_cmd.u_store.store_tiles);
          assert (!u_cmd.u_seq.a_held && !u_cmd.u_seq.b_held && !u_cmd.u_seq.b_rest_held && !u_cmd.u_seq.c_held);
          assert (u_cmd.u_seq.c_pending == 16'd0);
          assert ((a_owed == 4'd0) && (b_owed == 4'd0) && (c_owed == 16'd0));
          if (u_cmd.tad_cmd_chk_ares) begin
            assert (u_cmd.u_load.load_state == 3'd7);
            assert ((queue_count == 3'd0) && !tad_cmd_rd_valid);
            assert ((4'(u_cmd.u_store.store_copy) + 4'(tad_cmd_wr_valid) + 4'(u_cmd.u_store.outstanding)) <= 4'd1);
            assert (!u_cmd.tad_cmd_copy_finished || (!u_cmd.u_store.store_copy && !tad_cmd_wr_valid
                                                     && (u_cmd.u_store.outstanding == 3'd0)));
          end else begin
            assert (!u_cmd.u_store.store_copy && !tad_cmd_wr_valid && (u_cmd.u_store.outstanding == 3'd0));
            assert ((4'(queue_count) + 4'(tad_cmd_rd_valid) + 4'(u_cmd.u_load.load_state == 3'd1)) <= 4'd1);
            assert (!u_cmd.tad_cmd_copy_finished || ((queue_count == 3'd0) && !tad_cmd_rd_valid
                                                     && (u_cmd.u_load.load_state == 3'd7)));
          end
          assert ((u_cmd.u_load.load_state == 3'd1) || (u_cmd.u_load.load_state == 3'd7));
          assert (!read_a && !read_b && (queue_a == 4'd0) && (queue_b == 4'd0));
        end else begin
          assert (!u_cmd.u_store.store_copy);
          assert (u_cmd.u_load.load_state != 3'd1);
        end
        assert (!u_cmd.u_seq.a_held || stream_a);
        assert (!u_cmd.u_seq.c_held || stream_c);
        assert (!u_cmd.u_seq.b_held || u_cmd.tad_cmd_chk_b_once || (job_ew && stream_b));
        assert (!u_cmd.u_seq.b_rest_held || (u_cmd.tad_cmd_chk_b_once && stream_a && u_cmd.u_seq.b_held));
        if (u_cmd.tad_cmd_chk_b_once && !u_cmd.u_seq.b_held) begin
          assert (u_cmd.u_seq_walk.tad_cmd_walk_first_group);
        end
        if (tad_cmd_tile_valid && tad_cmd_tile_a_release) begin
          assert (stream_a || (job_ew && stream_b));
        end
        if (tad_cmd_tile_valid && tad_cmd_tile_b_release) begin
          assert (stream_b && !job_ew);
        end
        if (!stream_a && !(job_ew && stream_b)) begin
          assert (a_owed == 4'd0);
        end
        if (!(stream_b && !job_ew)) begin
          assert (b_owed == 4'd0);
        end
        assert (!u_cmd.u_load.b_rest_owed || (u_cmd.tad_cmd_chk_b_once && stream_a));
        assert ((u_cmd.u_load.load_state != 3'd2) || u_cmd.tad_cmd_chk_b_once);
        assert ((u_cmd.u_load.load_state != 3'd4) || stream_b);
        if (param_owed) begin
          assert (stream_b && !job_ew && !copy);
        end
        if (read_none && !copy) begin
          assert (param_owed && u_cmd.u_load.rd_is_b);
        end
        if (read_a || (queue_a != 4'd0)) begin
          assert (stream_a);
        end
        if (read_b || (queue_b != 4'd0)) begin
          assert (stream_b || u_cmd.tad_cmd_chk_b_once);
        end
        if (u_cmd.u_store.store_tiles || (tad_cmd_wr_valid && !copy)) begin
          assert (stream_c && !copy);
        end
        if (!stream_c && !copy) begin
          assert ((u_cmd.u_store.outstanding == 3'd0) && !tad_cmd_wr_valid);
        end
      end
      if (clean && (tad_cmd_job_state == JOB_RUN)) begin
        assert (rd_owed == {1'b0, queue_count});
        assert (slots_a == 8'd2);
        assert (slots_b == 8'd2);
        assert (u_cmd.u_seq.c_pending == c_owed + 16'(tad_cmd_tile_valid && tad_cmd_tile_c_done));
        assert (wr_owed == {1'b0, u_cmd.u_store.outstanding});
        if (stream_c && !copy) begin
          assert (slots_c == 17'd2);
          assert (!(tad_cmd_tile_valid && tad_cmd_tile_c_done && (u_cmd.u_seq.c_pending == 16'd0)));
        end else begin
          assert ((free_count[2] == 2'd2) && (full_count[2] == 2'd0) && !u_cmd.u_seq.c_held);
          assert (!u_cmd.u_store.store_tiles);
        end
        // A B run read that fills nothing is followed by its parameter read
        if (!copy) begin
          for (int entry = 0; entry < 8; entry++) begin
            if ((3'(entry) < queue_count) && !u_cmd.u_load.queue[3'(u_cmd.u_load.queue_rd + 3'(entry))][0]) begin
              if (3'(entry + 1) < queue_count) begin
                assert (u_cmd.u_load.queue[3'(u_cmd.u_load.queue_rd + 3'(entry + 1))] == 2'b11);
              end else begin
                assert (read_b || (param_owed && !tad_cmd_rd_valid));
              end
            end
          end
        end
      end
`endif
`ifdef FV_ABORT_RETURN
      // an aborted job has returned every slot by the time the engine is idle
      if (aborted && tad_cmd_idle) begin
        assert (slots_idle);
      end

      // Strengthening for the induction. The job flags agree with their
      // duplicates and the state, as in the job harness. The drain clears the
      // counts, and after an abort nothing changes them before the next run.
      assert (!tad_cmd_df_valid || (tad_cmd_job_state == JOB_FETCH_REQ));
      assert (u_cmd.u_fetch.job_open == u_cmd.u_fetch.u_flags.tad_safe_job_open_dup);
      assert (u_cmd.u_fetch.fetch_owed == u_cmd.u_fetch.u_flags.tad_safe_fetch_owed_dup);
      assert (!u_cmd.u_fetch.fetch_owed || (tad_cmd_job_state == JOB_FETCH_DATA) ||
              (tad_safe_fatal && ((tad_cmd_job_state == JOB_ABORT) || (tad_cmd_job_state == JOB_END))));
      assert (u_cmd.u_fetch.job_open == (tad_cmd_job_state != JOB_IDLE));
      assert (u_cmd.u_fetch.end_ready == (tad_cmd_job_state == JOB_END));
      assert (!tad_cmd_idle || (tad_cmd_job_state == JOB_IDLE) || (tad_cmd_job_state == JOB_FETCH_REQ));
      assert (!(aborted && (tad_cmd_job_state == JOB_HOLD)));
      if ((tad_cmd_job_state == JOB_ABORT) && (u_cmd.u_fetch.drain_count != 2'd0)) begin
        assert (slots_idle);
      end
      if (aborted && (tad_cmd_job_state != JOB_ABORT) && (tad_cmd_job_state != JOB_RUN)) begin
        assert (slots_idle);
      end
`endif
`ifdef FV_JOB_COVER
      // a clean job has taken an A and a B slot for LOAD
      cover (clean && slot_events[5] && slot_events[3]);

      // an abort of a job that had taken an A slot reaches idle
      cover (aborted && tad_cmd_idle && slot_events[5]);
`endif
    end
  end

endmodule
