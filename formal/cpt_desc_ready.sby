[tasks]
ready
read_texture
read_sampler
cover
read_cover

[options]
# cpt_desc at full size with both descriptor caches cut down to four entries, four read
# slots and 3-bit indices. the tasks close by k-induction with the invariants of the harness,
# which place every read of each kind and tie the look-up results of every queued quad to
# its own read slot
ready: mode prove
ready: depth 3
read_texture: mode prove
read_texture: depth 1
# read_sampler runs on bitwuzla, which closed it in 283 s where yices took 483 s, in one
# run each on the shared machine
read_sampler: mode prove
read_sampler: depth 1
cover: mode cover
cover: depth 12
read_cover: mode cover
read_cover: depth 22

[engines]
ready: smtbmc yices
read_texture: smtbmc yices
read_sampler: smtbmc bitwuzla
cover: smtbmc yices
read_cover: smtbmc yices

[script]
ready: read_slang -I . -DDESC_READY_INDUCTION cpt_fifo_ram.v cpt_fifo_sliced.v cpt_desc_cache.v cpt_desc.v cpt_desc_ready_formal.sv --top cpt_desc_ready_formal
read_texture: read_slang -I . -DDESC_READY_INDUCTION -DDESC_READ_BOUND cpt_fifo_ram.v cpt_fifo_sliced.v cpt_desc_cache.v cpt_desc.v cpt_desc_ready_formal.sv --top cpt_desc_ready_formal
read_sampler: read_slang -I . -DDESC_READY_INDUCTION -DDESC_READ_BOUND -DDESC_READ_SAMPLER cpt_fifo_ram.v cpt_fifo_sliced.v cpt_desc_cache.v cpt_desc.v cpt_desc_ready_formal.sv --top cpt_desc_ready_formal
cover: read_slang -I . cpt_fifo_ram.v cpt_fifo_sliced.v cpt_desc_cache.v cpt_desc.v cpt_desc_ready_formal.sv --top cpt_desc_ready_formal
read_cover: read_slang -I . -DDESC_READ_BOUND -DDESC_READ_SAMPLER cpt_fifo_ram.v cpt_fifo_sliced.v cpt_desc_cache.v cpt_desc.v cpt_desc_ready_formal.sv --top cpt_desc_ready_formal
# the ram black boxes become free outputs
cutpoint c:*u_ram
prep -top cpt_desc_ready_formal
flatten
memory_map
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/common/cpt_fifo_ram.v
../rtl/common/cpt_fifo_sliced.v
../rtl/cpt_desc_cache.v
../rtl/cpt_desc.v
cpt_desc_ready_formal.sv
