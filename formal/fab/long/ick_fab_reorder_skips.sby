# =============================================================================
# ick_fab_reorder_skips.sby : reorder order proof with skips by induction
# =============================================================================
# The harness of ../ick_fab_reorder.sby with a loss timeout of any constant
# value, so skips happen at any time after a gap is known. Order, once, held
# cells, no OUT_OF_WINDOW and no skip of a stored number are proved without a
# bound.

[tasks]
prove

[options]
# An undecided or late run fails
timeout 1800
# A depth of 2 is an induction step of one cycle
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
hierarchy -top ick_fab_reorder_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_fab_reorder_formal
chformal -remove -cover
memory_map
# Memory words start with any value
setundef -anyseq
opt -full
opt_clean -purge
# Variable part-selects lower to shifts that fill with x past the end
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../../rtl/fab/ick_fab_defs.vh
../../../rtl/fab/ick_fab_params.vh
../../../rtl/ick_ram_1r1w.v
../../../rtl/fab/ick_fab_reorder_bank.v
../../../rtl/fab/ick_fab_reorder_out.v
../../../rtl/fab/ick_fab_reorder.v
../ick_fab_reorder_formal.sv
