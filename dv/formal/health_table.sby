# Health table with two sets: every request leaves once or is counted lost,
# and no count falls below its block's senses
[options]
mode prove
timeout 600
# k-induction of depth 4
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_health_pkg.sv ks_fifo.sv ks_ram_1r1w.sv ks_ram_banked.sv ks_health_sets.sv ks_health_way_select.sv ks_health_table.sv ks_health_table_formal.sv --top ks_health_table_formal
# Delete the pick before prep. Prep gives both picks the one-bit port of the
# queue's own pick and ties the other 30 bits of the followed key to zero.
delete t:ks_formal_free*
prep -top ks_health_table_formal
# Take the refresh queue's fill checks as given, because health_queue proves
# them for this FIFO at this depth. Drop its data checks, so that the queue's
# words and the request fields fall away.
chformal -assert2assume n:u_table.u_queue.fill_* n:u_table.u_queue.pop_from_fill_a n:u_table.u_queue.push_into_room_a
chformal -assert -remove n:u_table.u_queue.*
# Take the set memory returning its last write as given, because the proof
# cannot name the memory's words. Every health testbench run checks
# ram_read_a as an assertion at both build sizes.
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
../../rtl/lib/ks_ram_banked.sv
../../rtl/health/ks_health_sets.sv
../../rtl/health/ks_health_way_select.sv
../../rtl/health/ks_health_table.sv
ks_health_table_formal.sv
