+incdir+rtl/lib
rtl/soft_dec/ks_soft_dec.vlt
rtl/ks_pkg.sv
rtl/lib/ks_ram_sp.sv
rtl/lib/ks_ram_1r1w.sv
rtl/lib/ks_fifo.sv
rtl/lib/ks_cshift.sv
rtl/lib/ks_popcount.sv
rtl/soft_dec/ks_soft_dec_pkg.sv
rtl/soft_dec/ks_soft_dec_order.sv
rtl/soft_dec/ks_soft_dec_list.sv
rtl/soft_dec/ks_soft_dec_load.sv
rtl/soft_dec/ks_soft_dec_seq.sv
rtl/soft_dec/ks_soft_dec_read.sv
rtl/soft_dec/ks_soft_dec_write.sv
rtl/soft_dec/ks_soft_dec_unload.sv
rtl/soft_dec/ks_soft_dec.sv
