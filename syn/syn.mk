# ---------------------------------------------------------------------------
# syn.mk : ASAP7 synthesis and slow-corner timing
# ---------------------------------------------------------------------------

BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR   := $(abspath $(BUILD))/syn
SYN_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=2

# The whole top is too large for one flat run, so every unit goes alone.
# sk_cluster takes over two hours; sk_array and sk_acc_stage time its two
# halves in minutes.
SYN_UNITS ?= sk_regs sk_seq sk_dma sk_spad sk_xform sk_out sk_cluster

.PHONY: synth

synth: $(addprefix synth-,$(SYN_UNITS))
	@cat $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/sta.txt)

# The flow skips the synthesis of a unit whose sources are unchanged
synth-%:
	@mkdir -p $(SYN_DIR)/$*
	$(SYN_FLOW) DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/$* synth > $(SYN_DIR)/$*/synth.log 2>&1
	$(SYN_FLOW) DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/$* run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl > $(SYN_DIR)/$*/sta.log 2>&1
	@cp $(SYN_DIR)/$*/reports/asap7/$*/base/sk_sta.txt $(SYN_DIR)/$*/sta.txt
