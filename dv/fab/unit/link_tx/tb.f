+incdir+rtl
+incdir+rtl/fab
rtl/fab/ick_fab_link_tx.v
dv/fab/checkers/ick_fab_link_tx_checker.sv
dv/fab/unit/link_tx/tb_link_tx.sv
