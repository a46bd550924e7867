// Corrected write-back queue. A read that corrects a single-bit error pushes
// the corrected code word, and the oldest live entry requests its pair at the
// lowest priority. An entry is cancelled by any write to its word granted
// after the read that found the error, so it never puts stale data over
// newer data. A write granted one or two cycles after that read is still in
// the pair registers when the entry is pushed and is checked there.
module tad_spm_cwb #(
    parameter ENTRIES = 4
) (
    clk,
    rst_n,
    tad_spm_cwb_push,
    tad_spm_cwb_push_pair,
    tad_spm_cwb_push_line,
    tad_spm_cwb_push_word,
    tad_spm_cwb_push_code,
    tad_spm_pair_we_s1,
    tad_spm_pair_line_s1,
    tad_spm_pair_we_s2,
    tad_spm_pair_line_s2,
    tad_spm_cwb_gnt,
    tad_spm_cwb_req,
    tad_spm_cwb_pair,
    tad_spm_cwb_line,
    tad_spm_cwb_word,
    tad_spm_cwb_code,
    tad_spm_cwb_held,
    tad_spm_cwb_held_pair,
    tad_spm_cwb_held_line,
    tad_spm_cwb_held_word
);

  `include "tad_defs.vh"

  localparam LINE_AW = $clog2(TAD_SPM_DEPTH);
  localparam PAIR_AW = $clog2(TAD_SPM_PAIRS);
  localparam LINE_WORDS = 4;

  input wire clk;
  input wire rst_n;
  input wire tad_spm_cwb_push;
  input wire [PAIR_AW-1:0] tad_spm_cwb_push_pair;
  input wire [LINE_AW-1:0] tad_spm_cwb_push_line;
  input wire [1:0] tad_spm_cwb_push_word;
  input wire [TAD_SPM_CODE-1:0] tad_spm_cwb_push_code;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s1;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s1;
  input wire [TAD_SPM_PAIRS*LINE_WORDS-1:0] tad_spm_pair_we_s2;
  input wire [TAD_SPM_PAIRS*LINE_AW-1:0] tad_spm_pair_line_s2;
  input wire tad_spm_cwb_gnt;
  output reg tad_spm_cwb_req;
  output reg [PAIR_AW-1:0] tad_spm_cwb_pair;
  output reg [LINE_AW-1:0] tad_spm_cwb_line;
  output reg [1:0] tad_spm_cwb_word;
  output reg [TAD_SPM_CODE-1:0] tad_spm_cwb_code;
  // live entries, for the scrub
  output reg [ENTRIES-1:0] tad_spm_cwb_held;
  output reg [ENTRIES*PAIR_AW-1:0] tad_spm_cwb_held_pair;
  output reg [ENTRIES*LINE_AW-1:0] tad_spm_cwb_held_line;
  output reg [ENTRIES*2-1:0] tad_spm_cwb_held_word;

  reg [ENTRIES-1:0] tad_spm_cwb_valid;
  reg [PAIR_AW-1:0] tad_spm_cwb_entry_pair[0:ENTRIES-1];
  reg [LINE_AW-1:0] tad_spm_cwb_entry_line[0:ENTRIES-1];
  reg [1:0] tad_spm_cwb_entry_word[0:ENTRIES-1];
  reg [TAD_SPM_CODE-1:0] tad_spm_cwb_entry_code[0:ENTRIES-1];
  // older[i][j] is set when entry i was pushed before entry j
  reg [ENTRIES-1:0] tad_spm_cwb_older[0:ENTRIES-1];

  reg [ENTRIES-1:0] tad_spm_cwb_hit;
  reg [ENTRIES-1:0] tad_spm_cwb_live;
  reg [ENTRIES-1:0] tad_spm_cwb_pick;
  reg [ENTRIES-1:0] tad_spm_cwb_same;
  reg [ENTRIES-1:0] tad_spm_cwb_slot;
  reg tad_spm_cwb_push_hit;
  reg tad_spm_cwb_taken;
  integer entry;
  integer other;

  // Cancel by the write granted in the previous cycle, now in the pair registers
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_hit[entry] =
          tad_spm_pair_we_s1[tad_spm_cwb_entry_pair[entry]*LINE_WORDS+tad_spm_cwb_entry_word[entry]]
        & (tad_spm_pair_line_s1[tad_spm_cwb_entry_pair[entry]*LINE_AW+:LINE_AW]
           == tad_spm_cwb_entry_line[entry]);
      tad_spm_cwb_live[entry] = tad_spm_cwb_valid[entry] & ~tad_spm_cwb_hit[entry];
    end
  end

  always @(*) begin
    tad_spm_cwb_held = tad_spm_cwb_live;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_held_pair[entry*PAIR_AW+:PAIR_AW] = tad_spm_cwb_entry_pair[entry];
      tad_spm_cwb_held_line[entry*LINE_AW+:LINE_AW] = tad_spm_cwb_entry_line[entry];
      tad_spm_cwb_held_word[entry*2+:2] = tad_spm_cwb_entry_word[entry];
    end
  end

  // Oldest live entry
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_pick[entry] = tad_spm_cwb_live[entry];
      for (other = 0; other < ENTRIES; other = other + 1) begin
        if (other != entry && tad_spm_cwb_live[other] && !tad_spm_cwb_older[entry][other]) begin
          tad_spm_cwb_pick[entry] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    tad_spm_cwb_req  = |tad_spm_cwb_pick;
    tad_spm_cwb_pair = {PAIR_AW{1'b0}};
    tad_spm_cwb_line = {LINE_AW{1'b0}};
    tad_spm_cwb_word = 2'd0;
    tad_spm_cwb_code = {TAD_SPM_CODE{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (tad_spm_cwb_pick[entry]) begin
        tad_spm_cwb_pair = tad_spm_cwb_pair | tad_spm_cwb_entry_pair[entry];
        tad_spm_cwb_line = tad_spm_cwb_line | tad_spm_cwb_entry_line[entry];
        tad_spm_cwb_word = tad_spm_cwb_word | tad_spm_cwb_entry_word[entry];
        tad_spm_cwb_code = tad_spm_cwb_code | tad_spm_cwb_entry_code[entry];
      end
    end
  end

  // Push checks: writes granted since the read, and an entry already queued
  always @(*) begin
    tad_spm_cwb_push_hit =
        (tad_spm_pair_we_s1[tad_spm_cwb_push_pair*LINE_WORDS+tad_spm_cwb_push_word]
         & (tad_spm_pair_line_s1[tad_spm_cwb_push_pair*LINE_AW+:LINE_AW] == tad_spm_cwb_push_line))
      | (tad_spm_pair_we_s2[tad_spm_cwb_push_pair*LINE_WORDS+tad_spm_cwb_push_word]
         & (tad_spm_pair_line_s2[tad_spm_cwb_push_pair*LINE_AW+:LINE_AW] == tad_spm_cwb_push_line));
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      tad_spm_cwb_same[entry] = tad_spm_cwb_live[entry]
                              & (tad_spm_cwb_entry_pair[entry] == tad_spm_cwb_push_pair)
                              & (tad_spm_cwb_entry_line[entry] == tad_spm_cwb_push_line)
                              & (tad_spm_cwb_entry_word[entry] == tad_spm_cwb_push_word);
    end
  end

  // Lowest free slot. With every slot busy the correction is dropped. The word
  // stays correctable in the RAM, so the next read of it corrects it again.
  always @(*) begin
    tad_spm_cwb_slot  = {ENTRIES{1'b0}};
    tad_spm_cwb_taken = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (!tad_spm_cwb_valid[entry] && !tad_spm_cwb_taken) begin
        tad_spm_cwb_slot[entry] = tad_spm_cwb_push & ~tad_spm_cwb_push_hit & ~(|tad_spm_cwb_same);
        tad_spm_cwb_taken = 1'b1;
      end
    end
  end

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_spm_cwb_valid <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        tad_spm_cwb_older[entry] <= {ENTRIES{1'b0}};
      end
    end else begin
      tad_spm_cwb_valid <= (tad_spm_cwb_live & ~(tad_spm_cwb_pick & {ENTRIES{tad_spm_cwb_gnt}}))
                         | tad_spm_cwb_slot;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (tad_spm_cwb_slot[entry]) begin
          tad_spm_cwb_older[entry] <= {ENTRIES{1'b0}};
        end else begin
          tad_spm_cwb_older[entry] <= tad_spm_cwb_older[entry] | tad_spm_cwb_slot;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (tad_spm_cwb_slot[entry]) begin
        tad_spm_cwb_entry_pair[entry] <= tad_spm_cwb_push_pair;
        tad_spm_cwb_entry_line[entry] <= tad_spm_cwb_push_line;
        tad_spm_cwb_entry_word[entry] <= tad_spm_cwb_push_word;
        tad_spm_cwb_entry_code[entry] <= tad_spm_cwb_push_code;
      end
    end
  end

endmodule
