// Single register upsets of the upset campaign and its reproducer tests
`timescale 1ns / 1ps

module tb_upsets (
    input logic clk
);

  // The model passes its settings in NOTE actions whose first word is one
  // of these. The testbench reads them from the action list at time zero.
  localparam logic [31:0] NOTE_SITE = 32'h0b5e_7001;
  localparam logic [31:0] NOTE_ARM = 32'h0b5e_7002;
  localparam logic [31:0] NOTE_OUTPUT = 32'h0b5e_7003;
  localparam logic [31:0] NOTE_RESUME = 32'h0b5e_7010;
  localparam logic [31:0] NOTE_RESET = 32'h0b5e_7011;
  localparam logic [31:0] NOTE_JOINED = 32'h0b5e_7012;
  localparam int A_NOTE = 21;
  localparam logic [31:0] NOTE_DROPPED = 32'h0b5e_70ff;

  // Reads the decision waits for, and the read that makes it
  localparam logic [11:0] CSR_STATUS = 12'h00c;
  localparam logic [11:0] CSR_RING_HEAD = 12'h01c;
  localparam logic [11:0] CSR_LAST_JOB = 12'h02c;
  localparam logic [11:0] CSR_ERR_INFO = 12'h030;
  localparam logic [11:0] CSR_ALARM = 12'h040;
  localparam logic [11:0] CSR_LAST_CAUSE = 12'h044;
  localparam logic [11:0] CSR_DECIDE = 12'h048;
  localparam logic [11:0] CSR_SCRUB_ROW = 12'h05c;
  localparam logic [11:0] CSR_SCRUB_SWEEPS = 12'h060;
  localparam logic [11:0] CSR_SCRUB_UE = 12'h064;
  localparam logic [31:0] ST_FATAL = 32'h8;
  localparam logic [31:0] ALM_LOCKSTEP = 32'h1000;
  localparam logic [31:0] ALM_WATCHDOG = 32'h4000;

  // The campaign compiles its own site table, written into its build folder.
  // Without it the table holds the sites of the reproducer tests.
`ifdef TAD_UPSET_CAMPAIGN
  `include "tad_upset_campaign.svh"
`else
  `include "tb_upset_sites.svh"
`endif

  bit enabled = 0;
  int site = -1;
  int unsigned bit_index = 0;
  longint unsigned delay = 0;
  int unsigned doorbell_number = 1;
  int unsigned first_beat = 0;
  int unsigned end_beat = 0;
  int unsigned errors = 0;

  int unsigned doorbells = 0;
  longint unsigned armed_cycle = 0;
  bit armed = 0;
  bit decided = 0;
  logic [31:0] seen[logic [11:0]];
  logic [11:0] read_addr;

  task automatic read_settings();
    for (int i = 0; i < tb_top.MAX_ACTIONS; i++) begin
      logic [159:0] action = tb_top.actions[i];
      if (action[159:128] == 0) break;
      if (action[159:128] != A_NOTE) continue;
      case (action[127:96])
        NOTE_SITE: begin
          enabled = 1;
          site = int'(action[95:64]);
          bit_index = action[63:32];
          delay = action[31:0];
        end
        NOTE_ARM: begin
          doorbell_number = action[95:64];
          if (action[63:32] != 0) tb_top.max_cycles = action[63:32];
        end
        NOTE_OUTPUT: begin
          first_beat = action[95:64];
          end_beat   = action[63:32];
        end
        default: ;
      endcase
    end
  endtask

  // Actions of the branch not taken become plain notes
  task automatic drop_branch(input logic [31:0] first);
    bit inside_branch = 0;
    for (int i = 0; i < tb_top.MAX_ACTIONS; i++) begin
      logic [159:0] action = tb_top.actions[i];
      if (action[159:128] == 0) break;
      if (action[159:128] == A_NOTE && action[127:96] inside {NOTE_RESUME, NOTE_RESET, NOTE_JOINED})
        inside_branch = action[127:96] == first;
      else if (inside_branch) tb_top.actions[i] = {32'(A_NOTE), NOTE_DROPPED, 96'd0};
    end
  endtask

  function automatic int unsigned output_wrong();
    int unsigned wrong = 0;
    for (int i = 0; i < tb_top.MAX_EXPECT; i++) begin
      logic [ 31:0] index = tb_top.expected[i][175:144];
      logic [ 15:0] mask = tb_top.expected[i][143:128];
      logic [127:0] want = tb_top.expected[i][127:0];
      logic [127:0] have;
      if (index == 32'hffff_ffff) break;
      if (index < first_beat || index >= end_beat) continue;
      have = tb_top.mem.mem[index];
      for (int b = 0; b < 16; b++) if (mask[b] && have[8*b+:8] !== want[8*b+:8]) wrong++;
    end
    return wrong;
  endfunction

  function automatic logic [31:0] csr(input logic [11:0] addr);
    return seen.exists(addr) ? seen[addr] : 32'hdead_beef;
  endfunction

  // The outcome of the job with the upset, then the recovery it calls for
  task automatic decide();
    bit reset_needed;
    string recovery;
    reset_needed = (csr(CSR_STATUS) & ST_FATAL) != 0 ||
        (csr(CSR_ALARM) & (ALM_LOCKSTEP | ALM_WATCHDOG)) != 0;
    recovery = reset_needed ? "reset" : "resume";
    $display(
        "UPSET outcome status %08h alarm %08h last_cause %08h err_info %08h ring_head %08h last_job %08h pins %b%b wrong_bytes %0d recovery %s at cycle %0d",
        csr(CSR_STATUS), csr(CSR_ALARM), csr(CSR_LAST_CAUSE), csr(CSR_ERR_INFO), csr(CSR_RING_HEAD
        ), csr(CSR_LAST_JOB), tb_top.alarm_ce, tb_top.alarm_ue, output_wrong(), recovery,
        tb_top.cycle);
    $display("UPSET scrub at the decision row %0d sweeps %0d scrub_ue %08h", csr(CSR_SCRUB_ROW),
             csr(CSR_SCRUB_SWEEPS), csr(CSR_SCRUB_UE));
    drop_branch(reset_needed ? NOTE_RESUME : NOTE_RESET);
  endtask

  function automatic string unit_of(input string name);
    for (int i = 0; i < name.len(); i++) if (name[i] == ".") return name.substr(0, i - 1);
    return name;
  endfunction

  // The unit checkers and the stage checkers below them assume their unit
  // holds no upset, so the flip turns off every assertion under the unit
  // it lands in until the engine is next reset. Other units stay checked.
  string quiet_unit = "";

  task automatic unit_assertions(input string unit, input bit on);
    case (unit)
      "u_cmd":   if (on) $asserton(0, tb_top.dut.u_cmd); else $assertoff(0, tb_top.dut.u_cmd);
      "u_opf":   if (on) $asserton(0, tb_top.dut.u_opf); else $assertoff(0, tb_top.dut.u_opf);
      "u_array":
      if (on) $asserton(0, tb_top.dut.u_array);
      else $assertoff(0, tb_top.dut.u_array);
      "u_acc":   if (on) $asserton(0, tb_top.dut.u_acc); else $assertoff(0, tb_top.dut.u_acc);
      "u_ppu":   if (on) $asserton(0, tb_top.dut.u_ppu); else $assertoff(0, tb_top.dut.u_ppu);
      // The scrub's properties sit in the scratchpad checker, so a scrub site
      // turns off the whole scratchpad scope.
      "u_spm":   if (on) $asserton(0, tb_top.dut.u_spm); else $assertoff(0, tb_top.dut.u_spm);
      default: begin
        errors++;
        $display("ERROR: upset site in unit %s, which has no checker switch", unit);
      end
    endcase
  endtask

  always @(negedge tb_top.rst_n) begin
    if (quiet_unit != "") begin
      unit_assertions(quiet_unit, 1);
      $display("UPSET assertions under %s on again at the reset, cycle %0d", quiet_unit,
               tb_top.cycle);
      quiet_unit = "";
    end
  end

  task automatic flip();
    bit known;
    string name;
    tad_upset_flip(site, bit_index, known, name);
    if (!known) begin
      errors++;
      $display("ERROR: upset site %0d bit %0d is not in the site table", site, bit_index);
    end else begin
      quiet_unit = unit_of(name);
      unit_assertions(quiet_unit, 0);
      $display("UPSET flip %s bit %0d at cycle %0d, %0d after the doorbell", name, bit_index,
               tb_top.cycle, tb_top.cycle - armed_cycle);
    end
  endtask

  initial begin
    #0.1;
    read_settings();
  end

  // Doorbells are counted as the testbench records them
  longint unsigned last_doorbell = 0;
  always @(posedge clk) begin
    if (tb_top.doorbell_cycle != last_doorbell) begin
      last_doorbell = tb_top.doorbell_cycle;
      doorbells++;
      if (enabled && doorbells == doorbell_number && !armed) begin
        armed = 1;
        armed_cycle = last_doorbell;
        $display("UPSET armed at cycle %0d", armed_cycle);
        $display("UPSET scrub at the doorbell row %0d sweeps %0d", csr(CSR_SCRUB_ROW),
                 csr(CSR_SCRUB_SWEEPS));
        if (site >= 0)
          fork
            begin
              while (tb_top.cycle < armed_cycle + delay) @(posedge clk);
              #0.2;
              flip();
            end
          join_none
      end
    end
  end

  // Cycles from the armed doorbell to the interrupt, for the campaign's window
  logic irq_q = 1'b0;
  always @(posedge clk) begin
    irq_q <= tb_top.irq;
    if (armed && tb_top.irq && !irq_q && !decided)
      $display(
          "UPSET irq at cycle %0d, %0d after the doorbell", tb_top.cycle, tb_top.cycle - armed_cycle
      );
  end

  // CSR reads seen on the host port; the read of the decision register
  // after the armed doorbell settles the branch
  always @(posedge clk) begin
    if (tb_top.s_axil_arvalid && tb_top.s_axil_arready) read_addr <= tb_top.s_axil_araddr;
    if (enabled && tb_top.s_axil_rvalid && tb_top.s_axil_rready) begin
      seen[read_addr] = tb_top.s_axil_rdata;
      if (armed && !decided && read_addr == CSR_DECIDE) begin
        decided = 1;
        decide();
      end
    end
  end

  final begin
    if (enabled)
      $display(
          "UPSET end: decided %0d, output wrong bytes %0d, cycle %0d",
          decided,
          output_wrong(),
          tb_top.cycle
      );
  end

endmodule
