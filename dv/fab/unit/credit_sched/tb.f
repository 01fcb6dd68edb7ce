+incdir+rtl
+incdir+rtl/fab
rtl/fab/ick_fab_credit_sched_pick.v
rtl/fab/ick_fab_credit_sched.v
dv/fab/checkers/ick_fab_credit_sched_checker.sv
dv/fab/unit/credit_sched/tb_credit_sched.sv
