+incdir+rtl/include
dv/checkers/tad_axi_checker.sv
dv/checkers/tad_dma_checker.sv
dv/checkers/tad_fifo_checker.sv
dv/dma/tb_dma.sv
