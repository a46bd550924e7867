# Float rows of the stage against the whole reference, small build
# A special task per format (E4M3, E5M2, BF16, FP16) takes every row with an
# infinity or NaN among its A and B elements and incoming value, and a
# corners task searches for the corner cases of the requirements as cover
# statements, over every row. Rows with no infinity or NaN are proved by the
# lemma chain of tad_mac_fp.sby, where the whole-stage tasks never decided.
# The multipliers are free tables shared with the reference, and their own
# proofs are in tad_mac_mul.sby. Registers start free and one row is checked
# as it leaves, so a bounded run of TAD_L + 2 steps is a full proof.
[tasks]
e4m3_special e4m3 special
e4m3_corners e4m3 corners
e5m2_special e5m2 special
e5m2_corners e5m2 corners
bf16_special bf16 special
bf16_corners bf16 corners
fp16_special fp16 special
fp16_corners fp16 corners

[options]
~corners: mode bmc
corners: mode cover
depth 10
~corners: skip 9
special: timeout 600
corners: timeout 600
vcd off

[engines]
smtbmc --nopresat yices

[script]
read_slang -I . tad_mac_fv_pkg.sv tad_mac_ref.sv tad_mac_stage_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_stage_fv
prep -top tad_mac_stage_fv
# Map the small register arrays but keep the product tables as arrays, whose
# contents stay fixed because nothing writes them
memory_map r:SIZE<1024
async2sync

[file tad_fv_task.vh]
`define TAD_FV_DEPTH 10
e4m3: `define TAD_FV_FMT 2
e5m2: `define TAD_FV_FMT 3
bf16: `define TAD_FV_FMT 4
fp16: `define TAD_FV_FMT 5
special: `define TAD_FV_ROWS 3
corners: `define TAD_FV_ROWS 2
corners: `define TAD_FV_COVER

[files]
tad_mac_fv_pkg.sv
tad_mac_ref.sv
tad_mac_stage_fv.sv
tad_mac_imul_free.sv
tad_mac_fp_mul_free.sv
../../rtl/tad_mac.v
../../rtl/tad_mac_fp.v
../../rtl/tad_mac_fp_align.v
../../rtl/tad_mac_fp_unpack.v
../../rtl/tad_mac_fp_round.v
../../rtl/tad_res_stage.v
../../rtl/tad_res_fp.v
../../rtl/tad_res_chk.v
../../rtl/tad_res_gen.v
../../rtl/include/tad_defs.vh
../../rtl/include/small/tad_build.vh
