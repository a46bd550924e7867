// Reset synchronizer, asynchronous assert and two-flop release
module tad_sync_rst (
    clk,
    tad_sync_rst_in_n,
    tad_sync_rst_out_n
);

  input wire clk;
  input wire tad_sync_rst_in_n;
  output wire tad_sync_rst_out_n;

  reg tad_sync_rst_meta_s1;
  reg tad_sync_rst_out_s2;

  always @(posedge clk or negedge tad_sync_rst_in_n) begin
    if (!tad_sync_rst_in_n) begin
      tad_sync_rst_meta_s1 <= 1'b0;
      tad_sync_rst_out_s2  <= 1'b0;
    end else begin
      tad_sync_rst_meta_s1 <= 1'b1;
      tad_sync_rst_out_s2  <= tad_sync_rst_meta_s1;
    end
  end

  assign tad_sync_rst_out_n = tad_sync_rst_out_s2;

endmodule
