// Command fetch and STORE engine alone, for equivalence proofs of STORE mutants.
// Every input the rest of tad_cmd would drive is left free here, so a proof
// on this harness also holds inside tad_cmd.
module tad_cmd_store_env (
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
    tad_dma_df_ready,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_opf_idle,
    tad_ppu_idle,
    tad_dma_idle,
    tad_cmd_chk_done,
    tad_cmd_chk_cause,
    tad_cmd_work_done,
    tad_cmd_chk_copy,
    tad_cmd_chk_ares,
    tad_cmd_chk_cres,
    tad_cmd_chk_a_addr,
    tad_cmd_chk_a_pix,
    tad_cmd_chk_a_line,
    tad_cmd_chk_c_addr,
    tad_cmd_chk_c_pix,
    tad_cmd_chk_c_line,
    tad_cmd_chk_c_rowbytes,
    tad_cmd_chk_out_h,
    tad_cmd_chk_tile_rows,
    tad_cmd_chk_coff_step,
    tad_cmd_chk_c_stg,
    tad_cmd_chk_c_slot,
    tad_cmd_chk_copy_len,
    tad_cmd_chk_copy_lines,
    tad_cmd_chk_copy_planes,
    tad_cmd_sem_c_full,
    tad_cmd_store_c_take,
    tad_cmd_store_c_free,
    tad_cmd_store_done,
    tad_cmd_store_copy_done,
    tad_cmd_wr_valid,
    tad_dma_wr_ready,
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride
);

  `include "tad_defs.vh"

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
  input wire tad_dma_df_ready;
  input wire tad_dma_df_beat_valid;
  input wire [127:0] tad_dma_df_beat;
  input wire tad_dma_df_beat_last;
  input wire [1:0] tad_dma_df_resp;
  input wire [1:0] tad_dma_rd_resp;
  input wire [39:0] tad_dma_rd_err_addr;
  input wire tad_dma_wr_done;
  input wire [1:0] tad_dma_wr_resp;
  input wire [39:0] tad_dma_wr_err_addr;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_dma_idle;
  input wire tad_cmd_chk_done;
  input wire [4:0] tad_cmd_chk_cause;
  input wire tad_cmd_work_done;
  input wire tad_cmd_chk_copy;
  input wire tad_cmd_chk_ares;
  input wire tad_cmd_chk_cres;
  input wire [39:0] tad_cmd_chk_a_addr;
  input wire [31:0] tad_cmd_chk_a_pix;
  input wire [31:0] tad_cmd_chk_a_line;
  input wire [39:0] tad_cmd_chk_c_addr;
  input wire [31:0] tad_cmd_chk_c_pix;
  input wire [31:0] tad_cmd_chk_c_line;
  input wire [19:0] tad_cmd_chk_c_rowbytes;
  input wire [15:0] tad_cmd_chk_out_h;
  input wire [8:0] tad_cmd_chk_tile_rows;
  input wire [39:0] tad_cmd_chk_coff_step;
  input wire [19:0] tad_cmd_chk_c_stg;
  input wire [19:0] tad_cmd_chk_c_slot;
  input wire [19:0] tad_cmd_chk_copy_len;
  input wire [15:0] tad_cmd_chk_copy_lines;
  input wire [15:0] tad_cmd_chk_copy_planes;
  input wire [1:0] tad_cmd_sem_c_full;
  output wire tad_cmd_store_c_take;
  output wire tad_cmd_store_c_free;
  output wire tad_cmd_store_done;
  output wire tad_cmd_store_copy_done;
  output wire tad_cmd_wr_valid;
  input wire tad_dma_wr_ready;
  output wire [39:0] tad_cmd_wr_dram;
  output wire [19:0] tad_cmd_wr_spm;
  output wire [19:0] tad_cmd_wr_len;
  output wire [15:0] tad_cmd_wr_lines;
  output wire [15:0] tad_cmd_wr_planes;
  output wire [31:0] tad_cmd_wr_dram_lstride;
  output wire [31:0] tad_cmd_wr_dram_pstride;
  output wire [19:0] tad_cmd_wr_spm_lstride;
  output wire [19:0] tad_cmd_wr_spm_pstride;

  wire tad_cmd_job_start;
  wire tad_cmd_job_run;

  tad_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_spm_filled(tad_spm_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_cmd_df_valid(),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_dma_idle(tad_dma_idle),
      .tad_cmd_chk_done(tad_cmd_chk_done),
      .tad_cmd_chk_cause(tad_cmd_chk_cause),
      .tad_cmd_work_done(tad_cmd_work_done),
      .tad_cmd_desc(),
      .tad_cmd_chk_start(),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_ring_head(),
      .tad_cmd_cur_index(),
      .tad_cmd_busy(),
      .tad_cmd_idle(),
      .tad_cmd_halted(),
      .tad_cmd_aborting(),
      .tad_cmd_job_done(),
      .tad_cmd_job_irq(),
      .tad_cmd_job_error(),
      .tad_cmd_job_cause(),
      .tad_cmd_job_index(),
      .tad_cmd_job_tag(),
      .tad_cmd_job_addr(),
      .tad_cmd_job_detail()
  );

  tad_cmd_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_chk_copy(tad_cmd_chk_copy),
      .tad_cmd_chk_ares(tad_cmd_chk_ares),
      .tad_cmd_chk_cres(tad_cmd_chk_cres),
      .tad_cmd_chk_a_addr(tad_cmd_chk_a_addr),
      .tad_cmd_chk_a_pix(tad_cmd_chk_a_pix),
      .tad_cmd_chk_a_line(tad_cmd_chk_a_line),
      .tad_cmd_chk_c_addr(tad_cmd_chk_c_addr),
      .tad_cmd_chk_c_pix(tad_cmd_chk_c_pix),
      .tad_cmd_chk_c_line(tad_cmd_chk_c_line),
      .tad_cmd_chk_c_rowbytes(tad_cmd_chk_c_rowbytes),
      .tad_cmd_chk_out_h(tad_cmd_chk_out_h),
      .tad_cmd_chk_tile_rows(tad_cmd_chk_tile_rows),
      .tad_cmd_chk_coff_step(tad_cmd_chk_coff_step),
      .tad_cmd_chk_c_stg(tad_cmd_chk_c_stg),
      .tad_cmd_chk_c_slot(tad_cmd_chk_c_slot),
      .tad_cmd_chk_copy_len(tad_cmd_chk_copy_len),
      .tad_cmd_chk_copy_lines(tad_cmd_chk_copy_lines),
      .tad_cmd_chk_copy_planes(tad_cmd_chk_copy_planes),
      .tad_cmd_sem_c_full(tad_cmd_sem_c_full),
      .tad_cmd_store_c_take(tad_cmd_store_c_take),
      .tad_cmd_store_c_free(tad_cmd_store_c_free),
      .tad_cmd_store_done(tad_cmd_store_done),
      .tad_cmd_store_copy_done(tad_cmd_store_copy_done),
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
      .tad_dma_wr_done(tad_dma_wr_done)
  );

endmodule
