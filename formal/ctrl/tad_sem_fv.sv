// Slot semaphores of the command processor
module tad_sem_fv (
    input logic clk,
    input logic rst_n
);

  `include "tad_defs.vh"

  localparam [2:0] JOB_RUN = 3'd4;
  localparam [2:0] JOB_ABORT = 3'd6;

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
  logic [3:0] c_owed;
  logic tile_fire;
  logic aborted;
  logic [1:0] free_count[0:2];
  logic [1:0] full_count[0:2];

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

  // What the units owe the command processor
  assign tile_fire = tad_cmd_tile_valid && tad_opf_tile_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed <= 4'd0;
      wr_owed <= 4'd0;
      a_owed <= 4'd0;
      b_owed <= 4'd0;
      c_owed <= 4'd0;
      aborted <= 1'b0;
    end else begin
      rd_owed <= rd_owed + {3'd0, tad_cmd_rd_valid && tad_dma_rd_ready} - {3'd0, tad_dma_rd_done};
      wr_owed <= wr_owed + {3'd0, tad_cmd_wr_valid && tad_dma_wr_ready} - {3'd0, tad_dma_wr_done};
      a_owed <= a_owed + {3'd0, tile_fire && tad_cmd_tile_a_release} - {3'd0, tad_opf_a_release};
      b_owed <= b_owed + {3'd0, tile_fire && tad_cmd_tile_b_release} - {3'd0, tad_opf_b_release};
      c_owed <= c_owed + {3'd0, tile_fire && tad_cmd_tile_c_done} - {3'd0, tad_ppu_c_done};
      if (tad_cmd_job_state == JOB_ABORT) begin
        aborted <= 1'b1;
      end else if (tad_cmd_job_state == JOB_RUN) begin
        aborted <= 1'b0;
      end
    end
  end

  // Environment
  always @(*) begin
    // one reset in the first cycle
    assume (rst_n == past_valid);

    // a done, release or c_done answers only a transfer or tile command that was handed over
    assume (!(tad_dma_rd_done && (rd_owed == 4'd0)));
    assume (!(tad_dma_wr_done && (wr_owed == 4'd0)));
    assume (!(tad_opf_a_release && (a_owed == 4'd0)));
    assume (!(tad_opf_b_release && (b_owed == 4'd0)));
    assume (!(tad_ppu_c_done && (c_owed == 4'd0)));

    // a unit reports idle only once it owes nothing
    assume (!(tad_opf_idle && ((a_owed != 4'd0) || (b_owed != 4'd0))));
    assume (!(tad_ppu_idle && (c_owed != 4'd0)));
    assume (!(tad_dma_idle && ((rd_owed != 4'd0) || (wr_owed != 4'd0))));
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && past_valid) begin
`ifdef FV_BOUNDS
      // no count goes below zero or above the two slots
      for (int operand = 0; operand < 3; operand++) begin
        assert (free_count[operand] <= 2'd2);
        assert (full_count[operand] <= 2'd2);
      end
`endif
`ifdef FV_ABORT_RETURN
      // an aborted job has returned every slot by the time the engine is idle
      if (aborted && tad_cmd_idle) begin
        for (int operand = 0; operand < 3; operand++) begin
          assert ((free_count[operand] == 2'd2) && (full_count[operand] == 2'd0));
        end
      end
`endif
    end
  end

endmodule
