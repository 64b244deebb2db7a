# Fill checks of the health table's refresh queue, a FIFO of flops with 16
# entries, at two-bit entries
[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_fifo.sv ks_fifo_formal.sv --top ks_fifo_formal -G WIDTH=2 -G DEPTH=16 -G USE_RAM=0
prep -top ks_fifo_formal
delete t:ks_formal_free*
# Keep only the fill checks that the health table proof takes as given. The
# followed-entry checks of the full FIFO proof run out of time at this depth.
chformal -assert -remove n:u_fifo.track_* n:u_fifo.head_*
memory_map
opt -fast

[files]
ks_formal_free.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_fifo.sv
ks_fifo_formal.sv
