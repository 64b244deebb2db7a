# Adaptation queue with contexts 0 to 7: every counted frame is added once
# or dropped once, in verdict order with its own key, and the room follows
# the entries held and comes back the cycle after an entry is freed
[options]
mode prove
timeout 300
# k-induction of depth 4, closed by the harness invariants
depth 4

[engines]
smtbmc bitwuzla

[script]
# Read the entry arrays as flops, so that the invariants can name their words
read_slang --no-implicit-memories -DFORMAL --empty-blackboxes -I. ks_pkg.sv ks_adapt_pkg.sv ks_adapt_queue.sv ks_adapt_queue_formal.sv --top ks_adapt_queue_formal -G CTX_BITS=3 -G KEY_CHECK=1
prep -top ks_adapt_queue_formal
opt -fast

[files]
../../rtl/ks_pkg.sv
../../rtl/adapt/ks_adapt_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/adapt/ks_adapt_queue.sv
ks_adapt_queue_formal.sv
