// 3-D address generator for one transfer direction. It walks planes, lines
// and bytes of the command at the head of its queue and hands out INCR bursts
// of at most TAD_AXI_MAX_BEATS beats that stay inside one 4 KiB page, one
// burst per cycle. Lines whose strides equal the length on both sides are
// walked as one run, whose length (lines x length) is formed over two setup
// cycles. The DRAM addresses of the next line and plane are kept a step
// ahead and bursts wait in a two-entry queue, so neither a 40-bit add nor the
// channel's ready lies on the walk's paths.
module tad_dma_agen (
    clk,
    rst_n,
    flush,
    cmd_valid,
    cmd_ready,
    cmd_dram,
    cmd_spm,
    cmd_len,
    cmd_lines,
    cmd_planes,
    cmd_dram_lstride,
    cmd_dram_pstride,
    cmd_spm_lstride,
    cmd_spm_pstride,
    burst_valid,
    burst_ready,
    burst_addr,
    burst_spm,
    burst_beats,
    burst_last,
    busy
);

  `include "tad_defs.vh"

  localparam STATE_IDLE = 2'd0;
  localparam STATE_SETUP = 2'd1;
  localparam STATE_RUN = 2'd2;
  localparam STATE_SIZE = 2'd3;

  localparam BEATS_BITS = 6;
  localparam RUN_BITS = 32;
  localparam BURST_BITS = TAD_AXI_AW + TAD_SPM_BEAT_AW + BEATS_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [TAD_AXI_AW-1:0] cmd_dram;
  input wire [TAD_SADDR_BITS-1:0] cmd_spm;
  input wire [TAD_SADDR_BITS-1:0] cmd_len;
  input wire [15:0] cmd_lines;
  input wire [15:0] cmd_planes;
  input wire [31:0] cmd_dram_lstride;
  input wire [31:0] cmd_dram_pstride;
  input wire [TAD_SADDR_BITS-1:0] cmd_spm_lstride;
  input wire [TAD_SADDR_BITS-1:0] cmd_spm_pstride;
  output wire burst_valid;
  input wire burst_ready;
  output wire [TAD_AXI_AW-1:0] burst_addr;
  output wire [TAD_SPM_BEAT_AW-1:0] burst_spm;
  output wire [BEATS_BITS-1:0] burst_beats;
  output wire burst_last;
  output wire busy;

  reg [1:0] tad_dma_agen_state;
  reg tad_dma_agen_setup;
  reg tad_dma_agen_size;
  reg [23:0] tad_dma_agen_part_low;
  reg [23:0] tad_dma_agen_part_high;

  // Command held for the walk
  reg [15:0] tad_dma_agen_len_beats;
  reg [15:0] tad_dma_agen_lines;
  reg [15:0] tad_dma_agen_planes;
  reg [31:0] tad_dma_agen_dram_lstride;
  reg [31:0] tad_dma_agen_dram_pstride;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_spm_lstride;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_spm_pstride;
  reg tad_dma_agen_merge;

  // Walk position
  reg [TAD_AXI_AW-1:0] tad_dma_agen_addr;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_spm;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_line_spm;
  reg [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_plane_spm;
  reg [TAD_AXI_AW-1:0] tad_dma_agen_line_ahead;
  reg [TAD_AXI_AW-1:0] tad_dma_agen_plane_ahead;
  reg [TAD_AXI_AW-1:0] tad_dma_agen_plane_line_ahead;
  reg [31:0] tad_dma_agen_plane_line_step;
  reg [RUN_BITS-1:0] tad_dma_agen_run_beats;
  reg [RUN_BITS-1:0] tad_dma_agen_left;
  reg [15:0] tad_dma_agen_lines_left;
  reg [15:0] tad_dma_agen_planes_left;

  // Burst queue
  reg [1:0] tad_dma_agen_queued;
  reg [BURST_BITS-1:0] tad_dma_agen_head;
  reg [BURST_BITS-1:0] tad_dma_agen_spare;
  wire [BURST_BITS-1:0] tad_dma_agen_burst;
  wire tad_dma_agen_pop;

  wire tad_dma_agen_load;
  wire tad_dma_agen_step;
  wire [8:0] tad_dma_agen_page_left;
  wire [BEATS_BITS-1:0] tad_dma_agen_limit;
  wire tad_dma_agen_page_short;
  wire tad_dma_agen_line_end;
  wire [TAD_AXI_AW-1:0] tad_dma_agen_next_addr;
  wire [RUN_BITS-1:0] tad_dma_agen_sum_a;
  wire [RUN_BITS-1:0] tad_dma_agen_sum_b;
  wire [RUN_BITS-1:0] tad_dma_agen_sum;
  wire [RUN_BITS-1:0] tad_dma_agen_run_product;
  wire [BEATS_BITS-1:0] tad_dma_agen_beats;
  wire tad_dma_agen_last_line;
  wire tad_dma_agen_last_plane;
  wire [TAD_AXI_AW-1:0] tad_dma_agen_lstride_wide;
  wire [TAD_AXI_AW-1:0] tad_dma_agen_pstride_wide;
  wire [TAD_AXI_AW-1:0] tad_dma_agen_plane_line_wide;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_next_line_spm;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_agen_next_plane_spm;
  wire tad_dma_agen_cmd_merge;

  // Beat-aligned addresses, and scratchpad bits above its size wrap
  wire [TAD_SADDR_BITS-TAD_SPM_BEAT_AW-1:0] tad_dma_agen_spm_unused = {
    cmd_spm[TAD_SADDR_BITS-1:TAD_SPM_BEAT_AW+4], cmd_spm[3:0]
  };
  wire [TAD_SADDR_BITS-TAD_SPM_BEAT_AW-1:0] tad_dma_agen_lstride_unused = {
    cmd_spm_lstride[TAD_SADDR_BITS-1:TAD_SPM_BEAT_AW+4], cmd_spm_lstride[3:0]
  };
  wire [TAD_SADDR_BITS-TAD_SPM_BEAT_AW-1:0] tad_dma_agen_pstride_unused = {
    cmd_spm_pstride[TAD_SADDR_BITS-1:TAD_SPM_BEAT_AW+4], cmd_spm_pstride[3:0]
  };
  wire [3:0] tad_dma_agen_len_unused = cmd_len[3:0];

  assign cmd_ready = (tad_dma_agen_state == STATE_IDLE) && !flush;
  assign tad_dma_agen_load = cmd_valid && cmd_ready;
  assign tad_dma_agen_step = (tad_dma_agen_state == STATE_RUN) && (tad_dma_agen_queued != 2'd2);
  assign tad_dma_agen_pop = (tad_dma_agen_queued != 2'd0) && burst_ready;

  // Lines that touch on both sides form one run
  assign tad_dma_agen_cmd_merge = (cmd_dram_lstride == {12'd0, cmd_len}) && (cmd_spm_lstride == cmd_len);

  // Burst size: page end, burst limit, end of run
  assign tad_dma_agen_page_left = 9'd256 - {1'b0, tad_dma_agen_addr[11:4]};
  assign tad_dma_agen_page_short = (tad_dma_agen_page_left < TAD_AXI_MAX_BEATS);
  assign tad_dma_agen_limit = tad_dma_agen_page_short ? tad_dma_agen_page_left[BEATS_BITS-1:0] : TAD_AXI_MAX_BEATS;
  assign tad_dma_agen_line_end = (tad_dma_agen_left <= {{(RUN_BITS - BEATS_BITS) {1'b0}}, tad_dma_agen_limit});
  assign tad_dma_agen_beats = tad_dma_agen_line_end ? tad_dma_agen_left[BEATS_BITS-1:0] : tad_dma_agen_limit;

  // Both candidates of the next position are formed before the burst size is
  // known, so that the wide adders stay off the size compare
  assign tad_dma_agen_next_addr = tad_dma_agen_page_short ? {tad_dma_agen_addr[TAD_AXI_AW-1:12] + 1'b1, 12'd0}
                                                          : tad_dma_agen_addr + (TAD_AXI_MAX_BEATS * 16);

  // Run length of merged lines
  assign tad_dma_agen_run_product = {8'd0, tad_dma_agen_part_low} + {tad_dma_agen_part_high, 8'd0};

  // Run left after this burst
  assign tad_dma_agen_sum_a = tad_dma_agen_left;
  assign tad_dma_agen_sum_b = {{(RUN_BITS - BEATS_BITS) {1'b1}}, -tad_dma_agen_limit};
  assign tad_dma_agen_sum = tad_dma_agen_sum_a + tad_dma_agen_sum_b;

  assign tad_dma_agen_last_line = (tad_dma_agen_lines_left == 16'd1);
  assign tad_dma_agen_last_plane = (tad_dma_agen_planes_left == 16'd1);

  assign tad_dma_agen_lstride_wide = {{(TAD_AXI_AW - 32) {1'b0}}, tad_dma_agen_dram_lstride};
  assign tad_dma_agen_pstride_wide = {{(TAD_AXI_AW - 32) {1'b0}}, tad_dma_agen_dram_pstride};
  assign tad_dma_agen_plane_line_wide = {{(TAD_AXI_AW - 32) {1'b0}}, tad_dma_agen_plane_line_step};
  assign tad_dma_agen_next_line_spm = tad_dma_agen_line_spm + tad_dma_agen_spm_lstride;
  assign tad_dma_agen_next_plane_spm = tad_dma_agen_plane_spm + tad_dma_agen_spm_pstride;

  // Sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_agen_state <= STATE_IDLE;
    end else if (flush) begin
      tad_dma_agen_state <= STATE_IDLE;
    end else begin
      case (tad_dma_agen_state)
        STATE_IDLE: begin
          if (tad_dma_agen_load) begin
            tad_dma_agen_state <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          tad_dma_agen_state <= STATE_SIZE;
        end
        STATE_SIZE: begin
          tad_dma_agen_state <= STATE_RUN;
        end
        STATE_RUN: begin
          if (tad_dma_agen_step && tad_dma_agen_line_end && tad_dma_agen_last_line && tad_dma_agen_last_plane) begin
            tad_dma_agen_state <= STATE_IDLE;
          end
        end
        default: begin
          tad_dma_agen_state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Copies of the setup states, for short enable paths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_agen_setup <= 1'b0;
      tad_dma_agen_size  <= 1'b0;
    end else begin
      tad_dma_agen_setup <= tad_dma_agen_load && !flush;
      tad_dma_agen_size  <= tad_dma_agen_setup && !flush;
    end
  end

  // Run length in two halves of the line count
  always @(posedge clk) begin
    if (tad_dma_agen_setup) begin
      tad_dma_agen_part_low  <= tad_dma_agen_len_beats * tad_dma_agen_lines[7:0];
      tad_dma_agen_part_high <= tad_dma_agen_len_beats * tad_dma_agen_lines[15:8];
    end
  end

  // Command capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_agen_len_beats    <= 16'd0;
      tad_dma_agen_lines        <= 16'd0;
      tad_dma_agen_planes       <= 16'd0;
      tad_dma_agen_dram_lstride <= 32'd0;
      tad_dma_agen_dram_pstride <= 32'd0;
      tad_dma_agen_spm_lstride  <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_agen_spm_pstride  <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_agen_merge        <= 1'b0;
    end else if (tad_dma_agen_load) begin
      tad_dma_agen_len_beats    <= cmd_len[TAD_SADDR_BITS-1:4];
      tad_dma_agen_lines        <= cmd_lines;
      tad_dma_agen_planes       <= cmd_planes;
      tad_dma_agen_dram_lstride <= cmd_dram_lstride;
      tad_dma_agen_dram_pstride <= cmd_dram_pstride;
      tad_dma_agen_spm_lstride  <= cmd_spm_lstride[4+:TAD_SPM_BEAT_AW];
      tad_dma_agen_spm_pstride  <= cmd_spm_pstride[4+:TAD_SPM_BEAT_AW];
      tad_dma_agen_merge        <= tad_dma_agen_cmd_merge;
    end
  end

  // Walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_agen_addr             <= {TAD_AXI_AW{1'b0}};
      tad_dma_agen_spm              <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_agen_line_spm         <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_agen_plane_spm        <= {TAD_SPM_BEAT_AW{1'b0}};
      tad_dma_agen_line_ahead       <= {TAD_AXI_AW{1'b0}};
      tad_dma_agen_plane_ahead      <= {TAD_AXI_AW{1'b0}};
      tad_dma_agen_plane_line_ahead <= {TAD_AXI_AW{1'b0}};
      tad_dma_agen_plane_line_step  <= 32'd0;
      tad_dma_agen_run_beats        <= {RUN_BITS{1'b0}};
      tad_dma_agen_left             <= {RUN_BITS{1'b0}};
      tad_dma_agen_lines_left       <= 16'd0;
      tad_dma_agen_planes_left      <= 16'd0;
    end else if (tad_dma_agen_load) begin
      tad_dma_agen_addr             <= cmd_dram;
      tad_dma_agen_spm              <= cmd_spm[4+:TAD_SPM_BEAT_AW];
      tad_dma_agen_line_spm         <= cmd_spm[4+:TAD_SPM_BEAT_AW];
      tad_dma_agen_plane_spm        <= cmd_spm[4+:TAD_SPM_BEAT_AW];
      tad_dma_agen_line_ahead       <= cmd_dram;
      tad_dma_agen_plane_ahead      <= cmd_dram;
      tad_dma_agen_plane_line_ahead <= cmd_dram;
      tad_dma_agen_plane_line_step  <= cmd_dram_lstride;
    end else if (tad_dma_agen_setup) begin
      // Each address steps by its own register here as in the walk, so
      // synthesis builds one plain adder per register and shares none with
      // the state decode in front of it
      tad_dma_agen_line_ahead <= tad_dma_agen_line_ahead + tad_dma_agen_lstride_wide;
      tad_dma_agen_plane_ahead <= tad_dma_agen_plane_ahead + tad_dma_agen_pstride_wide;
      tad_dma_agen_plane_line_ahead <= tad_dma_agen_plane_line_ahead + tad_dma_agen_plane_line_wide;
      tad_dma_agen_plane_line_step <= tad_dma_agen_dram_pstride;
    end else if (tad_dma_agen_size) begin
      tad_dma_agen_plane_line_ahead <= tad_dma_agen_plane_line_ahead + tad_dma_agen_plane_line_wide;
      if (tad_dma_agen_merge) begin
        tad_dma_agen_run_beats  <= tad_dma_agen_run_product;
        tad_dma_agen_left       <= tad_dma_agen_run_product;
        tad_dma_agen_lines_left <= 16'd1;
      end else begin
        tad_dma_agen_run_beats  <= {16'd0, tad_dma_agen_len_beats};
        tad_dma_agen_left       <= {16'd0, tad_dma_agen_len_beats};
        tad_dma_agen_lines_left <= tad_dma_agen_lines;
      end
      tad_dma_agen_planes_left <= tad_dma_agen_planes;
    end else if (tad_dma_agen_step) begin
      if (!tad_dma_agen_line_end) begin
        tad_dma_agen_addr <= tad_dma_agen_next_addr;
        tad_dma_agen_spm  <= tad_dma_agen_spm + {{(TAD_SPM_BEAT_AW - BEATS_BITS) {1'b0}}, tad_dma_agen_limit};
        tad_dma_agen_left <= tad_dma_agen_sum;
      end else if (!tad_dma_agen_last_line) begin
        tad_dma_agen_addr       <= tad_dma_agen_line_ahead;
        tad_dma_agen_spm        <= tad_dma_agen_next_line_spm;
        tad_dma_agen_line_spm   <= tad_dma_agen_next_line_spm;
        tad_dma_agen_line_ahead <= tad_dma_agen_line_ahead + tad_dma_agen_lstride_wide;
        tad_dma_agen_left       <= tad_dma_agen_run_beats;
        tad_dma_agen_lines_left <= tad_dma_agen_lines_left - 16'd1;
      end else if (!tad_dma_agen_last_plane) begin
        tad_dma_agen_addr <= tad_dma_agen_plane_ahead;
        tad_dma_agen_spm <= tad_dma_agen_next_plane_spm;
        tad_dma_agen_line_spm <= tad_dma_agen_next_plane_spm;
        tad_dma_agen_plane_spm <= tad_dma_agen_next_plane_spm;
        tad_dma_agen_line_ahead <= tad_dma_agen_plane_line_ahead;
        tad_dma_agen_plane_ahead <= tad_dma_agen_plane_ahead + tad_dma_agen_pstride_wide;
        tad_dma_agen_plane_line_ahead <= tad_dma_agen_plane_line_ahead + tad_dma_agen_plane_line_wide;
        tad_dma_agen_left <= tad_dma_agen_run_beats;
        tad_dma_agen_lines_left <= tad_dma_agen_merge ? 16'd1 : tad_dma_agen_lines;
        tad_dma_agen_planes_left <= tad_dma_agen_planes_left - 16'd1;
      end
    end
  end

  // Burst queue
  // The walk advances on the registered fill level alone, so the late
  // burst_ready of the AR or AW channel reaches only these two entries and
  // not the walk registers. With ready held high one entry stays in use and
  // a burst still leaves every cycle.
  assign tad_dma_agen_burst = {
    tad_dma_agen_addr,
    tad_dma_agen_spm,
    tad_dma_agen_beats,
    tad_dma_agen_line_end && tad_dma_agen_last_line && tad_dma_agen_last_plane
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_agen_queued <= 2'd0;
    end else if (flush) begin
      tad_dma_agen_queued <= 2'd0;
    end else begin
      tad_dma_agen_queued <= tad_dma_agen_queued + {1'b0, tad_dma_agen_step} - {1'b0, tad_dma_agen_pop};
    end
  end

  always @(posedge clk) begin
    if (tad_dma_agen_step && ((tad_dma_agen_queued == 2'd0) || tad_dma_agen_pop)) begin
      tad_dma_agen_head <= tad_dma_agen_burst;
    end else if (tad_dma_agen_pop) begin
      tad_dma_agen_head <= tad_dma_agen_spare;
    end
    if (tad_dma_agen_step && (tad_dma_agen_queued == 2'd1) && !tad_dma_agen_pop) begin
      tad_dma_agen_spare <= tad_dma_agen_burst;
    end
  end

  assign burst_valid = (tad_dma_agen_queued != 2'd0);
  assign {burst_addr, burst_spm, burst_beats, burst_last} = tad_dma_agen_head;
  assign busy = (tad_dma_agen_state != STATE_IDLE) || (tad_dma_agen_queued != 2'd0);

endmodule
