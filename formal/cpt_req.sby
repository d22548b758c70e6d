[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -I . -DREQ_INDUCTION cpt_fp32_sub.v cpt_req.v cpt_req_formal.sv --top cpt_req_formal
cover: read_slang -I . cpt_fp32_sub.v cpt_req.v cpt_req_formal.sv --top cpt_req_formal
prep -top cpt_req_formal
flatten
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/cpt_fp32_sub.v
../rtl/cpt_req.v
cpt_req_formal.sv
