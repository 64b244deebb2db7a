# Adaptation queue with contexts 0 to 7, bounded: as adapt_queue, and each
# add carries the key its frame opened with
[options]
mode bmc
depth 24
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_pkg.sv ks_adapt_pkg.sv ks_adapt_queue.sv ks_adapt_queue_formal.sv --top ks_adapt_queue_formal -G CTX_BITS=3 -G KEY_CHECK=1
prep -top ks_adapt_queue_formal
memory_map
opt -fast

[files]
../../rtl/ks_pkg.sv
../../rtl/adapt/ks_adapt_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/adapt/ks_adapt_queue.sv
ks_adapt_queue_formal.sv
