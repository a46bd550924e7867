// Scratchpad RAM backdoor: reads and flips code bits of one 64-bit word in the macro models
`ifndef TB_SPM_DUT
`define TB_SPM_DUT tb_top.dut
`endif
`ifndef TB_SPM_INST
`define TB_SPM_INST `TB_SPM_DUT.u_spm
`endif

module tb_spm_backdoor;

  `include "tad_defs.vh"

  localparam WORDS = 1 << TAD_SPM_WORD_AW;

  // Tiling of the word RAMs, as tad_ram_sp picks it
  localparam USE_FLOPS = (TAD_SPM_DEPTH * TAD_SPM_CODE <= 4096) ? 1 : 0;
  localparam TILE_DEPTH = (TAD_SPM_DEPTH >= 2048) ? 2048 : 256;
  localparam TILE_WIDTH = (TAD_SPM_DEPTH >= 2048) ? 39 : 32;
  localparam TILE_ROWS = (TAD_SPM_DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam TILE_COLS = (TAD_SPM_CODE + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  // Request to the macro processes below
  int unsigned request_id = 0;
  int unsigned request_pair;
  int unsigned request_word;
  int unsigned request_line;
  bit request_write;
  logic [PAD_WIDTH-1:0] request_code;
  int unsigned served;

  function automatic int unsigned pair_of(input int unsigned row);
    int unsigned pair = 0;
    for (int bit_index = 0; bit_index < 12 && bit_index < TAD_SPM_ROW_AW; bit_index++) begin
      pair ^= ((row >> bit_index) & 1) << (bit_index % 3);
    end
    return pair;
  endfunction

  task automatic access (input int unsigned word, input bit write);
    int unsigned row = word >> 2;
    request_pair = pair_of(row);
    request_word = word & 3;
    request_line = row >> 3;
    request_write = write;
    served = 0;
    request_id++;
    wait (served == TILE_COLS);
  endtask

  task automatic peek(input int unsigned word, output logic [71:0] code);
    if (word >= WORDS) $fatal(1, "tb_spm_backdoor: word %0d is past the scratchpad", word);
    access (word, 1'b0);
    code = request_code[71:0];
  endtask

  task automatic flip(input int unsigned word, input int unsigned bit_index);
    if (word >= WORDS) $fatal(1, "tb_spm_backdoor: word %0d is past the scratchpad", word);
    if (bit_index >= 72) $fatal(1, "tb_spm_backdoor: code bit %0d is past bit 71", bit_index);
    access (word, 1'b0);
    request_code[bit_index] = ~request_code[bit_index];
    access (word, 1'b1);
  endtask

  // One process per macro column. Each moves its slice of the code word.
  `define TB_SPM_BACKDOOR_MEM(MACRO) \
  `TB_SPM_INST.g_pair[pair].u_pair.g_ram[word].u_ram.g_macros.g_row[row].g_col[col].MACRO.u_macro \
      .fakeram_mem[request_line%TILE_DEPTH]
  `define TB_SPM_BACKDOOR_COLUMN(MACRO) \
  always @(request_id) begin \
    if (request_pair == pair && request_word == word && request_line / TILE_DEPTH == row) begin \
      if (request_write) `TB_SPM_BACKDOOR_MEM(MACRO) = request_code[col*TILE_WIDTH+:TILE_WIDTH]; \
      else request_code[col*TILE_WIDTH+:TILE_WIDTH] = `TB_SPM_BACKDOOR_MEM(MACRO); \
      served++; \
    end \
  end

  if (USE_FLOPS) begin : g_flops
    initial $fatal(1, "tb_spm_backdoor: the word RAMs are flops in this build, no macro to reach");
  end else begin : g_macros
    for (genvar pair = 0; pair < TAD_SPM_PAIRS; pair++) begin : g_pair
      for (genvar word = 0; word < 4; word++) begin : g_word
        for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
          for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
            if (TILE_DEPTH == 2048) begin : g_2048x39
              `TB_SPM_BACKDOOR_COLUMN(g_2048x39)
            end else begin : g_256x32
              `TB_SPM_BACKDOOR_COLUMN(g_256x32)
            end
          end
        end
      end
    end
  end

  `undef TB_SPM_BACKDOOR_COLUMN
  `undef TB_SPM_BACKDOOR_MEM

endmodule
