// Assertions for the self-test sequencer, bound into tad_res_selftest
module tad_res_selftest_checker (
    clk,
    rst_n,
    tad_spm_filled,
    tad_cmd_busy,
    tad_opf_tile_ready,
    tad_opf_idle,
    tad_ppu_idle,
    tad_res_st_filled,
    tad_res_st_busy,
    tad_res_st_tile_valid,
    tad_res_st_first_run,
    tad_res_st_last_run,
    tad_res_st_invert,
    tad_res_st_done,
    tad_res_st_pass,
    tad_res_st_fail,
    tad_res_st_irq
);

  `include "tad_defs.vh"
  `include "tad_selftest.vh"

  // The latest end comes when the limit falls in the settle after the last
  // lane step, which does not look at the limit. That settle, the DMA step
  // with its own settle and the lockstep step all still follow.
  localparam RUN_BOUND = TAD_ST_LIMIT + 3 * (TAD_ST_SETTLE + 1) + 4;

  input wire clk;
  input wire rst_n;
  input wire tad_spm_filled;
  input wire tad_cmd_busy;
  input wire tad_opf_tile_ready;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_res_st_filled;
  input wire tad_res_st_busy;
  input wire tad_res_st_tile_valid;
  input wire tad_res_st_first_run;
  input wire tad_res_st_last_run;
  input wire tad_res_st_invert;
  input wire tad_res_st_done;
  input wire tad_res_st_pass;
  input wire tad_res_st_fail;
  input wire tad_res_st_irq;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No job starts while the self-test runs
  assert property (tad_res_st_busy |-> !tad_res_st_filled)
  else $error("scratchpad shown as filled to tad_cmd during the self-test");
  assert property (tad_res_st_busy |-> !$rose(tad_cmd_busy))
  else $error("job started during the self-test");
  assert property (!tad_spm_filled |-> !tad_res_st_busy)
  else $error("self-test before the zero-fill ended");

  // The checkers are inverted only once the rows of an aborted job have left
  assert property ($rose(tad_res_st_invert) |-> tad_opf_idle && tad_ppu_idle)
  else $error("self-test checkers inverted with rows of a job in the datapath");

  // Tile push holds until tad_opf takes it, and happens once per run. Only
  // the A command of the element-wise pair is followed by another push.
  assert property (tad_res_st_tile_valid && !tad_opf_tile_ready |=> tad_res_st_tile_valid)
  else $error("self-test tile dropped before it was taken");
  assert property (tad_res_st_tile_valid && tad_opf_tile_ready && tad_res_st_last_run
                   |=> !tad_res_st_tile_valid)
  else $error("self-test tile pushed twice");
  assert property (tad_res_st_tile_valid && tad_opf_tile_ready && !tad_res_st_last_run
                   |=> tad_res_st_tile_valid && !tad_res_st_first_run && tad_res_st_last_run)
  else $error("element-wise pair of the self-test not pushed as A then B");
  assert property (tad_res_st_tile_valid |-> tad_res_st_busy && tad_res_st_invert)
  else $error("self-test tile outside the self-test");

  // Result
  assert property (tad_res_st_pass |-> tad_res_st_done)
  else $error("STPASS without STDONE");
  assert property (tad_res_st_fail |-> tad_res_st_done && !tad_res_st_pass)
  else $error("self-test failure pulse without a failed result");
  assert property ((tad_res_st_fail || tad_res_st_irq) |=> !(tad_res_st_fail || tad_res_st_irq))
  else $error("self-test end pulse longer than one cycle");
  assert property (tad_res_st_busy |-> !tad_res_st_done)
  else $error("STDONE while the self-test runs");
  assert property ($rose(tad_res_st_busy) |-> ##[1:RUN_BOUND] !tad_res_st_busy)
  else $error("self-test ran past its limit");

endmodule
