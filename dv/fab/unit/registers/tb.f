+incdir+rtl
+incdir+rtl/fab
+incdir+dv/fab/unit/registers
rtl/ick_sync.v
rtl/ick_apb_slave.v
rtl/fab/ick_fab_registers_counter.v
rtl/fab/ick_fab_registers_counters.v
rtl/fab/ick_fab_registers_config.v
rtl/fab/ick_fab_registers.v
dv/fab/checkers/ick_fab_registers_checker.sv
dv/fab/checkers/ick_fab_registers_counter_checker.sv
dv/checkers/ick_apb_slave_checker.sv
dv/fab/unit/registers/tb_registers.sv
