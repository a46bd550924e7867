// Assertions for tad_ppu, bound into every instance
module tad_ppu_checker (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_opf_tinfo_valid,
    tad_ppu_tinfo_ready,
    tad_opf_tinfo_pixels,
    tad_ppu_tinfo_count,
    tad_ppu_row_take,
    tad_ppu_in_end,
    tad_acc_ppu_valid,
    tad_ppu_elem_last_s7,
    tad_ppu_wr_valid_s7,
    tad_ppu_cfg_entries,
    tad_ppu_obuf_count,
    tad_ppu_queue_count,
    tad_ppu_inflight,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_ppu_wb_data,
    tad_ppu_wb_res,
    tad_ppu_wb_mask,
    tad_spm_wb_gnt,
    tad_ppu_credit
);

  `include "tad_defs.vh"

  localparam BANK_BITS = $clog2(TAD_CHANNELS / 8);
  localparam TINFO_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire tad_opf_tinfo_valid;
  input wire tad_ppu_tinfo_ready;
  input wire [8:0] tad_opf_tinfo_pixels;
  input wire [2:0] tad_ppu_tinfo_count;
  input wire tad_ppu_row_take;
  input wire tad_ppu_in_end;
  input wire tad_acc_ppu_valid;
  input wire tad_ppu_elem_last_s7;
  input wire tad_ppu_wr_valid_s7;
  input wire [BANK_BITS:0] tad_ppu_cfg_entries;
  input wire [TAD_OBUF_AW:0] tad_ppu_obuf_count;
  input wire [1:0] tad_ppu_queue_count;
  input wire tad_ppu_inflight;
  input wire tad_ppu_wb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  input wire [255:0] tad_ppu_wb_data;
  input wire [15:0] tad_ppu_wb_res;
  input wire [3:0] tad_ppu_wb_mask;
  input wire tad_spm_wb_gnt;
  input wire tad_ppu_credit;

  // output buffer never overflows
  a_obuf_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      tad_ppu_wr_valid_s7 |-> (tad_ppu_obuf_count + tad_ppu_cfg_entries) <= TAD_OBUF_DEPTH);

  a_obuf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tad_ppu_obuf_count + tad_ppu_queue_count + tad_ppu_inflight) <= TAD_OBUF_DEPTH);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) tad_ppu_queue_count <= 2'd2);

  // write-back request and its payload held until the grant
  a_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      tad_ppu_wb_req && !tad_spm_wb_gnt |=> tad_ppu_wb_req && $stable(
      tad_ppu_wb_addr
  ) && $stable(
      tad_ppu_wb_data
  ) && $stable(
      tad_ppu_wb_res
  ) && $stable(
      tad_ppu_wb_mask
  ));

  a_credit_granted :
  assert property (@(posedge clk) disable iff (!rst_n) tad_ppu_credit |-> $past(
      tad_ppu_wb_req && tad_spm_wb_gnt && !tad_cmd_flush
  ));

  // tile information FIFO
  a_tinfo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tad_ppu_tinfo_count <= TINFO_DEPTH);

  a_tinfo_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_ppu_tinfo_ready == (tad_ppu_tinfo_count != TINFO_DEPTH));

  a_tinfo_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      tad_opf_tinfo_valid && !tad_ppu_tinfo_ready |=> tad_opf_tinfo_valid);

  a_row_has_tinfo :
  assert property (@(posedge clk) disable iff (!rst_n) tad_ppu_row_take |-> tad_ppu_tinfo_count != 0);

  // a tile ends after exactly its pixel count
  int chk_pixels[$];
  int chk_rows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pixels.delete();
      chk_rows <= 0;
    end else if (tad_cmd_flush) begin
      chk_pixels.delete();
      chk_rows <= 0;
    end else begin
      if (tad_opf_tinfo_valid && tad_ppu_tinfo_ready) begin
        chk_pixels.push_back(tad_opf_tinfo_pixels);
      end
      if (tad_ppu_row_take) begin
        chk_rows <= tad_ppu_in_end ? 0 : chk_rows + 1;
        if (tad_ppu_in_end && chk_pixels.size() > 0) begin
          void'(chk_pixels.pop_front());
        end
      end
    end
  end

  // a lane row never meets an accumulator row at the requantizer input
  a_input_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tad_acc_ppu_valid && tad_ppu_elem_last_s7));

  a_tile_rows :
  assert property (@(posedge clk) disable iff (!rst_n || tad_cmd_flush)
      tad_ppu_row_take && tad_ppu_in_end && chk_pixels.size() > 0 |-> chk_rows + 1 == chk_pixels[0]);

endmodule

bind tad_ppu tad_ppu_checker u_tad_ppu_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tad_cmd_flush       (tad_cmd_flush),
    .tad_opf_tinfo_valid (tad_opf_tinfo_valid),
    .tad_ppu_tinfo_ready (tad_ppu_tinfo_ready),
    .tad_opf_tinfo_pixels(tad_opf_tinfo_pixels),
    .tad_ppu_tinfo_count (u_pix.tad_ppu_tinfo_count),
    .tad_ppu_row_take    (tad_ppu_row_take),
    .tad_ppu_in_end      (tad_ppu_in_end),
    .tad_acc_ppu_valid   (tad_acc_ppu_valid),
    .tad_ppu_elem_last_s7(tad_ppu_elem_last_s7),
    .tad_ppu_wr_valid_s7 (tad_ppu_wr_valid_s7),
    .tad_ppu_cfg_entries (tad_ppu_cfg_entries),
    .tad_ppu_obuf_count  (u_wb.tad_ppu_wb_count),
    .tad_ppu_queue_count (u_wb.tad_ppu_wb_queue_count),
    .tad_ppu_inflight    (u_wb.tad_ppu_wb_inflight),
    .tad_ppu_wb_req      (tad_ppu_wb_req),
    .tad_ppu_wb_addr     (tad_ppu_wb_addr),
    .tad_ppu_wb_data     (tad_ppu_wb_data),
    .tad_ppu_wb_res      (tad_ppu_wb_res),
    .tad_ppu_wb_mask     (tad_ppu_wb_mask),
    .tad_spm_wb_gnt      (tad_spm_wb_gnt),
    .tad_ppu_credit      (tad_ppu_credit)
);
