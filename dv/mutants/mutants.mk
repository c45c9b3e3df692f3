# ---------------------------------------------------------------------------
# mutants.mk : mutant runs against the committed table
# ---------------------------------------------------------------------------

BUILD        ?= build
PYTHON       ?= python3

# At most three mutants build at a time; MUTANT_UNITS picks units (comma list)
MUTANT_JOBS  ?= 3
MUTANT_UNITS ?=
MUTANT_OPT   ?= -O1

# The shared top-level builds take every job, one after the other, and run
# on half of them. Unit testbenches build one per four jobs, two jobs each.
MUTANT_CI_JOBS     ?= $(if $(JOBS),$(JOBS),2)
MUTANT_SHARED_JOBS ?= $(shell echo $$(( ($(MUTANT_CI_JOBS) + 1) / 2 )))
MUTANT_UNIT_JOBS   ?= $(shell echo $$(( $(MUTANT_CI_JOBS) / 4 > 1 ? $(MUTANT_CI_JOBS) / 4 : 1 )))
MUTANT_UNIT_BUILD  ?= $(shell echo $$(( $(MUTANT_CI_JOBS) < 2 ? 1 : 2 )))
MUTANT_SHARED_OPT  ?= -O1

.PHONY: mutants mutants-ci mutants-check

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut --jobs $(MUTANT_JOBS) --opt=$(MUTANT_OPT) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Every row. The rows of each testbench share one build and pick their
# mutant at run time; a row that cannot share it gets a build of its own.
mutants-ci:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mut-ci --jobs $(MUTANT_JOBS) --shared \
	  --build-jobs $(MUTANT_CI_JOBS) --run-jobs $(MUTANT_SHARED_JOBS) \
	  --unit-jobs $(MUTANT_UNIT_JOBS) --unit-build-jobs $(MUTANT_UNIT_BUILD) \
	  --opt=$(MUTANT_SHARED_OPT)

# Every row's line is still in the RTL
mutants-check:
	$(PYTHON) dv/mutants/run.py --check
