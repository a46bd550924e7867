# Murphi models of the slot semaphores and the pass pipeline
OUT    ?= ../build/model
MODELS := slots pass

.PHONY: all
all: $(addprefix $(OUT)/,$(addsuffix .ok,$(MODELS)))

$(OUT)/%.ok: %.m
	@mkdir -p $(OUT)
	rumur $< -o $(OUT)/$*.c
	$(CC) -O2 -mcx16 -o $(OUT)/$* $(OUT)/$*.c -lpthread
	timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1 || (tail -40 $(OUT)/$*.log; exit 1)
	grep -q "No error found" $(OUT)/$*.log
	grep -A2 "State Space Explored" $(OUT)/$*.log | tail -1
	touch $@
