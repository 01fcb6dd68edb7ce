+incdir+rtl
-y syn/models
+libext+.v
rtl/ick_ram_1r1w.v
dv/unit/ram/tb_ram.sv
