# =============================================================================
# ick_fab_reorder.sby : reorder unit order and window proof
# =============================================================================
# Two sources and a window of 4. The window task proves without a bound that
# every map agrees with its stored count. The order task proves order, once,
# the held cells and no OUT_OF_WINDOW without a bound in runs without a skip,
# by induction with the harness invariants. long/ick_fab_reorder_skips.sby
# proves the same with skips. The bmc task checks every property to a depth
# of 12 cycles with skips and flushes, and the covers task shows that
# deliveries on both lanes, a dropped repeat, skips and a restart are reached.

[tasks]
window
order
bmc
covers

[options]
# An undecided or late run fails
timeout 600
window: mode prove
# A depth of 2 is an induction step of one cycle
order: mode prove
order: depth 2
bmc: mode bmc
bmc: depth 12
covers: mode cover
covers: depth 12

[engines]
window: abc pdr
order: smtbmc bitwuzla
bmc: abc bmc3
covers: smtbmc yices

[script]
window: read_slang -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
order: read_slang -D REORDER_NO_SKIP -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
bmc: read_slang -D REORDER_FLUSH -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
covers: read_slang -D REORDER_FLUSH -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
hierarchy -top ick_fab_reorder_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_fab_reorder_formal
~covers: chformal -remove -cover
window: chformal -remove c:a_order_* c:a_window_drop_* c:a_window_held c:a_skip_free c:*a_inv_*
bmc: chformal -remove c:*a_inv_*
covers: chformal -remove c:*a_inv_*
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
../../rtl/fab/ick_fab_defs.vh
../../rtl/fab/ick_fab_params.vh
../../rtl/ick_ram_1r1w.v
../../rtl/fab/ick_fab_reorder_bank.v
../../rtl/fab/ick_fab_reorder_out.v
../../rtl/fab/ick_fab_reorder.v
ick_fab_reorder_formal.sv
