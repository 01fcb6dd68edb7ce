+incdir+rtl
+incdir+rtl/fab
rtl/ick_ram_1r1w.v
rtl/ick_sync.v
rtl/ick_apb_slave.v
rtl/fab/ick_fab_link_tx.v
rtl/fab/ick_fab_link_rx.v
rtl/fab/ick_fab_tx_flow_state.v
rtl/fab/ick_fab_tx_flow_status.v
rtl/fab/ick_fab_tx_flow.v
rtl/fab/ick_fab_reorder_bank.v
rtl/fab/ick_fab_reorder_out.v
rtl/fab/ick_fab_reorder.v
rtl/fab/ick_fab_credit_sched_pick.v
rtl/fab/ick_fab_credit_sched.v
rtl/fab/ick_fab_registers_counter.v
rtl/fab/ick_fab_registers_counters.v
rtl/fab/ick_fab_registers_config.v
rtl/fab/ick_fab_registers.v
rtl/fab/ick_fab.v
