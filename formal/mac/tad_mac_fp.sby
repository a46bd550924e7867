# Float lemmas of the stage, one register group a task
#
# s2 takes the row from the stage input. Every other task is a cut task,
# which starts from free registers with the group before holding a free
# value of the reference under that group's lemma and facts, and checks its
# own lemma one cycle later (the s4 steps in the same cycle). Every task takes
# every row of its format, plain, zero or special, because the lemmas tie the
# datapath registers only for a row without infinity or NaN.
#
# The s4 lemma is split by step, not by operands: the aligned terms (align),
# the first two terms (head), each compressor layer (layer0 to layer3), the
# zero test of the product sum (zero), the isolated term rule (lone) and the
# registers (s4). Each step again takes every row, so the steps cover the
# whole operand space between them.
[tasks]
e4m3_s2 e4m3 s2 entry
e4m3_s3 e4m3 s3 cut
e4m3_s4_align e4m3 s4 align
e4m3_s4_head e4m3 s4 head
e4m3_s4_layer0 e4m3 s4 layer l0
e4m3_s4_layer1 e4m3 s4 layer l1
e4m3_s4_layer2 e4m3 s4 layer l2
e4m3_s4_layer3 e4m3 s4 layer l3
e4m3_s4_zero e4m3 s4 zero
e4m3_s4_lone e4m3 s4 lone
e4m3_s4 e4m3 s4 cut carry
e4m3_s5 e4m3 s5 cut
e4m3_s6 e4m3 s6 cut
e4m3_s7 e4m3 s7 cut
e4m3_out e4m3 out cut
e5m2_s2 e5m2 s2 entry
e5m2_s3 e5m2 s3 cut
e5m2_s4_align e5m2 s4 align
e5m2_s4_head e5m2 s4 head
e5m2_s4_layer0 e5m2 s4 layer l0
e5m2_s4_layer1 e5m2 s4 layer l1
e5m2_s4_layer2 e5m2 s4 layer l2
e5m2_s4_layer3 e5m2 s4 layer l3
e5m2_s4_zero e5m2 s4 zero
e5m2_s4_lone e5m2 s4 lone
e5m2_s4 e5m2 s4 cut carry
e5m2_s5 e5m2 s5 cut
e5m2_s6 e5m2 s6 cut
e5m2_s7 e5m2 s7 cut
e5m2_out e5m2 out cut
bf16_s2 bf16 s2 entry
bf16_s3 bf16 s3 cut
bf16_s4_align bf16 s4 align
bf16_s4_head bf16 s4 head
bf16_s4_layer0 bf16 s4 layer l0
bf16_s4_layer1 bf16 s4 layer l1
bf16_s4_layer2 bf16 s4 layer l2
bf16_s4_layer3 bf16 s4 layer l3
bf16_s4_zero bf16 s4 zero
bf16_s4_lone bf16 s4 lone
bf16_s4 bf16 s4 cut carry
bf16_s5 bf16 s5 cut
bf16_s6 bf16 s6 cut
bf16_s7 bf16 s7 cut
bf16_out bf16 out cut
fp16_s2 fp16 s2 entry
fp16_s3 fp16 s3 cut
fp16_s4_align fp16 s4 align
fp16_s4_head fp16 s4 head
fp16_s4_layer0 fp16 s4 layer l0
fp16_s4_layer1 fp16 s4 layer l1
fp16_s4_layer2 fp16 s4 layer l2
fp16_s4_layer3 fp16 s4 layer l3
fp16_s4_zero fp16 s4 zero
fp16_s4_lone fp16 s4 lone
fp16_s4 fp16 s4 cut carry
fp16_s5 fp16 s5 cut
fp16_s6 fp16 s6 cut
fp16_s7 fp16 s7 cut
fp16_out fp16 out cut

[options]
mode bmc
entry: depth 4
entry: skip 3
cut: depth 3
cut: skip 2
align: depth 2
align: skip 1
layer: depth 2
layer: skip 1
head: depth 2
head: skip 1
zero: depth 2
zero: skip 1
lone: depth 2
lone: skip 1
timeout 600
vcd off

[engines]
smtbmc --nopresat yices

[script]
read_slang -D TAD_FV_TOP=tad_mac_fp_lemma_fv -I . tad_mac_fv_pkg.sv tad_mac_ref.sv tad_mac_fp_lemma_fv.sv tad_mac_imul_free.sv tad_mac_fp_mul_free.sv tad_mac.v tad_mac_fp.v tad_mac_fp_align.v tad_mac_fp_unpack.v tad_mac_fp_round.v tad_res_stage.v tad_res_fp.v tad_res_chk.v tad_res_gen.v --top tad_mac_fp_lemma_fv
prep -top tad_mac_fp_lemma_fv
# Cut points at the compressor input and between its layers, so that a
# layer task sees free inputs under the lemmas of the tasks before it
head: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_addend
layer: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_addend
l1: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_layer0
l2: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_layer0 w:u_mac.u_fp.u_align.tad_mac_fp_layer1
l3: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_layer0 w:u_mac.u_fp.u_align.tad_mac_fp_layer1 w:u_mac.u_fp.u_align.tad_mac_fp_layer2
zero: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_layer2
lone: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_addend w:u_mac.u_fp.u_align.tad_mac_fp_aligned w:u_mac.u_fp.u_align.tad_mac_fp_cut w:u_mac.u_fp.u_align.tad_mac_fp_layer0 w:u_mac.u_fp.u_align.tad_mac_fp_layer1 w:u_mac.u_fp.u_align.tad_mac_fp_layer2 w:u_mac.u_fp.u_align.tad_mac_fp_layer3
carry: cutpoint w:u_mac.u_fp.u_align.tad_mac_fp_addend w:u_mac.u_fp.u_align.tad_mac_fp_aligned w:u_mac.u_fp.u_align.tad_mac_fp_cut w:u_mac.u_fp.u_align.tad_mac_fp_layer0 w:u_mac.u_fp.u_align.tad_mac_fp_layer1 w:u_mac.u_fp.u_align.tad_mac_fp_layer2 w:u_mac.u_fp.u_align.tad_mac_fp_layer3
# Map the small register arrays but keep the product tables as arrays, whose
# contents stay fixed because nothing writes them
memory_map r:SIZE<1024
async2sync

[file tad_fv_task.vh]
entry: `define TAD_FV_DEPTH 4
cut: `define TAD_FV_DEPTH 3
cut: `define TAD_FV_CUT
align: `define TAD_FV_DEPTH 2
align: `define TAD_FV_CUT
align: `define TAD_FV_ALIGN
layer: `define TAD_FV_DEPTH 2
head: `define TAD_FV_DEPTH 2
head: `define TAD_FV_CUT
head: `define TAD_FV_HEAD
layer: `define TAD_FV_CUT
zero: `define TAD_FV_DEPTH 2
zero: `define TAD_FV_CUT
zero: `define TAD_FV_ZERO
lone: `define TAD_FV_DEPTH 2
lone: `define TAD_FV_CUT
lone: `define TAD_FV_LONE
l0: `define TAD_FV_LAYER 0
l1: `define TAD_FV_LAYER 1
l2: `define TAD_FV_LAYER 2
l3: `define TAD_FV_LAYER 3
s2: `define TAD_FV_LEMMA 2
s3: `define TAD_FV_LEMMA 3
s4: `define TAD_FV_LEMMA 4
s5: `define TAD_FV_LEMMA 5
s6: `define TAD_FV_LEMMA 6
s7: `define TAD_FV_LEMMA 7
out: `define TAD_FV_LEMMA 8
e4m3: `define TAD_FV_FMT 2
e5m2: `define TAD_FV_FMT 3
bf16: `define TAD_FV_FMT 4
fp16: `define TAD_FV_FMT 5

[files]
tad_mac_fv_pkg.sv
tad_mac_ref.sv
tad_mac_fp_lemma_fv.sv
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
