+incdir+rtl/include
rtl/tad_res_gen.v
rtl/tad_secded72_enc.v
rtl/tad_secded72_dec.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/tad_ram_sp.v
rtl/tad_spm_arb.v
rtl/tad_spm_res_chk.v
rtl/tad_spm_pair.v
rtl/tad_spm_rport.v
rtl/tad_spm_cwb.v
rtl/tad_spm.v
dv/checkers/tad_spm_checker.sv
dv/spm/tb_spm.sv
