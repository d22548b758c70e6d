# the R32F result of each lane of cpt_filt with a mutated cpt_filt_single beside the original, from any common state, with any inputs, in every cycle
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
lane0: read_slang -G LANE=0 -I . --top filt_single_window cpt_filt.v cpt_filt_chan.v cpt_filt_single.v cpt_filt_term.v cpt_filt_tree.v cpt_filt_csa.v cpt_filt_lzc.v gate_cpt_filt_single.v gate_cpt_filt_term.v gate_cpt_filt_tree.v gate_cpt_filt_csa.v gate_cpt_filt_lzc.v filt_single_window.sv
lane1: read_slang -G LANE=1 -I . --top filt_single_window cpt_filt.v cpt_filt_chan.v cpt_filt_single.v cpt_filt_term.v cpt_filt_tree.v cpt_filt_csa.v cpt_filt_lzc.v gate_cpt_filt_single.v gate_cpt_filt_term.v gate_cpt_filt_tree.v gate_cpt_filt_csa.v gate_cpt_filt_lzc.v filt_single_window.sv
lane2: read_slang -G LANE=2 -I . --top filt_single_window cpt_filt.v cpt_filt_chan.v cpt_filt_single.v cpt_filt_term.v cpt_filt_tree.v cpt_filt_csa.v cpt_filt_lzc.v gate_cpt_filt_single.v gate_cpt_filt_term.v gate_cpt_filt_tree.v gate_cpt_filt_csa.v gate_cpt_filt_lzc.v filt_single_window.sv
lane3: read_slang -G LANE=3 -I . --top filt_single_window cpt_filt.v cpt_filt_chan.v cpt_filt_single.v cpt_filt_term.v cpt_filt_tree.v cpt_filt_csa.v cpt_filt_lzc.v gate_cpt_filt_single.v gate_cpt_filt_term.v gate_cpt_filt_tree.v gate_cpt_filt_csa.v gate_cpt_filt_lzc.v filt_single_window.sv
prep -top filt_single_window
flatten
opt_merge -share_all
opt_clean
# the products of both copies are one cell after the merge, so one free value stands for both
cutpoint t:$mul

[files]
cpt_defs.vh
cpt_rec.vh
cpt_filt.v
cpt_filt_chan.v
cpt_filt_single.v
cpt_filt_term.v
cpt_filt_tree.v
cpt_filt_csa.v
cpt_filt_lzc.v
gate_cpt_filt_single.v
gate_cpt_filt_term.v
gate_cpt_filt_tree.v
gate_cpt_filt_csa.v
gate_cpt_filt_lzc.v
filt_single_window.sv
