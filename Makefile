# =============================================================================
# Makefile : lint, simulation, synthesis, layout and sign-off checks
# =============================================================================

SHELL          := bash
.SHELLFLAGS    := -eu -o pipefail -c
.DEFAULT_GOAL  := test

include tools/tools.mk

RTL_LIST       ?= rtl/ick_tm.f
LAYOUT_PARAMS  := -GNUM_CELLS=4096 -GDESC_PER_POOL=2048
FAB_LAYOUT_PARAMS := -GNUM_NODES=8 -GWINDOW=128
MACRO_MODEL    := syn/models/fakeregfile_64x64.v
CHECKERS       := $(sort $(wildcard dv/checkers/*.sv))
TESTS          ?=
UNIT           ?=

export TMPDIR  := /tmp

.PHONY: check-tools lint lint-verilator lint-slang lint-checkers test elab synth synth-unit pnr \
        coverage formal formal-long model mutants clean

# Runs both commands given, then fails if either failed, so that one block's
# failure never hides the other block's results.
run_both = status=0; $(1) || status=1; $(2) || status=1; exit $$status

# -----------------------------------------------------------------------------
# Tools on PATH
# -----------------------------------------------------------------------------
check-tools:
	@missing=0; \
	for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool is not on PATH"; missing=1; }; \
	done; \
	test $$missing -eq 0

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Each shipped build is linted: the traffic manager at product and layout
# sizes and the fabric interface at product and layout sizes, each with and
# without the register-file macros. A build is <block>-<variant>.
FAB_LIST       := rtl/fab/ick_fab.f
LINT_BUILDS    := tm-product tm-layout tm-product-macros tm-layout-macros \
                  fab-product fab-layout fab-product-macros fab-layout-macros
LINT_TOP_tm    := ick_tm
LINT_TOP_fab   := ick_fab
LINT_LIST_tm   := $(RTL_LIST)
LINT_LIST_fab  := $(FAB_LIST)
LINT_ARGS_tm-product        :=
LINT_ARGS_tm-layout         := $(LAYOUT_PARAMS)
LINT_ARGS_tm-product-macros := +define+ICK_USE_MACROS $(MACRO_MODEL)
LINT_ARGS_tm-layout-macros  := +define+ICK_USE_MACROS $(MACRO_MODEL) $(LAYOUT_PARAMS)
LINT_ARGS_fab-product        :=
LINT_ARGS_fab-layout         := $(FAB_LAYOUT_PARAMS)
LINT_ARGS_fab-product-macros := +define+ICK_USE_MACROS $(MACRO_MODEL)
LINT_ARGS_fab-layout-macros  := +define+ICK_USE_MACROS $(MACRO_MODEL) $(FAB_LAYOUT_PARAMS)

lint_block = $(word 1,$(subst -, ,$(1)))

# A failed build leaves its name as the last line of its log.
lint_report = failed=""; \
	for build in $(LINT_BUILDS); do \
	  log=build/lint/$(1)-$$build.log; \
	  echo "$(1) lint: $$build"; \
	  if [[ $$(tail -n 1 $$log) == $$build ]]; then \
	    sed '$$d' $$log; failed="$$failed $$build"; \
	  fi; \
	done; \
	test -z "$$failed" || { echo "$(1) lint failed:$$failed"; exit 1; }

lint: lint-verilator lint-slang

# The builds are linted side by side, each into its own log.
lint-verilator:
	@mkdir -p build/lint
	@$(foreach build,$(LINT_BUILDS), \
	  verilator --lint-only --quiet -Wall --top-module $(LINT_TOP_$(call lint_block,$(build))) \
	    syn/lint_waivers.vlt -f $(LINT_LIST_$(call lint_block,$(build))) $(LINT_ARGS_$(build)) \
	    >build/lint/verilator-$(build).log 2>&1 \
	    || echo "$(build)" >>build/lint/verilator-$(build).log & ) wait
	@$(call lint_report,verilator)

lint-slang:
	@mkdir -p build/lint
	@$(foreach build,$(LINT_BUILDS), \
	  slang --quiet --top $(LINT_TOP_$(call lint_block,$(build))) -Wextra -Werror \
	    -f syn/slang_waivers.f -f $(LINT_LIST_$(call lint_block,$(build))) $(LINT_ARGS_$(build)) \
	    >build/lint/slang-$(build).log 2>&1 \
	    || echo "$(build)" >>build/lint/slang-$(build).log & ) wait
	@$(call lint_report,slang)

# The bound checkers join lint once they are free of warnings.
lint-checkers:
	@echo "verilator lint: product with checkers"
	@verilator --lint-only --quiet -Wall --top-module ick_tm syn/lint_waivers.vlt \
	  -f $(RTL_LIST) $(CHECKERS)
	@echo "slang lint: product with checkers"
	@slang --quiet --top ick_tm -Wextra -Werror -f syn/slang_waivers.f -f $(RTL_LIST) $(CHECKERS)

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test:
	@$(TEST_RUN) $(TESTS)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@echo "elaboration: traffic manager, product"
	@$(ELAB_RUN) --top ick_tm -f $(RTL_LIST)
	@echo "elaboration: traffic manager, product with macros"
	@$(ELAB_RUN) --top ick_tm -D ICK_USE_MACROS $(ELAB_MACROS) -f $(RTL_LIST)
	@echo "elaboration: fabric interface, product"
	@$(ELAB_RUN) --top ick_fab -f $(FAB_LIST)
	@echo "elaboration: fabric interface, product with macros"
	@$(ELAB_RUN) --top ick_fab -D ICK_USE_MACROS $(ELAB_MACROS) -f $(FAB_LIST)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth:
	@$(SYNTH_RUN) product
	@$(SYNTH_RUN) layout
	@$(SYNTH_RUN) fab
	@$(SYNTH_RUN) fab-layout

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 2; }
	@$(SYNTH_RUN) unit $(UNIT)

# -----------------------------------------------------------------------------
# Layout, equivalence and gate-level test (not in CI)
# -----------------------------------------------------------------------------
# Lays out both blocks, and fails when a layout figure of either misses its
# target or cannot be read. BLOCK picks one block (tm or fab), and STEPS some
# of synth, layout, report, equivalence and gates.
BLOCK          ?=

pnr:
ifeq ($(BLOCK),)
	@$(call run_both,$(PNR_RUN) tm,$(PNR_RUN) fab)
else
	@$(PNR_RUN) $(BLOCK)
endif

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Each block is measured on its own rtl/ files. The fabric interface is
# measured over its top-level tests, which reach every unit. With TESTS set, a
# block whose folders hold none of the named tests is not measured, and the
# target fails when neither block holds one.
TM_DV_DIRS  = dv/tb dv/unit
FAB_DV_DIRS = dv/fab/tb

# $(1) block, $(2) output folder, $(3) test folders
define coverage_block
selected=all; \
  if [ -n "$(TESTS)" ]; then \
    list=$$(DV_DIRS="$(3)" tools/run_tests --list $(TESTS)) || exit 1; \
    selected=$$(echo "$$list" | grep -v '^xfail '); \
  fi; \
  if [ -z "$$selected" ]; then \
    echo "coverage: $(1): no test selected, not measured"; \
  else \
    echo "coverage: $(1)"; \
    COVERAGE_OUT=build/coverage/$(2) DV_DIRS="$(3)" tools/coverage $(TESTS); \
  fi
endef

coverage:
	@if [ -n "$(TESTS)" ] && [ -z "$$(DV_DIRS="$(TM_DV_DIRS) $(FAB_DV_DIRS)" tools/run_tests --list $(TESTS) | \
	    grep -v '^xfail ')" ]; then \
	  echo "coverage: no test selected by TESTS"; exit 1; \
	fi
	@$(call coverage_block,traffic manager,tm,$(TM_DV_DIRS))
	@$(call coverage_block,fabric interface,fab,$(FAB_DV_DIRS))

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Every task of every proof file runs on its own, JOBS at a time, and any
# result other than PASS fails the target.
formal:
	@$(call run_both,formal/run formal formal,formal/run formal/fab formal-fab)

# Proofs too long for every landing, run for a release.
formal-long:
	@$(call run_both,formal/run formal/long formal-long,formal/run formal/fab/long formal-fab-long)

# -----------------------------------------------------------------------------
# Protocol model (not in CI)
# -----------------------------------------------------------------------------
# The fabric message and reorder pipeline models pass, and each fault copy of
# the message model fails with its property.
model:
	@$(call run_both,formal/fab/run_models,formal/fab/run_pipeline_model)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	@$(call run_both,dv/mutants/run --block tm,dv/mutants/run --block fab)

clean:
	rm -rf build
