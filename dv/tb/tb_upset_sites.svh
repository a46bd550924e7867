  // Written by dv/upsets/upsets.py --reproducer-sites from the SITE lines of
  // dv/tests/cases/upset_*.py
  task automatic tad_upset_flip(input int site, input int unsigned bit_index,
                               output bit known, output string name);
    known = 1;
    case (site)
      0: begin name = "u_cmd.u_check.tad_cmd_chk_c_line"; tb_top.dut.u_cmd.u_check.tad_cmd_chk_c_line = tb_top.dut.u_cmd.u_check.tad_cmd_chk_c_line ^ (1024'd1 << bit_index); end
      1: begin name = "u_ppu.g_elem[3].u_elem.tad_ppu_elem_kind_s2"; tb_top.dut.u_ppu.g_elem[3].u_elem.tad_ppu_elem_kind_s2 = tb_top.dut.u_ppu.g_elem[3].u_elem.tad_ppu_elem_kind_s2 ^ (1024'd1 << bit_index); end
      2: begin name = "u_spm.u_scrub.tad_spm_scrub_wb_mask"; tb_top.dut.u_spm.u_scrub.tad_spm_scrub_wb_mask = tb_top.dut.u_spm.u_scrub.tad_spm_scrub_wb_mask ^ (1024'd1 << bit_index); end
      default: begin
        known = 0;
        name = "";
      end
    endcase
  endtask
