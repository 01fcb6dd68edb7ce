# =============================================================================
# ick_core.sby : whole-block cell ownership and order proof
# =============================================================================

[tasks]
prove bmc grant deq progress cover: full
cover turns: reach
prove
bmc
grant
deq
progress
cover
turns
deficit
refill

[options]
multiclock off
# An undecided or late run fails
full: timeout 1200
turns: timeout 1200
prove: mode prove
# Initialization ends in cycle 13, the first grant comes in cycle 18 and the
# first dequeue in cycle 33. Each cycle near the depth of a task doubles its
# solver time.
bmc: mode bmc
bmc: depth 26
grant: mode bmc
grant: depth 36
deq: mode bmc
deq: depth 34
progress: mode bmc
progress: depth 54
cover: mode cover
cover: depth 40
# Fixed traffic releases every pointer three times by cycle 93
turns: mode cover
turns: depth 94
# Fixed traffic at a quantum of one longest packet, so most packets end a
# deficit and the dequeue bound still applies
deficit: mode bmc
deficit: depth 80
deficit: timeout 1200
# The same at a quantum of one cell, where a queue waits for several refills
# and the dequeue bound does not apply
refill: mode bmc
refill: depth 80
refill: timeout 1200

[engines]
prove: abc pdr
bmc: abc bmc3
grant: abc bmc3
deq: abc bmc3
progress: abc bmc3
cover: smtbmc yices
turns: smtbmc yices
deficit: abc bmc3
refill: abc bmc3

[script]
full: read_slang -I . ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
turns: read_slang -I . -D ICK_CORE_TURNS ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
deficit: read_slang -I . -D ICK_CORE_TURNS -D ICK_CORE_QUANTUM_LONGEST ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
refill: read_slang -I . -D ICK_CORE_TURNS -D ICK_CORE_QUANTUM_ONE ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
hierarchy -top ick_core_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_core_formal
memory_map
opt -full
opt_clean -purge
~reach: chformal -remove -cover

# Properties per task
# The model invariants and the release stream are proved without a bound in
# ick_core_compose.sby and left out here.
chformal -remove c:*a_model_* c:*a_release_matched
# PDR closes on the lane rule alone and not on the model properties.
prove: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_owned_* c:*a_deq_order_* c:*a_deq_progress c:*a_deq_copies c:*a_deq_banks_differ
bmc: chformal -remove c:*a_grant_free_* c:*a_grant_lanes_differ c:*a_deq_*
grant: chformal -remove c:*a_cells_* c:*a_grant_owed_* c:*a_deq_*
deq: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_progress c:*a_deq_banks_differ
progress: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_owned_* c:*a_deq_order_* c:*a_deq_copies c:*a_deq_banks_differ
deficit: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_banks_differ
refill: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_progress c:*a_deq_banks_differ
cover: chformal -remove -cover c:*c_three_turns
turns: chformal -remove -cover c:*c_init_done c:*c_regrant c:*c_queue_* c:*c_both_*

# Out-of-range selects map to X constants, which the AIG flow refuses.
~reach: techmap
~reach: opt -fast
~reach: setundef -anyseq

[files]
../rtl/ick_defs.vh
../rtl/ick_params.vh
../rtl/ick_ram_1r1w.v
../rtl/ick_sync.v
../rtl/ick_admission_decide.v
../rtl/ick_admission.v
../rtl/ick_lossless.v
../rtl/ick_free_bank.v
../rtl/ick_grant_engine.v
../rtl/ick_free_cells.v
../rtl/ick_multicast_lane.v
../rtl/ick_multicast_append.v
../rtl/ick_multicast_refcount.v
../rtl/ick_multicast.v
../rtl/ick_queue_free_list.v
../rtl/ick_queue_heads.v
../rtl/ick_queue_link_mem.v
../rtl/ick_queue_manager.v
../rtl/ick_egress_rr.v
../rtl/ick_egress_sched.v
../rtl/ick_egress_port.v
../rtl/ick_egress_remove_arb.v
../rtl/ick_egress_link_arb.v
../rtl/ick_egress_deq_arb.v
../rtl/ick_egress.v
ick_registers_fixed.v
../rtl/ick_tm.v
../dv/checkers/ick_core_checker.sv
ick_core_formal.sv
