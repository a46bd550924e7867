// B and parameter loader. For each tile command it loads the parameter block
// into the idle post-processor half (with load_params), then for each pass
// reads one 32-byte B row per channel into the idle half of the B buffer.
// A half is claimed only once its last row has left the array (B) or the
// post-processor (parameters), which the issue side reports. Values that
// move on a scratchpad grant are worked out a cycle early, so the grant only
// selects them. A depthwise pass reads the same weight rows on every pass and
// sends only the word holding its tap to the lanes, and an element-wise
// command reads nothing and only steps the half.
module tad_opf_bload (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_mode,
    tad_opf_bload_cmd_avail,
    tad_opf_bload_b_base,
    tad_opf_bload_ch_stride,
    tad_opf_bload_param_addr,
    tad_opf_bload_load_params,
    tad_opf_bload_pass_count,
    tad_opf_bload_chunks,
    tad_opf_bload_chunk0,
    tad_opf_bload_in_c,
    tad_opf_bload_release,
    tad_opf_bload_cmd_done,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
    tad_opf_issue_fire,
    tad_opf_issue_bsel,
    tad_opf_issue_psel,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_opf_spmb_req,
    tad_opf_spmb_addr,
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_spm_b_rdata,
    tad_spm_b_rres,
    tad_opf_bload_wr_valid,
    tad_opf_bload_wr_half,
    tad_opf_bload_wr_chan,
    tad_opf_bload_wr_data,
    tad_opf_bload_wr_res,
    tad_opf_param_valid,
    tad_opf_param_half,
    tad_opf_param_index,
    tad_opf_param_data,
    tad_opf_param_res,
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_lane_w_word,
    tad_opf_lane_w_res,
    tad_opf_bload_b_release,
    tad_opf_bload_alarm,
    tad_opf_bload_busy
);

  `include "tad_defs.vh"

  localparam [2:0] BLOAD_IDLE = 3'd0;
  localparam [2:0] BLOAD_PARAM_WAIT = 3'd1;
  localparam [2:0] BLOAD_PARAM_READ = 3'd2;
  localparam [2:0] BLOAD_PASS_WAIT = 3'd3;
  localparam [2:0] BLOAD_PASS_READ = 3'd4;
  localparam PARAM_ROWS = TAD_CHANNELS / 4;
  localparam TIMER_BITS = 7;
  localparam [TIMER_BITS-1:0] B_HOLD = TAD_ARRAY_OUT - 1;
  localparam [TIMER_BITS-1:0] P_HOLD = TAD_PPU_OUT;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire tad_opf_bload_cmd_avail;
  input wire [19:0] tad_opf_bload_b_base;
  input wire [19:0] tad_opf_bload_ch_stride;
  input wire [19:0] tad_opf_bload_param_addr;
  input wire tad_opf_bload_load_params;
  input wire [15:0] tad_opf_bload_pass_count;
  input wire [11:0] tad_opf_bload_chunks;
  input wire [11:0] tad_opf_bload_chunk0;
  input wire [15:0] tad_opf_bload_in_c;
  input wire tad_opf_bload_release;
  output reg tad_opf_bload_cmd_done;
  output reg tad_opf_bload_psel_valid;
  output reg tad_opf_bload_psel;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_bsel;
  input wire tad_opf_issue_psel;
  input wire tad_opf_issue_pass_end;
  input wire tad_opf_issue_cmd_end;
  output reg [1:0] tad_opf_bload_b_loaded;
  output reg [1:0] tad_opf_bload_p_loaded;
  output reg tad_opf_spmb_req;
  output reg [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  input wire tad_spm_b_gnt;
  input wire tad_spm_b_rvalid;
  input wire [255:0] tad_spm_b_rdata;
  input wire [15:0] tad_spm_b_rres;
  output wire tad_opf_bload_wr_valid;
  output wire tad_opf_bload_wr_half;
  output wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  output wire [255:0] tad_opf_bload_wr_data;
  output wire [15:0] tad_opf_bload_wr_res;
  output reg tad_opf_param_valid;
  output reg tad_opf_param_half;
  output reg [2:0] tad_opf_param_index;
  output reg [255:0] tad_opf_param_data;
  output reg [15:0] tad_opf_param_res;
  output reg tad_opf_lane_w_valid;
  output reg tad_opf_lane_w_half;
  output reg [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  output reg [1:0] tad_opf_lane_w_byte;
  output reg [TAD_WORD_BITS-1:0] tad_opf_lane_w_word;
  output reg [TAD_RES_BITS-1:0] tad_opf_lane_w_res;
  output reg tad_opf_bload_b_release;
  output reg tad_opf_bload_alarm;
  output wire tad_opf_bload_busy;

  reg [2:0] tad_opf_bload_state;
  reg [19:0] tad_opf_bload_pass_addr;
  reg [TAD_SPM_ROW_AW-1:0] tad_opf_bload_read_row;
  reg [TAD_CH_BITS:0] tad_opf_bload_index;
  reg [15:0] tad_opf_bload_pass;
  reg [11:0] tad_opf_bload_chunk;
  reg signed [19:0] tad_opf_bload_left;
  reg tad_opf_bload_half;

  // Precomputed steps
  reg [19:0] tad_opf_bload_read_ahead;
  reg tad_opf_bload_read_same;
  reg [19:0] tad_opf_bload_pass_addr_next;
  reg [15:0] tad_opf_bload_pass_next;
  reg [11:0] tad_opf_bload_chunk_next;
  reg signed [19:0] tad_opf_bload_left_next;

  // Half ownership
  reg [1:0] tad_opf_bload_b_claimed;
  reg [TIMER_BITS-1:0] tad_opf_bload_b_timer[0:1];
  reg [TIMER_BITS-1:0] tad_opf_bload_p_timer[0:1];
  reg [2:0] tad_opf_bload_p_users[0:1];

  // Request slot tags
  reg tad_opf_bload_drop;
  reg tad_opf_bload_slot_param;
  reg tad_opf_bload_slot_half;
  reg [TAD_CH_BITS-1:0] tad_opf_bload_slot_index;
  reg [6:0] tad_opf_bload_slot_nibbles;
  reg tad_opf_bload_slot_last;
  reg tad_opf_bload_slot_release;
  reg [4:0] tad_opf_bload_slot_tap;

  // Delay line matching the read latency
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_valid;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_param;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_half;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_last;
  reg [TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_release;
  reg [TAD_CH_BITS*TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_index;
  reg [7*TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_nibbles;
  reg [5*TAD_SPM_RD_LAT-1:0] tad_opf_bload_tag_tap;

  // Return register
  reg tad_opf_bload_valid_s1;
  reg tad_opf_bload_unexpected;
  reg tad_opf_bload_param_s1;
  reg tad_opf_bload_half_s1;
  reg tad_opf_bload_last_s1;
  reg tad_opf_bload_release_s1;
  reg [TAD_CH_BITS-1:0] tad_opf_bload_index_s1;
  reg [6:0] tad_opf_bload_nibbles_s1;
  reg [4:0] tad_opf_bload_tap_s1;
  reg [255:0] tad_opf_bload_data_s1;
  reg [15:0] tad_opf_bload_res_s1;

  wire [4:0] tad_opf_bload_elem_shift;
  wire [19:0] tad_opf_bload_read_step;
  wire tad_opf_bload_last_chunk;
  wire [6:0] tad_opf_bload_nibbles;
  wire tad_opf_bload_target;
  wire [1:0] tad_opf_bload_b_free;
  wire [1:0] tad_opf_bload_p_free;
  wire tad_opf_bload_reading;
  wire tad_opf_bload_last_read;
  wire tad_opf_bload_load;
  wire tad_opf_bload_alloc;
  wire tad_opf_bload_last_pass;
  wire tad_opf_bload_claim_b;
  wire tad_opf_bload_claim_p;
  wire [255:0] tad_opf_bload_mask;
  wire [255:0] tad_opf_bload_masked;
  wire [15:0] tad_opf_bload_raw_res;
  wire [15:0] tad_opf_bload_masked_res;
  wire tad_opf_bload_dw;
  wire tad_opf_bload_ew;

  assign tad_opf_bload_elem_shift = (tad_cmd_cfg_afmt == TAD_FMT_INT4) ? 5'd6
      : ((tad_cmd_cfg_afmt == TAD_FMT_BF16) || (tad_cmd_cfg_afmt == TAD_FMT_FP16)) ? 5'd4 : 5'd5;

  tad_opf_nibbles u_nibbles (
      .tad_cmd_cfg_afmt     (tad_cmd_cfg_afmt),
      .tad_opf_nibbles_left (tad_opf_bload_left),
      .tad_opf_nibbles_count(tad_opf_bload_nibbles)
  );

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_free
      assign tad_opf_bload_b_free[h] = !tad_opf_bload_b_claimed[h]
          && (tad_opf_bload_b_timer[h] == {TIMER_BITS{1'b0}});
      assign tad_opf_bload_p_free[h] = (tad_opf_bload_p_users[h] == 3'd0)
          && (tad_opf_bload_p_timer[h] == {TIMER_BITS{1'b0}});
    end
  endgenerate

  assign tad_opf_bload_dw = (tad_cmd_cfg_mode == TAD_MODE_DW);
  assign tad_opf_bload_ew = (tad_cmd_cfg_mode == TAD_MODE_EW);
  assign tad_opf_bload_target = !tad_opf_bload_psel;
  assign tad_opf_bload_claim_p = (tad_opf_bload_state == BLOAD_PARAM_WAIT) && !tad_cmd_flush
      && tad_opf_bload_p_free[tad_opf_bload_target];
  assign tad_opf_bload_claim_b = (tad_opf_bload_state == BLOAD_PASS_WAIT) && !tad_cmd_flush
      && tad_opf_bload_b_free[tad_opf_bload_half];
  assign tad_opf_bload_reading = (tad_opf_bload_state == BLOAD_PARAM_READ)
      || (tad_opf_bload_state == BLOAD_PASS_READ);
  assign tad_opf_bload_last_read = (tad_opf_bload_state == BLOAD_PARAM_READ)
      ? (tad_opf_bload_index == PARAM_ROWS - 1) : (tad_opf_bload_index == TAD_CHANNELS - 1);
  assign tad_opf_bload_last_pass = (tad_opf_bload_pass == tad_opf_bload_pass_count - 16'd1);
  assign tad_opf_bload_load = tad_opf_bload_reading && !tad_cmd_flush
      && (!tad_opf_spmb_req || tad_spm_b_gnt);
  assign tad_opf_bload_alloc = tad_opf_spmb_req && tad_spm_b_gnt && !tad_opf_bload_drop;
  assign tad_opf_bload_busy = (tad_opf_bload_state != BLOAD_IDLE) || tad_opf_spmb_req
      || (|tad_opf_bload_tag_valid) || tad_opf_bload_valid_s1 || tad_opf_param_valid
      || tad_opf_lane_w_valid;

  // Command and pass sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_bload_state <= BLOAD_IDLE;
      tad_opf_bload_cmd_done <= 1'b0;
      tad_opf_bload_psel_valid <= 1'b0;
      tad_opf_bload_psel <= 1'b0;
      tad_opf_bload_half <= 1'b0;
      tad_opf_bload_index <= {(TAD_CH_BITS + 1) {1'b0}};
      tad_opf_bload_pass <= 16'd0;
      tad_opf_bload_chunk <= 12'd0;
    end else begin
      tad_opf_bload_cmd_done   <= 1'b0;
      tad_opf_bload_psel_valid <= 1'b0;
      if (tad_cmd_flush) begin
        tad_opf_bload_state <= BLOAD_IDLE;
        tad_opf_bload_half  <= 1'b0;
      end else begin
        case (tad_opf_bload_state)
          BLOAD_IDLE: begin
            if (tad_opf_bload_cmd_avail && !tad_opf_bload_cmd_done) begin
              tad_opf_bload_pass  <= 16'd0;
              tad_opf_bload_chunk <= tad_opf_bload_chunk0;
              if (tad_opf_bload_ew) begin
                // One half step per pass keeps the halves in line with issue
                tad_opf_bload_half <= tad_opf_bload_half ^ tad_opf_bload_pass_count[0];
                tad_opf_bload_psel_valid <= 1'b1;
                tad_opf_bload_cmd_done <= 1'b1;
              end else if (tad_opf_bload_load_params) begin
                tad_opf_bload_state <= BLOAD_PARAM_WAIT;
              end else begin
                tad_opf_bload_psel_valid <= 1'b1;
                tad_opf_bload_state <= BLOAD_PASS_WAIT;
              end
            end
          end
          BLOAD_PARAM_WAIT: begin
            if (tad_opf_bload_claim_p) begin
              tad_opf_bload_psel <= tad_opf_bload_target;
              tad_opf_bload_psel_valid <= 1'b1;
              tad_opf_bload_index <= {(TAD_CH_BITS + 1) {1'b0}};
              tad_opf_bload_state <= BLOAD_PARAM_READ;
            end
          end
          BLOAD_PASS_WAIT: begin
            if (tad_opf_bload_claim_b) begin
              tad_opf_bload_index <= {(TAD_CH_BITS + 1) {1'b0}};
              tad_opf_bload_state <= BLOAD_PASS_READ;
            end
          end
          BLOAD_PARAM_READ: begin
            if (tad_opf_bload_load) begin
              tad_opf_bload_index <= tad_opf_bload_index + 1'b1;
              if (tad_opf_bload_last_read) tad_opf_bload_state <= BLOAD_PASS_WAIT;
            end
          end
          BLOAD_PASS_READ: begin
            if (tad_opf_bload_load) begin
              tad_opf_bload_index <= tad_opf_bload_index + 1'b1;
              if (tad_opf_bload_last_read) begin
                tad_opf_bload_half  <= !tad_opf_bload_half;
                tad_opf_bload_pass  <= tad_opf_bload_pass_next;
                tad_opf_bload_chunk <= tad_opf_bload_chunk_next;
                if (tad_opf_bload_last_pass) begin
                  tad_opf_bload_cmd_done <= 1'b1;
                  tad_opf_bload_state <= BLOAD_IDLE;
                end else begin
                  tad_opf_bload_state <= BLOAD_PASS_WAIT;
                end
              end
            end
          end
          default: tad_opf_bload_state <= BLOAD_IDLE;
        endcase
      end
    end
  end

  // Addresses and channels left in the chunk
  always @(posedge clk) begin
    case (tad_opf_bload_state)
      BLOAD_IDLE: begin
        tad_opf_bload_pass_addr <= tad_opf_bload_b_base;
        tad_opf_bload_left <= $signed(
            {4'd0, tad_opf_bload_in_c}
        ) - $signed(
            {8'd0, tad_opf_bload_chunk0} << tad_opf_bload_elem_shift
        );
      end
      BLOAD_PARAM_WAIT: begin
        tad_opf_bload_read_row   <= tad_opf_bload_param_addr[TAD_SPM_BYTE_AW-1:5];
        tad_opf_bload_read_ahead <= tad_opf_bload_param_addr;
      end
      BLOAD_PASS_WAIT: begin
        tad_opf_bload_read_row   <= tad_opf_bload_pass_addr[TAD_SPM_BYTE_AW-1:5];
        tad_opf_bload_read_ahead <= tad_opf_bload_pass_addr;
      end
      BLOAD_PARAM_READ: begin
        tad_opf_bload_read_ahead <= tad_opf_bload_read_step;
        if (tad_opf_bload_load)
          tad_opf_bload_read_row <= tad_opf_bload_read_step[TAD_SPM_BYTE_AW-1:5];
      end
      BLOAD_PASS_READ: begin
        tad_opf_bload_read_ahead <= tad_opf_bload_read_step;
        if (tad_opf_bload_load) begin
          tad_opf_bload_read_row <= tad_opf_bload_read_step[TAD_SPM_BYTE_AW-1:5];
          if (tad_opf_bload_last_read) begin
            tad_opf_bload_pass_addr <= tad_opf_bload_pass_addr_next;
            tad_opf_bload_left <= tad_opf_bload_left_next;
          end
        end
      end
      default: ;
    endcase
  end

  // Steps taken on a grant
  // The read address keeps a copy one step ahead, or equal to it right after
  // a step. The end-of-pass values are formed while the pass waits for its
  // half. Every pass goes through that state after its own values were last
  // written and before its last read, so they are current however short the
  // pass is.
  assign tad_opf_bload_read_step = tad_opf_bload_read_ahead + (tad_opf_bload_read_same ? (
      (tad_opf_bload_state == BLOAD_PARAM_READ) ? 20'd32 : tad_opf_bload_ch_stride) : 20'd0);
  assign tad_opf_bload_last_chunk = (tad_opf_bload_chunk == tad_opf_bload_chunks - 12'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_bload_read_same  <= 1'b1;
      tad_opf_bload_pass_next  <= 16'd0;
      tad_opf_bload_chunk_next <= 12'd0;
    end else begin
      tad_opf_bload_read_same <= !tad_opf_bload_reading || tad_opf_bload_load;
      if (tad_opf_bload_state == BLOAD_PASS_WAIT) begin
        tad_opf_bload_pass_next  <= tad_opf_bload_pass + 16'd1;
        tad_opf_bload_chunk_next <= tad_opf_bload_last_chunk ? 12'd0 : tad_opf_bload_chunk + 12'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (tad_opf_bload_state == BLOAD_PASS_WAIT) begin
      tad_opf_bload_pass_addr_next <= tad_opf_bload_pass_addr + (tad_opf_bload_dw ? 20'd0 : 20'd32);
      tad_opf_bload_left_next <= tad_opf_bload_last_chunk ? $signed(
          {4'd0, tad_opf_bload_in_c}
      ) : tad_opf_bload_left - $signed(
          20'd1 << tad_opf_bload_elem_shift
      );
    end
  end

  // Half ownership and hold timers
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_half
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tad_opf_bload_b_claimed[k] <= 1'b0;
          tad_opf_bload_b_loaded[k]  <= 1'b0;
          tad_opf_bload_b_timer[k]   <= {TIMER_BITS{1'b0}};
          tad_opf_bload_p_loaded[k]  <= 1'b0;
          tad_opf_bload_p_users[k]   <= 3'd0;
          tad_opf_bload_p_timer[k]   <= {TIMER_BITS{1'b0}};
        end else begin
          // Timers keep running through a flush, so rows still in flight keep their halves
          if (tad_opf_issue_fire && (tad_opf_issue_bsel == k)) tad_opf_bload_b_timer[k] <= B_HOLD;
          else if (tad_opf_bload_b_timer[k] != {TIMER_BITS{1'b0}})
            tad_opf_bload_b_timer[k] <= tad_opf_bload_b_timer[k] - 1'b1;
          if (tad_opf_issue_fire && (tad_opf_issue_psel == k)) tad_opf_bload_p_timer[k] <= P_HOLD;
          else if (tad_opf_bload_p_timer[k] != {TIMER_BITS{1'b0}})
            tad_opf_bload_p_timer[k] <= tad_opf_bload_p_timer[k] - 1'b1;

          if (tad_cmd_flush) begin
            tad_opf_bload_b_claimed[k] <= 1'b0;
            tad_opf_bload_b_loaded[k]  <= 1'b0;
            tad_opf_bload_p_loaded[k]  <= 1'b0;
            tad_opf_bload_p_users[k]   <= 3'd0;
          end else begin
            if (tad_opf_bload_claim_b && (tad_opf_bload_half == k)) begin
              tad_opf_bload_b_claimed[k] <= 1'b1;
              tad_opf_bload_b_loaded[k]  <= 1'b0;
            end else if (tad_opf_issue_fire && tad_opf_issue_pass_end && (tad_opf_issue_bsel == k))
            begin
              tad_opf_bload_b_claimed[k] <= 1'b0;
              tad_opf_bload_b_loaded[k]  <= 1'b0;
            end else if (tad_opf_bload_valid_s1 && !tad_opf_bload_param_s1
                && tad_opf_bload_last_s1 && (tad_opf_bload_half_s1 == k)) begin
              tad_opf_bload_b_loaded[k] <= 1'b1;
            end

            if (tad_opf_bload_claim_p && (tad_opf_bload_target == k)) begin
              tad_opf_bload_p_loaded[k] <= 1'b0;
            end else if (tad_opf_bload_valid_s1 && tad_opf_bload_param_s1
                && tad_opf_bload_last_s1 && (tad_opf_bload_half_s1 == k)) begin
              tad_opf_bload_p_loaded[k] <= 1'b1;
            end

            tad_opf_bload_p_users[k] <= tad_opf_bload_p_users[k]
                + {2'd0, tad_opf_bload_psel_valid && (tad_opf_bload_psel == k)}
                - {2'd0, tad_opf_issue_fire && tad_opf_issue_cmd_end && (tad_opf_issue_psel == k)};
          end
        end
      end
    end
  endgenerate

  // Request slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_spmb_req <= 1'b0;
      tad_opf_spmb_addr <= {TAD_SPM_ROW_AW{1'b0}};
      tad_opf_bload_drop <= 1'b0;
      tad_opf_bload_slot_param <= 1'b0;
      tad_opf_bload_slot_half <= 1'b0;
      tad_opf_bload_slot_index <= {TAD_CH_BITS{1'b0}};
      tad_opf_bload_slot_nibbles <= 7'd0;
      tad_opf_bload_slot_last <= 1'b0;
      tad_opf_bload_slot_release <= 1'b0;
      tad_opf_bload_slot_tap <= 5'd0;
    end else begin
      if (tad_opf_bload_load) begin
        tad_opf_spmb_req <= 1'b1;
        tad_opf_spmb_addr <= tad_opf_bload_read_row;
        tad_opf_bload_drop <= 1'b0;
        tad_opf_bload_slot_param <= (tad_opf_bload_state == BLOAD_PARAM_READ);
        tad_opf_bload_slot_half <= (tad_opf_bload_state == BLOAD_PARAM_READ) ? tad_opf_bload_psel
            : tad_opf_bload_half;
        tad_opf_bload_slot_index <= tad_opf_bload_index[TAD_CH_BITS-1:0];
        tad_opf_bload_slot_nibbles <= ((tad_opf_bload_state == BLOAD_PARAM_READ)
            || tad_opf_bload_dw) ? 7'd64 : tad_opf_bload_nibbles;
        tad_opf_bload_slot_last <= tad_opf_bload_last_read;
        tad_opf_bload_slot_release <= tad_opf_bload_release && tad_opf_bload_last_pass
            && tad_opf_bload_last_read && (tad_opf_bload_state == BLOAD_PASS_READ);
        tad_opf_bload_slot_tap <= tad_opf_bload_pass[4:0];
      end else begin
        if (tad_spm_b_gnt) tad_opf_spmb_req <= 1'b0;
        // A request must stay up until its grant, so flush only marks it
        if (tad_cmd_flush) tad_opf_bload_drop <= 1'b1;
      end
    end
  end

  // Return path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_bload_tag_valid <= {TAD_SPM_RD_LAT{1'b0}};
      tad_opf_bload_valid_s1 <= 1'b0;
      tad_opf_bload_unexpected <= 1'b0;
      tad_opf_param_valid <= 1'b0;
      tad_opf_bload_b_release <= 1'b0;
      tad_opf_bload_alarm <= 1'b0;
    end else begin
      if (tad_cmd_flush) tad_opf_bload_tag_valid <= {TAD_SPM_RD_LAT{1'b0}};
      else
        tad_opf_bload_tag_valid <= {
          tad_opf_bload_tag_valid[TAD_SPM_RD_LAT-2:0], tad_opf_bload_alloc
        };
      tad_opf_bload_valid_s1 <= tad_opf_bload_tag_valid[TAD_SPM_RD_LAT-1] && !tad_cmd_flush;
      tad_opf_bload_unexpected <= tad_opf_bload_tag_valid[TAD_SPM_RD_LAT-1] && !tad_spm_b_rvalid;
      tad_opf_param_valid <= tad_opf_bload_valid_s1 && tad_opf_bload_param_s1 && !tad_cmd_flush;
      tad_opf_bload_b_release <= tad_opf_bload_valid_s1 && tad_opf_bload_release_s1
          && !tad_cmd_flush;
      tad_opf_bload_alarm <= (tad_opf_bload_valid_s1
          && (tad_opf_bload_raw_res != tad_opf_bload_res_s1)) || tad_opf_bload_unexpected;
    end
  end

  always @(posedge clk) begin
    tad_opf_bload_tag_param <= {
      tad_opf_bload_tag_param[TAD_SPM_RD_LAT-2:0], tad_opf_bload_slot_param
    };
    tad_opf_bload_tag_half <= {tad_opf_bload_tag_half[TAD_SPM_RD_LAT-2:0], tad_opf_bload_slot_half};
    tad_opf_bload_tag_last <= {tad_opf_bload_tag_last[TAD_SPM_RD_LAT-2:0], tad_opf_bload_slot_last};
    tad_opf_bload_tag_release <= {
      tad_opf_bload_tag_release[TAD_SPM_RD_LAT-2:0], tad_opf_bload_slot_release
    };
    tad_opf_bload_tag_index <= {
      tad_opf_bload_tag_index[TAD_CH_BITS*(TAD_SPM_RD_LAT-1)-1:0], tad_opf_bload_slot_index
    };
    tad_opf_bload_tag_nibbles <= {
      tad_opf_bload_tag_nibbles[7*TAD_SPM_RD_LAT-8:0], tad_opf_bload_slot_nibbles
    };
    tad_opf_bload_param_s1 <= tad_opf_bload_tag_param[TAD_SPM_RD_LAT-1];
    tad_opf_bload_half_s1 <= tad_opf_bload_tag_half[TAD_SPM_RD_LAT-1];
    tad_opf_bload_last_s1 <= tad_opf_bload_tag_last[TAD_SPM_RD_LAT-1];
    tad_opf_bload_release_s1 <= tad_opf_bload_tag_release[TAD_SPM_RD_LAT-1];
    tad_opf_bload_index_s1 <= tad_opf_bload_tag_index[TAD_CH_BITS*TAD_SPM_RD_LAT-1-:TAD_CH_BITS];
    tad_opf_bload_tag_tap <= {tad_opf_bload_tag_tap[5*TAD_SPM_RD_LAT-6:0], tad_opf_bload_slot_tap};
    tad_opf_bload_nibbles_s1 <= tad_opf_bload_tag_nibbles[7*TAD_SPM_RD_LAT-1-:7];
    tad_opf_bload_tap_s1 <= tad_opf_bload_tag_tap[5*TAD_SPM_RD_LAT-1-:5];
    tad_opf_bload_data_s1 <= tad_spm_b_rdata;
    tad_opf_bload_res_s1 <= tad_spm_b_rres;
    tad_opf_param_half <= tad_opf_bload_half_s1;
    tad_opf_param_index <= tad_opf_bload_index_s1[2:0];
    tad_opf_param_data <= tad_opf_bload_masked;
    tad_opf_param_res <= tad_opf_bload_masked_res;
  end

  // Check, mask, regenerate
  tad_opf_rowmask u_mask (
      .tad_opf_rowmask_nibbles(tad_opf_bload_nibbles_s1),
      .tad_opf_rowmask_bits   (tad_opf_bload_mask)
  );

  assign tad_opf_bload_masked = tad_opf_bload_data_s1 & tad_opf_bload_mask;

  genvar w;
  generate
    for (w = 0; w < TAD_ROW_WORDS; w = w + 1) begin : g_word
      tad_res_gen u_raw (
          .tad_res_word   (tad_opf_bload_data_s1[32*w+:32]),
          .tad_res_gen_res(tad_opf_bload_raw_res[2*w+:2])
      );
      tad_res_gen u_masked (
          .tad_res_word   (tad_opf_bload_masked[32*w+:32]),
          .tad_res_gen_res(tad_opf_bload_masked_res[2*w+:2])
      );
    end
  endgenerate

  assign tad_opf_bload_wr_valid = tad_opf_bload_valid_s1 && !tad_opf_bload_param_s1
      && !tad_cmd_flush && !tad_opf_bload_dw;
  assign tad_opf_bload_wr_half = tad_opf_bload_half_s1;
  assign tad_opf_bload_wr_chan = tad_opf_bload_index_s1;
  assign tad_opf_bload_wr_data = tad_opf_bload_masked;
  assign tad_opf_bload_wr_res = tad_opf_bload_masked_res;

  // Lane weight word, the word of the row that holds the tap byte
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_opf_lane_w_valid <= 1'b0;
    else
      tad_opf_lane_w_valid <= tad_opf_bload_valid_s1 && !tad_opf_bload_param_s1
          && !tad_cmd_flush && tad_opf_bload_dw;
  end

  always @(posedge clk) begin
    tad_opf_lane_w_half <= tad_opf_bload_half_s1;
    tad_opf_lane_w_ch   <= tad_opf_bload_index_s1;
    tad_opf_lane_w_byte <= tad_opf_bload_tap_s1[1:0];
    tad_opf_lane_w_word <= tad_opf_bload_masked[32*tad_opf_bload_tap_s1[4:2]+:32];
    tad_opf_lane_w_res  <= tad_opf_bload_masked_res[2*tad_opf_bload_tap_s1[4:2]+:2];
  end

endmodule
