# ---------------------------------------------------------------------------
# Makefile : lint, elaboration and tests of Skoll-CNN
# ---------------------------------------------------------------------------

BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

DENSE_F    := rtl/sk_dense.f
RTL        := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(DENSE_F))
CHECKERS   := $(wildcard rtl/chk/*.sv)
VL_ROOT    := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

# ---------------------------------------------------------------------------
# Top-level testbench
# ---------------------------------------------------------------------------
TB_TOP     := sk_tb_top
TB_SRC     := $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/tb/sk_tb.f
TB_C       := dv/tb/sk_regs_dpi.c dv/tb/sk_vpi_flip.c dv/model/sk_model.c dv/model/sk_model_dpi.c
TB_VLT     := dv/tb/sk_campaign.vlt
MODEL_C    := dv/model/sk_model.c dv/model/sk_model_dpi.c
TB_DIR     := $(BUILD)/tb_dense
TB_BIN     := $(TB_DIR)/V$(TB_TOP)
VL_FLAGS   := --binary --timing --assert --vpi -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
              -O2 -j $(JOBS) -CFLAGS "-O2 -I$(CURDIR)/include -I$(CURDIR)/dv/model"

# Top-level tests: name and seed; seeds have readable names in dv/tb
TOP_TESTS  := regs_reset desc_errors dense_random dense_target reset_mid act_fill_rate \
              ring_wrap irq_status error_log queue_meet header_sync \
              bus_errors timeouts abort_reads edge_shapes no_hang fault_last_tile ram_double_errors \
              retry_third_failure retry_weight_dbe retry_stages retry_target retry_stream \
              detect_xform_addr detect_acc_tag detect_decoded detect_fill_overlap detect_swap_skew detect_drain_addr \
              deep_channels region_bounds deep_extremes dim_limits thin_layers wide_random \
              rate_c256 rate_c512 rate_c2048 \
              stride_limits vfill_ready_hold flip_no_hang flip_completion \
              conv1_random conv1_clean conv1_limits conv1_retry conv1_rate \
              fault_campaign conv1_campaign

.PHONY: all lint elab test test-unit test-model test-top formal clean

all: lint elab test

# ---------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the dense build
# ---------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(DENSE_F) --top-module sk_top
	$(SLANG) -f $(DENSE_F) --top sk_top -q

# ---------------------------------------------------------------------------
# Elaboration: latches, combinational loops, undriven and multiply driven nets
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
test: test-model test-unit test-top

test-model:
	SK_BUILD=$(CURDIR)/$(BUILD)/model $(PYTHON) -m pytest -q dv/tests

test-unit:
	$(MAKE) -C dv/unit BUILD=$(CURDIR)/$(BUILD)/unit JOBS=$(JOBS)

$(TB_BIN): $(RTL) $(CHECKERS) $(TB_SRC) $(TB_C) $(TB_VLT) $(DENSE_F)
	mkdir -p $(TB_DIR)
	$(VERILATOR) $(VL_FLAGS) -Mdir $(TB_DIR) --top-module $(TB_TOP) -GSPARSE=0 \
	  $(TB_VLT) -f $(DENSE_F) $(CHECKERS) -f dv/tb/sk_tb.f dv/tb/sk_vpi_flip.c $(MODEL_C) -o V$(TB_TOP)

test-top: $(TB_BIN)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_BIN) --log-dir $(BUILD)/logs $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# Formal: sequencer proofs (outside CI)
# ---------------------------------------------------------------------------
# Each task is a separate SymbiYosys run; a failed, timed-out or undecided
# proof fails the target.
FORMAL_TASKS := order fields retry third rerun once stop

formal: $(addprefix formal-,$(FORMAL_TASKS))

formal-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/sk_seq_$* dv/formal/sk_seq.sby $*

# ---------------------------------------------------------------------------
# Mutants (outside CI)
# ---------------------------------------------------------------------------
include dv/mutants/mutants.mk

# Synthesis (outside CI)
include syn/syn.mk
