// Free and full counts of one operand's two staging slots
module tad_cmd_sem (
    clk,
    rst_n,
    tad_cmd_sem_clear,
    tad_cmd_sem_take_free,
    tad_cmd_sem_fill,
    tad_cmd_sem_take_full,
    tad_cmd_sem_release,
    tad_cmd_sem_free,
    tad_cmd_sem_full
);

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_sem_clear;
  input wire tad_cmd_sem_take_free;
  input wire tad_cmd_sem_fill;
  input wire tad_cmd_sem_take_full;
  input wire tad_cmd_sem_release;
  output reg [1:0] tad_cmd_sem_free;
  output reg [1:0] tad_cmd_sem_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_cmd_sem_free <= 2'd2;
      tad_cmd_sem_full <= 2'd0;
    end else if (tad_cmd_sem_clear) begin
      tad_cmd_sem_free <= 2'd2;
      tad_cmd_sem_full <= 2'd0;
    end else begin
      tad_cmd_sem_free <= tad_cmd_sem_free - {1'b0, tad_cmd_sem_take_free} +
          {1'b0, tad_cmd_sem_release};
      tad_cmd_sem_full <= tad_cmd_sem_full + {1'b0, tad_cmd_sem_fill} -
          {1'b0, tad_cmd_sem_take_full};
    end
  end

endmodule
