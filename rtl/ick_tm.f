+incdir+rtl
rtl/ick_ram_1r1w.v
rtl/ick_sync.v
rtl/ick_admission_decide.v
rtl/ick_admission.v
rtl/ick_lossless.v
rtl/ick_free_bank.v
rtl/ick_grant_engine.v
rtl/ick_free_cells.v
rtl/ick_multicast_lane.v
rtl/ick_multicast_append.v
rtl/ick_multicast_refcount.v
rtl/ick_multicast.v
rtl/ick_queue_free_list.v
rtl/ick_queue_heads.v
rtl/ick_queue_link_mem.v
rtl/ick_queue_manager.v
rtl/ick_egress_rr.v
rtl/ick_egress_sched.v
rtl/ick_egress_port.v
rtl/ick_egress_remove_arb.v
rtl/ick_egress_link_arb.v
rtl/ick_egress_deq_arb.v
rtl/ick_egress.v
rtl/ick_apb_slave.v
rtl/ick_registers_config.v
rtl/ick_registers_drops.v
rtl/ick_registers_monitor.v
rtl/ick_registers.v
rtl/ick_tm.v
