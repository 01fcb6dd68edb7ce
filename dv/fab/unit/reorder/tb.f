+incdir+rtl
+incdir+rtl/fab
rtl/ick_ram_1r1w.v
rtl/fab/ick_fab_reorder_bank.v
rtl/fab/ick_fab_reorder_out.v
rtl/fab/ick_fab_reorder.v
dv/fab/checkers/ick_fab_reorder_checker.sv
dv/fab/unit/reorder/tb_fab_reorder.sv
