// records passed between units, as flat vectors
// a per-lane field of width W sits at LSB + lane * W
// include after cpt_defs.vh

// texture context, decoded descriptor copy carried by each quad
localparam TC_BASE_LSB = 0;
localparam TC_BASE_W = 32;
localparam TC_WM1_LSB = TC_BASE_LSB + TC_BASE_W;
localparam TC_WM1_W = 14;
localparam TC_HM1_LSB = TC_WM1_LSB + TC_WM1_W;
localparam TC_HM1_W = 14;
localparam TC_FMT_LSB = TC_HM1_LSB + TC_HM1_W;
localparam TC_FMT_W = 5;
localparam TC_TYPE_LSB = TC_FMT_LSB + TC_FMT_W;
localparam TC_TYPE_W = 2;
localparam TC_LEVELS_LSB = TC_TYPE_LSB + TC_TYPE_W;
localparam TC_LEVELS_W = 4;
localparam TC_LAYM1_LSB = TC_LEVELS_LSB + TC_LEVELS_W;
localparam TC_LAYM1_W = 11;
localparam TC_STRIDE_LSB = TC_LAYM1_LSB + TC_LAYM1_W;
localparam TC_STRIDE_W = 32;
// offset of level k (1..14) at TC_LOFF_LSB + (k - 1) * TC_LOFF_W
localparam TC_LOFF_LSB = TC_STRIDE_LSB + TC_STRIDE_W;
localparam TC_LOFF_W = 24;
localparam TC_W = TC_LOFF_LSB + 14 * TC_LOFF_W;

// sampler context, decoded
localparam SC_FILTER_LSB = 0;
localparam SC_FILTER_W = 2;
localparam SC_PFILT_BIT = SC_FILTER_LSB + SC_FILTER_W;
localparam SC_MAXP_LSB = SC_PFILT_BIT + 1;
localparam SC_MAXP_W = 4;
localparam SC_PSET_LSB = SC_MAXP_LSB + SC_MAXP_W;
localparam SC_PSET_W = 2;
localparam SC_WRAPU_LSB = SC_PSET_LSB + SC_PSET_W;
localparam SC_WRAPV_LSB = SC_WRAPU_LSB + 2;
localparam SC_WRAP_W = 2;
localparam SC_CMPEN_BIT = SC_WRAPV_LSB + SC_WRAP_W;
localparam SC_CMPF_LSB = SC_CMPEN_BIT + 1;
localparam SC_CMPF_W = 3;
localparam SC_BIAS_LSB = SC_CMPF_LSB + SC_CMPF_W;
localparam SC_BIAS_W = 13;
localparam SC_MINLOD_LSB = SC_BIAS_LSB + SC_BIAS_W;
localparam SC_MAXLOD_LSB = SC_MINLOD_LSB + 12;
localparam SC_CLAMP_W = 12;
localparam SC_BORDER_LSB = SC_MAXLOD_LSB + SC_CLAMP_W;
localparam SC_BORDER_W = 128;
localparam SC_W = SC_BORDER_LSB + SC_BORDER_W;

// cube record, cpt_cube to cpt_aniso (cube queue entry), lane l at [l * QC_LANE_W +: QC_LANE_W], then the slot
localparam QC_FACE_LSB = 0;
localparam QC_FACE_W = 3;
localparam QC_SC_LSB = QC_FACE_LSB + QC_FACE_W;
localparam QC_TC_LSB = QC_SC_LSB + 32;
localparam QC_MA_LSB = QC_TC_LSB + 32;
localparam QC_DSDX_LSB = QC_MA_LSB + 32;
localparam QC_DTDX_LSB = QC_DSDX_LSB + 32;
localparam QC_DSDY_LSB = QC_DTDX_LSB + 32;
localparam QC_DTDY_LSB = QC_DSDY_LSB + 32;
localparam QC_LANE_W = QC_DTDY_LSB + 32;
localparam QC_SLOT_LSB = 4 * QC_LANE_W;
localparam QC_W = QC_SLOT_LSB + 8;

// quad request, cpt_req to cpt_desc (request queue entry)
localparam QR_SLOT_LSB = 0;
localparam QR_TEXIDX_LSB = QR_SLOT_LSB + 8;
localparam QR_SMPIDX_LSB = QR_TEXIDX_LSB + 8;
localparam QR_LODEXP_BIT = QR_SMPIDX_LSB + 8;
localparam QR_LOD_LSB = QR_LODEXP_BIT + 1;
localparam QR_LOD_W = 16;
localparam QR_U_LSB = QR_LOD_LSB + QR_LOD_W;
localparam QR_V_LSB = QR_U_LSB + 128;
localparam QR_R_LSB = QR_V_LSB + 128;
localparam QR_DUDX_LSB = QR_R_LSB + 128;
localparam QR_DVDX_LSB = QR_DUDX_LSB + 128;
localparam QR_DRDX_LSB = QR_DVDX_LSB + 128;
localparam QR_DUDY_LSB = QR_DRDX_LSB + 128;
localparam QR_DVDY_LSB = QR_DUDY_LSB + 128;
localparam QR_DRDY_LSB = QR_DVDY_LSB + 128;
localparam QR_REF_LSB = QR_DRDY_LSB + 128;
localparam QR_W = QR_REF_LSB + 128;

// quad with descriptor copies, cpt_desc to cpt_aniso
localparam QD_REQ_LSB = 0;
localparam QD_ERR_BIT = QD_REQ_LSB + QR_W;
localparam QD_TCTX_LSB = QD_ERR_BIT + 1;
localparam QD_SCTX_LSB = QD_TCTX_LSB + TC_W;
localparam QD_W = QD_SCTX_LSB + SC_W;

// quad after setup, cpt_aniso to cpt_probe (quad queue entry)
localparam QA_SLOT_LSB = 0;
localparam QA_ERR_BIT = QA_SLOT_LSB + 8;
localparam QA_U_LSB = QA_ERR_BIT + 1;
localparam QA_V_LSB = QA_U_LSB + 128;
localparam QA_STEPU_LSB = QA_V_LSB + 128;
localparam QA_STEPV_LSB = QA_STEPU_LSB + 128;
localparam QA_LAYER_LSB = QA_STEPV_LSB + 128;
localparam QA_LAYER_W = 11;
localparam QA_FACE_LSB = QA_LAYER_LSB + 4 * QA_LAYER_W;
localparam QA_FACE_W = 3;
localparam QA_LEVEL_LSB = QA_FACE_LSB + 4 * QA_FACE_W;
localparam QA_LEVEL_W = 4;
localparam QA_LFRAC_LSB = QA_LEVEL_LSB + 4 * QA_LEVEL_W;
localparam QA_LFRAC_W = 8;
localparam QA_NPROBE_LSB = QA_LFRAC_LSB + 4 * QA_LFRAC_W;
localparam QA_NPROBE_W = 5;
localparam QA_WROW_LSB = QA_NPROBE_LSB + 4 * QA_NPROBE_W;
localparam QA_WROW_W = 6;
localparam QA_REF_LSB = QA_WROW_LSB + 4 * QA_WROW_W;
localparam QA_TCTX_LSB = QA_REF_LSB + 128;
localparam QA_SCTX_LSB = QA_TCTX_LSB + TC_W;
localparam QA_W = QA_SCTX_LSB + SC_W;

// probe cycle, cpt_probe to cpt_addr
localparam PC_SLOT_LSB = 0;
localparam PC_ERR_BIT = PC_SLOT_LSB + 8;
localparam PC_FIRST_BIT = PC_ERR_BIT + 1;
localparam PC_LAST_BIT = PC_FIRST_BIT + 1;
localparam PC_LMASK_LSB = PC_LAST_BIT + 1;
localparam PC_U_LSB = PC_LMASK_LSB + 4;
localparam PC_V_LSB = PC_U_LSB + 128;
localparam PC_LAYER_LSB = PC_V_LSB + 128;
localparam PC_LAYER_W = 11;
localparam PC_FACE_LSB = PC_LAYER_LSB + 4 * PC_LAYER_W;
localparam PC_FACE_W = 3;
localparam PC_LEVEL_LSB = PC_FACE_LSB + 4 * PC_FACE_W;
localparam PC_LEVEL_W = 4;
localparam PC_LFRAC_LSB = PC_LEVEL_LSB + 4 * PC_LEVEL_W;
localparam PC_LFRAC_W = 8;
localparam PC_PW_LSB = PC_LFRAC_LSB + 4 * PC_LFRAC_W;
localparam PC_PW_W = 9;
localparam PC_REF_LSB = PC_PW_LSB + 4 * PC_PW_W;
localparam PC_TCTX_LSB = PC_REF_LSB + 128;
localparam PC_SCTX_LSB = PC_TCTX_LSB + TC_W;
localparam PC_W = PC_SCTX_LSB + SC_W;

// filter sideband of a probe cycle, cpt_addr to cpt_fmt
// fractions are per lane and level at (lane * 2 + level) * 8
// texel k of a lane is level k[2], row k[1], column k[0]
localparam SB_LMASK_LSB = 0;
localparam SB_FX_LSB = SB_LMASK_LSB + 4;
localparam SB_FY_LSB = SB_FX_LSB + 64;
localparam SB_LFRAC_LSB = SB_FY_LSB + 64;
localparam SB_PW_LSB = SB_LFRAC_LSB + 32;
localparam SB_SUB_LSB = SB_PW_LSB + 36;
localparam SB_SUB_W = 4;
localparam SB_BFLAG_LSB = SB_SUB_LSB + 32 * SB_SUB_W;
localparam SB_FMT_LSB = SB_BFLAG_LSB + 32;
localparam SB_CMPEN_BIT = SB_FMT_LSB + 5;
localparam SB_CMPF_LSB = SB_CMPEN_BIT + 1;
localparam SB_REF_LSB = SB_CMPF_LSB + 3;
localparam SB_BCOL_LSB = SB_REF_LSB + 128;
localparam SB_PFILT_BIT = SB_BCOL_LSB + 128;
localparam SB_W = SB_PFILT_BIT + 1;

// line entry of a pass, per lane and tag bank at (lane * 8 + tbank) * LE_W
// tbank is {group, bank in group}; the set is the hash of the line's level address
localparam LE_VALID_BIT = 0;
localparam LE_ADDR_LSB = 1;
localparam LE_SET_LSB = LE_ADDR_LSB + CPT_LINE_ADDR_W;
localparam LE_W = LE_SET_LSB + CPT_SET_W;

// texel entry of a pass, per lane and texel at (lane * 8 + texel) * TE_W
// the element is read from the line that the lane holds in tag bank TE_TB, in the
// data bank of element-row parity TE_PAR, from 32-bit column TE_COL of its 256-bit row
localparam TE_EN_BIT = 0;
localparam TE_TB_LSB = 1;
localparam TE_TB_W = CPT_TBANK_W;
localparam TE_PAR_BIT = TE_TB_LSB + TE_TB_W;
localparam TE_COL_LSB = TE_PAR_BIT + 1;
localparam TE_COL_W = 3;
localparam TE_W = TE_COL_LSB + TE_COL_W;

// pass, cpt_addr to cpt_tag (one pass per probe cycle)
localparam PS_SLOT_LSB = 0;
localparam PS_ERR_BIT = PS_SLOT_LSB + CPT_SLOT_W;
localparam PS_QFIRST_BIT = PS_ERR_BIT + 1;
localparam PS_QLAST_BIT = PS_QFIRST_BIT + 1;
localparam PS_ECLASS_LSB = PS_QLAST_BIT + 1;
localparam PS_LINE_LSB = PS_ECLASS_LSB + CPT_ECLASS_W;
localparam PS_TEX_LSB = PS_LINE_LSB + CPT_PASS_LINES * LE_W;
localparam PS_SB_LSB = PS_TEX_LSB + CPT_LANES * CPT_TEXELS * TE_W;
localparam PS_W = PS_SB_LSB + SB_W;

// resolved line entry, per lane and tag bank at (lane * 8 + tbank) * PL_W
localparam PL_VALID_BIT = 0;
localparam PL_SET_LSB = 1;
localparam PL_WAY_LSB = PL_SET_LSB + CPT_SET_W;
localparam PL_W = PL_WAY_LSB + CPT_WAY_W;

// pending pass, cpt_tag to cpt_data (pending queue entry)
// PD_REL marks the line slots whose reference this pass releases
localparam PD_SLOT_LSB = 0;
localparam PD_ERR_BIT = PD_SLOT_LSB + CPT_SLOT_W;
localparam PD_QFIRST_BIT = PD_ERR_BIT + 1;
localparam PD_QLAST_BIT = PD_QFIRST_BIT + 1;
localparam PD_LINE_LSB = PD_QLAST_BIT + 1;
localparam PD_REL_LSB = PD_LINE_LSB + CPT_PASS_LINES * PL_W;
localparam PD_TEX_LSB = PD_REL_LSB + CPT_PASS_LINES;
localparam PD_SB_LSB = PD_TEX_LSB + CPT_LANES * CPT_TEXELS * TE_W;
localparam PD_W = PD_SB_LSB + SB_W;

// assembled probe cycle, cpt_data to cpt_fmt
// raw element of texel k of a lane at TX_DATA_LSB + (lane * 8 + k) * 128
localparam TX_SLOT_LSB = 0;
localparam TX_ERR_BIT = TX_SLOT_LSB + 8;
localparam TX_QLAST_BIT = TX_ERR_BIT + 1;
localparam TX_TVALID_LSB = TX_QLAST_BIT + 1;
localparam TX_DATA_LSB = TX_TVALID_LSB + 32;
localparam TX_SB_LSB = TX_DATA_LSB + 32 * 128;
localparam TX_W = TX_SB_LSB + SB_W;

// decoded and compared texels and weights, cpt_fmt to cpt_filt
// r32f texels sit in bits 31:0 of their field
// texel k of a lane at (lane * 8 + k) * 64, weight at (lane * 8 + k) * 33
localparam FI_SLOT_LSB = 0;
localparam FI_ERR_BIT = FI_SLOT_LSB + 8;
localparam FI_QLAST_BIT = FI_ERR_BIT + 1;
localparam FI_LMASK_LSB = FI_QLAST_BIT + 1;
localparam FI_FMT_LSB = FI_LMASK_LSB + 4;
localparam FI_TEXEL_LSB = FI_FMT_LSB + 5;
localparam FI_WEIGHT_LSB = FI_TEXEL_LSB + 32 * 64;
localparam FI_W = FI_WEIGHT_LSB + 32 * 33;

// finished quad, cpt_filt to cpt_ret
localparam RS_SLOT_LSB = 0;
localparam RS_ERR_BIT = RS_SLOT_LSB + 8;
localparam RS_DATA_LSB = RS_ERR_BIT + 1;
localparam RS_W = RS_DATA_LSB + 256;
