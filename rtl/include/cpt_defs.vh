// block sizes
localparam CPT_LANES = 4;
localparam CPT_SLOTS = 192;
localparam CPT_SLOT_W = 8;
localparam CPT_TAG_W = 12;
localparam CPT_TEXIDX_W = 8;
localparam CPT_SMPIDX_W = 8;

// queue depths
localparam CPT_RQ_DEPTH = 16;
localparam CPT_CQ_DEPTH = 32;
localparam CPT_QQ_DEPTH = 16;
localparam CPT_PQ_DEPTH = 8;
localparam CPT_PEND_DEPTH = 192;
localparam CPT_RETQ_DEPTH = 16;

// texel cache
localparam CPT_GROUPS = 2;
localparam CPT_TBANKS = 8;
localparam CPT_TBANK_W = 3;
localparam CPT_TBANKS_PER_GROUP = 4;
localparam CPT_SETS = 16;
localparam CPT_SET_W = 4;
localparam CPT_WAYS = 4;
localparam CPT_WAY_W = 2;
localparam CPT_SETWAY_W = CPT_SET_W + CPT_WAY_W;
localparam CPT_LINES = CPT_TBANKS * CPT_SETS * CPT_WAYS;
localparam CPT_DBANKS = 16;
localparam CPT_DBANK_W = 4;
localparam CPT_DROW_W = CPT_SETWAY_W;
localparam CPT_DROW_BITS = 256;
localparam CPT_REF_W = 8;
localparam CPT_TRACKERS = 96;
localparam CPT_TRK_W = 7;
localparam CPT_LINE_ADDR_W = 34;
localparam CPT_TEXELS = 8;
localparam CPT_ELEM_W = 128;
localparam CPT_ECLASS_W = 2;
localparam CPT_FILLS_PER_CYCLE = 4;
// line slots of a pass, one per lane and tag bank
localparam CPT_PASS_LINES = CPT_LANES * CPT_TBANKS;

// axi and apb
localparam CPT_AXI_ADDR_W = 40;
localparam CPT_AXI_DATA_W = 256;
localparam CPT_AXI_ID_W = 7;
localparam CPT_DESC_ID_TEX = 7'd96;
localparam CPT_DESC_ID_SMP = 7'd112;
localparam CPT_DESC_SLOTS = 16;
localparam CPT_DESC_SLOT_W = 4;
localparam CPT_DESC_ENTRIES = 64;
localparam CPT_DESC_ENTRY_W = 6;
localparam CPT_APB_ADDR_W = 12;

// filter modes
localparam CPT_FILTER_POINT = 2'd0;
localparam CPT_FILTER_BILINEAR = 2'd1;
localparam CPT_FILTER_TRILINEAR = 2'd2;
localparam CPT_FILTER_ANISO = 2'd3;

// wrap modes
localparam CPT_WRAP_REPEAT = 2'd0;
localparam CPT_WRAP_MIRROR = 2'd1;
localparam CPT_WRAP_EDGE = 2'd2;
localparam CPT_WRAP_BORDER = 2'd3;

// texture types
localparam CPT_TYPE_2D = 2'd0;
localparam CPT_TYPE_ARRAY = 2'd1;
localparam CPT_TYPE_CUBE = 2'd2;

// formats
localparam CPT_FMT_RGBA8_UNORM = 5'd0;
localparam CPT_FMT_RGBA8_SNORM = 5'd1;
localparam CPT_FMT_RGBA8_SRGB = 5'd2;
localparam CPT_FMT_RGB10A2 = 5'd3;
localparam CPT_FMT_RG16 = 5'd4;
localparam CPT_FMT_RGBA16F = 5'd5;
localparam CPT_FMT_R32F = 5'd6;
localparam CPT_FMT_BC1 = 5'd7;
localparam CPT_FMT_BC3 = 5'd8;
localparam CPT_FMT_BC4 = 5'd9;
localparam CPT_FMT_BC5 = 5'd10;
localparam CPT_FMT_LAST = 5'd10;

// element classes
localparam CPT_ELEM_4B = 2'd0;
localparam CPT_ELEM_8B = 2'd1;
localparam CPT_ELEM_16B = 2'd2;

// fixed point
localparam CPT_LOD_W = 14;
localparam CPT_FRAC_W = 8;
localparam CPT_WT_W = 9;
localparam CPT_CWT_W = 33;
localparam CPT_FP16_W = 16;
localparam CPT_TEXEL_W = 64;

// texture descriptor, bit positions in the 512-bit little-endian image
localparam CPT_TD_BASE_LSB = 0;
localparam CPT_TD_BASE_W = 32;
localparam CPT_TD_WM1_LSB = 32;
localparam CPT_TD_WM1_W = 14;
localparam CPT_TD_HM1_LSB = 48;
localparam CPT_TD_HM1_W = 14;
localparam CPT_TD_VALID_BIT = 63;
localparam CPT_TD_FMT_LSB = 64;
localparam CPT_TD_FMT_W = 5;
localparam CPT_TD_TYPE_LSB = 72;
localparam CPT_TD_TYPE_W = 2;
localparam CPT_TD_LEVELS_LSB = 76;
localparam CPT_TD_LEVELS_W = 4;
localparam CPT_TD_LAYM1_LSB = 80;
localparam CPT_TD_LAYM1_W = 11;
localparam CPT_TD_STRIDE_LSB = 96;
localparam CPT_TD_STRIDE_W = 32;
localparam CPT_TD_LOFF_LSB = 128;
localparam CPT_TD_LOFF_W = 24;
localparam CPT_TD_LOFF_N = 14;

// sampler descriptor, bit positions in the 256-bit little-endian image
localparam CPT_SD_FILTER_LSB = 0;
localparam CPT_SD_FILTER_W = 3;
localparam CPT_SD_PFILT_LSB = 3;
localparam CPT_SD_PFILT_W = 2;
localparam CPT_SD_MAXP_LSB = 8;
localparam CPT_SD_MAXP_W = 4;
localparam CPT_SD_PSET_LSB = 12;
localparam CPT_SD_PSET_W = 2;
localparam CPT_SD_WRAPU_LSB = 16;
localparam CPT_SD_WRAPV_LSB = 20;
localparam CPT_SD_WRAP_W = 3;
localparam CPT_SD_CMPEN_BIT = 24;
localparam CPT_SD_CMPF_LSB = 25;
localparam CPT_SD_CMPF_W = 3;
localparam CPT_SD_VALID_BIT = 31;
localparam CPT_SD_BIAS_LSB = 32;
localparam CPT_SD_BIAS_W = 13;
localparam CPT_SD_MINLOD_LSB = 48;
localparam CPT_SD_MAXLOD_LSB = 64;
localparam CPT_SD_CLAMP_W = 12;
localparam CPT_SD_BORDER_LSB = 128;
localparam CPT_SD_BORDER_W = 128;

// port and register widths
localparam CPT_FP32_W = 32;
localparam CPT_QUAD_FP32_W = CPT_LANES * CPT_FP32_W;
localparam CPT_RESP_DATA_W = CPT_LANES * CPT_TEXEL_W;
localparam CPT_APB_DATA_W = 32;
localparam CPT_TABLE_BASE_W = 32;
localparam CPT_TABLE_BASE_LSB = CPT_AXI_ADDR_W - CPT_TABLE_BASE_W;
localparam CPT_TD_BYTES_LOG2 = 6;
localparam CPT_SD_BYTES_LOG2 = 5;
localparam CPT_PARAM_SETS = 4;
localparam CPT_PARAM_W = 32;
localparam CPT_PARAMS_W = CPT_PARAM_SETS * CPT_PARAM_W;
localparam CPT_SLOT_COUNT_W = CPT_SLOT_W;
localparam CPT_TD_PAD_W = CPT_AXI_ADDR_W - CPT_TEXIDX_W - CPT_TD_BYTES_LOG2;
localparam CPT_SD_PAD_W = CPT_AXI_ADDR_W - CPT_SMPIDX_W - CPT_SD_BYTES_LOG2;
