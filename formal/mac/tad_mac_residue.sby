# Alarms of an INT8 stage, small build.
# k-induction at depth 10. Every register behind the alarm loads from the
# inputs within the 6-cycle stage latency, so the induction closes, and the
# base case already carries two whole rows from reset to the alarm.
# The tasks split the operand space as the harness describes, and acc_word
# flips one bit of the incoming word under corner operands.
[tasks]
corners
slot_a
slot_b
acc_word

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
corners: read_slang -I . tad_mac_residue_fv.sv tad_mac.v tad_mac_fp.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
slot_a: read_slang -I . -D FV_SLOT_A tad_mac_residue_fv.sv tad_mac.v tad_mac_fp.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
slot_b: read_slang -I . -D FV_SLOT_B tad_mac_residue_fv.sv tad_mac.v tad_mac_fp.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
acc_word: read_slang -I . -D FV_ACC_WORD tad_mac_residue_fv.sv tad_mac.v tad_mac_fp.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_residue_fv
prep -top tad_mac_residue_fv
async2sync

[files]
tad_mac_residue_fv.sv
../../rtl/tad_mac.v
../../rtl/tad_mac_fp.v
../../rtl/tad_mac_fp_unpack.v
../../rtl/tad_mac_fp_round.v
../../rtl/tad_res_stage.v
../../rtl/tad_res_fp.v
../../rtl/tad_res_chk.v
../../rtl/tad_res_gen.v
../../rtl/include/tad_defs.vh
../../rtl/include/small/tad_build.vh
