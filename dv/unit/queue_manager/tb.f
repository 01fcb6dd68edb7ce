+incdir+rtl
rtl/ick_ram_1r1w.v
rtl/ick_queue_free_list.v
rtl/ick_queue_heads.v
rtl/ick_queue_link_mem.v
rtl/ick_queue_manager.v
dv/checkers/ick_queue_manager_checker.sv
dv/unit/queue_manager/tb_queue_manager.sv
