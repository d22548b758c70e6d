[tasks]
texture
sampler
cover

[options]
texture: mode prove
texture: depth 2
sampler: mode prove
sampler: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
texture: read_slang -I . -G BEATS=2 -DDESC_INDUCTION cpt_desc_cache.v cpt_desc_cache_formal.sv --top cpt_desc_cache_formal
sampler: read_slang -I . -G BEATS=1 -DDESC_INDUCTION cpt_desc_cache.v cpt_desc_cache_formal.sv --top cpt_desc_cache_formal
cover: read_slang -I . -G BEATS=2 cpt_desc_cache.v cpt_desc_cache_formal.sv --top cpt_desc_cache_formal
# the descriptor rams become free outputs
cutpoint c:*u_ram
prep -top cpt_desc_cache_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/cpt_desc_cache.v
cpt_desc_cache_formal.sv
