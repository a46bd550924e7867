# Residue lemmas that the integer alarm tasks take, each for every value of
# its free words. add, fit and shift are the steps of the reference's sum,
# word ties the harnesses' residue functions to the digit form, flip shows
# that one flipped bit of a word moves its residue, and stage
# gives the residue that the stage's check builds of its untruncated sum.
[tasks]
add
fit
shift
word
flip
stage

[options]
mode bmc
depth 1
timeout 120
vcd off

[engines]
smtbmc --nopresat yices

[script]
add: read_slang -D TAD_FV_ADD -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv --top tad_mac_res_sum_fv
fit: read_slang -D TAD_FV_FIT -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv --top tad_mac_res_sum_fv
shift: read_slang -D TAD_FV_SHIFT -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv --top tad_mac_res_sum_fv
word: read_slang -D TAD_FV_WORD -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv --top tad_mac_res_sum_fv
flip: read_slang -D TAD_FV_FLIP -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv --top tad_mac_res_sum_fv
stage: read_slang -D TAD_FV_STAGE -I . tad_mac_fv_pkg.sv tad_res_fv_pkg.sv tad_mac_res_sum_fv.sv tad_res_stage.v tad_res_gen.v --top tad_mac_res_sum_fv
prep -top tad_mac_res_sum_fv
async2sync

[files]
tad_mac_fv_pkg.sv
tad_res_fv_pkg.sv
tad_mac_res_sum_fv.sv
../../rtl/tad_res_stage.v
../../rtl/tad_res_gen.v
../../rtl/include/tad_defs.vh
../../rtl/include/small/tad_build.vh
