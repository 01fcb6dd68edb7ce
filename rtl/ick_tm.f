+incdir+rtl
rtl/ick_ram_1r1w.v
rtl/ick_sync.v
rtl/ick_admission.v
rtl/ick_lossless.v
rtl/ick_free_cells.v
rtl/ick_multicast.v
rtl/ick_queue_manager.v
rtl/ick_egress.v
rtl/ick_registers.v
rtl/ick_tm.v
