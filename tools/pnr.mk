# Layout under the stock flow, equivalence of the routed netlist and gate-level tests
FLOW_HOME  ?= /opt/orfs/flow
LAYPNR     := /usr/local/bin/laypnr
PNR_CORES  ?= 4
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_THREADS ?= 2

# Slow-corner cells first, since the first library sets the time unit
PNR_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_SYNTH_LIBS := $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(addprefix $(PNR_LIB_DIR)/,fakeram7_2048x39.lib fakeram7_256x32.lib fakeregfile_128x64.lib)
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Synthesis for layout: one flat netlist, with the stages kept for the equivalence check
# $(1) build, $(2) top, $(3) folder
define PNR_SYNTH
	@mkdir -p $(3)/synth
	grep -v 'rtl/macros/' rtl/tad_$(1).f > $(3)/synth/design.f
	TMPDIR=/tmp gatesyn --top $(2) $(addprefix --lib ,$(PNR_SYNTH_LIBS)) --sdc syn/tad.sdc \
		--same-polarity --reset rst_n $(foreach p,$(PNR_DONT_USE),--dont-use '$(p)') \
		--threads $(PNR_THREADS) --stages $(3)/synth/stages --stat $(3)/synth/stat.txt \
		-o $(3)/synth/$(2).v -f $(3)/synth/design.f > $(3)/synth/synth.log 2>&1 \
		|| (tail -20 $(3)/synth/synth.log; exit 1)
endef

# The flow copies the netlist in place of its own synthesis. The port clock
# of the constraints follows the clock tree from its first step on.
# $(1) top, $(2) folder
define PNR_FLOW
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
		WORK_HOME=$(abspath $(2)) DESIGN_NAME=$(1) OPENROAD_EXE=$(LAYPNR) \
		SYNTH_NETLIST_FILES=$(abspath $(2)/synth/$(1).v) NUM_CORES=$(PNR_CORES) \
		POST_FLOORPLAN_TCL=$(abspath tools/pnr_ports.tcl) \
		> $(2)/flow.log 2>&1 || (tail -30 $(2)/flow.log; exit 1)
endef

# Equivalence of a routed netlist with the RTL, guided by the stages of its synthesis.
# tad_safe (the reset of each lockstep copy) and the whole block hold reset
# synchronizers, whose clears are checked for form in place of the control rule.
PNR_SYNC_RESET_TOPS := tad_safe tad_top
PNR_EQCHECK = $(PYTHON) tools/eqcheck_pnr.py --threads $(PNR_THREADS) \
	$(if $(filter $(PNR_TOP),$(PNR_SYNC_RESET_TOPS)),--plain-controls)

# Gate-level tests on the kit's cell models, from unknown register values
PNR_GLS = $(PYTHON) tools/gls.py
