# ---------------------------------------------------------------------------
# mutants.mk : mutant runs against the committed table
# ---------------------------------------------------------------------------

BUILD        ?= build
PYTHON       ?= python3

# At most three mutants build at a time; MUTANT_UNITS picks units (comma list)
MUTANT_JOBS  ?= 3
MUTANT_UNITS ?=
MUTANT_OPT   ?= -O1

.PHONY: mutants mutants-ci mutants-check

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut --jobs $(MUTANT_JOBS) --opt=$(MUTANT_OPT) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Rows on unit testbenches and eqy proofs, which fit CI. Top-level rows need
# a testbench rebuild each and run only under mutants.
mutants-ci:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut-ci --jobs $(MUTANT_JOBS) --kinds unit,eqy

# Every row's line is still in the RTL
mutants-check:
	$(PYTHON) dv/mutants/run.py --check
