// Fault sites inside tad_top and the force hooks that drive them
`timescale 1ns / 1ps

// Published fault sites. A site left undefined makes every test that uses it
// fail with a message naming the macro, so a missing name is never a pass.
//
// Lockstep: the tad_cmd job state, the tad_dma_ctrl read completion and its
// granted write beat count, and the W beat counter of the DMA data path
`define TAD_SITE_CMD_STATE tb_top.dut.u_cmd.u_fetch.job_state
`define TAD_SITE_DMA_STATE tb_top.dut.u_dma.u_ctrl.tad_dma_ctrl_rd_done_q
`define TAD_SITE_DMA_WREADY tb_top.dut.u_dma.u_ctrl.tad_dma_ctrl_wr_beats_ready
`define TAD_SITE_DMA_WBEAT tb_top.dut.u_dma.u_data.tad_dma_data_w_beat
// Address control: A row address, accumulator address, write-back address
`define TAD_SITE_OPF_A_ADDR tb_top.dut.u_opf.u_agen.tad_opf_spma_addr
// Row index of the issue control, the accumulator row of each issued row
`define TAD_SITE_OPF_ISSUE_IDX tb_top.dut.u_opf.u_issue.tad_opf_row_idx
// B row address on its way to the scratchpad and the B loader comparator
`define TAD_SITE_OPF_B_ADDR tb_top.dut.tad_opf_spmb_addr
// Accumulator write row, into the encoder fold and the RAM write address
// register, and the line address at the read port of the RAM macros
`define TAD_SITE_ACC_ADDR tb_top.dut.u_acc.tad_acc_wr_idx
`define TAD_SITE_ACC_RD_ADDR tb_top.dut.u_acc.u_ram.g_macros.tad_ram_rd_line
// Accumulator RAM write enable register, and the tile row select of the
// write inside the RAM wrapper, past the checks of the enable and the row
`define TAD_SITE_ACC_WR_EN tb_top.dut.u_acc.tad_acc_wr_en_s69
`define TAD_SITE_ACC_WR_SEL tb_top.dut.u_acc.u_ram.g_macros.tad_ram_wr_sel
// Entry 40 of the accumulator's row sideband delay line (bit 2 is the last flag)
`define TAD_SITE_ACC_SIDE tb_top.dut.u_acc.tad_acc_side_pipe[40]
// Accumulator RAM write row register, beside the write enable
`define TAD_SITE_ACC_WR_ROW tb_top.dut.u_acc.tad_acc_wr_idx_s69
`define TAD_SITE_WB_ADDR tb_top.dut.tad_ppu_wb_addr
// Safety events into tad_safe
`define TAD_SITE_ACC_ALM_RESIDUE tb_top.dut.tad_acc_alm_residue
// One copy of a checker that the self-test must see fire: stage 3 of channel 5
// (integer) and stage 6 of channel 7 (float), the multiplier check of PPU
// lane 2 and word 2 of the W FIFO check
`define TAD_SITE_ST_BLIND tb_top.dut.u_array.g_channel[5].g_stage[3].u_mac.u_res.tad_res_mismatch_s5
`define TAD_SITE_ST_BLIND_FP tb_top.dut.u_array.g_channel[7].g_stage[6].u_mac.u_res.tad_res_fp_bad_s5
`define TAD_SITE_ST_BLIND_PPU tb_top.dut.u_ppu.g_lane[2].u_lane.tad_ppu_lane_mul_bad_q_s4
`define TAD_SITE_ST_BLIND_DMA tb_top.dut.u_dma.u_data.u_w_res_chk.tad_dma_res_chk_word_fail[2]
// The A address generator comparator, which shares LOCK_CMD with tad_cmd
`define TAD_SITE_ST_BLIND_LOCK tb_top.dut.u_safe.u_lock_agen.tad_safe_lock_agen_mismatch
// Product residue comparator of element lane 3
`define TAD_SITE_ST_BLIND_ELEM tb_top.dut.u_ppu.g_elem[3].u_elem.tad_ppu_elem_prod_bad_q_s5
// Product register of element lane 3 in tad_ppu
`define TAD_SITE_ELEM_PROD tb_top.dut.u_ppu.g_elem[3].u_elem.tad_ppu_elem_prod_s4
// Channel 1's word of the lane write into tad_acc
`define TAD_SITE_LANE_WR_WORD tb_top.dut.tad_ppu_lane_wr_data[63:32]
// Max and min select register of element lane 0, and the seed input register
// of element lane 4
`define TAD_SITE_ELEM_TAKE_M tb_top.dut.u_ppu.g_elem[0].u_elem.tad_ppu_elem_take_m_s5
`define TAD_SITE_ELEM_SEED tb_top.dut.u_ppu.g_elem[4].u_elem.tad_ppu_elem_seed_s1
// PPU pixel address counter of the next row
`define TAD_SITE_PPU_PIX tb_top.dut.u_ppu.u_pix.tad_ppu_pix_addr
// C base field of entry 1 of the tad_opf command queue
`define TAD_SITE_OPF_CMDQ_C_BASE tb_top.dut.u_opf.tad_opf_cmdq_c_base[1]
// Stage valids from the skew registers into the array
`define TAD_SITE_STAGE_VALID tb_top.dut.tad_opf_stage_valid
// B half select of each stage, from the skew registers to the B buffers
`define TAD_SITE_SKEW_BSEL tb_top.dut.u_opf.tad_opf_skew_bsel
// Lane bus: byte offset of lane 0 and the weight half select
`define TAD_SITE_LANE_BASE tb_top.dut.tad_opf_lane_base
`define TAD_SITE_LANE_WSEL tb_top.dut.tad_opf_lane_wsel
// Row address of the finished row in stage 3 of the PPU lane pipe
`define TAD_SITE_PPU_LOC tb_top.dut.u_ppu.tad_ppu_loc_pipe[3]
// Flags of the tad_cmd job sequencer beside its state
`define TAD_SITE_CMD_JOB_OPEN tb_top.dut.u_cmd.u_fetch.job_open
`define TAD_SITE_CMD_FETCH_OWED tb_top.dut.u_cmd.u_fetch.fetch_owed
`define TAD_SITE_CMD_END_READY tb_top.dut.u_cmd.u_fetch.end_ready
// C line stride held by the descriptor check for the running job
`define TAD_SITE_CHK_C_LINE tb_top.dut.u_cmd.u_check.tad_cmd_chk_c_line
// Residues of the row words on the lane bus, two bits a word
`define TAD_SITE_LANE_ROW_RES tb_top.dut.tad_opf_lane_row_res
// Transport alarm into tad_safe
`define TAD_SITE_ALM_TRANSPORT tb_top.dut.tad_res_alm_transport
// Self-test checker copies: channel 5 of the accumulator read-modify-write
// check, word 2 of the scratchpad DMA port check and the tad_dma_ctrl comparator
`define TAD_SITE_ST_BLIND_ACC tb_top.dut.u_acc.tad_acc_cap_bad[5]
`define TAD_SITE_ST_BLIND_DMA_RD tb_top.dut.u_spm.u_dma_res_chk.tad_spm_chk_bad[2]
// Line of the scrub's corrected write-back within its bank pair
`define TAD_SITE_SCRUB_WB_LINE tb_top.dut.u_spm.u_scrub.tad_spm_scrub_wb_line
`define TAD_SITE_ST_BLIND_LOCK_DMA tb_top.dut.u_safe.u_lock_dma.tad_safe_lock_dma_mismatch
// Lane checks under ELEM besides the product check: lane 3's row word, byte,
// stored weight, seed, difference and result checks, and the weight word check
`define TAD_SITE_ST_BLIND_ELEM_WORD tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_word_bad_q_s2
`define TAD_SITE_ST_BLIND_ELEM_BYTE tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_byte_bad_q_s2
`define TAD_SITE_ST_BLIND_ELEM_WEIGHT tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_weight_bad_q_s2
`define TAD_SITE_ST_BLIND_ELEM_SEED tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_seed_bad_q_s5
`define TAD_SITE_ST_BLIND_ELEM_DIFF tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_diff_bad_s6
`define TAD_SITE_ST_BLIND_ELEM_SUM tb_top.dut.u_ppu.g_elem[3].u_elem.u_res.tad_res_elem_sum_bad_q_s8
`define TAD_SITE_ST_BLIND_WEIGHT_WORD tb_top.dut.u_ppu.u_weight.u_res.tad_ppu_weight_alm_s2

// Triggers. A fault with a trigger waits in the background for the first
// cycle in which its condition holds, so the action that starts the event
// can follow the fault action.
//
// First cycle of a descriptor request from tad_cmd, and the descriptor AR at m_axi
`define TAD_TRIG_DESC_REQ tb_top.dut.tad_cmd_df_valid
`define TAD_TRIG_DESC_AR (tb_top.m_axi_arvalid && tb_top.m_axi_arready && tb_top.m_axi_arid == 4'd1)
// Abort drain, and its last cycles once the units it waits for are idle
`define TAD_TRIG_ABORTING tb_top.dut.tad_cmd_aborting
`define TAD_TRIG_DRAIN_IDLE (tb_top.dut.tad_cmd_aborting && tb_top.dut.tad_opf_idle && tb_top.dut.tad_ppu_idle && tb_top.dut.tad_dma_idle)
// Cycle in which tad_cmd reports a job end
`define TAD_TRIG_REPORT tb_top.dut.tad_cmd_job_done
// Push of a tile command into entry 1 of the tad_opf queue
`define TAD_TRIG_CMDQ_PUSH1 (tb_top.dut.u_opf.tad_opf_cmdq_push && tb_top.dut.u_opf.tad_opf_cmdq_wr_idx == 1'b1)
// A row at the input of stage 3, a lane row on the lane bus, a row in stage 3 of the PPU
`define TAD_TRIG_STAGE3_ROW tb_top.dut.tad_opf_stage_valid[3]
`define TAD_TRIG_LANE_ROW tb_top.dut.tad_opf_lane_valid
`define TAD_TRIG_PPU_ROW3 tb_top.dut.u_ppu.tad_ppu_valid_pipe[3]

// Accumulator control: the macro row select of the read (row bit 7, above
// the line address of TAD_SITE_ACC_RD_ADDR). Triggers: a cycle in which the
// write enable register is set, and the issue of a row that reads the
// accumulator.
`define TAD_SITE_ACC_RD_SEL tb_top.dut.u_acc.u_ram.g_macros.tad_ram_rd_sel
`define TAD_TRIG_ACC_WRITE `TAD_SITE_ACC_WR_EN
`define TAD_TRIG_ACC_READ (tb_top.dut.tad_opf_row_valid && !tb_top.dut.tad_opf_row_first && !tb_top.dut.tad_opf_row_lane)

// Safety events at the inputs of tad_safe, as triggers and for the event
// monitor below. Lockstep events of the self-test's lockstep step are left
// out, because tad_safe drops them.
`define TAD_TRIG_SPM_UE tb_top.dut.tad_spm_ue
`define TAD_TRIG_ACC_UE tb_top.dut.tad_acc_ue
`define TAD_TRIG_RESIDUE tb_top.dut.tad_res_alm_residue
`define TAD_TRIG_TRANSPORT tb_top.dut.tad_res_alm_transport
`define TAD_TRIG_LOCKSTEP ((tb_top.dut.tad_safe_lock_cmd_mismatch || tb_top.dut.tad_safe_lock_dma_mismatch || tb_top.dut.tad_safe_lock_agen_mismatch || tb_top.dut.tad_safe_lock_wb_mismatch || tb_top.dut.tad_safe_lock_issue_mismatch || tb_top.dut.tad_safe_lock_bload_mismatch || tb_top.dut.tad_safe_lock_pix_mismatch || tb_top.dut.u_safe.tad_safe_burst_mismatch || tb_top.dut.tad_cmd_hold_err) && !tb_top.dut.tad_res_st_lock_step)

module tb_faults (
    input logic clk
);

  // Site numbers, as the model writes them
  localparam int SITE_CMD_STATE = 0, SITE_DMA_STATE = 1, SITE_DMA_WBEAT = 2;
  localparam int SITE_OPF_A_ADDR = 3, SITE_ACC_ADDR = 4, SITE_WB_ADDR = 5;
  localparam int SITE_ACC_ALM_RESIDUE = 6, SITE_ST_BLIND = 7, SITE_ST_BLIND_PPU = 8;
  localparam int SITE_ST_BLIND_DMA = 9, SITE_DMA_WREADY = 10;
  localparam int SITE_ST_BLIND_FP = 11, SITE_ST_BLIND_LOCK = 12, SITE_ELEM_PROD = 13;
  localparam int SITE_LANE_WR_WORD = 14;
  localparam int SITE_OPF_ISSUE_IDX = 15;
  localparam int SITE_OPF_B_ADDR = 16;
  localparam int SITE_ST_BLIND_ELEM = 17;
  localparam int SITE_ACC_RD_ADDR = 18;
  localparam int SITE_ACC_WR_EN = 19;
  localparam int SITE_ELEM_TAKE_M = 20;
  localparam int SITE_ELEM_SEED = 21;
  localparam int SITE_PPU_PIX = 22;
  localparam int SITE_OPF_CMDQ_C_BASE = 23;
  localparam int SITE_STAGE_VALID = 24;
  localparam int SITE_SKEW_BSEL = 25;
  localparam int SITE_LANE_BASE = 26;
  localparam int SITE_LANE_WSEL = 27;
  localparam int SITE_PPU_LOC = 28;
  localparam int SITE_CMD_JOB_OPEN = 29;
  localparam int SITE_CMD_FETCH_OWED = 30;
  localparam int SITE_CMD_END_READY = 31;
  localparam int SITE_ST_BLIND_ACC = 32;
  localparam int SITE_ST_BLIND_DMA_RD = 33;
  localparam int SITE_SCRUB_WB_LINE = 80;
  localparam int SITE_ST_BLIND_LOCK_DMA = 34;
  localparam int SITE_ST_BLIND_ELEM_WORD = 35;
  localparam int SITE_ST_BLIND_ELEM_BYTE = 36;
  localparam int SITE_ST_BLIND_ELEM_WEIGHT = 37;
  localparam int SITE_ST_BLIND_ELEM_SEED = 38;
  localparam int SITE_ST_BLIND_ELEM_DIFF = 39;
  localparam int SITE_ST_BLIND_ELEM_SUM = 40;
  localparam int SITE_ST_BLIND_WEIGHT_WORD = 41;
  localparam int SITE_ACC_WR_SEL = 50;
  localparam int SITE_ACC_SIDE = 51;
  // accumulator control
  localparam int SITE_ACC_WR_ROW = 60;
  localparam int SITE_ACC_RD_SEL = 61;
  // descriptor check results
  localparam int SITE_CHK_C_LINE = 70;
  localparam int SITE_LANE_ROW_RES = 71;
  localparam int SITE_ALM_TRANSPORT = 72;
  localparam int SITES = 81;

  // Modes: flip one bit once (a register upset), flip it on every cycle of a
  // window (a net), or hold the whole signal at ones or zeros
  localparam int MODE_UPSET = 0, MODE_FLIP = 1, MODE_ONES = 2, MODE_ZEROS = 3;

  int unsigned applied[SITES];
  int unsigned waiting[SITES];
  int unsigned errors = 0;

  // Triggers, as the model writes them in bits 7:2 of the mode, and the
  // cycles a triggered fault waits before it counts as never seen
  localparam int TRIG_DESC_REQ = 1, TRIG_DESC_AR = 2, TRIG_ABORTING = 3, TRIG_DRAIN_IDLE = 4;
  localparam int TRIG_REPORT = 5, TRIG_CMDQ_PUSH1 = 6, TRIG_STAGE3_ROW = 7, TRIG_LANE_ROW = 8;
  localparam int TRIG_PPU_ROW3 = 9;
  localparam int TRIG_ACC_WRITE = 20, TRIG_ACC_READ = 21;
  localparam int TRIG_SPM_UE = 22, TRIG_ACC_UE = 23, TRIG_RESIDUE = 24, TRIG_TRANSPORT = 25;
  localparam int TRIG_LOCKSTEP = 26;
  localparam int TRIG_LIMIT = 400000;
  logic [63:0] captured;
  logic [63:0] mask;

  function automatic string site_name(input int site);
    case (site)
      SITE_CMD_STATE: return "TAD_SITE_CMD_STATE";
      SITE_DMA_STATE: return "TAD_SITE_DMA_STATE";
      SITE_DMA_WBEAT: return "TAD_SITE_DMA_WBEAT";
      SITE_OPF_A_ADDR: return "TAD_SITE_OPF_A_ADDR";
      SITE_ACC_ADDR: return "TAD_SITE_ACC_ADDR";
      SITE_WB_ADDR: return "TAD_SITE_WB_ADDR";
      SITE_ACC_ALM_RESIDUE: return "TAD_SITE_ACC_ALM_RESIDUE";
      SITE_ST_BLIND: return "TAD_SITE_ST_BLIND";
      SITE_ST_BLIND_PPU: return "TAD_SITE_ST_BLIND_PPU";
      SITE_ST_BLIND_DMA: return "TAD_SITE_ST_BLIND_DMA";
      SITE_DMA_WREADY: return "TAD_SITE_DMA_WREADY";
      SITE_ST_BLIND_FP: return "TAD_SITE_ST_BLIND_FP";
      SITE_ST_BLIND_LOCK: return "TAD_SITE_ST_BLIND_LOCK";
      SITE_ELEM_PROD: return "TAD_SITE_ELEM_PROD";
      SITE_LANE_WR_WORD: return "TAD_SITE_LANE_WR_WORD";
      SITE_OPF_ISSUE_IDX: return "TAD_SITE_OPF_ISSUE_IDX";
      SITE_OPF_B_ADDR: return "TAD_SITE_OPF_B_ADDR";
      SITE_ST_BLIND_ELEM: return "TAD_SITE_ST_BLIND_ELEM";
      SITE_ACC_RD_ADDR: return "TAD_SITE_ACC_RD_ADDR";
      SITE_ACC_WR_EN: return "TAD_SITE_ACC_WR_EN";
      SITE_ELEM_TAKE_M: return "TAD_SITE_ELEM_TAKE_M";
      SITE_ELEM_SEED: return "TAD_SITE_ELEM_SEED";
      SITE_PPU_PIX: return "TAD_SITE_PPU_PIX";
      SITE_OPF_CMDQ_C_BASE: return "TAD_SITE_OPF_CMDQ_C_BASE";
      SITE_STAGE_VALID: return "TAD_SITE_STAGE_VALID";
      SITE_SKEW_BSEL: return "TAD_SITE_SKEW_BSEL";
      SITE_LANE_BASE: return "TAD_SITE_LANE_BASE";
      SITE_LANE_WSEL: return "TAD_SITE_LANE_WSEL";
      SITE_PPU_LOC: return "TAD_SITE_PPU_LOC";
      SITE_CMD_JOB_OPEN: return "TAD_SITE_CMD_JOB_OPEN";
      SITE_CMD_FETCH_OWED: return "TAD_SITE_CMD_FETCH_OWED";
      SITE_CMD_END_READY: return "TAD_SITE_CMD_END_READY";
      SITE_ST_BLIND_ACC: return "TAD_SITE_ST_BLIND_ACC";
      SITE_ST_BLIND_DMA_RD: return "TAD_SITE_ST_BLIND_DMA_RD";
      SITE_SCRUB_WB_LINE: return "TAD_SITE_SCRUB_WB_LINE";
      SITE_ST_BLIND_LOCK_DMA: return "TAD_SITE_ST_BLIND_LOCK_DMA";
      SITE_ST_BLIND_ELEM_WORD: return "TAD_SITE_ST_BLIND_ELEM_WORD";
      SITE_ST_BLIND_ELEM_BYTE: return "TAD_SITE_ST_BLIND_ELEM_BYTE";
      SITE_ST_BLIND_ELEM_WEIGHT: return "TAD_SITE_ST_BLIND_ELEM_WEIGHT";
      SITE_ST_BLIND_ELEM_SEED: return "TAD_SITE_ST_BLIND_ELEM_SEED";
      SITE_ST_BLIND_ELEM_DIFF: return "TAD_SITE_ST_BLIND_ELEM_DIFF";
      SITE_ST_BLIND_ELEM_SUM: return "TAD_SITE_ST_BLIND_ELEM_SUM";
      SITE_ST_BLIND_WEIGHT_WORD: return "TAD_SITE_ST_BLIND_WEIGHT_WORD";
      SITE_ACC_WR_SEL: return "TAD_SITE_ACC_WR_SEL";
      SITE_ACC_SIDE: return "TAD_SITE_ACC_SIDE";
      // accumulator control
      SITE_ACC_WR_ROW: return "TAD_SITE_ACC_WR_ROW";
      SITE_ACC_RD_SEL: return "TAD_SITE_ACC_RD_SEL";
      SITE_CHK_C_LINE: return "TAD_SITE_CHK_C_LINE";
      SITE_LANE_ROW_RES: return "TAD_SITE_LANE_ROW_RES";
      SITE_ALM_TRANSPORT: return "TAD_SITE_ALM_TRANSPORT";
      default: return "unknown site";
    endcase
  endfunction

  // Force and release of one site
  `define TAD_FAULT_FORCE(PATH) \
    begin \
      case (mode) \
        MODE_UPSET, MODE_FLIP: begin \
          captured = 64'(PATH); \
          force PATH = captured ^ mask; \
        end \
        MODE_ONES: force PATH = '1; \
        default: force PATH = '0; \
      endcase \
      known = 1; \
    end

  `define TAD_FAULT_RELEASE(PATH) \
    begin \
      release PATH; \
      known = 1; \
    end

  task automatic drive(input int site, input int mode, output bit known);
    known = 0;
    case (site)
`ifdef TAD_SITE_CMD_STATE
      SITE_CMD_STATE: `TAD_FAULT_FORCE(`TAD_SITE_CMD_STATE)
`endif
`ifdef TAD_SITE_DMA_STATE
      SITE_DMA_STATE: `TAD_FAULT_FORCE(`TAD_SITE_DMA_STATE)
`endif
`ifdef TAD_SITE_DMA_WBEAT
      SITE_DMA_WBEAT: `TAD_FAULT_FORCE(`TAD_SITE_DMA_WBEAT)
`endif
`ifdef TAD_SITE_DMA_WREADY
      SITE_DMA_WREADY: `TAD_FAULT_FORCE(`TAD_SITE_DMA_WREADY)
`endif
`ifdef TAD_SITE_OPF_A_ADDR
      SITE_OPF_A_ADDR: `TAD_FAULT_FORCE(`TAD_SITE_OPF_A_ADDR)
`endif
`ifdef TAD_SITE_ACC_ADDR
      SITE_ACC_ADDR: `TAD_FAULT_FORCE(`TAD_SITE_ACC_ADDR)
`endif
`ifdef TAD_SITE_WB_ADDR
      SITE_WB_ADDR: `TAD_FAULT_FORCE(`TAD_SITE_WB_ADDR)
`endif
`ifdef TAD_SITE_ACC_ALM_RESIDUE
      SITE_ACC_ALM_RESIDUE: `TAD_FAULT_FORCE(`TAD_SITE_ACC_ALM_RESIDUE)
`endif
`ifdef TAD_SITE_ST_BLIND
      SITE_ST_BLIND: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND)
`endif
`ifdef TAD_SITE_ST_BLIND_PPU
      SITE_ST_BLIND_PPU: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_PPU)
`endif
`ifdef TAD_SITE_ST_BLIND_FP
      SITE_ST_BLIND_FP: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_FP)
`endif
`ifdef TAD_SITE_ST_BLIND_LOCK
      SITE_ST_BLIND_LOCK: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_LOCK)
`endif
`ifdef TAD_SITE_ST_BLIND_DMA
      SITE_ST_BLIND_DMA: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_DMA)
`endif
`ifdef TAD_SITE_ELEM_PROD
      SITE_ELEM_PROD: `TAD_FAULT_FORCE(`TAD_SITE_ELEM_PROD)
`endif
`ifdef TAD_SITE_LANE_WR_WORD
      SITE_LANE_WR_WORD: `TAD_FAULT_FORCE(`TAD_SITE_LANE_WR_WORD)
`endif
`ifdef TAD_SITE_OPF_ISSUE_IDX
      SITE_OPF_ISSUE_IDX: `TAD_FAULT_FORCE(`TAD_SITE_OPF_ISSUE_IDX)
`endif
`ifdef TAD_SITE_OPF_B_ADDR
      SITE_OPF_B_ADDR: `TAD_FAULT_FORCE(`TAD_SITE_OPF_B_ADDR)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM
      SITE_ST_BLIND_ELEM: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM)
`endif
`ifdef TAD_SITE_ACC_RD_ADDR
      SITE_ACC_RD_ADDR: `TAD_FAULT_FORCE(`TAD_SITE_ACC_RD_ADDR)
`endif
`ifdef TAD_SITE_ACC_WR_EN
      SITE_ACC_WR_EN: `TAD_FAULT_FORCE(`TAD_SITE_ACC_WR_EN)
`endif
`ifdef TAD_SITE_ELEM_TAKE_M
      SITE_ELEM_TAKE_M: `TAD_FAULT_FORCE(`TAD_SITE_ELEM_TAKE_M)
`endif
`ifdef TAD_SITE_ELEM_SEED
      SITE_ELEM_SEED: `TAD_FAULT_FORCE(`TAD_SITE_ELEM_SEED)
`endif
`ifdef TAD_SITE_PPU_PIX
      SITE_PPU_PIX: `TAD_FAULT_FORCE(`TAD_SITE_PPU_PIX)
`endif
`ifdef TAD_SITE_OPF_CMDQ_C_BASE
      SITE_OPF_CMDQ_C_BASE: `TAD_FAULT_FORCE(`TAD_SITE_OPF_CMDQ_C_BASE)
`endif
`ifdef TAD_SITE_STAGE_VALID
      SITE_STAGE_VALID: `TAD_FAULT_FORCE(`TAD_SITE_STAGE_VALID)
`endif
`ifdef TAD_SITE_SKEW_BSEL
      SITE_SKEW_BSEL: `TAD_FAULT_FORCE(`TAD_SITE_SKEW_BSEL)
`endif
`ifdef TAD_SITE_LANE_BASE
      SITE_LANE_BASE: `TAD_FAULT_FORCE(`TAD_SITE_LANE_BASE)
`endif
`ifdef TAD_SITE_LANE_WSEL
      SITE_LANE_WSEL: `TAD_FAULT_FORCE(`TAD_SITE_LANE_WSEL)
`endif
`ifdef TAD_SITE_PPU_LOC
      SITE_PPU_LOC: `TAD_FAULT_FORCE(`TAD_SITE_PPU_LOC)
`endif
`ifdef TAD_SITE_CMD_JOB_OPEN
      SITE_CMD_JOB_OPEN: `TAD_FAULT_FORCE(`TAD_SITE_CMD_JOB_OPEN)
`endif
`ifdef TAD_SITE_CMD_FETCH_OWED
      SITE_CMD_FETCH_OWED: `TAD_FAULT_FORCE(`TAD_SITE_CMD_FETCH_OWED)
`endif
`ifdef TAD_SITE_CMD_END_READY
      SITE_CMD_END_READY: `TAD_FAULT_FORCE(`TAD_SITE_CMD_END_READY)
`endif
`ifdef TAD_SITE_CHK_C_LINE
      SITE_CHK_C_LINE: `TAD_FAULT_FORCE(`TAD_SITE_CHK_C_LINE)
`endif
`ifdef TAD_SITE_LANE_ROW_RES
      SITE_LANE_ROW_RES: `TAD_FAULT_FORCE(`TAD_SITE_LANE_ROW_RES)
`endif
`ifdef TAD_SITE_ALM_TRANSPORT
      SITE_ALM_TRANSPORT: `TAD_FAULT_FORCE(`TAD_SITE_ALM_TRANSPORT)
`endif
`ifdef TAD_SITE_ST_BLIND_ACC
      SITE_ST_BLIND_ACC: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ACC)
`endif
`ifdef TAD_SITE_ST_BLIND_DMA_RD
      SITE_ST_BLIND_DMA_RD: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_DMA_RD)
`endif
`ifdef TAD_SITE_SCRUB_WB_LINE
      SITE_SCRUB_WB_LINE: `TAD_FAULT_FORCE(`TAD_SITE_SCRUB_WB_LINE)
`endif
`ifdef TAD_SITE_ST_BLIND_LOCK_DMA
      SITE_ST_BLIND_LOCK_DMA: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_LOCK_DMA)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_WORD
      SITE_ST_BLIND_ELEM_WORD: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_WORD)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_BYTE
      SITE_ST_BLIND_ELEM_BYTE: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_BYTE)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_WEIGHT
      SITE_ST_BLIND_ELEM_WEIGHT: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_WEIGHT)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_SEED
      SITE_ST_BLIND_ELEM_SEED: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_SEED)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_DIFF
      SITE_ST_BLIND_ELEM_DIFF: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_DIFF)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_SUM
      SITE_ST_BLIND_ELEM_SUM: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_ELEM_SUM)
`endif
`ifdef TAD_SITE_ST_BLIND_WEIGHT_WORD
      SITE_ST_BLIND_WEIGHT_WORD: `TAD_FAULT_FORCE(`TAD_SITE_ST_BLIND_WEIGHT_WORD)
`endif
`ifdef TAD_SITE_ACC_WR_SEL
      SITE_ACC_WR_SEL: `TAD_FAULT_FORCE(`TAD_SITE_ACC_WR_SEL)
`endif
`ifdef TAD_SITE_ACC_SIDE
      SITE_ACC_SIDE: `TAD_FAULT_FORCE(`TAD_SITE_ACC_SIDE)
`endif
`ifdef TAD_SITE_ACC_WR_ROW
      SITE_ACC_WR_ROW: `TAD_FAULT_FORCE(`TAD_SITE_ACC_WR_ROW)
`endif
`ifdef TAD_SITE_ACC_RD_SEL
      SITE_ACC_RD_SEL: `TAD_FAULT_FORCE(`TAD_SITE_ACC_RD_SEL)
`endif
      default: ;
    endcase
  endtask

  task automatic undrive(input int site);
    bit known;
    case (site)
`ifdef TAD_SITE_CMD_STATE
      SITE_CMD_STATE: `TAD_FAULT_RELEASE(`TAD_SITE_CMD_STATE)
`endif
`ifdef TAD_SITE_DMA_STATE
      SITE_DMA_STATE: `TAD_FAULT_RELEASE(`TAD_SITE_DMA_STATE)
`endif
`ifdef TAD_SITE_DMA_WBEAT
      SITE_DMA_WBEAT: `TAD_FAULT_RELEASE(`TAD_SITE_DMA_WBEAT)
`endif
`ifdef TAD_SITE_DMA_WREADY
      SITE_DMA_WREADY: `TAD_FAULT_RELEASE(`TAD_SITE_DMA_WREADY)
`endif
`ifdef TAD_SITE_OPF_A_ADDR
      SITE_OPF_A_ADDR: `TAD_FAULT_RELEASE(`TAD_SITE_OPF_A_ADDR)
`endif
`ifdef TAD_SITE_ACC_ADDR
      SITE_ACC_ADDR: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_ADDR)
`endif
`ifdef TAD_SITE_WB_ADDR
      SITE_WB_ADDR: `TAD_FAULT_RELEASE(`TAD_SITE_WB_ADDR)
`endif
`ifdef TAD_SITE_ACC_ALM_RESIDUE
      SITE_ACC_ALM_RESIDUE: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_ALM_RESIDUE)
`endif
`ifdef TAD_SITE_ST_BLIND
      SITE_ST_BLIND: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND)
`endif
`ifdef TAD_SITE_ST_BLIND_PPU
      SITE_ST_BLIND_PPU: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_PPU)
`endif
`ifdef TAD_SITE_ST_BLIND_FP
      SITE_ST_BLIND_FP: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_FP)
`endif
`ifdef TAD_SITE_ST_BLIND_LOCK
      SITE_ST_BLIND_LOCK: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_LOCK)
`endif
`ifdef TAD_SITE_ST_BLIND_DMA
      SITE_ST_BLIND_DMA: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_DMA)
`endif
`ifdef TAD_SITE_ELEM_PROD
      SITE_ELEM_PROD: `TAD_FAULT_RELEASE(`TAD_SITE_ELEM_PROD)
`endif
`ifdef TAD_SITE_LANE_WR_WORD
      SITE_LANE_WR_WORD: `TAD_FAULT_RELEASE(`TAD_SITE_LANE_WR_WORD)
`endif
`ifdef TAD_SITE_OPF_ISSUE_IDX
      SITE_OPF_ISSUE_IDX: `TAD_FAULT_RELEASE(`TAD_SITE_OPF_ISSUE_IDX)
`endif
`ifdef TAD_SITE_OPF_B_ADDR
      SITE_OPF_B_ADDR: `TAD_FAULT_RELEASE(`TAD_SITE_OPF_B_ADDR)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM
      SITE_ST_BLIND_ELEM: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM)
`endif
`ifdef TAD_SITE_ACC_RD_ADDR
      SITE_ACC_RD_ADDR: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_RD_ADDR)
`endif
`ifdef TAD_SITE_ACC_WR_EN
      SITE_ACC_WR_EN: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_WR_EN)
`endif
`ifdef TAD_SITE_ELEM_TAKE_M
      SITE_ELEM_TAKE_M: `TAD_FAULT_RELEASE(`TAD_SITE_ELEM_TAKE_M)
`endif
`ifdef TAD_SITE_ELEM_SEED
      SITE_ELEM_SEED: `TAD_FAULT_RELEASE(`TAD_SITE_ELEM_SEED)
`endif
`ifdef TAD_SITE_PPU_PIX
      SITE_PPU_PIX: `TAD_FAULT_RELEASE(`TAD_SITE_PPU_PIX)
`endif
`ifdef TAD_SITE_OPF_CMDQ_C_BASE
      SITE_OPF_CMDQ_C_BASE: `TAD_FAULT_RELEASE(`TAD_SITE_OPF_CMDQ_C_BASE)
`endif
`ifdef TAD_SITE_STAGE_VALID
      SITE_STAGE_VALID: `TAD_FAULT_RELEASE(`TAD_SITE_STAGE_VALID)
`endif
`ifdef TAD_SITE_SKEW_BSEL
      SITE_SKEW_BSEL: `TAD_FAULT_RELEASE(`TAD_SITE_SKEW_BSEL)
`endif
`ifdef TAD_SITE_LANE_BASE
      SITE_LANE_BASE: `TAD_FAULT_RELEASE(`TAD_SITE_LANE_BASE)
`endif
`ifdef TAD_SITE_LANE_WSEL
      SITE_LANE_WSEL: `TAD_FAULT_RELEASE(`TAD_SITE_LANE_WSEL)
`endif
`ifdef TAD_SITE_PPU_LOC
      SITE_PPU_LOC: `TAD_FAULT_RELEASE(`TAD_SITE_PPU_LOC)
`endif
`ifdef TAD_SITE_CMD_JOB_OPEN
      SITE_CMD_JOB_OPEN: `TAD_FAULT_RELEASE(`TAD_SITE_CMD_JOB_OPEN)
`endif
`ifdef TAD_SITE_CMD_FETCH_OWED
      SITE_CMD_FETCH_OWED: `TAD_FAULT_RELEASE(`TAD_SITE_CMD_FETCH_OWED)
`endif
`ifdef TAD_SITE_CMD_END_READY
      SITE_CMD_END_READY: `TAD_FAULT_RELEASE(`TAD_SITE_CMD_END_READY)
`endif
`ifdef TAD_SITE_CHK_C_LINE
      SITE_CHK_C_LINE: `TAD_FAULT_RELEASE(`TAD_SITE_CHK_C_LINE)
`endif
`ifdef TAD_SITE_LANE_ROW_RES
      SITE_LANE_ROW_RES: `TAD_FAULT_RELEASE(`TAD_SITE_LANE_ROW_RES)
`endif
`ifdef TAD_SITE_ALM_TRANSPORT
      SITE_ALM_TRANSPORT: `TAD_FAULT_RELEASE(`TAD_SITE_ALM_TRANSPORT)
`endif
`ifdef TAD_SITE_ST_BLIND_ACC
      SITE_ST_BLIND_ACC: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ACC)
`endif
`ifdef TAD_SITE_ST_BLIND_DMA_RD
      SITE_ST_BLIND_DMA_RD: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_DMA_RD)
`endif
`ifdef TAD_SITE_SCRUB_WB_LINE
      SITE_SCRUB_WB_LINE: `TAD_FAULT_RELEASE(`TAD_SITE_SCRUB_WB_LINE)
`endif
`ifdef TAD_SITE_ST_BLIND_LOCK_DMA
      SITE_ST_BLIND_LOCK_DMA: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_LOCK_DMA)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_WORD
      SITE_ST_BLIND_ELEM_WORD: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_WORD)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_BYTE
      SITE_ST_BLIND_ELEM_BYTE: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_BYTE)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_WEIGHT
      SITE_ST_BLIND_ELEM_WEIGHT: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_WEIGHT)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_SEED
      SITE_ST_BLIND_ELEM_SEED: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_SEED)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_DIFF
      SITE_ST_BLIND_ELEM_DIFF: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_DIFF)
`endif
`ifdef TAD_SITE_ST_BLIND_ELEM_SUM
      SITE_ST_BLIND_ELEM_SUM: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_ELEM_SUM)
`endif
`ifdef TAD_SITE_ST_BLIND_WEIGHT_WORD
      SITE_ST_BLIND_WEIGHT_WORD: `TAD_FAULT_RELEASE(`TAD_SITE_ST_BLIND_WEIGHT_WORD)
`endif
`ifdef TAD_SITE_ACC_WR_SEL
      SITE_ACC_WR_SEL: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_WR_SEL)
`endif
`ifdef TAD_SITE_ACC_SIDE
      SITE_ACC_SIDE: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_SIDE)
`endif
`ifdef TAD_SITE_ACC_WR_ROW
      SITE_ACC_WR_ROW: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_WR_ROW)
`endif
`ifdef TAD_SITE_ACC_RD_SEL
      SITE_ACC_RD_SEL: `TAD_FAULT_RELEASE(`TAD_SITE_ACC_RD_SEL)
`endif
      default: ;
    endcase
  endtask

  function automatic string trigger_name(input int trigger);
    case (trigger)
      TRIG_DESC_REQ: return "TAD_TRIG_DESC_REQ";
      TRIG_DESC_AR: return "TAD_TRIG_DESC_AR";
      TRIG_ABORTING: return "TAD_TRIG_ABORTING";
      TRIG_DRAIN_IDLE: return "TAD_TRIG_DRAIN_IDLE";
      TRIG_REPORT: return "TAD_TRIG_REPORT";
      TRIG_CMDQ_PUSH1: return "TAD_TRIG_CMDQ_PUSH1";
      TRIG_STAGE3_ROW: return "TAD_TRIG_STAGE3_ROW";
      TRIG_LANE_ROW: return "TAD_TRIG_LANE_ROW";
      TRIG_PPU_ROW3: return "TAD_TRIG_PPU_ROW3";
      TRIG_ACC_WRITE: return "TAD_TRIG_ACC_WRITE";
      TRIG_ACC_READ: return "TAD_TRIG_ACC_READ";
      TRIG_SPM_UE: return "TAD_TRIG_SPM_UE";
      TRIG_ACC_UE: return "TAD_TRIG_ACC_UE";
      TRIG_RESIDUE: return "TAD_TRIG_RESIDUE";
      TRIG_TRANSPORT: return "TAD_TRIG_TRANSPORT";
      TRIG_LOCKSTEP: return "TAD_TRIG_LOCKSTEP";
      default: return "unknown trigger";
    endcase
  endfunction

  // The trigger in the current cycle, or -1 where it is not published
  function automatic int trigger_now(input int trigger);
    case (trigger)
`ifdef TAD_TRIG_DESC_REQ
      TRIG_DESC_REQ: return int'(`TAD_TRIG_DESC_REQ);
`endif
`ifdef TAD_TRIG_DESC_AR
      TRIG_DESC_AR: return int'(`TAD_TRIG_DESC_AR);
`endif
`ifdef TAD_TRIG_ABORTING
      TRIG_ABORTING: return int'(`TAD_TRIG_ABORTING);
`endif
`ifdef TAD_TRIG_DRAIN_IDLE
      TRIG_DRAIN_IDLE: return int'(`TAD_TRIG_DRAIN_IDLE);
`endif
`ifdef TAD_TRIG_REPORT
      TRIG_REPORT: return int'(`TAD_TRIG_REPORT);
`endif
`ifdef TAD_TRIG_CMDQ_PUSH1
      TRIG_CMDQ_PUSH1: return int'(`TAD_TRIG_CMDQ_PUSH1);
`endif
`ifdef TAD_TRIG_STAGE3_ROW
      TRIG_STAGE3_ROW: return int'(`TAD_TRIG_STAGE3_ROW);
`endif
`ifdef TAD_TRIG_LANE_ROW
      TRIG_LANE_ROW: return int'(`TAD_TRIG_LANE_ROW);
`endif
`ifdef TAD_TRIG_PPU_ROW3
      TRIG_PPU_ROW3: return int'(`TAD_TRIG_PPU_ROW3);
`endif
`ifdef TAD_TRIG_ACC_WRITE
      TRIG_ACC_WRITE: return int'(`TAD_TRIG_ACC_WRITE);
`endif
`ifdef TAD_TRIG_ACC_READ
      TRIG_ACC_READ: return int'(`TAD_TRIG_ACC_READ);
`endif
`ifdef TAD_TRIG_SPM_UE
      TRIG_SPM_UE: return int'(`TAD_TRIG_SPM_UE);
`endif
`ifdef TAD_TRIG_ACC_UE
      TRIG_ACC_UE: return int'(`TAD_TRIG_ACC_UE);
`endif
`ifdef TAD_TRIG_RESIDUE
      TRIG_RESIDUE: return int'(`TAD_TRIG_RESIDUE);
`endif
`ifdef TAD_TRIG_TRANSPORT
      TRIG_TRANSPORT: return int'(`TAD_TRIG_TRANSPORT);
`endif
`ifdef TAD_TRIG_LOCKSTEP
      TRIG_LOCKSTEP: return int'(`TAD_TRIG_LOCKSTEP);
`endif
      default: return -1;
    endcase
  endfunction

  // A triggered fault runs in the background, so the action that starts its
  // event can follow. Bits 31:16 of the bit index hold the cycles from the
  // trigger to the fault. A release of the site fails while it still waits.
  task automatic arm(input int site, input int mode, input int bit_index,
                     input int unsigned cycles);
    waiting[site]++;
    fork
      begin
        int trigger = mode >> 2;
        int unsigned delay = bit_index >> 16;
        int unsigned waited = 0;
        int hit = 0;
        while (hit == 0 && waited < TRIG_LIMIT) begin
          @(posedge clk);
          #0.1;
          hit = trigger_now(trigger);
          waited++;
        end
        if (hit != 1) begin
          errors++;
          $display("ERROR: trigger %s of fault site %s %s", trigger_name(trigger), site_name(site),
                   hit < 0 ? "is not published; define it in dv/tb/tb_faults.sv" : "never came");
        end else begin
          $display("trigger %s at cycle %0d", trigger_name(trigger), tb_top.cycle);
          if (delay != 0) begin
            repeat (delay) @(posedge clk);
            #0.1;
          end
          apply(site, mode & 3, bit_index & 255, cycles, tb_top.cycle);
        end
        waiting[site]--;
      end
    join_none
  endtask

  // Apply a fault just after a rising edge. An upset is released at once, so
  // the register keeps the flipped value until its next clock. A flip is
  // applied afresh every cycle, so a net keeps following its driver. A hold
  // with no cycle count stays until release().
  task automatic apply(input int site, input int mode, input int bit_index,
                       input int unsigned cycles, input longint unsigned now);
    bit known;
    if (mode > MODE_ZEROS) begin
      arm(site, mode, bit_index, cycles);
      return;
    end
    mask = 64'd1 << bit_index;
    #0.2;
    drive(site, mode, known);
    if (!known) begin
      errors++;
      $display("ERROR: fault site %s is not published; define it in dv/tb/tb_faults.sv", site_name(
               site));
      return;
    end
    applied[site]++;
    $display("fault %s mode %0d bit %0d for %0d cycles at cycle %0d (value %h)", site_name(site),
             mode, bit_index, cycles, now, captured);
    if (mode == MODE_UPSET) begin
      #0.01;
      undrive(site);
      return;
    end
    if (cycles == 0) return;
    repeat (cycles - 1) begin
      @(posedge clk);
      #0.2;
      undrive(site);
      #0.01;
      drive(site, mode, known);
    end
    @(posedge clk);
    #0.2;
    undrive(site);
  endtask

  // Event monitor: the cycles in which each safety event reaches tad_safe,
  // and those in which every event of the watched set is there at once.
  // Bits: 0 scratchpad ECC_UE, 1 accumulator ECC_UE, 2 RESIDUE, 3 TRANSPORT,
  // 4 LOCKSTEP.
  localparam int EVENT_KINDS = 5;
  localparam int EVENT_TRIGGERS[EVENT_KINDS] = '{
      TRIG_SPM_UE, TRIG_ACC_UE, TRIG_RESIDUE, TRIG_TRANSPORT, TRIG_LOCKSTEP
  };
  int unsigned event_cycles[EVENT_KINDS];
  longint unsigned event_first[EVENT_KINDS];
  int unsigned watch_cycles = 0;
  longint unsigned watch_first = 0;
  logic [EVENT_KINDS-1:0] watched = '0;
  bit events_published = 1;

  // Sampled just before the edge, as the registers of tad_safe take them
  always @(negedge clk) begin
    logic [EVENT_KINDS-1:0] now;
    int level;
    for (int kind = 0; kind < EVENT_KINDS; kind++) begin
      level = trigger_now(EVENT_TRIGGERS[kind]);
      if (level < 0) events_published = 0;
      now[kind] = level == 1;
      if (now[kind]) begin
        if (event_cycles[kind] == 0) event_first[kind] = tb_top.cycle;
        event_cycles[kind]++;
      end
    end
    if (watched != 0 && (now & watched) == watched) begin
      if (watch_cycles == 0) watch_first = tb_top.cycle;
      watch_cycles++;
    end
  end

  task automatic events_clear(input logic [EVENT_KINDS-1:0] kinds);
    for (int kind = 0; kind < EVENT_KINDS; kind++) event_cycles[kind] = 0;
    watched = kinds;
    watch_cycles = 0;
  endtask

  // Every watched event seen in each cycles cycles, and together in
  // together cycles
  task automatic events_check(input int action, input int unsigned each,
                              input int unsigned together);
    bit ok = events_published && watch_cycles == together;
    string line = "";
    for (int kind = 0; kind < EVENT_KINDS; kind++)
    if (watched[kind]) begin
      ok = ok && event_cycles[kind] == each;
      line = {line, $sformatf(" %s %0d from cycle %0d,", trigger_name(EVENT_TRIGGERS[kind]),
                              event_cycles[kind], event_cycles[kind] ? event_first[kind] : 0)};
    end
    $display("safety events:%s together %0d from cycle %0d", line, watch_cycles,
             watch_cycles ? watch_first : 0);
    if (!events_published) begin
      errors++;
      $display("ERROR: action %0d: a safety event of the monitor is not published", action);
    end else if (!ok) begin
      errors++;
      $display("ERROR: action %0d: safety events, expected %0d cycles each and %0d together",
               action, each, together);
    end
  endtask

  task automatic release_site(input int site);
    if (waiting[site] != 0) begin
      errors++;
      $display("ERROR: fault site %s still waits for its trigger", site_name(site));
    end
    undrive(site);
  endtask

endmodule
