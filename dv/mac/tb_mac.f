dv/mac/tb_mac.sv
