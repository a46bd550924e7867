dv/elem/tb_elem.sv
