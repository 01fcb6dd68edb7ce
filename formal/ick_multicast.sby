# Release stream of the multicast unit: every stored cell is released exactly
# once, on its last copy, at 8 cells, 2 ports and 1 class.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . ick_ram_1r1w.v ick_multicast_lane.v ick_multicast_append.v ick_multicast_refcount.v ick_multicast.v ick_multicast_formal.sv --top ick_multicast_formal
hierarchy -top ick_multicast_formal
proc
# The RAM returns X on a read of the address written in the same cycle.
# Let it return any value, so a missing forward fails the proof.
setundef -anyseq
prep -top ick_multicast_formal
flatten
memory_map
opt -fast
# Out-of-range selects map to X constants as well.
techmap
opt -fast
setundef -anyseq

[files]
../rtl/ick_defs.vh
../rtl/ick_params.vh
../rtl/ick_ram_1r1w.v
../rtl/ick_multicast_lane.v
../rtl/ick_multicast_append.v
../rtl/ick_multicast_refcount.v
../rtl/ick_multicast.v
ick_multicast_formal.sv
