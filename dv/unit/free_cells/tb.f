+incdir+rtl
rtl/ick_ram_1r1w.v
rtl/ick_free_bank.v
rtl/ick_grant_engine.v
rtl/ick_free_cells.v
dv/checkers/ick_free_cells_checker.sv
dv/checkers/ick_free_cells_chain_checker.sv
dv/unit/free_cells/tb_free_cells.sv
