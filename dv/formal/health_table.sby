# Health table with two sets: every request leaves once or is counted, and
# no count falls below its block's senses
[options]
mode prove
timeout 1800
# k-induction of depth 12
depth 12

[engines]
smtbmc yices
smtbmc boolector

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_health_pkg.sv ks_fifo.sv ks_ram_1r1w.sv ks_health_table.sv ks_health_table_formal.sv --top ks_health_table_formal
prep -top ks_health_table_formal
delete t:ks_formal_free*
# Take the refresh queue's fill as given from the FIFO proofs, and drop its
# data checks, so that the queue's words and the request fields fall away
chformal -assert2assume n:u_table.u_queue.fill_* n:u_table.u_queue.pop_from_fill_a n:u_table.u_queue.push_into_room_a
chformal -assert -remove n:u_table.u_queue.*
# Take the set memory returning its last write as given, because the proof
# cannot name the memory's words. Simulation checks it.
chformal -assert2assume n:u_table.ram_read_a
opt_clean
memory_map
opt -fast

[files]
ks_formal_free.sv
../../rtl/ks_pkg.sv
../../rtl/health/ks_health_pkg.sv
../../rtl/lib/ks_assert.svh
../../rtl/lib/ks_fifo.sv
../../rtl/lib/ks_ram_1r1w.sv
../../rtl/health/ks_health_table.sv
ks_health_table_formal.sv
