# Reachability of the health table proof: requests queued, kept pending,
# sent by the walk and lost, a floor rise and every forwarded line
[options]
mode cover
timeout 600
# cycles from reset
depth 50
# Make the traces by simulating the witness files. The solver takes over a
# minute to write the waveform of each deep trace.
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --empty-blackboxes -I. ks_formal_free.sv ks_pkg.sv ks_health_pkg.sv ks_fifo.sv ks_ram_1r1w.sv ks_ram_banked.sv ks_health_sets.sv ks_health_way_select.sv ks_health_table.sv ks_health_table_formal.sv --top ks_health_table_formal
# Delete the pick before prep, which would cut the 31-bit followed key down to
# the one-bit port of the queue's own pick and tie the other bits to zero
delete t:ks_formal_free*
prep -top ks_health_table_formal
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
../../rtl/lib/ks_ram_banked.sv
../../rtl/health/ks_health_sets.sv
../../rtl/health/ks_health_way_select.sv
../../rtl/health/ks_health_table.sv
ks_health_table_formal.sv
