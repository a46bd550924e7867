// Residue and transport alarm collection. The alarms that the self-test
// provokes stay here: the residue alarms and the element lane transport
// checks while its checkers are inverted, the DMA transport checks for its
// DMA step.
module tad_res_alarm (
    clk,
    rst_n,
    tad_res_st_run,
    tad_res_st_dma_step,
    tad_spm_alm_transport,
    tad_dma_alm_transport,
    tad_opf_alm_transport,
    tad_array_alm_residue,
    tad_array_alm_transport,
    tad_acc_alm_residue,
    tad_acc_alm_transport,
    tad_ppu_alm_residue,
    tad_ppu_alm_transport,
    tad_ppu_alm_lane_transport,
    tad_res_alm_residue,
    tad_res_alm_transport
);

  input wire clk;
  input wire rst_n;
  input wire tad_res_st_run;
  input wire tad_res_st_dma_step;
  input wire tad_spm_alm_transport;
  input wire tad_dma_alm_transport;
  input wire tad_opf_alm_transport;
  input wire tad_array_alm_residue;
  input wire tad_array_alm_transport;
  input wire tad_acc_alm_residue;
  input wire tad_acc_alm_transport;
  input wire tad_ppu_alm_residue;
  input wire tad_ppu_alm_transport;
  input wire tad_ppu_alm_lane_transport;
  output wire tad_res_alm_residue;
  output wire tad_res_alm_transport;

  reg tad_res_alm_residue_s1;
  reg tad_res_alm_transport_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_alm_residue_s1   <= 1'b0;
      tad_res_alm_transport_s1 <= 1'b0;
    end else begin
      tad_res_alm_residue_s1 <= !tad_res_st_run &&
          (tad_array_alm_residue | tad_acc_alm_residue | tad_ppu_alm_residue);
      tad_res_alm_transport_s1 <= (!tad_res_st_dma_step &&
          (tad_spm_alm_transport | tad_dma_alm_transport)) | tad_opf_alm_transport |
          tad_array_alm_transport | tad_acc_alm_transport | tad_ppu_alm_transport |
          (!tad_res_st_run && tad_ppu_alm_lane_transport);
    end
  end

  assign tad_res_alm_residue   = tad_res_alm_residue_s1;
  assign tad_res_alm_transport = tad_res_alm_transport_s1;

endmodule
