`verilator_config
// The scratchpad takes the 64-bit word address bits of the injection byte address
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_spm.v" -match "*tad_csr_inj_addr*"
// Each port's own copy of the pair arbiter gives the grant of that port alone
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_spm.v" -match "*tad_spm_peer_gnt*"
// tad_opf derives rows from pixels and the kernel height from the pass count; an uncorrectable
// read reaches the safety path through the scratchpad's own report, not through the requester
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_opf.v" -match "*tad_cmd_tile_rows*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_opf.v" -match "*tad_cmd_tile_kh*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_opf.v" -match "*tad_spm_a_rerr*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_opf.v" -match "*tad_spm_b_rerr*"
// The accumulator takes only the row and channel bytes of the injection address
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_acc.v" -match "*tad_csr_inj_addr*"
// A tile ends on the row that carries the end flag; the checker compares the pixel count
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_ppu.v" -match "*tad_opf_tinfo_pixels*"
// The copy of tad_cmd corrects its own job flags, and only the primary's disagreement is an event
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_cmd.v" -match "*tad_safe_copy_cmd_flag_err*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_cmd.v" -match "*tad_safe_copy_cmd_hold_err*"
// The write-back lockstep copy runs with zero data, and its data outputs are not compared
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_wb.v" -match "*tad_safe_copy_ppu_wb_data*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_wb.v" -match "*tad_safe_copy_ppu_wb_res*"
// The B loader copy reads zero data, so its data, residue and alarm outputs are not compared
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_bload_wr_data*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_bload_wr_res*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_param_data*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_param_res*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_lane_w_word*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_lane_w_res*"
lint_off -rule UNUSEDSIGNAL -file "rtl/tad_safe_lock_bload.v" -match "*tad_safe_copy_opf_bload_alarm*"
