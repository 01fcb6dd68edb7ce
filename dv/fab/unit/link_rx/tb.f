+incdir+rtl
+incdir+rtl/fab
rtl/fab/ick_fab_link_rx.v
dv/fab/checkers/ick_fab_link_rx_checker.sv
dv/fab/unit/link_rx/tb_link_rx.sv
