--timescale 1ns/1ps
-f rtl/fab/ick_fab.f
+incdir+dv/fab/tb
dv/fab/checkers/ick_fab_checker.sv
dv/fab/checkers/ick_fab_link_tx_checker.sv
dv/fab/checkers/ick_fab_link_rx_checker.sv
dv/fab/checkers/ick_fab_tx_flow_checker.sv
dv/fab/checkers/ick_fab_reorder_checker.sv
dv/fab/checkers/ick_fab_credit_sched_checker.sv
dv/fab/checkers/ick_fab_registers_checker.sv
dv/fab/checkers/ick_fab_registers_counter_checker.sv
dv/checkers/ick_apb_slave_checker.sv
dv/fab/tb/ick_fab_if.sv
dv/fab/tb/ick_fab_tb_pkg.sv
dv/fab/tb/tb_top.sv
