# ---------------------------------------------------------------------------
# mutants.mk : mutant runs against the committed table
# ---------------------------------------------------------------------------

BUILD        ?= build
PYTHON       ?= python3

# At most three mutants build at a time; MUTANT_UNITS picks units (comma list)
MUTANT_JOBS  ?= 3
MUTANT_UNITS ?=
MUTANT_OPT   ?= -O1

# Compile jobs of each of the two shared top-level builds, and parallel runs
MUTANT_SHARED_JOBS ?= $(if $(JOBS),$(shell echo $$(( ($(JOBS) + 1) / 2 ))),2)
MUTANT_SHARED_OPT  ?= -O1

.PHONY: mutants mutants-ci mutants-check

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut --jobs $(MUTANT_JOBS) --opt=$(MUTANT_OPT) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Every row. The top-level rows share one testbench build and pick their
# mutant at run time; a row that cannot share it gets a build of its own.
mutants-ci:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut-ci --jobs $(MUTANT_JOBS) --shared \
	  --build-jobs $(MUTANT_SHARED_JOBS) --run-jobs $(MUTANT_SHARED_JOBS) --opt=$(MUTANT_SHARED_OPT)

# Every row's line is still in the RTL
mutants-check:
	$(PYTHON) dv/mutants/run.py --check
