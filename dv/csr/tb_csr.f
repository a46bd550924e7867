dv/checkers/tad_csr_checker.sv
dv/csr/tb_csr.sv
