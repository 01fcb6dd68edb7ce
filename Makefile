# =============================================================================
# Makefile : lint, simulation, synthesis, layout and sign-off checks
# =============================================================================

SHELL          := bash
.SHELLFLAGS    := -eu -o pipefail -c
.DEFAULT_GOAL  := test

include tools/tools.mk

RTL_LIST       ?= rtl/ick_tm.f
LAYOUT_PARAMS  := -GNUM_CELLS=4096 -GDESC_PER_POOL=2048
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
# sizes and the fabric interface at product size, each with and without the
# register-file macros. A build is <block>-<variant>.
FAB_LIST       := rtl/fab/ick_fab.f
LINT_BUILDS    := tm-product tm-layout tm-product-macros tm-layout-macros \
                  fab-product fab-product-macros
LINT_TOP_tm    := ick_tm
LINT_TOP_fab   := ick_fab
LINT_LIST_tm   := $(RTL_LIST)
LINT_LIST_fab  := $(FAB_LIST)
LINT_ARGS_tm-product        :=
LINT_ARGS_tm-layout         := $(LAYOUT_PARAMS)
LINT_ARGS_tm-product-macros := +define+ICK_USE_MACROS $(MACRO_MODEL)
LINT_ARGS_tm-layout-macros  := +define+ICK_USE_MACROS $(MACRO_MODEL) $(LAYOUT_PARAMS)
LINT_ARGS_fab-product        :=
LINT_ARGS_fab-product-macros := +define+ICK_USE_MACROS $(MACRO_MODEL)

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

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 2; }
	@$(SYNTH_RUN) unit $(UNIT)

# -----------------------------------------------------------------------------
# Layout, equivalence and gate-level test (not in CI)
# -----------------------------------------------------------------------------
# Fails when a layout figure misses its target or cannot be read. STEPS picks
# some of synth, layout, report, equivalence and gates.
pnr:
	@$(PNR_RUN)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Each block is measured on its own rtl/ files. The fabric interface is
# measured over its top-level tests, which reach every unit, except the
# four-block system runs, which the coverage simulator does not pass (see the
# fabric verification plan).
FAB_COVERAGE_TESTS = $(shell tools/run_tests --list 'dv/fab/tb/*' | grep -v '^xfail' | \
                       awk '$$3 !~ /^fab_system/ { print $$1 "/" $$3 }' | sort -u)

coverage:
	@echo "coverage: traffic manager"
	@COVERAGE_OUT=build/coverage/tm DV_DIRS="dv/tb dv/unit" tools/coverage $(TESTS)
	@echo "coverage: fabric interface"
	@COVERAGE_OUT=build/coverage/fab DV_DIRS="dv/fab/tb" tools/coverage $(or $(TESTS),$(FAB_COVERAGE_TESTS))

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
