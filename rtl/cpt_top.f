+incdir+${CPT_ROOT}/rtl/include
${CPT_ROOT}/rtl/common/cpt_rst_sync.v
${CPT_ROOT}/rtl/common/cpt_ram_1r1w.v
${CPT_ROOT}/rtl/common/cpt_fifo_ram.v
${CPT_ROOT}/rtl/common/cpt_fifo_sliced.v
${CPT_ROOT}/rtl/cpt_fp32_sub.v
${CPT_ROOT}/rtl/cpt_req.v
${CPT_ROOT}/rtl/cpt_cube_gq.v
${CPT_ROOT}/rtl/cpt_cube_cross.v
${CPT_ROOT}/rtl/cpt_cube_numer.v
${CPT_ROOT}/rtl/cpt_cube_lane.v
${CPT_ROOT}/rtl/cpt_cube.v
${CPT_ROOT}/rtl/cpt_desc_cache.v
${CPT_ROOT}/rtl/cpt_desc.v
${CPT_ROOT}/rtl/cpt_aniso_log2.v
${CPT_ROOT}/rtl/cpt_aniso_rcp.v
${CPT_ROOT}/rtl/cpt_aniso_two_over.v
${CPT_ROOT}/rtl/cpt_aniso_inv.v
${CPT_ROOT}/rtl/cpt_aniso_log_two_over.v
${CPT_ROOT}/rtl/cpt_aniso_wide_step.v
${CPT_ROOT}/rtl/cpt_aniso_length.v
${CPT_ROOT}/rtl/cpt_aniso_diag.v
${CPT_ROOT}/rtl/cpt_aniso_step.v
${CPT_ROOT}/rtl/cpt_aniso_count.v
${CPT_ROOT}/rtl/cpt_aniso_centre_srt.v
${CPT_ROOT}/rtl/cpt_aniso_centre.v
${CPT_ROOT}/rtl/cpt_aniso_lane.v
${CPT_ROOT}/rtl/cpt_aniso.v
${CPT_ROOT}/rtl/cpt_probe_pos.v
${CPT_ROOT}/rtl/cpt_probe_weight.v
${CPT_ROOT}/rtl/cpt_probe.v
${CPT_ROOT}/rtl/cpt_addr_recip.v
${CPT_ROOT}/rtl/cpt_addr_cube_edge.v
${CPT_ROOT}/rtl/cpt_addr_probe_fold.v
${CPT_ROOT}/rtl/cpt_addr_texel_fold.v
${CPT_ROOT}/rtl/cpt_addr_axis.v
${CPT_ROOT}/rtl/cpt_addr_coord.v
${CPT_ROOT}/rtl/cpt_addr_lane.v
${CPT_ROOT}/rtl/cpt_addr.v
${CPT_ROOT}/rtl/cpt_tag_bank.v
${CPT_ROOT}/rtl/cpt_tag_fill.v
${CPT_ROOT}/rtl/cpt_tag.v
${CPT_ROOT}/rtl/cpt_data_bank.v
${CPT_ROOT}/rtl/cpt_data.v
${CPT_ROOT}/rtl/cpt_fmt_half.v
${CPT_ROOT}/rtl/cpt_fmt_norm.v
${CPT_ROOT}/rtl/cpt_fmt_srgb_table.v
${CPT_ROOT}/rtl/cpt_fmt_bc_color.v
${CPT_ROOT}/rtl/cpt_fmt_bc_channel.v
${CPT_ROOT}/rtl/cpt_fmt_texel.v
${CPT_ROOT}/rtl/cpt_fmt_border.v
${CPT_ROOT}/rtl/cpt_fmt_ref.v
${CPT_ROOT}/rtl/cpt_fmt_compare.v
${CPT_ROOT}/rtl/cpt_fmt_gauss_table.v
${CPT_ROOT}/rtl/cpt_fmt.v
${CPT_ROOT}/rtl/cpt_filt_chan.v
${CPT_ROOT}/rtl/cpt_filt_csa.v
${CPT_ROOT}/rtl/cpt_filt_lzc.v
${CPT_ROOT}/rtl/cpt_filt_single.v
${CPT_ROOT}/rtl/cpt_filt_term.v
${CPT_ROOT}/rtl/cpt_filt_tree.v
${CPT_ROOT}/rtl/cpt_filt.v
${CPT_ROOT}/rtl/cpt_ret.v
${CPT_ROOT}/rtl/cpt_apb_regs.v
${CPT_ROOT}/rtl/cpt_axi.v
${CPT_ROOT}/rtl/cpt_top.v
