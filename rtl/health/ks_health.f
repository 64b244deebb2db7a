+incdir+rtl/lib
rtl/health/ks_health.vlt
rtl/ks_pkg.sv
rtl/lib/ks_ram_1r1w.sv
rtl/lib/ks_ram_banked.sv
rtl/lib/ks_fifo.sv
rtl/health/ks_health_pkg.sv
rtl/health/ks_health_sets.sv
rtl/health/ks_health_way_select.sv
rtl/health/ks_health_table.sv
rtl/health/ks_health_events.sv
rtl/health/ks_health_score.sv
rtl/health/ks_health.sv
