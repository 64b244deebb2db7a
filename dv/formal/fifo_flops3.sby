# FIFO of flops, three entries of two bits
[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_fifo.sv ks_fifo_formal.sv --top ks_fifo_formal -G WIDTH=2 -G DEPTH=3 -G USE_RAM=0
prep -top ks_fifo_formal
delete t:ks_formal_free*
memory_map

[files]
ks_formal_free.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_fifo.sv
ks_fifo_formal.sv
