+incdir+rtl
rtl/ick_ram_1r1w.v
rtl/ick_multicast_lane.v
rtl/ick_multicast_append.v
rtl/ick_multicast_refcount.v
rtl/ick_multicast.v
dv/checkers/ick_multicast_checker.sv
dv/checkers/ick_multicast_fanout_checker.sv
dv/unit/multicast/tb_multicast.sv
