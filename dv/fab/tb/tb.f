--timescale 1ns/1ps
-f rtl/fab/ick_fab.f
+incdir+dv/fab/tb
dv/fab/checkers/ick_fab_checker.sv
dv/fab/tb/ick_fab_if.sv
dv/fab/tb/ick_fab_tb_pkg.sv
dv/fab/tb/tb_top.sv
