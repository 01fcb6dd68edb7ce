# =============================================================================
# ick_free_cells.sby : free-cell manager cell conservation proof
# =============================================================================
# Proofs at 16 cells, 2 ports, 1 class and packets of up to 4 cells. Safety
# and links are unbounded. Progress is bounded at 32 cycles, which covers
# initialization and 48 grants, so every pointer is handed out three times.
# The cells8 task runs the safety proof at 8 cells, and the covers task shows
# that reuse, paired releases and a full hand-out are reached.

[tasks]
safety induction
links
progress
cells8 induction
covers

[options]
induction: mode prove
induction: depth 3
links: mode prove
progress: mode bmc
progress: depth 32
covers: mode cover
covers: depth 24

[engines]
induction: smtbmc yices
links: abc pdr
progress: abc bmc3
covers: smtbmc yices

[script]
~cells8: read_slang -I . ick_ram_1r1w.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_free_cells_formal.sv --top ick_free_cells_formal
cells8: read_slang -I . ick_ram_1r1w.v ick_free_bank.v ick_grant_engine.v ick_free_cells.v ick_free_cells_formal.sv --top ick_free_cells_formal -G NUM_CELLS=8
hierarchy -top ick_free_cells_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -flatten -top ick_free_cells_formal
~covers: chformal -remove -cover
induction: chformal -remove c:a_progress_* c:a_link_*
links: chformal -remove c:a_progress_* c:a_grant_* c:a_cells_* c:*a_one_place c:*a_bank_state c:a_free_count
# The safety invariants are proved by the safety task and only assumed here
progress: chformal -remove c:a_link_*
progress: chformal -assert2assume c:a_grant_* c:a_cells_* c:*a_one_place c:*a_bank_state c:a_free_count
# Unused record fields and completion payloads drop out once the RAMs are flops
memory_map
opt -full
opt_clean -purge

[files]
../rtl/ick_defs.vh
../rtl/ick_params.vh
../rtl/ick_ram_1r1w.v
../rtl/ick_free_bank.v
../rtl/ick_grant_engine.v
../rtl/ick_free_cells.v
ick_free_cells_formal.sv
