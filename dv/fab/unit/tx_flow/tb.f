+incdir+rtl
+incdir+rtl/fab
rtl/fab/ick_fab_tx_flow_state.v
rtl/fab/ick_fab_tx_flow_status.v
rtl/fab/ick_fab_tx_flow.v
dv/fab/checkers/ick_fab_tx_flow_checker.sv
dv/fab/unit/tx_flow/tb_tx_flow.sv
