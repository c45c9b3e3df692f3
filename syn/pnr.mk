# ---------------------------------------------------------------------------
# pnr.mk : ASAP7 layout of the units and its sign-off check
# ---------------------------------------------------------------------------

PNR_DIR   := $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             NUM_CORES=$(PNR_CORES)

# Units laid out whole, one at a time
PNR_UNITS        ?= sk_regs sk_seq
PNR_SPARSE_UNITS ?= sk_sparse_dec

.PHONY: pnr pnr-run

pnr: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-sparse-,$(PNR_SPARSE_UNITS))

# A unit fails on a flow error or on any figure that pnr_check.py rejects.
# The flow's run target does not pass on a script error, so the old summary
# is removed first.
pnr-sparse-%:
	@$(MAKE) --no-print-directory pnr-run PNR_UNIT=$* PNR_WORK=$(PNR_DIR)/sparse_$* PNR_BUILD=1

pnr-%:
	@$(MAKE) --no-print-directory pnr-run PNR_UNIT=$* PNR_WORK=$(PNR_DIR)/$* PNR_BUILD=0

pnr-run:
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) SK_SPARSE=$(PNR_BUILD) DESIGN_NAME=$(PNR_UNIT) WORK_HOME=$(PNR_WORK) finish \
	  > $(PNR_WORK)/flow.log 2>&1
	@rm -f $(PNR_WORK)/reports/asap7/$(PNR_UNIT)/base/sk_signoff.txt
	$(PNR_FLOW) SK_SPARSE=$(PNR_BUILD) DESIGN_NAME=$(PNR_UNIT) WORK_HOME=$(PNR_WORK) run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl > $(PNR_WORK)/signoff.log 2>&1
	$(PYTHON) syn/pnr_check.py $(PNR_WORK) $(PNR_UNIT) > $(PNR_WORK)/check.txt; status=$$?; \
	  cat $(PNR_WORK)/check.txt; exit $$status

# ===========================================================================
# Netlist checks
# ===========================================================================
IVERILOG   ?= iverilog
VVP        ?= vvp
XPROP_DIR  := $(abspath $(BUILD))/xprop
STDCELL_V   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
REGS_NETLIST = $(PNR_DIR)/sk_regs/results/asap7/sk_regs/base/6_final.v

.PHONY: xprop xprop-top-dense xprop-top-sparse xprop-regs

xprop: xprop-top-dense xprop-top-sparse xprop-regs

# The top is simulated as RTL, because its netlist is too large for Icarus
xprop-top-dense xprop-top-sparse: xprop-top-%:
	@mkdir -p $(XPROP_DIR)
	$(IVERILOG) -g2005 -s tb_xprop_top -P tb_xprop_top.SPARSE=$(if $(filter sparse,$*),1,0) \
	  -o $(XPROP_DIR)/top_$*.vvp -c rtl/sk_$*.f dv/xprop/tb_xprop_top.v
	$(VVP) -n $(XPROP_DIR)/top_$*.vvp

# The routed sk_regs netlist comes from make pnr-sk_regs
xprop-regs:
	@mkdir -p $(XPROP_DIR)
	@test -f $(REGS_NETLIST) || { echo "FAIL no routed netlist $(REGS_NETLIST)"; exit 1; }
	$(IVERILOG) -g2005 -s tb_xprop_regs -I rtl -o $(XPROP_DIR)/regs.vvp \
	  $(STDCELL_V) $(REGS_NETLIST) dv/xprop/tb_xprop_regs.v 2> $(XPROP_DIR)/regs.build.log
	$(VVP) -n $(XPROP_DIR)/regs.vvp

# The top-level test runs on a Yosys netlist of the dense top in word-level
# cells, because the ASAP7 netlist of the top is too large to simulate here.
# The bound checkers of rtl/chk look inside the units and are left out.
NETLIST_DIR  := $(abspath $(BUILD))/netlist
NETLIST_TEST ?= dense_random

.PHONY: netlist-sim

netlist-sim:
	@mkdir -p $(NETLIST_DIR)
	$(YOSYS) -q -l $(NETLIST_DIR)/yosys.log -p "script syn/netlist.ys; write_verilog -noattr $(NETLIST_DIR)/sk_top.v"
	$(VERILATE) $(VL_FLAGS) -Mdir $(NETLIST_DIR)/tb --top-module $(TB_TOP) -GSPARSE=0 +incdir+rtl \
	  $(NETLIST_DIR)/sk_top.v $(SK_MODELS) -f dv/tb/sk_tb.f $(TB_VPI_C) $(MODEL_C) -o V$(TB_TOP) \
	  > $(NETLIST_DIR)/build.log 2>&1
	$(PYTHON) dv/run_tests.py --bin $(NETLIST_DIR)/tb/V$(TB_TOP) --log-dir $(NETLIST_DIR)/logs $(NETLIST_TEST)
