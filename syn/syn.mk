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

# Units of the sparse build, in their own folders
SYN_SPARSE_UNITS ?= sk_sparse_dec sk_spad

.PHONY: synth

synth: $(addprefix synth-,$(SYN_UNITS)) $(addprefix synth-sparse-,$(SYN_SPARSE_UNITS))
	@cat $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/sta.txt) \
	  $(foreach unit,$(SYN_SPARSE_UNITS),$(SYN_DIR)/sparse_$(unit)/sta.txt)

# The flow skips the synthesis of a unit whose sources are unchanged. The
# flow's run target does not pass on a script error, so the old summary is
# removed first.
synth-sparse-%:
	@mkdir -p $(SYN_DIR)/sparse_$*
	$(SYN_FLOW) SK_SPARSE=1 DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/sparse_$* synth > $(SYN_DIR)/sparse_$*/synth.log 2>&1
	@rm -f $(SYN_DIR)/sparse_$*/reports/asap7/$*/base/sk_sta.txt
	$(SYN_FLOW) SK_SPARSE=1 DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/sparse_$* run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  > $(SYN_DIR)/sparse_$*/sta.log 2>&1
	@cp $(SYN_DIR)/sparse_$*/reports/asap7/$*/base/sk_sta.txt $(SYN_DIR)/sparse_$*/sta.txt

synth-%:
	@mkdir -p $(SYN_DIR)/$*
	$(SYN_FLOW) DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/$* synth > $(SYN_DIR)/$*/synth.log 2>&1
	@rm -f $(SYN_DIR)/$*/reports/asap7/$*/base/sk_sta.txt
	$(SYN_FLOW) DESIGN_NAME=$* WORK_HOME=$(SYN_DIR)/$* run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl > $(SYN_DIR)/$*/sta.log 2>&1
	@cp $(SYN_DIR)/$*/reports/asap7/$*/base/sk_sta.txt $(SYN_DIR)/$*/sta.txt

# ===========================================================================
# Macro count of the scratchpad
# ===========================================================================
YOSYS     ?= yosys
SK_MODELS := $(wildcard syn/models/*.v)

.PHONY: macros macros-dense macros-sparse

macros: macros-dense macros-sparse

macros-dense macros-sparse: macros-%:
	@mkdir -p $(SYN_DIR)
	$(YOSYS) -q -p "read_verilog -lib $(SK_MODELS); \
	  read_slang -f rtl/sk_$*.f --top sk_spad -G SPARSE=$(if $(filter sparse,$*),1,0) -D SK_ASAP7_MACROS; \
	  hierarchy -top sk_spad; flatten; tee -q -o $(SYN_DIR)/macros_$*.txt stat"
	@echo "sk_spad $*: macros" && grep "fake" $(SYN_DIR)/macros_$*.txt
