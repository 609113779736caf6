SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules

BUILD := build
JOBS ?= $(shell nproc)
# make ci builds the Verilator run of make test with coverage, so make coverage needs no test pass of its own
COVERAGE ?= 0

TOP := kntb_top
TOP_LIST := rtl/kntb_top.f
MACRO_LIST := rtl/kntb_macros_sim.f
TB_LIST := dv/kntb_tb.f
TESTLIST := dv/tests/testlist.txt
KNOWN_FAILURES := dv/tests/known_failures.txt
KNOWN_MISSES := dv/coverage/known_misses.txt
WAIVERS := rtl/lint/verilator.vlt
MACRO_MODELS := $(shell cat $(MACRO_LIST))
MUTANTS_SCRIPT := tools/run_mutants
COVERAGE_GOAL := 90

# RAM wrapper configurations checked on their own (module-DEPTH-WIDTH)
RAM_CONFIGS := kntb_ram_sp-128-576 kntb_ram_sp-384-100 kntb_ram_sp-48-72 \
	kntb_ram_1r1w-256-256 kntb_ram_1r1w-256-64 kntb_ram_1r1w-96-46 kntb_ram_1r1w-64-40

VERILATOR_LINT := verilator --lint-only --quiet -Wall $(WAIVERS)
# a width cast that some parameter values need is a no-op for others
SLANG := slang -q -Wextra -Wno-useless-cast -Werror

ram_module = $(word 1,$(subst -, ,$(1)))
ram_depth = $(word 2,$(subst -, ,$(1)))
ram_width = $(word 3,$(subst -, ,$(1)))

# fail with one line when an input is missing
require = test -e $(1) || { echo "$@: $(1) does not exist yet, $(2)"; exit 1; }

.PHONY: ci lint lint-units lint-top test elab elab-units elab-top model coverage formal \
	mutants synth pnr clean

ci: lint test elab coverage formal mutants
ci: COVERAGE := 1

lint: lint-units lint-top

define RAM_LINT
lint-units: lint-$(1)
.PHONY: lint-$(1)
lint-$(1):
	$(VERILATOR_LINT) -f $(MACRO_LIST) rtl/kntb_ram_macro_pkg.sv rtl/$(call ram_module,$(1)).sv \
		--top-module $(call ram_module,$(1)) -GDEPTH=$(call ram_depth,$(1)) -GWIDTH=$(call ram_width,$(1))
	$(SLANG) -f $(MACRO_LIST) rtl/kntb_ram_macro_pkg.sv rtl/$(call ram_module,$(1)).sv \
		--top $(call ram_module,$(1)) -GDEPTH=$(call ram_depth,$(1)) -GWIDTH=$(call ram_width,$(1))
endef
$(foreach config,$(RAM_CONFIGS),$(eval $(call RAM_LINT,$(config))))

lint-units: lint-kntb_reset_sync
.PHONY: lint-kntb_reset_sync
lint-kntb_reset_sync:
	$(VERILATOR_LINT) rtl/kntb_reset_sync.sv --top-module kntb_reset_sync
	$(SLANG) rtl/kntb_reset_sync.sv --top kntb_reset_sync

# the package holds the constants of every unit, and this unit uses few of them
lint-units: lint-kntb_stats
.PHONY: lint-kntb_stats
lint-kntb_stats:
	$(VERILATOR_LINT) -Wno-UNUSEDPARAM rtl/kntb_pkg.sv rtl/kntb_stats.sv --top-module kntb_stats
	$(SLANG) rtl/kntb_pkg.sv rtl/kntb_stats.sv --top kntb_stats

lint-top:
	@$(call require,$(TOP_LIST),so the shipped build cannot be linted)
	$(VERILATOR_LINT) -f $(MACRO_LIST) -f $(TOP_LIST) --top-module $(TOP)
	$(SLANG) -f $(MACRO_LIST) -f $(TOP_LIST) --top $(TOP)

# test, elab, synth and pnr are in the tool include
include tools/flow.mk

# judges the data that make test COVERAGE=1 wrote, one file per test, and runs no test itself
coverage:
	@$(call require,$(TB_LIST),so there is no top-level testbench to measure)
	python3 dv/coverage/check_coverage.py --data $(BUILD)/tests/coverage --testlist $(TESTLIST) \
		--known-failures $(KNOWN_FAILURES) --known-misses $(KNOWN_MISSES) --out $(BUILD)/coverage \
		--goal $(COVERAGE_GOAL)

# every task of every proof file runs as its own job, the longest first, and a proof without a PASS
# in its own log when the wall budget ends fails
FORMAL_WALL_SECONDS := 900

formal:
	python3 formal/run_proofs.py --folder formal --build $(BUILD)/formal --jobs $(JOBS) \
		--wall-seconds $(FORMAL_WALL_SECONDS)

model:
	@ls model/*.m >/dev/null 2>&1 || { echo "$@: no model/*.m yet"; exit 1; }
	MODEL_BUILD=$(CURDIR)/$(BUILD)/model bash model/check.sh all

mutants:
	@test -x $(MUTANTS_SCRIPT) || { echo "$@: $(MUTANTS_SCRIPT) does not exist yet"; exit 1; }
	$(MUTANTS_SCRIPT) --table dv/mutants/table.rst --testlist $(TESTLIST) --build $(BUILD)/mutants \
		--jobs $(JOBS)

clean:
	rm -rf $(addprefix $(BUILD)/,tests elab coverage formal model synth pnr mutants)
