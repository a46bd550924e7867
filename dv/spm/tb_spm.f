dv/checkers/tad_spm_checker.sv
dv/spm/tb_spm.sv
