+incdir+rtl/lib
rtl/adapt/ks_adapt.vlt
rtl/ks_pkg.sv
rtl/lib/ks_ram_sp.sv
rtl/lib/ks_ram_1r1w.sv
rtl/lib/ks_fifo.sv
rtl/adapt/ks_adapt_pkg.sv
rtl/adapt/ks_adapt_frame.sv
rtl/adapt/ks_adapt_count.sv
rtl/adapt/ks_adapt_queue.sv
rtl/adapt/ks_adapt_bins.sv
rtl/adapt/ks_adapt_update.sv
rtl/adapt/ks_adapt.sv
