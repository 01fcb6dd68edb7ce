+incdir+rtl
rtl/ick_egress_rr.v
rtl/ick_egress_sched.v
rtl/ick_egress_port.v
rtl/ick_egress_link_arb.v
rtl/ick_egress_remove_arb.v
rtl/ick_egress_deq_arb.v
rtl/ick_egress.v
dv/checkers/ick_egress_checker.sv
dv/checkers/ick_egress_walk_checker.sv
dv/unit/egress/tb_egress.sv
