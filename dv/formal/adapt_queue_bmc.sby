# Adaptation queue with contexts 0 to 3, bounded: every counted frame is
# added once or dropped once, in verdict order with its own key, and the
# room follows the entries held
[options]
mode bmc
depth 12
timeout 600

[engines]
abc bmc3

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_pkg.sv ks_adapt_pkg.sv ks_adapt_queue.sv ks_adapt_queue_formal.sv --top ks_adapt_queue_formal -G CTX_BITS=2 -G KEY_CHECK=1
prep -top ks_adapt_queue_formal
memory_map
opt -fast

[files]
../../rtl/ks_pkg.sv
../../rtl/adapt/ks_adapt_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/adapt/ks_adapt_queue.sv
ks_adapt_queue_formal.sv
