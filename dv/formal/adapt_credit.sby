# Adaptation frame tracker, counts and queue with contexts 0 to 5, five of
# them host contexts: a frame opens an entry only while one is free, every
# counted frame is dropped once wherever it is dropped, the credit comes back
# two cycles after an entry is freed, no verdict of a context is on its way
# when a frame of it opens an entry, and a verdict finds its context's
# waiting entry once that frame's counts are in
[options]
mode prove
timeout 120
# k-induction of depth 4, closed by the harness invariants
depth 4

[engines]
smtbmc bitwuzla

[script]
# Read the entry arrays as flops, so that the dispatch rule can name them
read_slang --no-implicit-memories -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_adapt_pkg.sv ks_adapt_env_pkg.sv ks_ram_1r1w.sv ks_fifo.sv ks_ram_sp.sv ks_adapt_frame.sv ks_adapt_count.sv ks_adapt_queue.sv ks_adapt_dec_env.sv ks_adapt_credit_formal.sv --top ks_adapt_credit_formal
prep -top ks_adapt_credit_formal
delete t:ks_formal_free*
# Free the index buffer's read data, which reaches only the counts
delete t:ks_ram_sp*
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
../../rtl/adapt/ks_adapt_count.sv
../../rtl/adapt/ks_adapt_queue.sv
ks_adapt_dec_env.sv
ks_adapt_credit_formal.sv
