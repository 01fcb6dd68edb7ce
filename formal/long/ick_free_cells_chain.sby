# =============================================================================
# ick_free_cells_chain.sby : cell links and completions of the grant lanes
# =============================================================================

[tasks]
prove
cover

[options]
# An undecided or late run fails
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . ick_ram_1r1w.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_free_cells_chain_checker.sv ick_free_cells_formal.sv --top ick_free_cells_formal
hierarchy -top ick_free_cells_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_free_cells_formal
~cover: chformal -remove -cover
cover: chformal -remove -cover c:c_* c:*c_chain_* %d
# The safety invariants are proved in ick_free_cells.sby and assumed here
chformal -remove c:a_progress_* c:a_link_*
chformal -assert2assume c:a_grant_* c:a_cells_* c:*a_one_place c:*a_bank_state c:a_free_count
memory_map
opt -full
opt_clean -purge

[files]
../../rtl/ick_defs.vh
../../rtl/ick_params.vh
../../rtl/ick_ram_1r1w.v
../../rtl/ick_free_bank.v
../../rtl/ick_grant_engine.v
../../rtl/ick_free_cells.v
../../dv/checkers/ick_free_cells_chain_checker.sv
../ick_free_cells_formal.sv
