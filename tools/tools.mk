# =============================================================================
# tools.mk : commands of the simulator, synthesis, router and checker
# =============================================================================

SIM            := poppy
SYNTH          := gatesyn
ROUTER         := laypnr
EQUIV          := eqcheck

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
TEST_RUN       := tools/run_tests
SYNTH_RUN      := tools/synth
PNR_RUN        := tools/pnr
ELAB_RUN       := $(SYNTH) lint --rules chip --no-latches
ELAB_MACROS    := --ours syn/models/fakeregfile_64x64.v

# -----------------------------------------------------------------------------
# Programs that CI calls
# -----------------------------------------------------------------------------
CI_TOOLS       := $(SIM) $(SYNTH) verilator verilator_coverage slang yosys sby eqy bash awk timeout xargs shuf find sed tar
