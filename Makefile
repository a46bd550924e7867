# Tadcaster-NPU: lint, elab and test run in CI; model runs outside it.
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
.DEFAULT_GOAL := all

BUILDS   := large small
OUT      := build
PYTHON   ?= python3
SEED     ?= 1
VERILATOR ?= verilator
SLANG    ?= slang

.PHONY: all lint elab test test-unit test-top test-sw mutants mutants-equiv formal formal-ctrl formal-ctrl-ci formal-ref faultgrade upsets model coverage clean \
	pnr pnr-small pnr-large eqcheck gls
all: lint elab test mutants

# Lint: Verilator -Wall and slang on each build, waivers in rtl/lint.vlt
lint: $(addprefix lint-,$(BUILDS))
lint-%:
	@mkdir -p $(OUT)/lint-$*
	$(VERILATOR) --lint-only -Wall --top-module tad_top rtl/lint.vlt -f rtl/tad_$*.f
	$(SLANG) --top tad_top -q -f rtl/tad_$*.f

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))
elab-%:
	@mkdir -p $(OUT)/elab-$*
	grep -v 'rtl/macros/' rtl/tad_$*.f > $(OUT)/elab-$*/design.f
	$(ELAB_LINT) --top tad_top $(addprefix --ours ,$(wildcard rtl/macros/*.v)) -f $(OUT)/elab-$*/design.f

# Tests: unit testbenches, the register header and the top-level tests
test: test-sw test-unit test-top

test-sw:
	$(PYTHON) sw/check_regs.py
	$(PYTHON) dv/model/check_fp_bound.py

UNITS := spm scrub dma mac opf elem
# Known unit failures as unit:test, with the error each one is known for
UNIT_KNOWN :=
KNOWN_ERROR_fp_cancel := steps from the exactly rounded sum
test-unit: $(foreach u,$(UNITS),$(foreach b,$(BUILDS),unit-$(u)-$(b))) \
	$(foreach k,$(UNIT_KNOWN),$(foreach b,$(BUILDS),known-$(subst :,-,$(k))-$(b)))

# A unit with a vector generator gets its vectors written into its build folder first
unit-%:
	@mkdir -p $(OUT)/$@
	$(eval U := $(word 1,$(subst -, ,$*)))
	$(eval B := $(word 2,$(subst -, ,$*)))
	$(if $(wildcard dv/$(U)/gen_vectors.py),$(PYTHON) dv/$(U)/gen_vectors.py --out $(OUT)/$@ > $(OUT)/$@/vectors.log 2>&1 || (grep -v KNOWN $(OUT)/$@/vectors.log | tail -40; exit 1))
	$(SIM) -f rtl/tad_$(B).f -f dv/$(U)/tb_$(U).f --top tb_$(U) --seed $(SEED) +VECDIR=$(OUT)/$@ $(UNIT_ARGS) > $(OUT)/$@/sim.log 2>&1 || (tail -40 $(OUT)/$@/sim.log; exit 1)
	@grep -E "^tb_$(U): [0-9]+ checks, 0 errors" $(OUT)/$@/sim.log || (tail -40 $(OUT)/$@/sim.log; echo "unit-$*: no pass line"; exit 1)

# A known failure runs every time. It passes the build while every error it
# reports is the one it is known for, and prints FIXED once it passes.
known-%:
	@mkdir -p $(OUT)/$@
	$(eval U := $(word 1,$(subst -, ,$*)))
	$(eval T := $(word 2,$(subst -, ,$*)))
	$(eval B := $(word 3,$(subst -, ,$*)))
	@if $(MAKE) --no-print-directory unit-$(U)-$(B) OUT=$(OUT)/$@ UNIT_ARGS=+TEST=$(T) > $(OUT)/$@/make.log 2>&1; then \
		echo "FIXED $(T) ($(U), $(B))"; \
	elif grep -q "$(KNOWN_ERROR_$(T))" $(OUT)/$@/unit-$(U)-$(B)/sim.log && ! grep "tb_$(U): cycle" \
			$(OUT)/$@/unit-$(U)-$(B)/sim.log | grep -v -q "$(KNOWN_ERROR_$(T))"; then \
		echo "KNOWN $(T) ($(U), $(B)): $(KNOWN_ERROR_$(T))"; \
	else \
		tail -40 $(OUT)/$@/make.log; echo "known-$*: failed for another reason"; exit 1; \
	fi

test-top:
	TAD_SIM="$(SIM)" TAD_SIM_RANDOM="$(call SIM_RANDOM,$(SEED))" $(PYTHON) dv/run_test.py --list dv/tests/list.txt --out $(OUT)/top

# Line, branch and cover point coverage of the top-level tests in Verilator,
# outside CI. Each build's model is compiled once and runs every test given to
# it: the small model the whole list, the large one the tests listed only for it
# (COV_LARGE=all gives it every test listed for the large build).
COV_BUILDS ?= small large
COV_JOBS   ?= 2
COV_BUILD_JOBS ?= $(shell nproc)
COV_LARGE  ?= own
COV_GROUPS := $(shell echo $$(( $(COV_BUILD_JOBS) * 4 )))
COV_FLAGS  := --main --exe --timing --assert --coverage-line --coverage-user \
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-TICKCOUNT \
	--output-split 20000 --output-split-cfuncs 2000 --output-groups $(COV_GROUPS) -j $(COV_BUILD_JOBS) \
	dv/coverage/tb_faults.vlt dv/coverage/model.vlt
COV_SOURCES := $(wildcard rtl/*.v rtl/macros/*.v rtl/include/*.vh rtl/include/*/*.vh \
	dv/tb/*.sv dv/tb/*.svh dv/tb/tb.f dv/checkers/*.sv dv/coverage/tb_faults.vlt dv/coverage/model.vlt)

coverage: $(foreach b,$(COV_BUILDS),$(OUT)/coverage/$(b)/obj/Vtb_top)
	$(PYTHON) dv/coverage/coverage.py --out $(OUT)/coverage --builds $(COV_BUILDS) --jobs $(COV_JOBS) \
		$(if $(filter all,$(COV_LARGE)),--large-all)

# Verilator exits before the C++ compile starts, so its own memory is free for the
# compile jobs. COV_OPT_FAST is the optimization of the code run every cycle, and
# the rest is compiled with -O0. The large model's per-cycle code is compiled
# with -O0 too: an earlier compile of it with -O1 ran for hours unfinished.
COV_OPT_FAST ?= $(if $(filter large,$*),-O0,-O1)
$(OUT)/coverage/%/obj/Vtb_top: $(COV_SOURCES) rtl/tad_%.f
	@mkdir -p $(OUT)/coverage/$*
	@echo "verilator: $* model, log $(OUT)/coverage/$*/build.log"
	@/usr/bin/time -f "$* model verilated in %e s, peak %M kB" -o $(OUT)/coverage/$*/build.time \
		$(VERILATOR) $(COV_FLAGS) --top-module tb_top -Mdir $(OUT)/coverage/$*/obj \
		-f rtl/tad_$*.f -f dv/tb/tb.f > $(OUT)/coverage/$*/build.log 2>&1 \
		|| (grep -A3 '%Error' $(OUT)/coverage/$*/build.log | head -40; exit 1)
	@/usr/bin/time -a -f "$* model compiled in %e s with $(COV_BUILD_JOBS) jobs" -o $(OUT)/coverage/$*/build.time \
		$(MAKE) --no-print-directory -C $(OUT)/coverage/$*/obj -f Vtb_top.mk -j $(COV_BUILD_JOBS) \
		OPT_FAST=$(COV_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> $(OUT)/coverage/$*/build.log 2>&1 \
		|| (grep -B2 -A3 'rror' $(OUT)/coverage/$*/build.log | head -40; exit 1)
	@cat $(OUT)/coverage/$*/build.time

# Mutants: every row of the table runs against its test, and every row that
# waivers.tsv marks proved is proved again in the same run
MUTANT_TESTS := unit-spm-large unit-scrub-large unit-dma-large unit-opf-large unit-mac-large \
	top:gemm_dram_bp top:gemm_groups top:gemm_ragged top:desc_checks top:ecc_ue_midjob \
	top:axi_err_read top:abort_midjob top:err_overflow top:reset_midjob top:fatal_burst_drain \
	top:selftest top:lockstep_mismatch top:addr_fault_a top:addr_fault_b top:addr_fault_issue \
	top:addr_fault_pix top:addr_fault_wb top:eltwise top:gemm_fp_random \
	top:desc_req_job_open_upset top:cmdq_c_base_fault top:eltwise_lane_bus_fault top:stage_valid_fault \
	top:skew_bsel_fault top:addr_fault_acc_wr_en top:ppu_row_addr_fault top:axi_w_early \
	top:ecc_inj_write_race top:ecc_ce_corrected
# Simulations at once, one per core when empty
MUTANT_JOBS ?=

# Rows proved equivalent, as id:top (a harness of formal/mutants where the module alone is not enough)
EQUIV_ROWS := m02:tad_cmd_store_env m35:tad_mac_fp_env m36:tad_mac_fp_env m50:tad_res_fp_env m51:tad_res_fp_env m70:tad_safe_lock_issue m89:tad_safe_array_valid m93:tad_safe_skew \
	m92:tad_opf_skew_env m94:tad_opf_skew_env m95:tad_res_bhalf_env m96:tad_res_bhalf_env \
	m99:tad_safe_acc_env m100:tad_safe_acc m104:tad_safe_row_parity_env m105:tad_safe_row_parity_env \
	m112:tad_spm_scrub
EQUIV_BUILD ?= large

# The run and the proofs go on past a failure, and the summary then fails the target
mutants:
	@rm -f $(OUT)/mutants/results.tsv $(OUT)/mutants-equiv/results.tsv
	@mkdir -p $(OUT)/mutants
	-TAD_SIM="$(SIM)" $(PYTHON) dv/mutants/run.py --units "$(MUTANT_TESTS)" --out $(OUT)/mutants \
		--results $(OUT)/mutants/results.tsv $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))
	-$(MUTANT_EQUIV) "$(EQUIV_ROWS)" --build $(EQUIV_BUILD) --out $(OUT)/mutants-equiv --results $(OUT)/mutants-equiv/results.tsv
	$(PYTHON) dv/mutants/summary.py --runs $(OUT)/mutants/results.tsv --proofs $(OUT)/mutants-equiv/results.tsv

# The proofs alone
mutants-equiv:
	$(MUTANT_EQUIV) "$(EQUIV_ROWS)" --build $(EQUIV_BUILD) --out $(OUT)/mutants-equiv --results $(OUT)/mutants-equiv/results.tsv

# Multiplier, stage and alarm proofs, outside CI
# The multiplier sweep is an exhaustive simulation of every operand pair
FORMAL_JOBS ?= 3
FORMAL_TASKS ?= .
FORMAL_LIMIT ?= 0
formal:
	@mkdir -p $(OUT)/formal
	python3 formal/run.py --out $(OUT)/formal -j $(FORMAL_JOBS) --tasks '$(FORMAL_TASKS)' \
	  --limit $(FORMAL_LIMIT) --sweep '$(SIM) -I formal/mac formal/mac/tad_mac_fv_pkg.sv \
	  rtl/tad_mac_imul.v rtl/tad_mac_fp_mul.v formal/mac/tad_mac_mul_sweep.sv --top tad_mac_mul_sweep' \
	  formal/mac/tad_mac_mul.sby formal/mac/tad_mac_int.sby formal/mac/tad_mac_stage.sby \
	  formal/mac/tad_mac_res_sum.sby \
	  formal/mac/tad_mac_residue.sby formal/mac/tad_mac_fp.sby

# Reference of the stage proofs against the testbench model, outside CI
formal-ref:
	@mkdir -p $(OUT)/formal-ref
	$(PYTHON) formal/ref/rows.py --seed $(SEED) > $(OUT)/formal-ref/rows.txt
	$(SIM) +incdir+rtl/include +incdir+rtl/include/small formal/mac/tad_mac_ref.sv formal/ref/tb_ref.sv \
	  --top tb_ref --seed $(SEED) +rows=$(OUT)/formal-ref/rows.txt

# Stuck-at fault grade of one INT8 stage's residue checks, outside CI. It
# takes tb_mac's integer rows from a run of the test, so the vectors come
# first. The grade needs kyupy, which wants Python 3.12 or newer.
FAULTGRADE_PYTHON ?= $(PYTHON)
YOSYS ?= yosys
FG := $(OUT)/faultgrade
faultgrade:
	@mkdir -p $(FG)
	$(PYTHON) dv/mac/gen_vectors.py --out $(FG) > $(FG)/vectors.log 2>&1 || (grep -v KNOWN $(FG)/vectors.log | tail -40; exit 1)
	$(SIM) -f rtl/tad_small.f -f dv/mac/tb_mac.f dv/faultgrade/tad_mac_row_log.sv --top tb_mac --seed $(SEED) \
		+VECDIR=$(FG) +ROWLOG=$(FG)/rows.txt > $(FG)/sim.log 2>&1 || (tail -40 $(FG)/sim.log; exit 1)
	@grep -E "^tb_mac: [0-9]+ checks, 0 errors" $(FG)/sim.log || (tail -40 $(FG)/sim.log; echo "faultgrade: tb_mac did not pass"; exit 1)
	TMPDIR=/tmp $(YOSYS) -q -l $(FG)/yosys.log \
		-p 'script dv/faultgrade/stage.ys; write_verilog -noattr -noexpr -norename $(FG)/stage.v' > /dev/null
	$(FAULTGRADE_PYTHON) dv/faultgrade/grade.py --netlist $(FG)/stage.v --rows $(FG)/rows.txt --out $(FG)

# Random single-upset campaign on the small build, outside CI. The site list
# comes from the design through yosys, and the testbench is built once.
UPSET_RUNS ?= 300
UPSET_SEED ?= 1
UPSET_JOBS ?= 4
UPSET_ARGS ?=
upsets:
	@mkdir -p $(OUT)/upsets
	$(PYTHON) dv/upsets/upsets.py --out $(OUT)/upsets --runs $(UPSET_RUNS) --seed $(UPSET_SEED) \
		--jobs $(UPSET_JOBS) --yosys "$(YOSYS)" --verilate "$(VERILATE)" $(UPSET_ARGS)

# Layout, outside CI. A build whole is pnr-small or pnr-large, and one unit of
# a build alone is, for example, pnr-large-tad_spm. Past some 40,000 cells the
# build is laid out unit by unit, so make pnr runs the units below: every unit
# of the small build, with tad_array by stage (tad_mac), and the units of the
# large build whose size differs.
PNR_UNITS := tad_csr tad_cmd tad_dma tad_spm tad_opf tad_mac tad_acc tad_ppu tad_safe tad_res
PNR_LARGE_UNITS := tad_csr tad_spm tad_opf tad_mac tad_acc tad_ppu tad_safe tad_res

pnr: $(addprefix pnr-small-,$(PNR_UNITS)) $(addprefix pnr-large-,$(PNR_LARGE_UNITS))

pnr-small pnr-large: pnr-%:
	$(call PNR_SYNTH,$*,tad_top,$(OUT)/pnr-$*)
	$(call PNR_FLOW,tad_top,$(OUT)/pnr-$*)
	$(PYTHON) syn/pnr/report.py $(OUT)/pnr-$* tad_top --build $* --summary $(OUT)/pnr-$*/summary.txt

pnr-small-% pnr-large-%:
	$(eval PNR_BUILD := $(word 2,$(subst -, ,$@)))
	$(call PNR_SYNTH,$(PNR_BUILD),$*,$(OUT)/$@)
	$(call PNR_FLOW,$*,$(OUT)/$@)
	$(PYTHON) syn/pnr/report.py $(OUT)/$@ $* --build $(PNR_BUILD) --summary $(OUT)/$@/summary.txt

# Routed netlists against the RTL, after the layout of the same name
eqcheck: $(addprefix eqcheck-small-,$(PNR_UNITS)) $(addprefix eqcheck-large-,$(PNR_LARGE_UNITS))

eqcheck-%:
	$(eval PNR_BUILD := $(word 1,$(subst -, ,$*)))
	$(eval PNR_TOP := $(or $(word 2,$(subst -, ,$*)),tad_top))
	$(PNR_EQCHECK) $(OUT)/pnr-$*/results/asap7/$(PNR_TOP)/base/6_final.v $(OUT)/pnr-$*/synth/stages \
		--top $(PNR_TOP) --build $(PNR_BUILD) --out $(OUT)/eqcheck-$*

# Gate-level tests of tad_top from unknown register values, on the netlist that
# the layout of the small build starts from unless GLS_NETLIST names another
GLS_NETLIST ?= $(OUT)/pnr-small/synth/tad_top.v
GLS_TESTS   := gemm_groups conv_bf16 selftest

$(OUT)/pnr-small/synth/tad_top.v: rtl/tad_small.f $(wildcard rtl/*.v rtl/include/*.vh rtl/include/small/*.vh)
	$(call PNR_SYNTH,small,tad_top,$(OUT)/pnr-small)

gls: $(GLS_NETLIST)
	$(PNR_GLS) $(GLS_NETLIST) $(GLS_TESTS) --build small --out $(OUT)/gls-small --seed $(SEED)

# Control proofs, two tasks at a time, each with its own time limit. CI runs
# every proof but leaves out the cover task, which takes several minutes.
CTRL_CI_TASKS := sem_bounds sem_abort_return abort_bound end_hold axi_stable axi_outstanding burst_fatal \
	spm_scrub_grant

formal-ctrl:
	@mkdir -p $(OUT)/formal-ctrl
	$(PYTHON) formal/ctrl/run.py --out $(OUT)/formal-ctrl --jobs 2 $(CTRL_TASKS)

formal-ctrl-ci:
	$(MAKE) formal-ctrl CTRL_TASKS="$(CTRL_CI_TASKS)"

# Murphi models, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf $(OUT)
