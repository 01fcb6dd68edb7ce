+incdir+rtl
+incdir+dv/unit/registers
rtl/ick_ram_1r1w.v
rtl/ick_sync.v
rtl/ick_apb_slave.v
rtl/ick_registers_config.v
rtl/ick_registers_monitor.v
rtl/ick_registers_drops.v
rtl/ick_registers.v
dv/checkers/ick_registers_checker.sv
dv/checkers/ick_apb_slave_checker.sv
dv/unit/registers/tb_registers.sv
