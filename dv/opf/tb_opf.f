dv/checkers/tad_opf_checker.sv
dv/opf/tb_opf.sv
