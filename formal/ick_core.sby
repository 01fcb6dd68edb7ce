# =============================================================================
# ick_core.sby : whole-block cell ownership and order proof
# =============================================================================

[tasks]
prove
bmc
cover
order

[options]
multiclock off
prove: mode prove
# Initialization ends in cycle 13 and the first grant can come in cycle 18.
# Each cycle past 23 doubles the solver time, so the depth stops short of
# the first dequeue in cycle 33.
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 40
# Past the first dequeue, with narrowed inputs, queue order fails at cycle
# 33. The task passes only while that failure is found.
order: mode bmc
order: depth 36
order: expect fail

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices
order: abc bmc3

[script]
~order: read_slang -I . ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
order: read_slang -I . -D ICK_CORE_NARROW ick_ram_1r1w.v ick_sync.v ick_admission_decide.v ick_admission.v ick_lossless.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_queue_free_list.v ick_queue_heads.v ick_queue_link_mem.v ick_queue_manager.v ick_egress_rr.v ick_egress_sched.v ick_egress_port.v ick_egress_remove_arb.v ick_egress_link_arb.v ick_egress_deq_arb.v ick_egress.v ick_registers_fixed.v ick_tm.v ick_core_checker.sv ick_core_formal.sv --top ick_core_formal
hierarchy -top ick_core_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_core_formal
memory_map
opt -full
opt_clean -purge
~cover: chformal -remove -cover
# PDR closes on the lane rule alone and not on the model properties.
prove: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_owned_* c:*a_deq_order_* c:*a_deq_progress
order: chformal -remove c:*a_cells_* c:*a_grant_* c:*a_deq_owned_* c:*a_deq_progress c:*a_deq_ports_differ
# Out-of-range selects map to X constants, which the AIG flow refuses.
~cover: techmap
~cover: opt -fast
~cover: setundef -anyseq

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
