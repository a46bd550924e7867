# Alarms of an INT8, INT4 or float stage, small build, over every operand
# Registers start free and one row is checked as it leaves, so a bounded run
# of TAD_L + 2 steps is a full proof. The multipliers are the free tables of
# the stage proofs.
# Signedness is free per row, and a float task frees the format per row
# between the two of its width. acc_word flips one bit of the incoming word
# behind its carried residue and expects the residue alarm with that row.
[tasks]
int8 alarm
int4 alarm
fp8 alarm
fp16 alarm
acc_word_int8 alarm acc_word
acc_word_int4 alarm acc_word
int8_sum sum
int4_sum sum
int8_predict predict
int4_predict predict

[options]
mode bmc
alarm: depth 10
alarm: skip 9
sum: depth 2
sum: skip 1
predict: depth 3
predict: skip 2
int8: timeout 240
int4: timeout 240
acc_word: timeout 240
sum: timeout 120
predict: timeout 120
fp8: timeout 600
fp16: timeout 600
vcd off

[engines]
smtbmc --nopresat yices

[script]
int8: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
int4: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_INT4 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
int8_sum: read_slang -I . -D TAD_FV_SUM -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
int4_sum: read_slang -I . -D TAD_FV_SUM -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_INT4 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
int8_predict: read_slang -I . -D TAD_FV_PREDICT -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
int4_predict: read_slang -I . -D TAD_FV_PREDICT -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_INT4 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
fp8: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_FP8 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
fp16: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_FP16 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
acc_word_int8: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_ACC_WORD tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
acc_word_int4: read_slang -I . -D TAD_FV_TOP=tad_mac_residue_fv -D TAD_FV_RESIDUE_FACTS -D TAD_FV_ACC_WORD -D TAD_FV_INT4 tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_ref.sv tad_mac_residue_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
prep -top tad_mac_residue_fv
# Map the small register arrays but keep the product tables as arrays, whose
# contents stay fixed because nothing writes them
memory_map r:SIZE<1024
async2sync

[file tad_fv_task.vh]
alarm: `define TAD_FV_DEPTH 10
sum: `define TAD_FV_DEPTH 2
predict: `define TAD_FV_DEPTH 3

[files]
tad_mac_fv_pkg.sv
tad_res_fv_pkg.sv
tad_mac_ref.sv
tad_mac_residue_fv.sv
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
