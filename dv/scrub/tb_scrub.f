+define+TB_SPM_INST=tb_scrub.dut
dv/checkers/tad_spm_checker.sv
dv/tb/tb_spm_backdoor.sv
dv/scrub/tb_scrub.sv
