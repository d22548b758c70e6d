# the probe cycles of the mutated cpt_probe beside the original, the positions of a lane compared while the lane mask keeps it, from any common state, in every cycle; the chain after cpt_probe is not proved
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top probe_masked_lane cpt_probe.v cpt_probe_pos.v cpt_probe_weight.v cpt_fifo_ram.v cpt_ram_1r1w.v gate_cpt_probe.v gate_cpt_probe_pos.v gate_cpt_probe_weight.v gate_cpt_fifo_ram.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v probe_masked_lane.sv
prep
# the weight table is read as a memory whose contents induction would leave free, so it becomes logic
memory_map -rom-only
flatten
# the queue macros read back a free value that the proof top constrains
cutpoint w:*u_ram.rd_data

[files]
cpt_defs.vh
cpt_rec.vh
cpt_probe.v
cpt_probe_pos.v
cpt_probe_weight.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
gate_cpt_probe.v
gate_cpt_probe_pos.v
gate_cpt_probe_weight.v
gate_cpt_fifo_ram.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
probe_masked_lane.sv
