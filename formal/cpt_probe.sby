[tasks]
prove proof plain
progress proof
cover plain

[options]
proof: mode bmc
proof: depth 15
cover: mode cover
cover: depth 12

[engines]
proof: abc bmc3
cover: smtbmc yices

[script]
plain: read_slang -I . -f cpt_units.f cpt_probe_formal.sv --top cpt_probe_formal
progress: read_slang -I . -DPROBE_PROGRESS -f cpt_units.f cpt_probe_formal.sv --top cpt_probe_formal
hierarchy -top cpt_probe_formal
proc
flatten
opt_clean
prep
memory_map
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
cpt_units.f
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_ram_1r1w.v
../rtl/common/cpt_fifo_ram.v
../rtl/common/cpt_fifo_sliced.v
../rtl/cpt_fp32_sub.v
../rtl/cpt_req.v
../rtl/cpt_cube_gq.v
../rtl/cpt_cube_cross.v
../rtl/cpt_cube_numer.v
../rtl/cpt_cube_lane.v
../rtl/cpt_cube.v
../rtl/cpt_desc_cache.v
../rtl/cpt_desc.v
../rtl/cpt_aniso_log2.v
../rtl/cpt_aniso_rcp.v
../rtl/cpt_aniso_two_over.v
../rtl/cpt_aniso_inv.v
../rtl/cpt_aniso_log_two_over.v
../rtl/cpt_aniso_wide_step.v
../rtl/cpt_aniso_length.v
../rtl/cpt_aniso_diag.v
../rtl/cpt_aniso_step.v
../rtl/cpt_aniso_count.v
../rtl/cpt_aniso_centre_srt.v
../rtl/cpt_aniso_centre.v
../rtl/cpt_aniso_lane.v
../rtl/cpt_aniso.v
../rtl/cpt_probe_pos.v
../rtl/cpt_probe_weight.v
../rtl/cpt_probe.v
../rtl/cpt_addr_recip.v
../rtl/cpt_addr_cube_edge.v
../rtl/cpt_addr_probe_fold.v
../rtl/cpt_addr_texel_fold.v
../rtl/cpt_addr_axis.v
../rtl/cpt_addr_coord.v
../rtl/cpt_addr_lane.v
../rtl/cpt_addr.v
../rtl/cpt_tag_bank.v
../rtl/cpt_tag_fill.v
../rtl/cpt_tag.v
../rtl/cpt_data_bank.v
../rtl/cpt_data.v
../rtl/cpt_fmt_half.v
../rtl/cpt_fmt_norm.v
../rtl/cpt_fmt_srgb_table.v
../rtl/cpt_fmt_bc_color.v
../rtl/cpt_fmt_bc_channel.v
../rtl/cpt_fmt_texel.v
../rtl/cpt_fmt_border.v
../rtl/cpt_fmt_ref.v
../rtl/cpt_fmt_compare.v
../rtl/cpt_fmt_gauss_table.v
../rtl/cpt_fmt.v
../rtl/cpt_filt_chan.v
../rtl/cpt_filt_csa.v
../rtl/cpt_filt_lzc.v
../rtl/cpt_filt_single.v
../rtl/cpt_filt_term.v
../rtl/cpt_filt_tree.v
../rtl/cpt_filt.v
../rtl/cpt_ret.v
../rtl/cpt_apb_regs.v
../rtl/cpt_axi.v
cpt_probe_formal.sv
