+incdir+dv/tb
dv/checkers/tad_axi_checker.sv
dv/checkers/tad_axil_checker.sv
dv/checkers/tad_acc_checker.sv
dv/checkers/tad_cmd_checker.sv
dv/checkers/tad_job_checker.sv
dv/checkers/tad_csr_checker.sv
dv/checkers/tad_opf_checker.sv
dv/checkers/tad_ppu_checker.sv
dv/checkers/tad_spm_checker.sv
dv/checkers/tad_dma_checker.sv
dv/checkers/tad_fifo_checker.sv
dv/checkers/tad_safe_checker.sv
dv/checkers/tad_res_selftest_checker.sv
dv/checkers/tad_cov_checker.sv
dv/checkers/tad_mac_checker.sv
dv/checkers/tad_mac_mul_checker.sv
dv/tb/tb_binds.sv
dv/tb/tad_axil_master.sv
dv/tb/tad_axi_mem.sv
dv/tb/tb_faults.sv
dv/tb/tb_upsets.sv
dv/tb/tb_spm_backdoor.sv
dv/tb/tb_cover_watch.sv
dv/tb/tb_b_grant_watch.sv
dv/tb/tb_top.sv
