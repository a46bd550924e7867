# Float rows of the stage against the reference, small build
# One task per format (E4M3, E5M2, BF16, FP16) and row class, and the classes
# of a format cover its whole operand space. A plain task takes every row
# with no zero, infinity or NaN among its A and B elements and incoming value,
# a zero task every row with a zero but no infinity or NaN, and a special task
# every row with an infinity or NaN. A float corners task searches for the
# corner cases of the requirements as cover statements, over every row.
# FP16 plain rows are split further by the term that first holds the largest
# exponent (t0 and t1 the products, t4 the incoming value; slots 2 and 3 only
# carry FP8 products) and by the largest distance of another term below it
# (r0 none, r1 up to the 44-bit window, r2 beyond it). The nine tasks
# together take every FP16 plain row.
# The multipliers are free tables shared with the reference, and their own
# proofs are in tad_mac_mul.sby. Registers start free and one row is checked
# as it leaves, so a bounded run of TAD_L + 2 steps is a full proof.
[tasks]
e4m3_plain e4m3 plain
e4m3_zero e4m3 zero
e4m3_special e4m3 special
e4m3_corners e4m3 corners
e5m2_plain e5m2 plain
e5m2_zero e5m2 zero
e5m2_special e5m2 special
e5m2_corners e5m2 corners
bf16_plain bf16 plain
bf16_zero bf16 zero
bf16_special bf16 special
bf16_corners bf16 corners
fp16_plain_t0_r0 fp16 split t0 r0
fp16_plain_t0_r1 fp16 split t0 r1
fp16_plain_t0_r2 fp16 split t0 r2
fp16_plain_t1_r0 fp16 split t1 r0
fp16_plain_t1_r1 fp16 split t1 r1
fp16_plain_t1_r2 fp16 split t1 r2
fp16_plain_t4_r0 fp16 split t4 r0
fp16_plain_t4_r1 fp16 split t4 r1
fp16_plain_t4_r2 fp16 split t4 r2
fp16_zero fp16 zero
fp16_special fp16 special
fp16_corners fp16 corners

[options]
~corners: mode bmc
corners: mode cover
depth 10
~corners: skip 9
plain: timeout 150
split: timeout 90
zero: timeout 150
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
t0: `define TAD_FV_TOP_TERM 0
t1: `define TAD_FV_TOP_TERM 1
t4: `define TAD_FV_TOP_TERM 4
r0: `define TAD_FV_REACH 0
r1: `define TAD_FV_REACH 1
r2: `define TAD_FV_REACH 2
`define TAD_FV_DEPTH 10
e4m3: `define TAD_FV_FMT 2
e5m2: `define TAD_FV_FMT 3
bf16: `define TAD_FV_FMT 4
fp16: `define TAD_FV_FMT 5
plain: `define TAD_FV_ROWS 0
split: `define TAD_FV_ROWS 0
zero: `define TAD_FV_ROWS 1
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
