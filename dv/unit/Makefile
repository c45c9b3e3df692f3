# ---------------------------------------------------------------------------
# Makefile : unit testbenches (SECDED, RAM bank, transform, cluster, output, sequencer)
# ---------------------------------------------------------------------------

ROOT      := $(abspath ../..)
BUILD     ?= $(ROOT)/build/unit
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
VL_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wwarn-PINMISSING \
             --x-assign unique --x-initial unique -j $(JOBS) +incdir+$(ROOT)/rtl

# A testbench instance that leaves a port out fails the build. tb_seq still
# leaves five weight fill outputs out and only warns (known issue
# tb_seq_pins).
PIN_CHECK := -Werror-PINMISSING

# Seeds, by readable name
SEED_OAK    := 1
SEED_PINE   := 3
SEED_ROWAN  := 7

.PHONY: all secded spad_bank xform cluster cluster_sparse out seq

all: secded spad_bank xform cluster cluster_sparse out seq

# Each run must exit 0 and print its tally with no failure
define run_unit
	cd $(ROOT) && $(1) > $(2).log 2>&1; status=$$?; tail -n 3 $(2).log; \
	  grep -q "^[0-9]* passed, 0 failed" $(2).log && [ $$status -eq 0 ]
endef

secded:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_secded -Mdir $(BUILD)/secded \
	  -f dv/unit/secded/tb_secded.f
	$(call run_unit,$(BUILD)/secded/Vtb_secded +verilator+seed+$(SEED_OAK),$(BUILD)/secded/oak)

spad_bank:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_spad_bank -Mdir $(BUILD)/spad_bank \
	  rtl/sk_secded_enc.v rtl/sk_ram_1rw.v rtl/sk_ram_1r1w.v rtl/sk_spad_bank.v \
	  dv/unit/spad_bank/tb_spad_bank_case.sv dv/unit/spad_bank/tb_spad_bank.sv
	$(call run_unit,$(BUILD)/spad_bank/Vtb_spad_bank +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/spad_bank/oak)
	$(call run_unit,$(BUILD)/spad_bank/Vtb_spad_bank +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE),$(BUILD)/spad_bank/pine)

xform:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_xform -Mdir $(BUILD)/xform \
	  -f dv/unit/xform/tb_xform.f
	$(call run_unit,$(BUILD)/xform/Vtb_xform +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/xform/oak)
	$(call run_unit,$(BUILD)/xform/Vtb_xform +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/xform/pine)

cluster:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_cluster -Mdir $(BUILD)/cluster \
	  rtl/sk_pe.v rtl/sk_array.v rtl/sk_acc_stage.v rtl/sk_secded_dec.v rtl/sk_secded_word.v rtl/sk_sparse_walk.v rtl/sk_cluster.v \
	  rtl/chk/sk_cluster_chk.sv rtl/chk/sk_array_chk.sv dv/unit/cluster/tb_cluster.sv
	$(call run_unit,$(BUILD)/cluster/Vtb_cluster +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/cluster/oak)
	$(call run_unit,$(BUILD)/cluster/Vtb_cluster +verilator+rand+reset+2 +seed=$(SEED_ROWAN),$(BUILD)/cluster/rowan)

# The sparse cluster's model is about 55 MB of C++, which takes over 20
# minutes at the default -Os, so it is compiled at -O0.
cluster_sparse:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_cluster_sparse \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(BUILD)/cluster_sparse rtl/sk_pe.v rtl/sk_array.v rtl/sk_acc_stage.v rtl/sk_secded_enc.v \
	  rtl/sk_secded_dec.v rtl/sk_secded_word.v rtl/sk_sparse_walk.v rtl/sk_cluster.v \
	  rtl/chk/sk_cluster_chk.sv rtl/chk/sk_array_chk.sv dv/unit/cluster_sparse/tb_cluster_sparse.sv
	$(call run_unit,$(BUILD)/cluster_sparse/Vtb_cluster_sparse +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/cluster_sparse/oak)
	$(call run_unit,$(BUILD)/cluster_sparse/Vtb_cluster_sparse +verilator+rand+reset+2 +seed=$(SEED_ROWAN),$(BUILD)/cluster_sparse/rowan)

out:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_out -Mdir $(BUILD)/out \
	  -f dv/unit/out/tb_out.f
	$(call run_unit,$(BUILD)/out/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/out/oak)
	$(call run_unit,$(BUILD)/out/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/out/pine)
	cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_dma_wr -Mdir $(BUILD)/dma_wr -f dv/unit/out/tb_dma_wr.f
	$(call run_unit,$(BUILD)/dma_wr/Vtb_dma_wr +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/dma_wr/oak)

seq:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) --top-module tb_seq -Mdir $(BUILD)/seq \
	  rtl/sk_seq_cfg.v rtl/sk_seq_zwalk.v rtl/sk_seq_walk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v \
	  rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq.v rtl/chk/sk_seq_chk.sv rtl/chk/sk_seq_order_chk.sv \
	  dv/unit/seq/tb_seq.sv
	$(call run_unit,$(BUILD)/seq/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/seq/oak)
	$(call run_unit,$(BUILD)/seq/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/seq/pine)
