# every output of cpt_data with the mutated reset value of the fill columns beside the original, tx_data while tx_valid is high, from any common state, in every cycle, given the line state of the head pass, which the tag tasks prove for the passes that cpt_tag writes and the pending queue order carries to the head (read, not proved)
[tasks]
data
tag0
tag1
tag2
tag3
tag4
tag5
tag6
tag7

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
data: read_slang -I . --top fill_columns_data cpt_data.v cpt_data_bank.v cpt_fifo_sliced.v cpt_fifo_ram.v cpt_ram_1r1w.v gate_cpt_data.v gate_cpt_data_bank.v gate_cpt_fifo_sliced.v gate_cpt_fifo_ram.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v fill_line_cells.sv fill_columns_data.sv
tag0: read_slang -I . --top fill_columns_tag -G TBANK=0 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag1: read_slang -I . --top fill_columns_tag -G TBANK=1 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag2: read_slang -I . --top fill_columns_tag -G TBANK=2 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag3: read_slang -I . --top fill_columns_tag -G TBANK=3 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag4: read_slang -I . --top fill_columns_tag -G TBANK=4 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag5: read_slang -I . --top fill_columns_tag -G TBANK=5 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag6: read_slang -I . --top fill_columns_tag -G TBANK=6 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
tag7: read_slang -I . --top fill_columns_tag -G TBANK=7 cpt_tag.v cpt_tag_bank.v cpt_tag_fill.v fill_line_cells.sv fill_columns_tag.sv
prep
flatten
# the pending queue and data bank macros read back a free value that the proof top constrains
data: cutpoint w:*u_ram.rd_data w:*u_column.rd_data
# the tag banks other than the picked one answer lookups and give line states with free values
tag0: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag1: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag2: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag3: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag4: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag5: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag6: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
tag7: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_*
opt_clean

[files]
cpt_defs.vh
cpt_rec.vh
cpt_data.v
cpt_data_bank.v
cpt_fifo_sliced.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
gate_cpt_data.v
gate_cpt_data_bank.v
gate_cpt_fifo_sliced.v
gate_cpt_fifo_ram.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
cpt_tag.v
cpt_tag_bank.v
cpt_tag_fill.v
fill_line_cells.sv
fill_columns_data.sv
fill_columns_tag.sv
