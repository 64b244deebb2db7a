# Adaptation frame tracker with contexts 0 to 3, two of them host contexts,
# and Z up to 4 (three index rows): the credit follows the room and the
# counted frame, every counted frame opens once and ends once, and the index
# buffer is never written while it is read
[options]
mode prove
timeout 60

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_adapt_pkg.sv ks_adapt_env_pkg.sv ks_ram_1r1w.sv ks_fifo.sv ks_ram_sp.sv ks_adapt_frame.sv ks_adapt_dec_env.sv ks_adapt_frame_formal.sv --top ks_adapt_frame_formal
prep -top ks_adapt_frame_formal
delete t:ks_formal_free*
# Free the index buffer's read data, which no check reads
delete t:ks_ram_sp*
# Drop the checks of the row request FIFO. Only the index buffer's write
# address comes out of it, and the FIFO proofs cover its control.
chformal -remove n:u_frame.u_pending.*
opt_clean
memory_map
opt -fast

[files]
ks_formal_free.sv
../../rtl/ks_pkg.sv
../../rtl/adapt/ks_adapt_pkg.sv
ks_adapt_env_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_ram_1r1w.sv
../../rtl/lib/ks_fifo.sv
../../rtl/lib/ks_ram_sp.sv
../../rtl/adapt/ks_adapt_frame.sv
ks_adapt_dec_env.sv
ks_adapt_frame_formal.sv
