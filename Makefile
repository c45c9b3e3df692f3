# ---------------------------------------------------------------------------
# Makefile : lint, elaboration and tests of Skoll-CNN
# ---------------------------------------------------------------------------

BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
# Verilator's own make must not join a parallel make's job server, where it
# would get one job slot, so it is run without MAKEFLAGS
VERILATE   := env -u MAKEFLAGS -u MFLAGS $(VERILATOR)
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

DENSE_F    := rtl/sk_dense.f
SPARSE_F   := rtl/sk_sparse.f
RTL        := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(DENSE_F))
RTL_SPARSE := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SPARSE_F))
CHECKERS   := $(wildcard rtl/chk/*.sv)
VL_ROOT    := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

# ---------------------------------------------------------------------------
# Top-level testbench
# ---------------------------------------------------------------------------
TB_TOP     := sk_tb_top
TB_SRC     := $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/tb/sk_tb.f
TB_VPI_C   := dv/tb/sk_vpi_flip.c dv/tb/sk_vpi_ram.c
TB_C       := dv/tb/sk_regs_dpi.c $(TB_VPI_C) dv/model/sk_model.c dv/model/sk_model_dpi.c
TB_VLT     := dv/tb/sk_campaign.vlt
MODEL_C    := dv/model/sk_model.c dv/model/sk_model_dpi.c
TB_DIR     := $(BUILD)/tb_dense
TB_BIN     := $(TB_DIR)/V$(TB_TOP)
TB_SP_DIR  := $(BUILD)/tb_sparse
TB_SP_BIN  := $(TB_SP_DIR)/V$(TB_TOP)
TB_SP_VLT  := dv/tb/sk_sparse.vlt
# The top-level testbenches carry line and user coverage, so that make
# coverage reads the files of make test's own runs. COV=0 leaves it out.
COV        ?= 1
COV_FLAGS  := $(if $(filter 1,$(COV)),--coverage-line --coverage-user,)
# C++ level of the model code; the code run once at start-up (Verilator's
# slow files) is compiled without optimization. Files are compiled one by one
# and long functions are split, because GCC's time on one very long function
# grows faster than its length.
CXX_OPT    ?= -O2
VL_CXX     := --output-groups 0 --output-split-cfuncs 1000 \
              -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT) OPT_SLOW=-O0"
VL_FLAGS   := --binary --timing --assert --vpi -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
              -O2 -j $(JOBS) $(VL_CXX) -CFLAGS "-I$(CURDIR)/include -I$(CURDIR)/dv/model"
COV_DIR    := $(BUILD)/coverage

# Top-level tests: name and seed; seeds have readable names in dv/tb. The
# longest runs come first, so that the parallel runs end together.
TOP_TESTS := fault_campaign region_bounds act_refetch_deep state_flips retry_target deep_channels \
             conv1_campaign wide_random dim_limits conv1_retry regs_reset desc_errors dense_random \
             dense_target reset_mid act_fill_rate ring_wrap irq_status error_log queue_meet \
             header_sync bus_errors timeouts abort_reads edge_shapes no_hang fault_last_tile \
             ram_double_errors retry_third_failure retry_weight_dbe retry_stages retry_stream \
             detect_xform_addr detect_acc_tag detect_decoded detect_fill_overlap detect_swap_skew \
             detect_drain_addr deep_extremes thin_layers stride_limits vfill_ready_hold flip_no_hang \
             flip_completion conv1_random conv1_clean conv1_limits sparse_wfmt spad_two_dbe \
             slow_memory_deep write_owed_stall timeout_split_write timeout_lower timeout_raise

# Layer figures for information only, outside CI (make test-long)
TOP_TESTS_LONG := rate_c256 rate_c512 rate_c2048 conv1_rate

# Top-level tests of the sparse build
TOP_TESTS_SPARSE := sparse_space sparse_recovery_cost sparse_campaign state_flips sparse_conv1_limits \
                    regs_reset desc_errors sparse_wfmt sparse_random sparse_dense_equal sparse_conv1 \
                    sparse_format sparse_retry sparse_reset sparse_target sparse_head_group \
                    sparse_head_repair sparse_head_stop sparse_head_deep sparse_lane_last sparse_acc_group \
                    sparse_wrap sparse_unused_slots slow_memory_sparse write_owed_stall \
                    timeout_split_write timeout_lower timeout_raise

.PHONY: all lint elab test test-unit test-model test-top test-top-dense test-top-sparse test-long \
        coverage formal formal-extra clean

all: lint elab test

# ---------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ---------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(DENSE_F) --top-module sk_top
	$(SLANG) -f $(DENSE_F) --top sk_top -q
	$(VERILATOR) --lint-only -Wall -f $(SPARSE_F) --top-module sk_top -GSPARSE=1
	$(SLANG) -f $(SPARSE_F) --top sk_top -GSPARSE=1 -q

# ---------------------------------------------------------------------------
# Elaboration: latches, combinational loops, undriven and multiply driven nets
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
# The model tests, the unit testbenches and the top-level builds run side
# by side, so the long unit builds overlap the top-level ones
test:
	$(MAKE) -j 3 test-model test-unit test-top

test-model:
	SK_BUILD=$(CURDIR)/$(BUILD)/model $(PYTHON) -m pytest -q dv/tests

# Unit testbenches build side by side, each on two cores, because most of a
# build is one long compile of its largest file
test-unit:
	$(MAKE) -j $$(( ($(JOBS) + 1) / 2 )) -C dv/unit BUILD=$(CURDIR)/$(BUILD)/unit JOBS=2

$(TB_BIN): $(RTL) $(CHECKERS) $(TB_SRC) $(TB_C) $(TB_VLT) $(DENSE_F)
	mkdir -p $(TB_DIR)
	$(VERILATE) $(VL_FLAGS) $(COV_FLAGS) -Mdir $(TB_DIR) --top-module $(TB_TOP) -GSPARSE=0 \
	  $(TB_VLT) -f $(DENSE_F) $(CHECKERS) -f dv/tb/sk_tb.f $(TB_VPI_C) $(MODEL_C) -o V$(TB_TOP)

# The sparse testbench makes the RAM wrappers visible to VPI, where its RAM
# deposits find the sparse scratchpad's RAMs
$(TB_SP_BIN): $(RTL_SPARSE) $(CHECKERS) $(TB_SRC) $(TB_C) $(TB_VLT) $(TB_SP_VLT) $(SPARSE_F)
	mkdir -p $(TB_SP_DIR)
	$(VERILATE) $(VL_FLAGS) $(COV_FLAGS) -Mdir $(TB_SP_DIR) --top-module $(TB_TOP) -GSPARSE=1 \
	  $(TB_VLT) $(TB_SP_VLT) -f $(SPARSE_F) $(CHECKERS) -f dv/tb/sk_tb.f $(TB_VPI_C) \
	  $(MODEL_C) -o V$(TB_TOP)

# The two testbenches build side by side, each on half the cores, and then
# run side by side
test-top:
	$(MAKE) -j 2 JOBS=$$(( ($(JOBS) + 1) / 2 )) $(TB_BIN) $(TB_SP_BIN)
	$(MAKE) -j 2 JOBS=$$(( ($(JOBS) + 1) / 2 )) test-top-dense test-top-sparse

test-top-dense: $(TB_BIN)
	rm -rf $(COV_DIR)/dense
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_BIN) --log-dir $(BUILD)/logs \
	  --coverage-dir $(COV_DIR)/dense $(TOP_TESTS)

# sparse_target compares with the dense build's cycles of the same layer,
# which dense_target measures on its first seed
DENSE_FIGURE := $(BUILD)/logs_figure/dense_target.juniper.log

$(DENSE_FIGURE): $(TB_BIN)
	$(PYTHON) dv/run_tests.py --bin $(TB_BIN) --log-dir $(BUILD)/logs_figure dense_target

DENSE_CYCLES = $$(sed -n 's/^MEASURE dense_target job cycles \([0-9]*\),.*/\1/p' $(DENSE_FIGURE))

test-top-sparse: $(TB_SP_BIN) $(DENSE_FIGURE)
	rm -rf $(COV_DIR)/sparse
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_SP_BIN) --log-dir $(BUILD)/logs_sparse \
	  --coverage-dir $(COV_DIR)/sparse --plusarg DENSE_CYCLES=$(DENSE_CYCLES) $(TOP_TESTS_SPARSE)

# Information-only layer figures and the further seeds of the CI tests
test-long: $(TB_BIN) $(TB_SP_BIN) $(DENSE_FIGURE)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_BIN) --log-dir $(BUILD)/logs_long \
	  --coverage-dir $(COV_DIR)/long_dense --seeds all $(TOP_TESTS_LONG)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_BIN) --log-dir $(BUILD)/logs_long \
	  --coverage-dir $(COV_DIR)/long_dense --seeds long $(TOP_TESTS)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --bin $(TB_SP_BIN) --log-dir $(BUILD)/logs_long_sparse \
	  --coverage-dir $(COV_DIR)/long_sparse --plusarg DENSE_CYCLES=$(DENSE_CYCLES) \
	  --seeds long $(TOP_TESTS_SPARSE)

# ---------------------------------------------------------------------------
# Coverage of the CI runs of make test, per build
# ---------------------------------------------------------------------------
# Reads one coverage file per run of the two CI lists. It fails when a file
# is missing or a build is below 90% of its lines or branches. After make
# test in the same call it reads that run's files; alone it runs the
# top-level lists first.
ifneq ($(filter test,$(MAKECMDGOALS)),)
mutants-ci: | test
coverage: | test
else
coverage: test-top
endif

coverage:
	status=0; \
	$(PYTHON) dv/coverage/report.py --build dense --dir $(COV_DIR)/dense $(TOP_TESTS) || status=1; \
	$(PYTHON) dv/coverage/report.py --build sparse --dir $(COV_DIR)/sparse $(TOP_TESTS_SPARSE) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# Formal: sequencer proofs
# ---------------------------------------------------------------------------
# Each task is a separate SymbiYosys run with its own time limit in
# dv/formal/sk_seq.sby. A failed, timed-out or undecided run fails the
# target. once takes the pipeline invariants as proved, so the two run
# together. formal-extra holds the bounded runs that the pipeline proof
# covers and the stop-time and unbounded walk tasks, which are not decided.
FORMAL_TASKS       := pipeline once third reach_third walk walk_end
FORMAL_EXTRA_TASKS := order fields retry stop walk_pdr
FORMAL_JOBS        ?= 2

formal:
	$(MAKE) -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_TASKS))

formal-extra:
	$(MAKE) -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_EXTRA_TASKS))

formal-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/sk_seq_$* dv/formal/sk_seq.sby $* > $(BUILD)/formal/sk_seq_$*.log 2>&1 || \
	  { tail -n 20 $(BUILD)/formal/sk_seq_$*.log; exit 1; }
	@grep -h "DONE\|Elapsed clock" $(BUILD)/formal/sk_seq_$*.log | sed 's/^SBY *[0-9:]* //'

# ---------------------------------------------------------------------------
# Mutants (outside CI)
# ---------------------------------------------------------------------------
include dv/mutants/mutants.mk

# Synthesis and layout (outside CI)
include syn/syn.mk
include syn/pnr.mk
