+incdir+rtl/lib
rtl/lib/ks_rst_sync.sv
rtl/lib/ks_ram_sp.sv
rtl/lib/ks_ram_1r1w.sv
rtl/lib/ks_ram_banked.sv
rtl/lib/ks_fifo.sv
rtl/lib/ks_reg_slice.sv
rtl/lib/ks_rr_arb.sv
rtl/lib/ks_cshift.sv
rtl/lib/ks_popcount.sv
rtl/lib/ks_crc32.sv
