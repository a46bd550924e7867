// Loop walker of the command processor, shared by LOAD and COMPUTE.
// It steps through pixel tiles, channel groups inside a tile and runs of K
// passes inside a group, and presents every value of the current position
// as registers. Tile values take three cycles after a tile step and the
// first pass of a run is found by counting through the run's passes, so
// nothing on the path of a step multiplies more than 9 by 9 bits.
module tad_cmd_walk (
    clk,
    rst_n,
    tad_cmd_walk_start,
    tad_cmd_walk_step,
    tad_cmd_chk_out_h,
    tad_cmd_chk_out_w,
    tad_cmd_chk_in_h,
    tad_cmd_chk_tile_rows,
    tad_cmd_chk_sh,
    tad_cmd_chk_kw,
    tad_cmd_chk_pt,
    tad_cmd_chk_span,
    tad_cmd_chk_vr_step,
    tad_cmd_chk_va_init,
    tad_cmd_chk_va_step,
    tad_cmd_chk_coff_step,
    tad_cmd_chk_out_c,
    tad_cmd_chk_gs,
    tad_cmd_chk_gbytes,
    tad_cmd_chk_passes,
    tad_cmd_chk_run,
    tad_cmd_chk_chunks,
    tad_cmd_walk_valid,
    tad_cmd_walk_finished,
    tad_cmd_walk_oh0,
    tad_cmd_walk_rows,
    tad_cmd_walk_pixels,
    tad_cmd_walk_band_row0,
    tad_cmd_walk_band_rows,
    tad_cmd_walk_band_off,
    tad_cmd_walk_coff,
    tad_cmd_walk_first_tile,
    tad_cmd_walk_last_tile,
    tad_cmd_walk_nvalid,
    tad_cmd_walk_goff_b,
    tad_cmd_walk_goff_c,
    tad_cmd_walk_ch0,
    tad_cmd_walk_first_group,
    tad_cmd_walk_last_group,
    tad_cmd_walk_pass0,
    tad_cmd_walk_run_passes,
    tad_cmd_walk_kr0,
    tad_cmd_walk_kc0,
    tad_cmd_walk_chunk0,
    tad_cmd_walk_first_run,
    tad_cmd_walk_last_run
);

  `include "tad_defs.vh"

  localparam [2:0] WALK_IDLE = 3'd0;
  localparam [2:0] WALK_TILE1 = 3'd1;
  localparam [2:0] WALK_TILE2 = 3'd2;
  localparam [2:0] WALK_TILE3 = 3'd3;
  localparam [2:0] WALK_POS = 3'd4;
  localparam [2:0] WALK_READY = 3'd5;
  localparam [2:0] WALK_DONE = 3'd6;
  localparam [2:0] WALK_TILE4 = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_walk_start;
  input wire tad_cmd_walk_step;
  input wire [15:0] tad_cmd_chk_out_h;
  input wire [8:0] tad_cmd_chk_out_w;
  input wire [15:0] tad_cmd_chk_in_h;
  input wire [8:0] tad_cmd_chk_tile_rows;
  input wire [3:0] tad_cmd_chk_sh;
  input wire [3:0] tad_cmd_chk_kw;
  input wire [3:0] tad_cmd_chk_pt;
  input wire [7:0] tad_cmd_chk_span;
  input wire [12:0] tad_cmd_chk_vr_step;
  input wire [47:0] tad_cmd_chk_va_init;
  input wire [47:0] tad_cmd_chk_va_step;
  input wire [39:0] tad_cmd_chk_coff_step;
  input wire [15:0] tad_cmd_chk_out_c;
  input wire [31:0] tad_cmd_chk_gs;
  input wire [19:0] tad_cmd_chk_gbytes;
  input wire [15:0] tad_cmd_chk_passes;
  input wire [15:0] tad_cmd_chk_run;
  input wire [11:0] tad_cmd_chk_chunks;
  output wire tad_cmd_walk_valid;
  output wire tad_cmd_walk_finished;
  output reg [15:0] tad_cmd_walk_oh0;
  output reg [8:0] tad_cmd_walk_rows;
  output reg [8:0] tad_cmd_walk_pixels;
  output reg [15:0] tad_cmd_walk_band_row0;
  output reg [15:0] tad_cmd_walk_band_rows;
  output reg [47:0] tad_cmd_walk_band_off;
  output reg [39:0] tad_cmd_walk_coff;
  output reg tad_cmd_walk_first_tile;
  output reg tad_cmd_walk_last_tile;
  output wire [TAD_CH_BITS:0] tad_cmd_walk_nvalid;
  output reg [31:0] tad_cmd_walk_goff_b;
  output reg [19:0] tad_cmd_walk_goff_c;
  output reg [15:0] tad_cmd_walk_ch0;
  output reg tad_cmd_walk_first_group;
  output wire tad_cmd_walk_last_group;
  output reg [15:0] tad_cmd_walk_pass0;
  output wire [15:0] tad_cmd_walk_run_passes;
  output reg [3:0] tad_cmd_walk_kr0;
  output reg [3:0] tad_cmd_walk_kc0;
  output reg [11:0] tad_cmd_walk_chunk0;
  output reg tad_cmd_walk_first_run;
  output wire tad_cmd_walk_last_run;

  reg [2:0] tad_cmd_walk_state;
  reg [15:0] tad_cmd_walk_rows_left;
  reg signed [17:0] tad_cmd_walk_vrow;
  reg signed [47:0] tad_cmd_walk_vaddr;
  reg [15:0] tad_cmd_walk_ch_left;
  reg [15:0] tad_cmd_walk_pass_left;
  reg [15:0] tad_cmd_walk_pos_count;
  reg [12:0] tad_cmd_walk_span_s2;
  reg tad_cmd_walk_below_s2;

  wire [8:0] tad_cmd_walk_rows_mul;
  wire [12:0] tad_cmd_walk_span_mul;
  wire signed [18:0] tad_cmd_walk_band_end;
  wire signed [18:0] tad_cmd_walk_band_lim;
  reg signed [18:0] tad_cmd_walk_band_lim_s3;
  wire signed [18:0] tad_cmd_walk_band_count;
  wire tad_cmd_walk_below;
  wire tad_cmd_walk_row0_zero;
  wire tad_cmd_walk_last_chunk;
  wire tad_cmd_walk_last_kc;

  // Group and run values follow their counters directly
  assign tad_cmd_walk_last_group = (tad_cmd_walk_ch_left <= TAD_CHANNELS);
  assign tad_cmd_walk_nvalid = tad_cmd_walk_last_group ? tad_cmd_walk_ch_left[TAD_CH_BITS:0] :
      TAD_CHANNELS[TAD_CH_BITS:0];
  assign tad_cmd_walk_last_run = (tad_cmd_walk_pass_left <= tad_cmd_chk_run);
  assign tad_cmd_walk_run_passes = tad_cmd_walk_last_run ? tad_cmd_walk_pass_left : tad_cmd_chk_run;

  assign tad_cmd_walk_valid = (tad_cmd_walk_state == WALK_READY);
  assign tad_cmd_walk_finished = (tad_cmd_walk_state == WALK_DONE);

  // Small products of the tile setup
  assign tad_cmd_walk_rows_mul = tad_cmd_walk_rows * tad_cmd_chk_out_w;
  assign tad_cmd_walk_span_mul = {4'd0, tad_cmd_walk_rows - 9'd1} * {9'd0, tad_cmd_chk_sh};

  // A tile that starts below the input reads only bottom padding. It takes
  // row 0 as its band, as a tile above the input does, because any row past
  // the tensor may be another owner's memory or unmapped.
  assign tad_cmd_walk_below = (tad_cmd_walk_vrow >= $signed({2'd0, tad_cmd_chk_in_h}));
  assign tad_cmd_walk_row0_zero = tad_cmd_walk_vrow[17] || tad_cmd_walk_below;

  assign tad_cmd_walk_band_end = tad_cmd_walk_vrow + $signed({6'd0, tad_cmd_walk_span_s2});
  assign tad_cmd_walk_band_lim = (tad_cmd_walk_band_end > $signed(
      {3'd0, tad_cmd_chk_in_h}
  )) ? $signed(
      {3'd0, tad_cmd_chk_in_h}
  ) : tad_cmd_walk_band_end;

  assign tad_cmd_walk_band_count = tad_cmd_walk_band_lim_s3 - $signed(
      {3'd0, tad_cmd_walk_band_row0}
  );
  assign tad_cmd_walk_last_chunk = (tad_cmd_walk_chunk0 + 12'd1 == tad_cmd_chk_chunks);
  assign tad_cmd_walk_last_kc = (tad_cmd_walk_kc0 + 4'd1 == tad_cmd_chk_kw);

  // Next tile address, split at bit 24 with the upper half formed for both
  // carries, to keep the 48-bit add inside the cycle
  wire [24:0] tad_cmd_walk_vaddr_low =
      {1'b0, tad_cmd_walk_vaddr[23:0]} + {1'b0, tad_cmd_chk_va_step[23:0]};
  wire [23:0] tad_cmd_walk_vaddr_high = tad_cmd_walk_vaddr[47:24] + tad_cmd_chk_va_step[47:24];
  wire [23:0] tad_cmd_walk_vaddr_high_inc =
      tad_cmd_walk_vaddr[47:24] + tad_cmd_chk_va_step[47:24] + 24'd1;
  wire [47:0] tad_cmd_walk_vaddr_next = {
    tad_cmd_walk_vaddr_low[24] ? tad_cmd_walk_vaddr_high_inc : tad_cmd_walk_vaddr_high,
    tad_cmd_walk_vaddr_low[23:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_cmd_walk_state       <= WALK_IDLE;
      tad_cmd_walk_rows_left   <= 16'd0;
      tad_cmd_walk_vrow        <= 18'sd0;
      tad_cmd_walk_vaddr       <= 48'sd0;
      tad_cmd_walk_ch_left     <= 16'd0;
      tad_cmd_walk_pass_left   <= 16'd0;
      tad_cmd_walk_pos_count   <= 16'd0;
      tad_cmd_walk_span_s2     <= 13'd0;
      tad_cmd_walk_below_s2    <= 1'b0;
      tad_cmd_walk_band_lim_s3 <= 19'sd0;
      tad_cmd_walk_oh0         <= 16'd0;
      tad_cmd_walk_rows        <= 9'd0;
      tad_cmd_walk_pixels      <= 9'd0;
      tad_cmd_walk_band_row0   <= 16'd0;
      tad_cmd_walk_band_rows   <= 16'd0;
      tad_cmd_walk_band_off    <= 48'd0;
      tad_cmd_walk_coff        <= 40'd0;
      tad_cmd_walk_first_tile  <= 1'b0;
      tad_cmd_walk_last_tile   <= 1'b0;
      tad_cmd_walk_goff_b      <= 32'd0;
      tad_cmd_walk_goff_c      <= 20'd0;
      tad_cmd_walk_ch0         <= 16'd0;
      tad_cmd_walk_first_group <= 1'b0;
      tad_cmd_walk_pass0       <= 16'd0;
      tad_cmd_walk_kr0         <= 4'd0;
      tad_cmd_walk_kc0         <= 4'd0;
      tad_cmd_walk_chunk0      <= 12'd0;
      tad_cmd_walk_first_run   <= 1'b0;
    end else if (tad_cmd_walk_start) begin
      tad_cmd_walk_state       <= WALK_TILE1;
      tad_cmd_walk_rows_left   <= tad_cmd_chk_out_h;
      tad_cmd_walk_vrow        <= -$signed({14'd0, tad_cmd_chk_pt});
      tad_cmd_walk_vaddr       <= tad_cmd_chk_va_init;
      tad_cmd_walk_oh0         <= 16'd0;
      tad_cmd_walk_coff        <= 40'd0;
      tad_cmd_walk_first_tile  <= 1'b1;
      tad_cmd_walk_ch_left     <= tad_cmd_chk_out_c;
      tad_cmd_walk_goff_b      <= 32'd0;
      tad_cmd_walk_goff_c      <= 20'd0;
      tad_cmd_walk_ch0         <= 16'd0;
      tad_cmd_walk_first_group <= 1'b1;
      tad_cmd_walk_pass_left   <= tad_cmd_chk_passes;
      tad_cmd_walk_pass0       <= 16'd0;
      tad_cmd_walk_kr0         <= 4'd0;
      tad_cmd_walk_kc0         <= 4'd0;
      tad_cmd_walk_chunk0      <= 12'd0;
      tad_cmd_walk_first_run   <= 1'b1;
    end else begin
      case (tad_cmd_walk_state)
        // Tile rows, then pixels and band span, then band limits
        WALK_TILE1: begin
          tad_cmd_walk_last_tile <= (tad_cmd_walk_rows_left <= {7'd0, tad_cmd_chk_tile_rows});
          tad_cmd_walk_rows <= (tad_cmd_walk_rows_left <= {7'd0, tad_cmd_chk_tile_rows}) ?
              tad_cmd_walk_rows_left[8:0] : tad_cmd_chk_tile_rows;
          tad_cmd_walk_state <= WALK_TILE2;
        end
        WALK_TILE2: begin
          tad_cmd_walk_pixels <= tad_cmd_walk_rows_mul;
          tad_cmd_walk_span_s2 <= tad_cmd_walk_span_mul + {5'd0, tad_cmd_chk_span};
          tad_cmd_walk_below_s2 <= tad_cmd_walk_below;
          tad_cmd_walk_band_row0 <= tad_cmd_walk_row0_zero ? 16'd0 : tad_cmd_walk_vrow[15:0];
          tad_cmd_walk_band_off <= tad_cmd_walk_row0_zero ? 48'd0 : tad_cmd_walk_vaddr;
          tad_cmd_walk_state <= WALK_TILE3;
        end
        WALK_TILE3: begin
          tad_cmd_walk_band_lim_s3 <= tad_cmd_walk_band_lim;
          tad_cmd_walk_state <= WALK_TILE4;
        end
        WALK_TILE4: begin
          // A tile that reads only padding still loads one row, so no transfer is empty
          tad_cmd_walk_band_rows <=
              (tad_cmd_walk_below_s2 || (tad_cmd_walk_band_count < 19'sd1)) ? 16'd1 :
              tad_cmd_walk_band_count[15:0];
          tad_cmd_walk_state <= WALK_READY;
        end

        // First pass of the next run, one pass per cycle
        WALK_POS: begin
          tad_cmd_walk_pos_count <= tad_cmd_walk_pos_count - 16'd1;
          if (tad_cmd_walk_pos_count == 16'd1) begin
            tad_cmd_walk_state <= WALK_READY;
          end
          if (!tad_cmd_walk_last_chunk) begin
            tad_cmd_walk_chunk0 <= tad_cmd_walk_chunk0 + 12'd1;
          end else begin
            tad_cmd_walk_chunk0 <= 12'd0;
            if (!tad_cmd_walk_last_kc) begin
              tad_cmd_walk_kc0 <= tad_cmd_walk_kc0 + 4'd1;
            end else begin
              tad_cmd_walk_kc0 <= 4'd0;
              tad_cmd_walk_kr0 <= tad_cmd_walk_kr0 + 4'd1;
            end
          end
        end

        WALK_READY: begin
          if (tad_cmd_walk_step) begin
            if (!tad_cmd_walk_last_run) begin
              tad_cmd_walk_pass0 <= tad_cmd_walk_pass0 + tad_cmd_chk_run;
              tad_cmd_walk_pass_left <= tad_cmd_walk_pass_left - tad_cmd_chk_run;
              tad_cmd_walk_pos_count <= tad_cmd_chk_run;
              tad_cmd_walk_first_run <= 1'b0;
              tad_cmd_walk_state <= WALK_POS;
            end else begin
              tad_cmd_walk_pass_left <= tad_cmd_chk_passes;
              tad_cmd_walk_pass0 <= 16'd0;
              tad_cmd_walk_kr0 <= 4'd0;
              tad_cmd_walk_kc0 <= 4'd0;
              tad_cmd_walk_chunk0 <= 12'd0;
              tad_cmd_walk_first_run <= 1'b1;
              if (!tad_cmd_walk_last_group) begin
                tad_cmd_walk_ch_left <= tad_cmd_walk_ch_left - TAD_CHANNELS;
                tad_cmd_walk_goff_b <= tad_cmd_walk_goff_b + tad_cmd_chk_gs;
                tad_cmd_walk_goff_c <= tad_cmd_walk_goff_c + tad_cmd_chk_gbytes;
                tad_cmd_walk_ch0 <= tad_cmd_walk_ch0 + TAD_CHANNELS;
                tad_cmd_walk_first_group <= 1'b0;
              end else begin
                tad_cmd_walk_ch_left <= tad_cmd_chk_out_c;
                tad_cmd_walk_goff_b <= 32'd0;
                tad_cmd_walk_goff_c <= 20'd0;
                tad_cmd_walk_ch0 <= 16'd0;
                tad_cmd_walk_first_group <= 1'b1;
                if (!tad_cmd_walk_last_tile) begin
                  tad_cmd_walk_oh0 <= tad_cmd_walk_oh0 + {7'd0, tad_cmd_chk_tile_rows};
                  tad_cmd_walk_rows_left <= tad_cmd_walk_rows_left - {7'd0, tad_cmd_chk_tile_rows};
                  tad_cmd_walk_vrow <= tad_cmd_walk_vrow + $signed({5'd0, tad_cmd_chk_vr_step});
                  tad_cmd_walk_vaddr <= $signed(tad_cmd_walk_vaddr_next);
                  tad_cmd_walk_coff <= tad_cmd_walk_coff + tad_cmd_chk_coff_step;
                  tad_cmd_walk_first_tile <= 1'b0;
                  tad_cmd_walk_state <= WALK_TILE1;
                end else begin
                  tad_cmd_walk_state <= WALK_DONE;
                end
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

endmodule
