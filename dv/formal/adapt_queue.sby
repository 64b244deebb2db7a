# Adaptation queue with contexts 0 to 3: every counted frame is added once or
# dropped once, in verdict order, and the room follows the entries held
[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_pkg.sv ks_adapt_pkg.sv ks_adapt_queue.sv ks_adapt_queue_formal.sv --top ks_adapt_queue_formal -G CTX_BITS=2 -G KEY_CHECK=0
prep -top ks_adapt_queue_formal
memory_map
opt -fast

[files]
../../rtl/ks_pkg.sv
../../rtl/adapt/ks_adapt_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/adapt/ks_adapt_queue.sv
ks_adapt_queue_formal.sv
