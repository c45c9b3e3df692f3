# ---------------------------------------------------------------------------
# Makefile : unit testbenches
# ---------------------------------------------------------------------------

ROOT      := $(abspath ../..)
BUILD     ?= $(ROOT)/build/unit
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON    ?= python3
# Verilator's own make must not join a parallel make's job server, where it
# would get one job slot, so it is run without MAKEFLAGS
VERILATE  := env -u MAKEFLAGS -u MFLAGS $(VERILATOR)
VL_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wwarn-PINMISSING \
             --x-assign unique --x-initial unique -j $(JOBS) +incdir+$(ROOT)/rtl \
             --output-groups 0 --output-split-cfuncs 1000 -MAKEFLAGS "OPT_SLOW=-O0"

# A testbench instance that leaves a port out fails the build.
PIN_CHECK := -Werror-PINMISSING

# Mutant runs only: sources read ahead of each testbench's own, and
# arguments added to every run
MUTANT_FILES ?=
MUTANT_ARGS  ?=
VL_FLAGS     += $(MUTANT_FILES)

# Testbenches whose checking loops Verilator would otherwise unroll into
# some hundred megabytes of C++
TB_UNROLL := --unroll-count 4

# Seeds, by readable name
SEED_OAK    := 1
SEED_PINE   := 3
SEED_ROWAN  := 7

.PHONY: all secded ram spad_bank spad_sparse xform cluster out seq sparse_dec seq_sparse cluster_sparse

# Longest builds first. Started last, the sparse cluster's compile, the
# longest of all, ran on its own after the others had finished.
all: cluster_sparse cluster out sparse_dec xform seq seq_sparse spad_sparse spad_bank secded ram

SEQ_FILES := rtl/sk_seq_cfg.v rtl/sk_seq_zwalk.v rtl/sk_seq_walk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v \
             rtl/sk_seq_chunk.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq.v \
             rtl/chk/sk_seq_chk.sv rtl/chk/sk_seq_order_chk.sv +incdir+dv/unit/seq dv/unit/seq/tb_seq.sv


# Each run must exit 0 and print its tally with no failure. A failing run
# passes only where dv/known_issues.txt lists unit_<testbench>.<seed> with a
# case and every failure of the run is of that case (dv/run_tests.py --unit).
define run_unit
	cd $(ROOT) && $(1) $(MUTANT_ARGS) > $(2).log 2>&1; status=$$?; tail -n 3 $(2).log; \
	  if grep -q "^[0-9]* passed, 0 failed" $(2).log && [ $$status -eq 0 ]; then exit 0; fi; \
	  $(PYTHON) dv/run_tests.py --unit unit_$$(basename $$(dirname $(2))).$$(basename $(2)) $$status $(2).log
endef

secded:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_secded -Mdir $(BUILD)/secded \
	  -f dv/unit/secded/tb_secded.f
	$(call run_unit,$(BUILD)/secded/Vtb_secded +verilator+seed+$(SEED_OAK),$(BUILD)/secded/oak)

# The wrappers are built with their ASAP7 macro tiling and the macro models
ram:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) +define+SK_ASAP7_MACROS --top-module tb_ram \
	  -Mdir $(BUILD)/ram rtl/sk_ram_1rw.v rtl/sk_ram_1r1w.v syn/models/*.v dv/unit/ram/tb_ram_case.sv dv/unit/ram/tb_ram.sv
	$(call run_unit,$(BUILD)/ram/Vtb_ram +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/ram/oak)

spad_bank:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_spad_bank -Mdir $(BUILD)/spad_bank \
	  rtl/sk_secded_enc.v rtl/sk_ram_1rw.v rtl/sk_ram_1r1w.v rtl/sk_spad_bank.v \
	  dv/unit/spad_bank/tb_spad_bank_case.sv dv/unit/spad_bank/tb_spad_bank.sv
	$(call run_unit,$(BUILD)/spad_bank/Vtb_spad_bank +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/spad_bank/oak)
	$(call run_unit,$(BUILD)/spad_bank/Vtb_spad_bank +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE),$(BUILD)/spad_bank/pine)

spad_sparse:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_spad_sparse -Mdir $(BUILD)/spad_sparse \
	  -f dv/unit/spad_sparse/tb_spad_sparse.f
	$(call run_unit,$(BUILD)/spad_sparse/Vtb_spad_sparse +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/spad_sparse/oak)
	$(call run_unit,$(BUILD)/spad_sparse/Vtb_spad_sparse +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE),$(BUILD)/spad_sparse/pine)

xform:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_xform -Mdir $(BUILD)/xform \
	  -f dv/unit/xform/tb_xform.f
	$(call run_unit,$(BUILD)/xform/Vtb_xform +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/xform/oak)
	$(call run_unit,$(BUILD)/xform/Vtb_xform +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/xform/pine)

cluster:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_cluster -Mdir $(BUILD)/cluster \
	  rtl/sk_pe.v rtl/sk_array.v rtl/sk_acc_stage.v rtl/sk_secded_dec.v rtl/sk_secded_word.v rtl/sk_sparse_walk.v rtl/sk_cluster.v \
	  rtl/chk/sk_cluster_chk.sv rtl/chk/sk_array_chk.sv dv/unit/cluster/tb_cluster.sv
	$(call run_unit,$(BUILD)/cluster/Vtb_cluster +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/cluster/oak)
	$(call run_unit,$(BUILD)/cluster/Vtb_cluster +verilator+rand+reset+2 +seed=$(SEED_ROWAN),$(BUILD)/cluster/rowan)

# The sparse cluster's model is about 55 MB of C++, which takes over 20
# minutes at the default -Os, so it is compiled at -O0.
cluster_sparse:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) $(TB_UNROLL) --top-module tb_cluster_sparse \
	  -Mdir $(BUILD)/cluster_sparse rtl/sk_pe.v rtl/sk_array.v rtl/sk_acc_stage.v rtl/sk_secded_enc.v \
	  rtl/sk_secded_dec.v rtl/sk_secded_word.v rtl/sk_sparse_walk.v rtl/sk_cluster.v \
	  rtl/chk/sk_cluster_chk.sv rtl/chk/sk_array_chk.sv dv/unit/cluster_sparse/tb_cluster_sparse.sv
	$(call run_unit,$(BUILD)/cluster_sparse/Vtb_cluster_sparse +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/cluster_sparse/oak)
	$(call run_unit,$(BUILD)/cluster_sparse/Vtb_cluster_sparse +verilator+rand+reset+2 +seed=$(SEED_ROWAN),$(BUILD)/cluster_sparse/rowan)

out:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) $(TB_UNROLL) --top-module tb_out -Mdir $(BUILD)/out \
	  -f dv/unit/out/tb_out.f
	$(call run_unit,$(BUILD)/out/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/out/oak)
	$(call run_unit,$(BUILD)/out/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/out/pine)
	cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) $(TB_UNROLL) --top-module tb_out -GSPARSE=1 -Mdir $(BUILD)/out_sparse \
	  -f dv/unit/out/tb_out.f
	$(call run_unit,$(BUILD)/out_sparse/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/out_sparse/oak)
	$(call run_unit,$(BUILD)/out_sparse/Vtb_out +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/out_sparse/pine)
	cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_dma_wr -Mdir $(BUILD)/dma_wr -f dv/unit/out/tb_dma_wr.f
	$(call run_unit,$(BUILD)/dma_wr/Vtb_dma_wr +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/dma_wr/oak)
	cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_dma_bus -Mdir $(BUILD)/dma_bus -f dv/unit/out/tb_dma_bus.f
	$(call run_unit,$(BUILD)/dma_bus/Vtb_dma_bus +verilator+rand+reset+2 +seed=$(SEED_OAK),$(BUILD)/dma_bus/oak)
	$(call run_unit,$(BUILD)/dma_bus/Vtb_dma_bus +verilator+rand+reset+2 +seed=$(SEED_PINE),$(BUILD)/dma_bus/pine)

seq:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --top-module tb_seq -Mdir $(BUILD)/seq \
	  $(SEQ_FILES)
	$(call run_unit,$(BUILD)/seq/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/seq/oak)
	$(call run_unit,$(BUILD)/seq/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/seq/pine)

sparse_dec:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --unroll-count 4 --top-module tb_sparse_dec -Mdir $(BUILD)/sparse_dec \
	  -CFLAGS "-O2 -I$(ROOT)/dv/model" -f dv/unit/sparse_dec/tb_sparse_dec.f dv/model/sk_model.c dv/model/sk_model_dpi.c
	$(call run_unit,$(BUILD)/sparse_dec/Vtb_sparse_dec +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/sparse_dec/oak)
	$(call run_unit,$(BUILD)/sparse_dec/Vtb_sparse_dec +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE),$(BUILD)/sparse_dec/pine)
	cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) --unroll-count 4 --top-module tb_sparse_dec -GVIA_DMA=1 \
	  -Mdir $(BUILD)/sparse_dec_dma -CFLAGS "-O2 -I$(ROOT)/dv/model" -f dv/unit/sparse_dec/tb_sparse_dec_dma.f \
	  dv/model/sk_model.c dv/model/sk_model_dpi.c
	$(call run_unit,$(BUILD)/sparse_dec_dma/Vtb_sparse_dec +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK),$(BUILD)/sparse_dec_dma/oak)

seq_sparse:
	mkdir -p $(BUILD) && cd $(ROOT) && $(VERILATE) $(VL_FLAGS) $(PIN_CHECK) -GSPARSE=1 --top-module tb_seq \
	  -Mdir $(BUILD)/seq_sparse $(SEQ_FILES)
	$(call run_unit,$(BUILD)/seq_sparse/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_OAK) +seed=$(SEED_OAK),$(BUILD)/seq_sparse/oak)
	$(call run_unit,$(BUILD)/seq_sparse/Vtb_seq +verilator+rand+reset+2 +verilator+seed+$(SEED_PINE) +seed=$(SEED_PINE),$(BUILD)/seq_sparse/pine)
