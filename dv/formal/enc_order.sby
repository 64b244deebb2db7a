# Encoder output stage and completion queue against a model of the codeword
# buffer, with one-bit beats and up to two jobs open
[options]
mode prove
timeout 120
# k-induction of depth 4, closed by the harness invariants
depth 4

[engines]
smtbmc bitwuzla

[script]
# Read the FIFO arrays as flops, so that the invariants can name their words
read_slang --no-implicit-memories -DFORMAL --empty-blackboxes -I. -G MAX_JOBS=2 ks_formal_free.sv ks_pkg.sv ks_enc_pkg.sv ks_fifo.sv ks_enc_out.sv ks_enc_cpl.sv ks_enc_order_formal.sv --top ks_enc_order_formal
prep -top ks_enc_order_formal
delete t:ks_formal_free*
# Leave the FIFO checks to the FIFO proofs, so the data fields that no
# check of this proof reads drop out of the model
chformal -assert -remove n:u_out.u_* n:u_cpl.u_*
opt -fast

[files]
ks_formal_free.sv
../../rtl/ks_pkg.sv
../../rtl/enc/ks_enc_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_fifo.sv
../../rtl/enc/ks_enc_out.sv
../../rtl/enc/ks_enc_cpl.sv
ks_enc_order_formal.sv
