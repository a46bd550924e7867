# Synthesis of each build at the ASAP7 slow corner, with area by unit
OUT           ?= build
PYTHON        ?= python3
SYNTH         := gatesyn
SYNTH_SDC     ?= syn/tad.sdc
SYNTH_THREADS ?= 4
SYNTH_SEED    ?= 0

.PHONY: synth synth-large synth-small
synth: synth-large synth-small

synth-large synth-small: synth-%:
	@mkdir -p $(OUT)/synth-$*
	TMPDIR=/tmp SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_SEED=$(SYNTH_SEED) $(SYNTH) tools/synth.tcl rtl/tad_$*.f tad_top \
		$(OUT)/synth-$* $(SYNTH_SDC) > $(OUT)/synth-$*/synth.log 2>&1 \
		|| (tail -20 $(OUT)/synth-$*/synth.log; exit 1)
	$(PYTHON) tools/synth_report.py $(OUT)/synth-$* --log $(OUT)/synth-$*/synth.log --sources rtl/tad_$*.f \
		--build $*
