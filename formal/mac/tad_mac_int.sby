# Integer rows of the stage against the reference, one register group a task
# Each task proves one lemma of a format and signedness pair, over every row
# of it (with or without zero elements). s2 takes the row from the stage input
# over two cycles. s3 and s4 are cut tasks: every register starts free, the
# group before holds the row under its own lemma, assumed, and the lemma is
# checked one cycle later. out takes the row from the stage input to the
# output with the s4 lemma assumed when the row is in s4. Every lemma assumed
# is proved by a task of this file, as formal/README.rst tabulates.
# The s3 task also takes two kinds of helper lemma. A terms task checks, on the
# s2 lemma, that the weighted terms add up to the reference's sum in the same
# cycle. A tree task cuts the compressor level below its own and checks that
# the level keeps the sum of its words, for any words.
[tasks]
int4_uu_s2 int4 uu s2
int4_uu_terms int4 uu terms cut
int4_uu_s3 int4 uu s3 cut
int4_uu_s4 int4 uu s4 cut
int4_uu_out int4 uu out
int4_us_s2 int4 us s2
int4_us_terms int4 us terms cut
int4_us_s3 int4 us s3 cut
int4_us_s4 int4 us s4 cut
int4_us_out int4 us out
int4_su_s2 int4 su s2
int4_su_terms int4 su terms cut
int4_su_s3 int4 su s3 cut
int4_su_s4 int4 su s4 cut
int4_su_out int4 su out
int4_ss_s2 int4 ss s2
int4_ss_terms int4 ss terms cut
int4_ss_s3 int4 ss s3 cut
int4_ss_s4 int4 ss s4 cut
int4_ss_out int4 ss out
int8_uu_s2 int8 uu s2
int8_uu_terms int8 uu terms cut
int8_uu_s3 int8 uu s3 cut
int8_uu_s4 int8 uu s4 cut
int8_uu_out int8 uu out
int8_us_s2 int8 us s2
int8_us_terms int8 us terms cut
int8_us_s3 int8 us s3 cut
int8_us_s4 int8 us s4 cut
int8_us_out int8 us out
int8_su_s2 int8 su s2
int8_su_terms int8 su terms cut
int8_su_s3 int8 su s3 cut
int8_su_s4 int8 su s4 cut
int8_su_out int8 su out
int8_ss_s2 int8 ss s2
int8_ss_terms int8 ss terms cut
int8_ss_s3 int8 ss s3 cut
int8_ss_s4 int8 ss s4 cut
int8_ss_out int8 ss out
tree_l0 tree l0
tree_l1 tree l1
tree_l2 tree l2
tree_l3 tree l3
tree_l4 tree l4
tree_l5 tree l5
tree_l6 tree l6

[options]
mode bmc
s2: depth 4
s2: skip 3
terms: depth 2
terms: skip 1
s3: depth 3
s3: skip 2
s4: depth 3
s4: skip 2
tree: depth 1
out: depth 10
out: skip 9
s2: timeout 300
terms: timeout 300
s3: timeout 240
s4: timeout 300
tree: timeout 600
out: timeout 300
vcd off

[engines]
~tree: smtbmc --nopresat yices
tree: smtbmc --nopresat bitwuzla

[script]
read_slang -D TAD_FV_TOP=tad_mac_lemma_fv -D TAD_FV_FP_EXACT -I . tad_mac_fv_pkg.sv tad_mac_ref.sv tad_mac_lemma_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_lemma_fv
prep -top tad_mac_lemma_fv
l0: cutpoint w:u_mac.tad_mac_term
l1: cutpoint w:u_mac.tad_mac_term
l2: cutpoint w:u_mac.tad_mac_level1
l3: cutpoint w:u_mac.tad_mac_level2
l4: cutpoint w:u_mac.tad_mac_level3
l5: cutpoint w:u_mac.tad_mac_level4
l6: cutpoint w:u_mac.tad_mac_level5
# A tree task holds for any words below its level, so it drops every
# assumption, which only widens what it covers
tree: chformal -assume -remove
tree: opt_clean
# Map the small register arrays but keep the product tables as arrays, whose
# contents stay fixed because nothing writes them
memory_map r:SIZE<1024
async2sync

[file tad_fv_task.vh]
s2: `define TAD_FV_DEPTH 4
terms: `define TAD_FV_DEPTH 2
s3: `define TAD_FV_DEPTH 3
s4: `define TAD_FV_DEPTH 3
tree: `define TAD_FV_DEPTH 1
out: `define TAD_FV_DEPTH 10
s2: `define TAD_FV_LEMMA 2
terms: `define TAD_FV_LEMMA 3
s3: `define TAD_FV_LEMMA 3
s4: `define TAD_FV_LEMMA 4
tree: `define TAD_FV_LEMMA 0
out: `define TAD_FV_LEMMA 8
cut: `define TAD_FV_CUT
terms: `define TAD_FV_TERMS
l0: `define TAD_FV_TREE 0
l1: `define TAD_FV_TREE 1
l2: `define TAD_FV_TREE 2
l3: `define TAD_FV_TREE 3
l4: `define TAD_FV_TREE 4
l5: `define TAD_FV_TREE 5
l6: `define TAD_FV_TREE 6
int4: `define TAD_FV_FMT 0
int8: `define TAD_FV_FMT 1
tree: `define TAD_FV_FMT 1
uu: `define TAD_FV_ASIGNED 0
uu: `define TAD_FV_BSIGNED 0
us: `define TAD_FV_ASIGNED 0
us: `define TAD_FV_BSIGNED 1
su: `define TAD_FV_ASIGNED 1
su: `define TAD_FV_BSIGNED 0
ss: `define TAD_FV_ASIGNED 1
ss: `define TAD_FV_BSIGNED 1
tree: `define TAD_FV_ASIGNED 1
tree: `define TAD_FV_BSIGNED 1

[files]
tad_mac_fv_pkg.sv
tad_mac_ref.sv
tad_mac_lemma_fv.sv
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
