// A row address generator for implicit im2col. Each tile command is set up
// over a few cycles (the only multiplies), then every pixel of every pass is
// walked with counters and added strides, one row per cycle. A row that falls
// outside the input becomes a padding entry with no scratchpad read. The
// walk keeps a copy one row ahead, so the scratchpad grant only selects it.
module tad_opf_agen (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_opf_agen_cmd_avail,
    tad_opf_agen_a_base,
    tad_opf_agen_pix_stride,
    tad_opf_agen_line_stride,
    tad_opf_agen_band_row0,
    tad_opf_agen_in_h,
    tad_opf_agen_in_w,
    tad_opf_agen_in_c,
    tad_opf_agen_oh0,
    tad_opf_agen_out_w,
    tad_opf_agen_pixels,
    tad_opf_agen_kw,
    tad_opf_agen_sh,
    tad_opf_agen_sw,
    tad_opf_agen_dh,
    tad_opf_agen_dw,
    tad_opf_agen_pt,
    tad_opf_agen_pl,
    tad_opf_agen_chunks,
    tad_opf_agen_pass_count,
    tad_opf_agen_kc0,
    tad_opf_agen_kr0,
    tad_opf_agen_chunk0,
    tad_opf_agen_release,
    tad_opf_agen_cmd_done,
    tad_opf_aret_space,
    tad_opf_agen_reserve,
    tad_opf_spma_req,
    tad_opf_spma_addr,
    tad_spm_a_gnt,
    tad_opf_agen_alloc,
    tad_opf_agen_alloc_pad,
    tad_opf_agen_alloc_nibbles,
    tad_opf_agen_alloc_release,
    tad_opf_agen_busy
);

  `include "tad_defs.vh"

  localparam [2:0] AGEN_IDLE = 3'd0;
  localparam [2:0] AGEN_PRODUCTS = 3'd1;
  localparam [2:0] AGEN_OFFSETS = 3'd2;
  localparam [2:0] AGEN_SCALE = 3'd3;
  localparam [2:0] AGEN_BASE = 3'd4;
  localparam [2:0] AGEN_RUN = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire tad_opf_agen_cmd_avail;
  input wire [19:0] tad_opf_agen_a_base;
  input wire [19:0] tad_opf_agen_pix_stride;
  input wire [19:0] tad_opf_agen_line_stride;
  input wire [15:0] tad_opf_agen_band_row0;
  input wire [15:0] tad_opf_agen_in_h;
  input wire [15:0] tad_opf_agen_in_w;
  input wire [15:0] tad_opf_agen_in_c;
  input wire [15:0] tad_opf_agen_oh0;
  input wire [8:0] tad_opf_agen_out_w;
  input wire [8:0] tad_opf_agen_pixels;
  input wire [3:0] tad_opf_agen_kw;
  input wire [3:0] tad_opf_agen_sh;
  input wire [3:0] tad_opf_agen_sw;
  input wire [3:0] tad_opf_agen_dh;
  input wire [3:0] tad_opf_agen_dw;
  input wire [3:0] tad_opf_agen_pt;
  input wire [3:0] tad_opf_agen_pl;
  input wire [11:0] tad_opf_agen_chunks;
  input wire [15:0] tad_opf_agen_pass_count;
  input wire [3:0] tad_opf_agen_kc0;
  input wire [3:0] tad_opf_agen_kr0;
  input wire [11:0] tad_opf_agen_chunk0;
  input wire tad_opf_agen_release;
  output reg tad_opf_agen_cmd_done;
  input wire tad_opf_aret_space;
  output wire tad_opf_agen_reserve;
  output reg tad_opf_spma_req;
  output reg [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  input wire tad_spm_a_gnt;
  output wire tad_opf_agen_alloc;
  output wire tad_opf_agen_alloc_pad;
  output wire [6:0] tad_opf_agen_alloc_nibbles;
  output wire tad_opf_agen_alloc_release;
  output wire tad_opf_agen_busy;

  reg [2:0] tad_opf_agen_state;

  // Command setup
  reg [19:0] tad_opf_agen_sw_step;
  reg [19:0] tad_opf_agen_sh_step;
  reg [19:0] tad_opf_agen_dw_step;
  reg [19:0] tad_opf_agen_dh_step;
  reg [19:0] tad_opf_agen_tile_oh_sh;
  reg [7:0] tad_opf_agen_kc_span;
  reg [7:0] tad_opf_agen_kr0_dh;
  reg [7:0] tad_opf_agen_kc0_dw;
  reg [19:0] tad_opf_agen_chunk_span;
  reg [19:0] tad_opf_agen_kc_span_step;
  reg [19:0] tad_opf_agen_line_offset;
  reg [19:0] tad_opf_agen_pix_offset;
  reg [19:0] tad_opf_agen_kc_inc;
  reg [19:0] tad_opf_agen_kr_inc;

  // Walk state
  reg signed [21:0] tad_opf_agen_pass_ih;
  reg signed [17:0] tad_opf_agen_pass_iw;
  reg signed [19:0] tad_opf_agen_left;

  // Current row, as the slot will take it
  reg tad_opf_agen_row_inside;
  reg [TAD_SPM_ROW_AW-1:0] tad_opf_agen_row_spm;
  reg [6:0] tad_opf_agen_row_nibbles;
  reg tad_opf_agen_last_q;
  reg tad_opf_agen_last_pass;

  // Walk state one row ahead
  reg tad_opf_agen_ahead_same;
  reg [19:0] tad_opf_agen_ahead_pass_addr;
  reg signed [21:0] tad_opf_agen_ahead_pass_ih;
  reg signed [17:0] tad_opf_agen_ahead_pass_iw;
  reg signed [19:0] tad_opf_agen_ahead_left;
  reg [19:0] tad_opf_agen_ahead_row_addr;
  reg signed [21:0] tad_opf_agen_ahead_row_ih;
  reg [19:0] tad_opf_agen_ahead_cur_addr;
  reg signed [17:0] tad_opf_agen_ahead_cur_iw;
  reg [8:0] tad_opf_agen_ahead_q;
  reg [8:0] tad_opf_agen_ahead_ow;
  reg [15:0] tad_opf_agen_ahead_pass;
  reg [11:0] tad_opf_agen_ahead_chunk;
  reg [3:0] tad_opf_agen_ahead_kc;

  // Request slot
  reg tad_opf_agen_pad_pending;
  reg tad_opf_agen_drop;
  reg [6:0] tad_opf_agen_slot_nibbles;
  reg tad_opf_agen_slot_release;

  wire [4:0] tad_opf_agen_elem_shift;
  wire [19:0] tad_opf_agen_elems;
  wire [19:0] tad_opf_agen_first_addr;
  wire tad_opf_agen_first_inside;
  wire [6:0] tad_opf_agen_first_nibbles;
  wire tad_opf_agen_adv_inside;
  wire [6:0] tad_opf_agen_adv_nibbles;
  wire tad_opf_agen_slot_free;
  wire tad_opf_agen_load;
  wire [19:0] tad_opf_agen_rel_h;
  wire [19:0] tad_opf_agen_pass_iw_ext;
  wire [19:0] tad_opf_agen_oh0_sh;
  wire tad_opf_agen_ahead_last_q;
  wire tad_opf_agen_ahead_last_ow;
  wire tad_opf_agen_ahead_last_chunk;
  wire tad_opf_agen_ahead_last_kc;
  reg [19:0] tad_opf_agen_next_addr;
  reg signed [21:0] tad_opf_agen_next_ih;
  reg signed [17:0] tad_opf_agen_next_iw;
  reg [19:0] tad_opf_agen_adv_pass_addr;
  reg signed [21:0] tad_opf_agen_adv_pass_ih;
  reg signed [17:0] tad_opf_agen_adv_pass_iw;
  reg signed [19:0] tad_opf_agen_adv_left;
  reg [19:0] tad_opf_agen_adv_row_addr;
  reg signed [21:0] tad_opf_agen_adv_row_ih;
  reg [19:0] tad_opf_agen_adv_cur_addr;
  reg signed [17:0] tad_opf_agen_adv_cur_iw;
  reg [8:0] tad_opf_agen_adv_q;
  reg [8:0] tad_opf_agen_adv_ow;
  reg [15:0] tad_opf_agen_adv_pass;
  reg [11:0] tad_opf_agen_adv_chunk;
  reg [3:0] tad_opf_agen_adv_kc;

  assign tad_opf_agen_elem_shift = (tad_cmd_cfg_afmt == TAD_FMT_INT4) ? 5'd6
      : ((tad_cmd_cfg_afmt == TAD_FMT_BF16) || (tad_cmd_cfg_afmt == TAD_FMT_FP16)) ? 5'd4 : 5'd5;
  assign tad_opf_agen_elems = 20'd1 << tad_opf_agen_elem_shift;

  assign tad_opf_agen_first_addr = tad_opf_agen_a_base + tad_opf_agen_line_offset
      + tad_opf_agen_pix_offset + {3'd0, tad_opf_agen_chunk0, 5'd0};

  // Row inside the input
  function within_input;
    input signed [21:0] ih;
    input signed [17:0] iw;
    input [15:0] in_h;
    input [15:0] in_w;
    begin
      within_input = (ih >= 22'sd0) && (ih < $signed({6'd0, in_h})) && (iw >= 18'sd0) &&
          (iw < $signed({2'd0, in_w}));
    end
  endfunction

  assign tad_opf_agen_first_inside = within_input(
      tad_opf_agen_pass_ih, tad_opf_agen_pass_iw, tad_opf_agen_in_h, tad_opf_agen_in_w
  );
  assign tad_opf_agen_adv_inside = within_input(
      tad_opf_agen_adv_row_ih, tad_opf_agen_adv_cur_iw, tad_opf_agen_in_h, tad_opf_agen_in_w
  );

  tad_opf_nibbles u_first_nibbles (
      .tad_cmd_cfg_afmt     (tad_cmd_cfg_afmt),
      .tad_opf_nibbles_left (tad_opf_agen_left),
      .tad_opf_nibbles_count(tad_opf_agen_first_nibbles)
  );

  tad_opf_nibbles u_adv_nibbles (
      .tad_cmd_cfg_afmt     (tad_cmd_cfg_afmt),
      .tad_opf_nibbles_left (tad_opf_agen_adv_left),
      .tad_opf_nibbles_count(tad_opf_agen_adv_nibbles)
  );

  // Slot handshake
  assign tad_opf_agen_slot_free = !tad_opf_spma_req || tad_spm_a_gnt;
  assign tad_opf_agen_load = (tad_opf_agen_state == AGEN_RUN) && !tad_cmd_flush
      && tad_opf_aret_space && tad_opf_agen_slot_free;
  assign tad_opf_agen_reserve = tad_opf_agen_load;

  // A padding entry needs no grant, so it leaves the slot after one cycle
  assign tad_opf_agen_alloc = (tad_opf_agen_pad_pending || (tad_opf_spma_req && tad_spm_a_gnt))
      && !tad_opf_agen_drop;
  assign tad_opf_agen_alloc_pad = tad_opf_agen_pad_pending;
  assign tad_opf_agen_alloc_nibbles = tad_opf_agen_slot_nibbles;
  assign tad_opf_agen_alloc_release = tad_opf_agen_slot_release;
  assign tad_opf_agen_busy = (tad_opf_agen_state != AGEN_IDLE) || tad_opf_spma_req
      || tad_opf_agen_pad_pending;

  assign tad_opf_agen_oh0_sh = tad_opf_agen_oh0 * tad_opf_agen_sh;
  assign tad_opf_agen_rel_h = tad_opf_agen_pass_ih[19:0] - {4'd0, tad_opf_agen_band_row0};
  assign tad_opf_agen_pass_iw_ext = {{2{tad_opf_agen_pass_iw[17]}}, tad_opf_agen_pass_iw};

  // Next row, worked out from the ahead copy
  // The ahead copy holds either the current row (ahead_same, right after a
  // step or setup) or the row after it. Building the step from the copy, and
  // never from the registers it replaces, keeps the late grant out of the
  // adders and counters.
  assign tad_opf_agen_ahead_last_q = (tad_opf_agen_ahead_q == tad_opf_agen_pixels - 9'd1);
  assign tad_opf_agen_ahead_last_ow = (tad_opf_agen_ahead_ow == tad_opf_agen_out_w - 9'd1);
  assign tad_opf_agen_ahead_last_chunk = (tad_opf_agen_ahead_chunk == tad_opf_agen_chunks - 12'd1);
  assign tad_opf_agen_ahead_last_kc = (tad_opf_agen_ahead_kc == tad_opf_agen_kw - 4'd1);

  always @* begin
    tad_opf_agen_next_addr = tad_opf_agen_ahead_pass_addr + 20'd32;
    tad_opf_agen_next_ih   = tad_opf_agen_ahead_pass_ih;
    tad_opf_agen_next_iw   = tad_opf_agen_ahead_pass_iw;
    if (tad_opf_agen_ahead_last_chunk) begin
      if (tad_opf_agen_ahead_last_kc) begin
        tad_opf_agen_next_addr = tad_opf_agen_ahead_pass_addr + tad_opf_agen_kr_inc;
        tad_opf_agen_next_ih   = tad_opf_agen_ahead_pass_ih + $signed({18'd0, tad_opf_agen_dh});
        tad_opf_agen_next_iw   = -$signed({14'd0, tad_opf_agen_pl});
      end else begin
        tad_opf_agen_next_addr = tad_opf_agen_ahead_pass_addr + tad_opf_agen_kc_inc;
        tad_opf_agen_next_iw   = tad_opf_agen_ahead_pass_iw + $signed({14'd0, tad_opf_agen_dw});
      end
    end
  end

  always @* begin
    tad_opf_agen_adv_pass_addr = tad_opf_agen_ahead_pass_addr;
    tad_opf_agen_adv_pass_ih = tad_opf_agen_ahead_pass_ih;
    tad_opf_agen_adv_pass_iw = tad_opf_agen_ahead_pass_iw;
    tad_opf_agen_adv_left = tad_opf_agen_ahead_left;
    tad_opf_agen_adv_row_addr = tad_opf_agen_ahead_row_addr;
    tad_opf_agen_adv_row_ih = tad_opf_agen_ahead_row_ih;
    tad_opf_agen_adv_cur_addr = tad_opf_agen_ahead_cur_addr;
    tad_opf_agen_adv_cur_iw = tad_opf_agen_ahead_cur_iw;
    tad_opf_agen_adv_q = tad_opf_agen_ahead_q;
    tad_opf_agen_adv_ow = tad_opf_agen_ahead_ow;
    tad_opf_agen_adv_pass = tad_opf_agen_ahead_pass;
    tad_opf_agen_adv_chunk = tad_opf_agen_ahead_chunk;
    tad_opf_agen_adv_kc = tad_opf_agen_ahead_kc;
    if (tad_opf_agen_ahead_same) begin
      if (tad_opf_agen_ahead_last_q) begin
        tad_opf_agen_adv_q = 9'd0;
        tad_opf_agen_adv_ow = 9'd0;
        tad_opf_agen_adv_pass = tad_opf_agen_ahead_pass + 16'd1;
        if (tad_opf_agen_ahead_last_chunk) begin
          tad_opf_agen_adv_chunk = 12'd0;
          tad_opf_agen_adv_kc = tad_opf_agen_ahead_last_kc ? 4'd0 : tad_opf_agen_ahead_kc + 4'd1;
        end else begin
          tad_opf_agen_adv_chunk = tad_opf_agen_ahead_chunk + 12'd1;
        end
        tad_opf_agen_adv_pass_addr = tad_opf_agen_next_addr;
        tad_opf_agen_adv_pass_ih = tad_opf_agen_next_ih;
        tad_opf_agen_adv_pass_iw = tad_opf_agen_next_iw;
        tad_opf_agen_adv_row_addr = tad_opf_agen_next_addr;
        tad_opf_agen_adv_cur_addr = tad_opf_agen_next_addr;
        tad_opf_agen_adv_row_ih = tad_opf_agen_next_ih;
        tad_opf_agen_adv_cur_iw = tad_opf_agen_next_iw;
        tad_opf_agen_adv_left = tad_opf_agen_ahead_last_chunk ? $signed({4'd0, tad_opf_agen_in_c}) :
            tad_opf_agen_ahead_left - $signed(tad_opf_agen_elems);
      end else if (tad_opf_agen_ahead_last_ow) begin
        tad_opf_agen_adv_q = tad_opf_agen_ahead_q + 9'd1;
        tad_opf_agen_adv_ow = 9'd0;
        tad_opf_agen_adv_row_ih = tad_opf_agen_ahead_row_ih + $signed({18'd0, tad_opf_agen_sh});
        tad_opf_agen_adv_row_addr = tad_opf_agen_ahead_row_addr + tad_opf_agen_sh_step;
        tad_opf_agen_adv_cur_addr = tad_opf_agen_ahead_row_addr + tad_opf_agen_sh_step;
        tad_opf_agen_adv_cur_iw = tad_opf_agen_ahead_pass_iw;
      end else begin
        tad_opf_agen_adv_q = tad_opf_agen_ahead_q + 9'd1;
        tad_opf_agen_adv_ow = tad_opf_agen_ahead_ow + 9'd1;
        tad_opf_agen_adv_cur_iw = tad_opf_agen_ahead_cur_iw + $signed({14'd0, tad_opf_agen_sw});
        tad_opf_agen_adv_cur_addr = tad_opf_agen_ahead_cur_addr + tad_opf_agen_sw_step;
      end
    end
  end

  // Setup sequence and walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_agen_state <= AGEN_IDLE;
      tad_opf_agen_cmd_done <= 1'b0;
      tad_opf_agen_last_q <= 1'b0;
      tad_opf_agen_last_pass <= 1'b0;
    end else begin
      tad_opf_agen_cmd_done <= 1'b0;
      if (tad_cmd_flush) begin
        tad_opf_agen_state <= AGEN_IDLE;
      end else begin
        case (tad_opf_agen_state)
          AGEN_IDLE: begin
            if (tad_opf_agen_cmd_avail && !tad_opf_agen_cmd_done)
              tad_opf_agen_state <= AGEN_PRODUCTS;
          end
          AGEN_PRODUCTS: tad_opf_agen_state <= AGEN_OFFSETS;
          AGEN_OFFSETS: tad_opf_agen_state <= AGEN_SCALE;
          AGEN_SCALE: tad_opf_agen_state <= AGEN_BASE;
          AGEN_BASE: begin
            tad_opf_agen_state <= AGEN_RUN;
            tad_opf_agen_last_q <= (tad_opf_agen_pixels == 9'd1);
            tad_opf_agen_last_pass <= (tad_opf_agen_pass_count == 16'd1);
          end
          AGEN_RUN: begin
            if (tad_opf_agen_load) begin
              tad_opf_agen_last_q <= (tad_opf_agen_adv_q == tad_opf_agen_pixels - 9'd1);
              tad_opf_agen_last_pass <= (tad_opf_agen_adv_pass == tad_opf_agen_pass_count - 16'd1);
              if (tad_opf_agen_last_q && tad_opf_agen_last_pass) begin
                tad_opf_agen_state <= AGEN_IDLE;
                tad_opf_agen_cmd_done <= 1'b1;
              end
            end
          end
          default: tad_opf_agen_state <= AGEN_IDLE;
        endcase
      end
    end
  end

  // Setup products and walk registers hold only datapath values
  always @(posedge clk) begin
    case (tad_opf_agen_state)
      AGEN_PRODUCTS: begin
        tad_opf_agen_sw_step <= tad_opf_agen_pix_stride * tad_opf_agen_sw;
        tad_opf_agen_sh_step <= tad_opf_agen_line_stride * tad_opf_agen_sh;
        tad_opf_agen_dw_step <= tad_opf_agen_pix_stride * tad_opf_agen_dw;
        tad_opf_agen_dh_step <= tad_opf_agen_line_stride * tad_opf_agen_dh;
        tad_opf_agen_tile_oh_sh <= tad_opf_agen_oh0_sh;
        tad_opf_agen_kc_span <= ({4'd0, tad_opf_agen_kw} - 8'd1) * {4'd0, tad_opf_agen_dw};
        tad_opf_agen_kr0_dh <= tad_opf_agen_kr0 * tad_opf_agen_dh;
        tad_opf_agen_kc0_dw <= tad_opf_agen_kc0 * tad_opf_agen_dw;
        tad_opf_agen_chunk_span <= {3'd0, tad_opf_agen_chunks - 12'd1, 5'd0};
        tad_opf_agen_left <= $signed(
            {4'd0, tad_opf_agen_in_c}
        ) - $signed(
            {8'd0, tad_opf_agen_chunk0} << tad_opf_agen_elem_shift
        );
      end
      AGEN_OFFSETS: begin
        // The top padding is taken off here rather than with the product,
        // which left the queue read, multiply and subtract in one cycle.
        tad_opf_agen_pass_ih <= $signed(
            {2'd0, tad_opf_agen_tile_oh_sh}
        ) - $signed(
            {18'd0, tad_opf_agen_pt}
        ) + $signed(
            {14'd0, tad_opf_agen_kr0_dh}
        );
        tad_opf_agen_pass_iw <= $signed(
            {10'd0, tad_opf_agen_kc0_dw}
        ) - $signed(
            {14'd0, tad_opf_agen_pl}
        );
        tad_opf_agen_kc_span_step <= tad_opf_agen_pix_stride * tad_opf_agen_kc_span;
      end
      AGEN_SCALE: begin
        tad_opf_agen_line_offset <= tad_opf_agen_rel_h * tad_opf_agen_line_stride;
        tad_opf_agen_pix_offset <= tad_opf_agen_pass_iw_ext * tad_opf_agen_pix_stride;
        tad_opf_agen_kc_inc <= tad_opf_agen_dw_step - tad_opf_agen_chunk_span;
        tad_opf_agen_kr_inc <= tad_opf_agen_dh_step - tad_opf_agen_kc_span_step
            - tad_opf_agen_chunk_span;
      end
      AGEN_BASE: begin
        tad_opf_agen_row_inside <= tad_opf_agen_first_inside;
        tad_opf_agen_row_spm <= tad_opf_agen_first_addr[TAD_SPM_BYTE_AW-1:5];
        tad_opf_agen_row_nibbles <= tad_opf_agen_first_nibbles;
      end
      AGEN_RUN: begin
        if (tad_opf_agen_load) begin
          tad_opf_agen_row_inside <= tad_opf_agen_adv_inside;
          tad_opf_agen_row_spm <= tad_opf_agen_adv_cur_addr[TAD_SPM_BYTE_AW-1:5];
          tad_opf_agen_row_nibbles <= tad_opf_agen_adv_nibbles;
        end
      end
      default: ;
    endcase
  end

  // Ahead copy
  // Setup leaves it equal to the first row. In the walk it moves to the
  // next row on the cycle after a step, whether or not the grant comes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_agen_ahead_same <= 1'b1;
      tad_opf_agen_ahead_q <= 9'd0;
      tad_opf_agen_ahead_ow <= 9'd0;
      tad_opf_agen_ahead_pass <= 16'd0;
      tad_opf_agen_ahead_chunk <= 12'd0;
      tad_opf_agen_ahead_kc <= 4'd0;
    end else if (tad_opf_agen_state == AGEN_RUN) begin
      tad_opf_agen_ahead_same <= tad_opf_agen_load;
      tad_opf_agen_ahead_q <= tad_opf_agen_adv_q;
      tad_opf_agen_ahead_ow <= tad_opf_agen_adv_ow;
      tad_opf_agen_ahead_pass <= tad_opf_agen_adv_pass;
      tad_opf_agen_ahead_chunk <= tad_opf_agen_adv_chunk;
      tad_opf_agen_ahead_kc <= tad_opf_agen_adv_kc;
    end else begin
      tad_opf_agen_ahead_same <= 1'b1;
      tad_opf_agen_ahead_q <= 9'd0;
      tad_opf_agen_ahead_ow <= 9'd0;
      tad_opf_agen_ahead_pass <= 16'd0;
      tad_opf_agen_ahead_chunk <= tad_opf_agen_chunk0;
      tad_opf_agen_ahead_kc <= tad_opf_agen_kc0;
    end
  end

  always @(posedge clk) begin
    if (tad_opf_agen_state == AGEN_RUN) begin
      tad_opf_agen_ahead_pass_addr <= tad_opf_agen_adv_pass_addr;
      tad_opf_agen_ahead_pass_ih <= tad_opf_agen_adv_pass_ih;
      tad_opf_agen_ahead_pass_iw <= tad_opf_agen_adv_pass_iw;
      tad_opf_agen_ahead_left <= tad_opf_agen_adv_left;
      tad_opf_agen_ahead_row_addr <= tad_opf_agen_adv_row_addr;
      tad_opf_agen_ahead_row_ih <= tad_opf_agen_adv_row_ih;
      tad_opf_agen_ahead_cur_addr <= tad_opf_agen_adv_cur_addr;
      tad_opf_agen_ahead_cur_iw <= tad_opf_agen_adv_cur_iw;
    end else if (tad_opf_agen_state == AGEN_BASE) begin
      tad_opf_agen_ahead_pass_addr <= tad_opf_agen_first_addr;
      tad_opf_agen_ahead_pass_ih <= tad_opf_agen_pass_ih;
      tad_opf_agen_ahead_pass_iw <= tad_opf_agen_pass_iw;
      tad_opf_agen_ahead_left <= tad_opf_agen_left;
      tad_opf_agen_ahead_row_addr <= tad_opf_agen_first_addr;
      tad_opf_agen_ahead_row_ih <= tad_opf_agen_pass_ih;
      tad_opf_agen_ahead_cur_addr <= tad_opf_agen_first_addr;
      tad_opf_agen_ahead_cur_iw <= tad_opf_agen_pass_iw;
    end
  end

  // Request slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_spma_req <= 1'b0;
      tad_opf_agen_pad_pending <= 1'b0;
      tad_opf_agen_drop <= 1'b0;
      tad_opf_spma_addr <= {TAD_SPM_ROW_AW{1'b0}};
      tad_opf_agen_slot_nibbles <= 7'd0;
      tad_opf_agen_slot_release <= 1'b0;
    end else begin
      if (tad_opf_agen_load) begin
        tad_opf_spma_req <= tad_opf_agen_row_inside;
        tad_opf_agen_pad_pending <= !tad_opf_agen_row_inside;
        tad_opf_agen_drop <= 1'b0;
        tad_opf_spma_addr <= tad_opf_agen_row_spm;
        tad_opf_agen_slot_nibbles <= tad_opf_agen_row_nibbles;
        tad_opf_agen_slot_release <= tad_opf_agen_release && tad_opf_agen_last_q
            && tad_opf_agen_last_pass;
      end else begin
        if (tad_spm_a_gnt) tad_opf_spma_req <= 1'b0;
        tad_opf_agen_pad_pending <= 1'b0;
        // A request must stay up until its grant, so flush only marks it
        if (tad_cmd_flush) tad_opf_agen_drop <= 1'b1;
      end
    end
  end

endmodule
