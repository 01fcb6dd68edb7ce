# =============================================================================
# ick_fab_reorder.sby : reorder unit order and window proof
# =============================================================================
# Two sources and a window of 4. The prove task is unbounded; the bmc task
# checks the same properties to a depth of 12 cycles, and the covers task
# shows that deliveries on both lanes and a dropped repeat are reached.

[tasks]
prove
bmc
covers

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
covers: mode cover
covers: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3
covers: smtbmc yices

[script]
read_slang -I . ick_ram_1r1w.v ick_fab_reorder_bank.v ick_fab_reorder_out.v ick_fab_reorder.v ick_fab_reorder_formal.sv --top ick_fab_reorder_formal
hierarchy -top ick_fab_reorder_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_fab_reorder_formal
~covers: chformal -remove -cover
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
