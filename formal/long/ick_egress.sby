# =============================================================================
# ick_egress.sby : egress cell walk proof by induction
# =============================================================================

[tasks]
prove
cover

[options]
# An undecided or late run fails
timeout 1800
# Assertions sample the cycle before the clock edge, so a depth of 3 gives an
# induction step of two cycles.
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I . ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_egress_walk_checker.sv ick_egress_formal.sv --top ick_egress_formal
hierarchy -top ick_egress_formal
proc
prep -flatten -top ick_egress_formal
memory_map
opt -full
opt_clean -purge
prove: chformal -remove -cover
# Out-of-range selects map to X constants. Let them take any value, so no
# property rests on one.
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ick_defs.vh
../../rtl/ick_params.vh
../../rtl/ick_egress_rr.v
../../rtl/ick_egress_sched.v
../../rtl/ick_egress_port.v
../../rtl/ick_egress_remove_arb.v
../../rtl/ick_egress_link_arb.v
../../rtl/ick_egress_deq_arb.v
../../rtl/ick_egress.v
../../dv/checkers/ick_egress_walk_checker.sv
../ick_egress_formal.sv
