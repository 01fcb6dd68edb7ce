--timescale 1ns/1ps
-f rtl/ick_tm.f
-y rtl
+libext+.v
+incdir+dv/tb
dv/checkers/ick_tm_checker.sv
dv/checkers/ick_core_checker.sv
dv/checkers/ick_queue_manager_checker.sv
dv/checkers/ick_egress_walk_checker.sv
dv/checkers/ick_free_cells_chain_checker.sv
dv/checkers/ick_multicast_fanout_checker.sv
dv/checkers/ick_apb_slave_checker.sv
dv/tb/ick_tm_if.sv
dv/tb/ick_tb_pkg.sv
dv/tb/tb_top.sv
-y syn/models
