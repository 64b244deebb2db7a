# Round-robin arbiter of two requesters
[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_rr_arb.sv ks_rr_arb_formal.sv --top ks_rr_arb_formal -G N=2
prep -top ks_rr_arb_formal
delete t:ks_formal_free*

[files]
ks_formal_free.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_rr_arb.sv
ks_rr_arb_formal.sv
