fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
cpt_ram_1r1w.v
cpt_fifo_ram.v
cpt_fifo_sliced.v
cpt_fp32_sub.v
cpt_req.v
cpt_cube_gq.v
cpt_cube_cross.v
cpt_cube_numer.v
cpt_cube_lane.v
cpt_cube.v
cpt_desc_cache.v
cpt_desc.v
cpt_aniso_log2.v
cpt_aniso_rcp.v
cpt_aniso_two_over.v
cpt_aniso_inv.v
cpt_aniso_log_two_over.v
cpt_aniso_wide_step.v
cpt_aniso_length.v
cpt_aniso_diag.v
cpt_aniso_step.v
cpt_aniso_count.v
cpt_aniso_centre_srt.v
cpt_aniso_centre.v
cpt_aniso_lane.v
cpt_aniso.v
cpt_probe_pos.v
cpt_probe_weight.v
cpt_probe.v
cpt_addr_recip.v
cpt_addr_cube_edge.v
cpt_addr_probe_fold.v
cpt_addr_texel_fold.v
cpt_addr_axis.v
cpt_addr_coord.v
cpt_addr_lane.v
cpt_addr.v
cpt_tag_bank.v
cpt_tag_fill.v
cpt_tag.v
cpt_data_bank.v
cpt_data.v
cpt_fmt_half.v
cpt_fmt_norm.v
cpt_fmt_srgb_table.v
cpt_fmt_bc_color.v
cpt_fmt_bc_channel.v
cpt_fmt_texel.v
cpt_fmt_border.v
cpt_fmt_ref.v
cpt_fmt_compare.v
cpt_fmt_gauss_table.v
cpt_fmt.v
cpt_filt_chan.v
cpt_filt_csa.v
cpt_filt_lzc.v
cpt_filt_single.v
cpt_filt_term.v
cpt_filt_tree.v
cpt_filt.v
cpt_ret.v
cpt_apb_regs.v
cpt_axi.v
