# the quad record port of cpt_aniso with the mutated centre load beside the original, one lane a task, qa_valid and cube_pop compared in every cycle and the lane's U and V fields with the slot, error, reference and context fields while qa_valid is high, from any common state, the delay macros giving one free value to both copies, whose writes are proved equal. Read in the RTL: centre_load drives only the centre dividers, whose results reach only the U and V fields, and cpt_probe reads qa_data only while qa_valid is high
[tasks]
lane0
lane1
lane2
lane3

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
lane0: read_slang -G LANE=0 -I . --top aniso_centre_load cpt_aniso.v cpt_aniso_lane.v cpt_aniso_count.v cpt_aniso_diag.v cpt_aniso_length.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_step.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_wide_step.v cpt_aniso_log_two_over.v cpt_aniso_centre.v cpt_aniso_centre_srt.v cpt_aniso_delay.v cpt_ram_1r1w.v gate_cpt_aniso.v gate_cpt_aniso_lane.v gate_cpt_aniso_count.v gate_cpt_aniso_diag.v gate_cpt_aniso_length.v gate_cpt_aniso_log2.v gate_cpt_aniso_rcp.v gate_cpt_aniso_step.v gate_cpt_aniso_two_over.v gate_cpt_aniso_inv.v gate_cpt_aniso_wide_step.v gate_cpt_aniso_log_two_over.v gate_cpt_aniso_centre.v gate_cpt_aniso_centre_srt.v gate_cpt_aniso_delay.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v aniso_centre_load.sv
lane1: read_slang -G LANE=1 -I . --top aniso_centre_load cpt_aniso.v cpt_aniso_lane.v cpt_aniso_count.v cpt_aniso_diag.v cpt_aniso_length.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_step.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_wide_step.v cpt_aniso_log_two_over.v cpt_aniso_centre.v cpt_aniso_centre_srt.v cpt_aniso_delay.v cpt_ram_1r1w.v gate_cpt_aniso.v gate_cpt_aniso_lane.v gate_cpt_aniso_count.v gate_cpt_aniso_diag.v gate_cpt_aniso_length.v gate_cpt_aniso_log2.v gate_cpt_aniso_rcp.v gate_cpt_aniso_step.v gate_cpt_aniso_two_over.v gate_cpt_aniso_inv.v gate_cpt_aniso_wide_step.v gate_cpt_aniso_log_two_over.v gate_cpt_aniso_centre.v gate_cpt_aniso_centre_srt.v gate_cpt_aniso_delay.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v aniso_centre_load.sv
lane2: read_slang -G LANE=2 -I . --top aniso_centre_load cpt_aniso.v cpt_aniso_lane.v cpt_aniso_count.v cpt_aniso_diag.v cpt_aniso_length.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_step.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_wide_step.v cpt_aniso_log_two_over.v cpt_aniso_centre.v cpt_aniso_centre_srt.v cpt_aniso_delay.v cpt_ram_1r1w.v gate_cpt_aniso.v gate_cpt_aniso_lane.v gate_cpt_aniso_count.v gate_cpt_aniso_diag.v gate_cpt_aniso_length.v gate_cpt_aniso_log2.v gate_cpt_aniso_rcp.v gate_cpt_aniso_step.v gate_cpt_aniso_two_over.v gate_cpt_aniso_inv.v gate_cpt_aniso_wide_step.v gate_cpt_aniso_log_two_over.v gate_cpt_aniso_centre.v gate_cpt_aniso_centre_srt.v gate_cpt_aniso_delay.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v aniso_centre_load.sv
lane3: read_slang -G LANE=3 -I . --top aniso_centre_load cpt_aniso.v cpt_aniso_lane.v cpt_aniso_count.v cpt_aniso_diag.v cpt_aniso_length.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_step.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_wide_step.v cpt_aniso_log_two_over.v cpt_aniso_centre.v cpt_aniso_centre_srt.v cpt_aniso_delay.v cpt_ram_1r1w.v gate_cpt_aniso.v gate_cpt_aniso_lane.v gate_cpt_aniso_count.v gate_cpt_aniso_diag.v gate_cpt_aniso_length.v gate_cpt_aniso_log2.v gate_cpt_aniso_rcp.v gate_cpt_aniso_step.v gate_cpt_aniso_two_over.v gate_cpt_aniso_inv.v gate_cpt_aniso_wide_step.v gate_cpt_aniso_log_two_over.v gate_cpt_aniso_centre.v gate_cpt_aniso_centre_srt.v gate_cpt_aniso_delay.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v aniso_centre_load.sv
prep -top aniso_centre_load
flatten
# the delay macros read back a free value that the proof top constrains
cutpoint w:*u_ram.rd_data
opt_clean
# the stage arrays are read as memories, which induction compares poorly, so they become flip-flops
memory_map
opt -fast

[files]
cpt_defs.vh
cpt_rec.vh
cpt_aniso.v
cpt_aniso_lane.v
cpt_aniso_count.v
cpt_aniso_diag.v
cpt_aniso_length.v
cpt_aniso_log2.v
cpt_aniso_rcp.v
cpt_aniso_step.v
cpt_aniso_two_over.v
cpt_aniso_inv.v
cpt_aniso_wide_step.v
cpt_aniso_log_two_over.v
cpt_aniso_centre.v
cpt_aniso_centre_srt.v
cpt_aniso_delay.v
cpt_ram_1r1w.v
gate_cpt_aniso.v
gate_cpt_aniso_lane.v
gate_cpt_aniso_count.v
gate_cpt_aniso_diag.v
gate_cpt_aniso_length.v
gate_cpt_aniso_log2.v
gate_cpt_aniso_rcp.v
gate_cpt_aniso_step.v
gate_cpt_aniso_two_over.v
gate_cpt_aniso_inv.v
gate_cpt_aniso_wide_step.v
gate_cpt_aniso_log_two_over.v
gate_cpt_aniso_centre.v
gate_cpt_aniso_centre_srt.v
gate_cpt_aniso_delay.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
aniso_centre_load.sv
