# =============================================================================
# ick_multicast_fanout.sby : completions against their queue appends
# =============================================================================

[tasks]
bmc
cover

[options]
# An undecided or late run fails. PDR and induction do not close, so the
# fan-out is checked to a depth of 11 cycles.
timeout 1800
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . ick_ram_1r1w.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_multicast_fanout_checker.sv ick_multicast_fanout_formal.sv --top ick_multicast_fanout_formal
hierarchy -top ick_multicast_fanout_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_multicast_fanout_formal
bmc: chformal -remove -cover
memory_map
opt -full
opt_clean -purge
# Out-of-range selects map to X constants as well.
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/ick_defs.vh
../../rtl/ick_params.vh
../../rtl/ick_ram_1r1w.v
../../rtl/ick_multicast_lane.v
../../rtl/ick_multicast_append.v
../../rtl/ick_multicast_refcount.v
../../rtl/ick_multicast.v
../../dv/checkers/ick_multicast_fanout_checker.sv
../ick_multicast_fanout_formal.sv
