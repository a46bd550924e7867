# Multipliers of the stage, and the facts that the stage and alarm proofs take
# of their free stand-ins, each for every operand pair. Every task is
# combinational, so one step covers it. The residue fact of the significand
# product is proved by the exhaustive sweep (tad_mac_mul_sweep.sv) instead.
[tasks]
imul
fp_mul
int_facts
fp_facts

[options]
mode bmc
depth 1
timeout 300

[engines]
smtbmc yices

[script]
imul: read_slang -D TAD_FV_IMUL tad_mac_fv_pkg.sv tad_mac_mul_fv.sv tad_mac_imul.v --top tad_mac_mul_fv
fp_mul: read_slang -D TAD_FV_FP_MUL tad_mac_fv_pkg.sv tad_mac_mul_fv.sv tad_mac_fp_mul.v --top tad_mac_mul_fv
int_facts: read_slang -D TAD_FV_INT_FACTS tad_mac_fv_pkg.sv tad_mac_mul_fv.sv --top tad_mac_mul_fv
fp_facts: read_slang -D TAD_FV_FP_FACTS tad_mac_fv_pkg.sv tad_mac_mul_fv.sv --top tad_mac_mul_fv
prep -top tad_mac_mul_fv

[files]
tad_mac_fv_pkg.sv
tad_mac_mul_fv.sv
imul: ../../rtl/tad_mac_imul.v
fp_mul: ../../rtl/tad_mac_fp_mul.v
