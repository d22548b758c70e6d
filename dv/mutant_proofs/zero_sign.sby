# the sign of an exact zero fine difference in the mutated cpt_req, the request queue of cpt_desc and cpt_aniso_lane (with its 24-bit wide setup mantissas), each proved in its own task, the probe count unit of the lane, whose inputs are proved equal, giving one free value to both copies. Read in the RTL: the record register of cpt_desc and the wiring between the three, and that in cpt_aniso the derivative words reach only the lanes
[tasks]
req
queue
lane

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
req: read_slang -I . --top req_zero_sign cpt_req.v cpt_fp32_sub.v gate_cpt_req.v gate_cpt_fp32_sub.v req_zero_sign.sv
queue: read_slang -I . --top queue_zero_sign cpt_fifo_sliced.v cpt_fifo_ram.v cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v queue_zero_sign.sv
lane: read_slang -I . --top lane_zero_sign cpt_aniso_lane.v cpt_aniso_count.v cpt_aniso_diag.v cpt_aniso_length.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_step.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_wide_step.v cpt_aniso_log_two_over.v lane_zero_sign.sv
prep
# the constant tables are read as memories whose contents induction would leave free, so they become logic
lane: memory_map
lane: opt -fast
lane: flatten
lane: cutpoint w:*.feline_lod_s8 w:*.feline_count_s8 w:*.feline_row_s8 w:*.feline_factor_s8
lane: cutpoint w:*.prod_s2 w:*.u_step_u.product w:*.u_step_v.product
queue: flatten
# the queue macros read back a free pair that the proof top constrains
queue: cutpoint w:*u_ram.rd_data

[files]
cpt_defs.vh
cpt_rec.vh
cpt_req.v
cpt_fp32_sub.v
gate_cpt_req.v
gate_cpt_fp32_sub.v
req_zero_sign.sv
cpt_fifo_sliced.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
queue_zero_sign.sv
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
lane_zero_sign.sv
