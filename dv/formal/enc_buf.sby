# Encoder codeword buffer with one-bit beats, slots of four beats and up to
# three jobs open
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_enc_pkg.sv ks_ram_1r1w.sv ks_enc_buf.sv ks_enc_buf_formal.sv --top ks_enc_buf_formal
prep -top ks_enc_buf_formal
delete t:ks_formal_free*
memory_map
opt -fast

[files]
ks_formal_free.sv
../../rtl/ks_pkg.sv
../../rtl/enc/ks_enc_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_ram_1r1w.sv
../../rtl/enc/ks_enc_buf.sv
ks_enc_buf_formal.sv
