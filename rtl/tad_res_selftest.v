// Start-up self-test sequencer. After the zero-fill, and on CTRL.SELFTEST
// while no job runs, it pushes a tile command of its own into tad_opf and
// holds the invert input of the residue checkers high, so every stage, the
// accumulator and the post-processor must report a mismatch. The same tile
// runs again as E4M3 for the float product checks, and then a depthwise row,
// an element-wise pair and three more element-wise B rows go through the
// element lanes, with their transport checks inverted too. It then sends one
// beat through both DMA data FIFOs with their transport checks inverted, and
// last flips one compared bit of each lockstep copy for a cycle.
// The all-word pulses of each unit set sticky fired bits, and the self-test
// passes when every reached checker has fired. Jobs see the scratchpad as
// unfilled until the sequence has ended. A run requested by software first
// waits a fixed time for rows of an aborted job to leave the datapath.
module tad_res_selftest (
    clk,
    rst_n,
    tad_spm_filled,
    tad_csr_selftest,
    tad_cmd_busy,
    tad_opf_tile_ready,
    tad_opf_idle,
    tad_ppu_idle,
    tad_array_st_column,
    tad_acc_st_all,
    tad_ppu_st_all,
    tad_ppu_st_elem,
    tad_spm_st_dma_all,
    tad_dma_st_w_all,
    tad_safe_lock_cmd_mismatch,
    tad_safe_lock_dma_mismatch,
    tad_safe_lock_agen_mismatch,
    tad_safe_lock_wb_mismatch,
    tad_safe_lock_issue_mismatch,
    tad_safe_lock_bload_mismatch,
    tad_safe_lock_pix_mismatch,
    tad_res_st_filled,
    tad_res_st_busy,
    tad_res_st_run,
    tad_res_st_tile_valid,
    tad_res_st_invert,
    tad_res_st_inv_fp,
    tad_res_st_fmt,
    tad_res_st_mode,
    tad_res_st_ew_op,
    tad_res_st_a_base,
    tad_res_st_in_c,
    tad_res_st_chunks,
    tad_res_st_passes,
    tad_res_st_b_ch_stride,
    tad_res_st_load_params,
    tad_res_st_first_run,
    tad_res_st_last_run,
    tad_res_st_dma_go,
    tad_res_st_dma_step,
    tad_res_st_lock_flip,
    tad_res_st_lock_step,
    tad_res_st_done,
    tad_res_st_pass,
    tad_res_st_fired,
    tad_res_st_fail,
    tad_res_st_irq
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"
  `include "tad_selftest.vh"

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_PUSH = 4'd1;
  localparam [3:0] STATE_RUN = 4'd2;
  localparam [3:0] STATE_SETTLE = 4'd3;
  localparam [3:0] STATE_END = 4'd4;
  localparam [3:0] STATE_DMA_GO = 4'd5;
  localparam [3:0] STATE_DMA_WAIT = 4'd6;
  localparam [3:0] STATE_DMA_SETTLE = 4'd7;
  localparam [3:0] STATE_LOCK_FLIP = 4'd8;
  localparam [3:0] STATE_LOCK_SETTLE = 4'd9;
  localparam [3:0] STATE_CLEAR = 4'd10;

  localparam [2:0] STEP_INT = 3'd0;
  localparam [2:0] STEP_FLOAT = 3'd1;
  localparam [2:0] STEP_DEPTHWISE = 3'd2;
  localparam [2:0] STEP_ELEMENT = 3'd3;
  localparam [2:0] STEP_SUB = 3'd4;
  localparam [2:0] STEP_MIN = 3'd5;
  localparam [2:0] STEP_MUL = 3'd6;

  localparam TIME_BITS = $clog2(TAD_ST_LIMIT + 1);
  localparam [TIME_BITS-1:0] TIME_LIMIT = TAD_ST_LIMIT;
  localparam [TIME_BITS-1:0] SETTLE_CYCLES = TAD_ST_SETTLE;
  localparam [TIME_BITS-1:0] CLEAR_CYCLES = TAD_ST_CLEAR - 1;
  localparam COLUMN_BITS = $clog2(TAD_ST_COLUMN_PULSES + 1);
  localparam [COLUMN_BITS-1:0] COLUMN_PULSES = TAD_ST_COLUMN_PULSES;
  localparam [1:0] ACC_PULSES = TAD_ST_ACC_PULSES;

  input wire clk;
  input wire rst_n;
  input wire tad_spm_filled;
  input wire tad_csr_selftest;
  input wire tad_cmd_busy;
  input wire tad_opf_tile_ready;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_array_st_column;
  input wire tad_acc_st_all;
  input wire tad_ppu_st_all;
  input wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;
  input wire tad_spm_st_dma_all;
  input wire tad_dma_st_w_all;
  input wire tad_safe_lock_cmd_mismatch;
  input wire tad_safe_lock_dma_mismatch;
  input wire tad_safe_lock_agen_mismatch;
  input wire tad_safe_lock_wb_mismatch;
  input wire tad_safe_lock_issue_mismatch;
  input wire tad_safe_lock_bload_mismatch;
  input wire tad_safe_lock_pix_mismatch;
  output wire tad_res_st_filled;
  output wire tad_res_st_busy;
  output wire tad_res_st_run;
  output wire tad_res_st_tile_valid;
  output wire tad_res_st_invert;
  output wire tad_res_st_inv_fp;
  output wire [3:0] tad_res_st_fmt;
  output wire [1:0] tad_res_st_mode;
  output wire [2:0] tad_res_st_ew_op;
  output wire [19:0] tad_res_st_a_base;
  output wire [15:0] tad_res_st_in_c;
  output wire [11:0] tad_res_st_chunks;
  output wire [15:0] tad_res_st_passes;
  output wire [19:0] tad_res_st_b_ch_stride;
  output wire tad_res_st_load_params;
  output wire tad_res_st_first_run;
  output wire tad_res_st_last_run;
  output wire tad_res_st_dma_go;
  output wire tad_res_st_dma_step;
  output wire [6:0] tad_res_st_lock_flip;
  output wire tad_res_st_lock_step;
  output wire tad_res_st_done;
  output wire tad_res_st_pass;
  output wire [TAD_ST_BITS-1:0] tad_res_st_fired;
  output wire tad_res_st_fail;
  output wire tad_res_st_irq;

  reg [3:0] tad_res_st_state;
  reg tad_res_st_startup;
  reg tad_res_st_by_csr;
  reg tad_res_st_worked;
  reg [2:0] tad_res_st_step;
  reg tad_res_st_second;
  reg [COLUMN_BITS-1:0] tad_res_st_fp_columns;
  reg [TIME_BITS-1:0] tad_res_st_time;
  reg [TIME_BITS-1:0] tad_res_st_settle;
  reg [COLUMN_BITS-1:0] tad_res_st_columns;
  reg [1:0] tad_res_st_acc_seen;
  reg tad_res_st_cmd_seen;
  reg tad_res_st_agen_seen;
  reg tad_res_st_wb_seen;
  reg tad_res_st_issue_seen;
  reg tad_res_st_bload_seen;
  reg tad_res_st_pix_seen;
  reg [TAD_ST_ELEM_SUM-1:0] tad_res_st_elem_seen;
  reg tad_res_st_diff_max_seen;
  reg tad_res_st_diff_min_seen;
  reg tad_res_st_sum_add_seen;
  reg [1:0] tad_res_st_sum_pair_seen;
  reg tad_res_st_sum_sub_seen;
  reg tad_res_st_sum_min_seen;
  reg tad_res_st_sum_mul_seen;
  reg [TAD_ST_BITS-1:0] tad_res_st_fired_q;
  reg tad_res_st_done_q;
  reg tad_res_st_pass_q;
  reg tad_res_st_fail_q;
  reg tad_res_st_irq_q;

  wire tad_res_st_start;
  wire tad_res_st_timeout;
  wire tad_res_st_quiet;
  wire [TAD_ST_BITS-1:0] tad_res_st_fired_next;
  wire tad_res_st_all_fired;
  wire tad_res_st_float;
  wire tad_res_st_lane;
  wire tad_res_st_ew_group;
  wire tad_res_st_b_only;
  wire tad_res_st_tile_step;
  wire tad_res_st_b_command;
  wire tad_res_st_elem_fired;

  // Start after the zero-fill, or on request with no job in the engine
  assign tad_res_st_start = (tad_res_st_state == STATE_IDLE) && tad_spm_filled &&
      (tad_res_st_startup || (tad_csr_selftest && !tad_cmd_busy));

  // tad_cmd decides a fetch from this in the same cycle, so the request
  // itself already holds it off
  assign tad_res_st_filled = tad_spm_filled && !tad_res_st_startup &&
      (tad_res_st_state == STATE_IDLE) && !tad_csr_selftest;

  assign tad_res_st_timeout = (tad_res_st_time == TIME_LIMIT);
  assign tad_res_st_quiet = tad_opf_idle && tad_ppu_idle;

  assign tad_res_st_float = (tad_res_st_step == STEP_FLOAT);
  assign tad_res_st_lane = (tad_res_st_step >= STEP_DEPTHWISE);
  assign tad_res_st_ew_group = (tad_res_st_step >= STEP_ELEMENT);
  assign tad_res_st_b_only = (tad_res_st_step > STEP_ELEMENT);
  assign tad_res_st_tile_step = (tad_res_st_state == STATE_PUSH) ||
      (tad_res_st_state == STATE_RUN) || (tad_res_st_state == STATE_SETTLE);
  assign tad_res_st_b_command = tad_res_st_b_only ||
      ((tad_res_st_step == STEP_ELEMENT) && tad_res_st_second);

  // Every lane check, and the result check on each of the six operations.
  // The pair gives two result pulses, the pass of its A row and the maximum.
  assign tad_res_st_elem_fired = (&tad_res_st_elem_seen) && tad_res_st_diff_max_seen &&
      tad_res_st_diff_min_seen && tad_res_st_sum_add_seen && (tad_res_st_sum_pair_seen == 2'd2) &&
      tad_res_st_sum_sub_seen && tad_res_st_sum_min_seen && tad_res_st_sum_mul_seen;

  // Fired bits
  assign tad_res_st_fired_next[TAD_ST_ARRAY_INT] = (tad_res_st_columns == COLUMN_PULSES);
  assign tad_res_st_fired_next[TAD_ST_ACC] = (tad_res_st_acc_seen == ACC_PULSES);
  assign tad_res_st_fired_next[TAD_ST_PPU] = tad_res_st_fired_q[TAD_ST_PPU] | tad_ppu_st_all;
  assign tad_res_st_fired_next[TAD_ST_ARRAY_FP] = (tad_res_st_fp_columns == COLUMN_PULSES);
  assign tad_res_st_fired_next[TAD_ST_DMA_RD] = tad_res_st_fired_q[TAD_ST_DMA_RD] | tad_spm_st_dma_all;
  assign tad_res_st_fired_next[TAD_ST_DMA_WR] = tad_res_st_fired_q[TAD_ST_DMA_WR] | tad_dma_st_w_all;
  assign tad_res_st_fired_next[TAD_ST_LOCK_CMD] = tad_res_st_cmd_seen && tad_res_st_agen_seen &&
      tad_res_st_wb_seen && tad_res_st_issue_seen && tad_res_st_bload_seen &&
      tad_res_st_pix_seen;
  assign tad_res_st_fired_next[TAD_ST_LOCK_DMA] = tad_res_st_fired_q[TAD_ST_LOCK_DMA] |
      (tad_res_st_lock_step && tad_safe_lock_dma_mismatch);
  assign tad_res_st_fired_next[TAD_ST_ELEM] = tad_res_st_elem_fired;

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_st_state <= STATE_IDLE;
      tad_res_st_startup <= 1'b1;
      tad_res_st_by_csr <= 1'b0;
      tad_res_st_worked <= 1'b0;
      tad_res_st_step <= STEP_INT;
      tad_res_st_second <= 1'b0;
      tad_res_st_time <= {TIME_BITS{1'b0}};
      tad_res_st_settle <= {TIME_BITS{1'b0}};
    end else begin
      if (tad_res_st_state != STATE_IDLE && !tad_res_st_timeout) begin
        tad_res_st_time <= tad_res_st_time + 1'b1;
      end

      case (tad_res_st_state)
        STATE_IDLE: begin
          if (tad_res_st_start) begin
            tad_res_st_state <= tad_res_st_startup ? STATE_PUSH : STATE_CLEAR;
            tad_res_st_settle <= {TIME_BITS{1'b0}};
            tad_res_st_by_csr <= !tad_res_st_startup;
            tad_res_st_startup <= 1'b0;
            tad_res_st_worked <= 1'b0;
            tad_res_st_step <= STEP_INT;
            tad_res_st_second <= 1'b0;
            tad_res_st_time <= {TIME_BITS{1'b0}};
          end
        end

        // A requested run may follow a fatal entry that ended its job with
        // rows still in the array and the lanes, so it waits them out. The
        // wait is fixed, so the length does not depend on when it started.
        STATE_CLEAR: begin
          tad_res_st_settle <= tad_res_st_settle + 1'b1;
          if (tad_res_st_settle == CLEAR_CYCLES) begin
            tad_res_st_state <= STATE_PUSH;
          end
        end

        // The element-wise pair is two commands, the A pass and the B pass
        STATE_PUSH: begin
          if (tad_res_st_timeout) begin
            tad_res_st_state <= STATE_END;
          end else if (tad_opf_tile_ready && tad_res_st_step == STEP_ELEMENT &&
                       !tad_res_st_second) begin
            tad_res_st_second <= 1'b1;
          end else if (tad_opf_tile_ready) begin
            tad_res_st_state <= STATE_RUN;
          end
        end

        // The idle flags may still show the quiet of before the push, so
        // the end waits until tad_opf has been seen busy
        STATE_RUN: begin
          if (!tad_opf_idle) begin
            tad_res_st_worked <= 1'b1;
          end
          if (tad_res_st_timeout) begin
            tad_res_st_state <= STATE_END;
          end else if (tad_res_st_quiet && tad_res_st_worked) begin
            tad_res_st_state  <= STATE_SETTLE;
            tad_res_st_settle <= {TIME_BITS{1'b0}};
          end
        end

        // The integer tile runs once more as the float tile, and then the
        // lane steps follow
        STATE_SETTLE: begin
          tad_res_st_settle <= tad_res_st_settle + 1'b1;
          if (tad_res_st_settle == SETTLE_CYCLES && tad_res_st_step != STEP_MUL) begin
            tad_res_st_state  <= STATE_PUSH;
            tad_res_st_step   <= tad_res_st_step + 1'b1;
            tad_res_st_worked <= 1'b0;
          end else if (tad_res_st_settle == SETTLE_CYCLES) begin
            tad_res_st_state <= STATE_DMA_GO;
          end
        end

        STATE_DMA_GO: begin
          tad_res_st_state <= STATE_DMA_WAIT;
        end

        STATE_DMA_WAIT: begin
          if (tad_res_st_timeout || (tad_res_st_fired_q[TAD_ST_DMA_RD] &&
                                     tad_res_st_fired_q[TAD_ST_DMA_WR])) begin
            tad_res_st_state  <= STATE_DMA_SETTLE;
            tad_res_st_settle <= {TIME_BITS{1'b0}};
          end
        end

        STATE_DMA_SETTLE: begin
          tad_res_st_settle <= tad_res_st_settle + 1'b1;
          if (tad_res_st_settle == SETTLE_CYCLES) begin
            tad_res_st_state <= STATE_LOCK_FLIP;
          end
        end

        STATE_LOCK_FLIP: begin
          tad_res_st_state  <= STATE_LOCK_SETTLE;
          tad_res_st_settle <= {TIME_BITS{1'b0}};
        end

        STATE_LOCK_SETTLE: begin
          tad_res_st_settle <= tad_res_st_settle + 1'b1;
          if (tad_res_st_settle == SETTLE_CYCLES) begin
            tad_res_st_state <= STATE_END;
          end
        end

        default: begin
          tad_res_st_state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Fired bits and pulse counts, cleared at the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_st_columns <= {COLUMN_BITS{1'b0}};
      tad_res_st_fp_columns <= {COLUMN_BITS{1'b0}};
      tad_res_st_acc_seen <= 2'd0;
      tad_res_st_cmd_seen <= 1'b0;
      tad_res_st_agen_seen <= 1'b0;
      tad_res_st_wb_seen <= 1'b0;
      tad_res_st_issue_seen <= 1'b0;
      tad_res_st_bload_seen <= 1'b0;
      tad_res_st_pix_seen <= 1'b0;
      tad_res_st_elem_seen <= {TAD_ST_ELEM_SUM{1'b0}};
      tad_res_st_diff_max_seen <= 1'b0;
      tad_res_st_diff_min_seen <= 1'b0;
      tad_res_st_sum_add_seen <= 1'b0;
      tad_res_st_sum_pair_seen <= 2'd0;
      tad_res_st_sum_sub_seen <= 1'b0;
      tad_res_st_sum_min_seen <= 1'b0;
      tad_res_st_sum_mul_seen <= 1'b0;
      tad_res_st_fired_q <= {TAD_ST_BITS{1'b0}};
    end else if (tad_res_st_start) begin
      tad_res_st_columns <= {COLUMN_BITS{1'b0}};
      tad_res_st_fp_columns <= {COLUMN_BITS{1'b0}};
      tad_res_st_acc_seen <= 2'd0;
      tad_res_st_cmd_seen <= 1'b0;
      tad_res_st_agen_seen <= 1'b0;
      tad_res_st_wb_seen <= 1'b0;
      tad_res_st_issue_seen <= 1'b0;
      tad_res_st_bload_seen <= 1'b0;
      tad_res_st_pix_seen <= 1'b0;
      tad_res_st_elem_seen <= {TAD_ST_ELEM_SUM{1'b0}};
      tad_res_st_diff_max_seen <= 1'b0;
      tad_res_st_diff_min_seen <= 1'b0;
      tad_res_st_sum_add_seen <= 1'b0;
      tad_res_st_sum_pair_seen <= 2'd0;
      tad_res_st_sum_sub_seen <= 1'b0;
      tad_res_st_sum_min_seen <= 1'b0;
      tad_res_st_sum_mul_seen <= 1'b0;
      tad_res_st_fired_q <= {TAD_ST_BITS{1'b0}};
    end else if (tad_res_st_run) begin
      if (tad_array_st_column && tad_res_st_step == STEP_INT &&
          tad_res_st_columns != COLUMN_PULSES) begin
        tad_res_st_columns <= tad_res_st_columns + 1'b1;
      end
      if (tad_array_st_column && tad_res_st_float && tad_res_st_fp_columns != COLUMN_PULSES) begin
        tad_res_st_fp_columns <= tad_res_st_fp_columns + 1'b1;
      end
      if (tad_acc_st_all && tad_res_st_acc_seen != ACC_PULSES) begin
        tad_res_st_acc_seen <= tad_res_st_acc_seen + 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_cmd_mismatch) begin
        tad_res_st_cmd_seen <= 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_agen_mismatch) begin
        tad_res_st_agen_seen <= 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_wb_mismatch) begin
        tad_res_st_wb_seen <= 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_issue_mismatch) begin
        tad_res_st_issue_seen <= 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_bload_mismatch) begin
        tad_res_st_bload_seen <= 1'b1;
      end
      if (tad_res_st_lock_step && tad_safe_lock_pix_mismatch) begin
        tad_res_st_pix_seen <= 1'b1;
      end

      // Lane rows run one step at a time, so a pulse belongs to the step
      tad_res_st_elem_seen <= tad_res_st_elem_seen | tad_ppu_st_elem[TAD_ST_ELEM_SUM-1:0];
      if (tad_ppu_st_elem[TAD_ST_ELEM_DIFF] && tad_res_st_step == STEP_ELEMENT) begin
        tad_res_st_diff_max_seen <= 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_DIFF] && tad_res_st_step == STEP_MIN) begin
        tad_res_st_diff_min_seen <= 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_SUM] && tad_res_st_step == STEP_DEPTHWISE) begin
        tad_res_st_sum_add_seen <= 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_SUM] && tad_res_st_step == STEP_ELEMENT &&
          tad_res_st_sum_pair_seen != 2'd2) begin
        tad_res_st_sum_pair_seen <= tad_res_st_sum_pair_seen + 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_SUM] && tad_res_st_step == STEP_SUB) begin
        tad_res_st_sum_sub_seen <= 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_SUM] && tad_res_st_step == STEP_MIN) begin
        tad_res_st_sum_min_seen <= 1'b1;
      end
      if (tad_ppu_st_elem[TAD_ST_ELEM_SUM] && tad_res_st_step == STEP_MUL) begin
        tad_res_st_sum_mul_seen <= 1'b1;
      end
      tad_res_st_fired_q <= tad_res_st_fired_next;
    end
  end

  // Result
  assign tad_res_st_all_fired = ((tad_res_st_fired_q & TAD_ST_REACHED) == TAD_ST_REACHED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_st_done_q <= 1'b0;
      tad_res_st_pass_q <= 1'b0;
      tad_res_st_fail_q <= 1'b0;
      tad_res_st_irq_q  <= 1'b0;
    end else begin
      tad_res_st_fail_q <= 1'b0;
      tad_res_st_irq_q  <= 1'b0;
      if (tad_res_st_start) begin
        tad_res_st_done_q <= 1'b0;
        tad_res_st_pass_q <= 1'b0;
      end else if (tad_res_st_state == STATE_END) begin
        tad_res_st_done_q <= 1'b1;
        tad_res_st_pass_q <= tad_res_st_all_fired;
        tad_res_st_fail_q <= !tad_res_st_all_fired;
        tad_res_st_irq_q  <= tad_res_st_by_csr;
      end
    end
  end

  // The checkers and the datapath configuration stay with the job until the
  // wait is over
  assign tad_res_st_busy = (tad_res_st_state != STATE_IDLE);
  assign tad_res_st_run = tad_res_st_busy && (tad_res_st_state != STATE_CLEAR);
  assign tad_res_st_tile_valid = (tad_res_st_state == STATE_PUSH) && !tad_res_st_timeout;
  assign tad_res_st_invert = tad_res_st_run;
  assign tad_res_st_inv_fp = tad_res_st_float && tad_res_st_tile_step;
  assign tad_res_st_fmt = tad_res_st_float ? TAD_FMT_E4M3 : TAD_FMT_INT8;

  // Tile command of the current step
  assign tad_res_st_mode = !tad_res_st_tile_step ? TAD_MODE_ARRAY
      : (tad_res_st_step == STEP_DEPTHWISE) ? TAD_MODE_DW
      : tad_res_st_ew_group ? TAD_MODE_EW : TAD_MODE_ARRAY;
  assign tad_res_st_a_base = tad_res_st_b_command ? TAD_ST_EW_B_BASE : TAD_ST_A_BASE;
  assign tad_res_st_in_c = tad_res_st_lane ? TAD_ST_LANE_IN_C : TAD_ST_IN_C;
  assign tad_res_st_chunks = tad_res_st_lane ? TAD_ST_LANE_CHUNKS : TAD_ST_CHUNKS;
  assign tad_res_st_passes = tad_res_st_lane ? TAD_ST_LANE_PASSES : TAD_ST_PASSES;
  assign tad_res_st_b_ch_stride = tad_res_st_lane ? TAD_ST_LANE_CH_STRIDE : TAD_ST_B_CH_STRIDE;
  assign tad_res_st_ew_op = (tad_res_st_step == STEP_SUB) ? TAD_EW_SUB
      : (tad_res_st_step == STEP_MIN) ? TAD_EW_MIN
      : (tad_res_st_step == STEP_MUL) ? TAD_EW_MUL : TAD_EW_MAX;
  assign tad_res_st_load_params = !tad_res_st_ew_group;
  assign tad_res_st_first_run = !tad_res_st_b_command;
  assign tad_res_st_last_run = (tad_res_st_step != STEP_ELEMENT) || tad_res_st_second;
  assign tad_res_st_dma_go = (tad_res_st_state == STATE_DMA_GO);
  assign tad_res_st_dma_step = (tad_res_st_state == STATE_DMA_GO) || (tad_res_st_state == STATE_DMA_WAIT)
                             || (tad_res_st_state == STATE_DMA_SETTLE);

  // The flipped bit reaches the comparator output one cycle later, and
  // tad_safe ignores lockstep mismatches for the whole step
  assign tad_res_st_lock_flip = {7{tad_res_st_state == STATE_LOCK_FLIP}};
  assign tad_res_st_lock_step = (tad_res_st_state == STATE_LOCK_FLIP) ||
      (tad_res_st_state == STATE_LOCK_SETTLE);
  assign tad_res_st_done = tad_res_st_done_q;
  assign tad_res_st_pass = tad_res_st_pass_q;
  assign tad_res_st_fired = tad_res_st_fired_q;
  assign tad_res_st_fail = tad_res_st_fail_q;
  assign tad_res_st_irq = tad_res_st_irq_q;

endmodule
