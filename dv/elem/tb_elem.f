dv/elem/tb_elem.sv
dv/elem/tb_elem_ppu.sv
dv/checkers/tad_ppu_checker.sv
