#ifndef CPT_REGS_H
#define CPT_REGS_H

/* register offsets */
#define CPT_REG_ID 0x000u
#define CPT_REG_TEX_BASE 0x004u
#define CPT_REG_SMP_BASE 0x008u
#define CPT_REG_INVALIDATE 0x00Cu
#define CPT_REG_STATUS 0x010u
#define CPT_REG_ERROR 0x014u
#define CPT_REG_PARAM0 0x020u
#define CPT_REG_PARAM1 0x024u
#define CPT_REG_PARAM2 0x028u
#define CPT_REG_PARAM3 0x02Cu
#define CPT_REG_PARAM(k) (CPT_REG_PARAM0 + 4u * (unsigned)(k))
#define CPT_PARAM_SETS 4u

/* reset values */
#define CPT_ID_VALUE 0x43505401u
#define CPT_TEX_BASE_RESET 0x00000000u
#define CPT_SMP_BASE_RESET 0x00000000u
#define CPT_STATUS_RESET 0x00000000u
#define CPT_ERROR_RESET 0x00000000u
#define CPT_PARAM0_RESET 0x9264A4F8u
#define CPT_PARAM1_RESET 0x95C534F8u
#define CPT_PARAM2_RESET 0x10040100u
#define CPT_PARAM3_RESET 0x10040100u

/* table bases, address bits 39:8 */
#define CPT_BASE_SHIFT 8u
#define CPT_BASE_ALIGN 256u
#define CPT_BASE_FROM_ADDR(addr) ((unsigned)((unsigned long long)(addr) >> CPT_BASE_SHIFT))

/* INVALIDATE */
#define CPT_INVALIDATE_TEX (1u << 0)
#define CPT_INVALIDATE_SMP (1u << 1)
#define CPT_INVALIDATE_TEXEL (1u << 2)
#define CPT_INVALIDATE_ALL (CPT_INVALIDATE_TEX | CPT_INVALIDATE_SMP | CPT_INVALIDATE_TEXEL)

/* STATUS */
#define CPT_STATUS_SLOTS_SHIFT 0u
#define CPT_STATUS_SLOTS_MASK 0xFFu
#define CPT_STATUS_BUSY (1u << 8)

/* ERROR, write one to clear */
#define CPT_ERROR_TEX_READ (1u << 0)
#define CPT_ERROR_SMP_READ (1u << 1)
#define CPT_ERROR_TEX_BAD (1u << 2)
#define CPT_ERROR_SMP_BAD (1u << 3)
#define CPT_ERROR_FILL (1u << 4)
#define CPT_ERROR_ALL 0x1Fu

/* PARAMk, factors unsigned with 8 fraction bits */
#define CPT_PARAM_FRAC_BITS 8u
#define CPT_PARAM_FACTOR_MASK 0x3FFu
#define CPT_PARAM_LENGTH_SHIFT 0u
#define CPT_PARAM_BLUR_SHIFT 10u
#define CPT_PARAM_ALIAS_SHIFT 20u
#define CPT_PARAM_RULE_SHIFT 31u
#define CPT_PARAM_RULE_NEAREST 0u
#define CPT_PARAM_RULE_CEIL 1u
#define CPT_PARAM(length, blur, alias, rule)                              \
  ((((unsigned)(length) & CPT_PARAM_FACTOR_MASK) << CPT_PARAM_LENGTH_SHIFT) | \
   (((unsigned)(blur) & CPT_PARAM_FACTOR_MASK) << CPT_PARAM_BLUR_SHIFT) |     \
   (((unsigned)(alias) & CPT_PARAM_FACTOR_MASK) << CPT_PARAM_ALIAS_SHIFT) |   \
   (((unsigned)(rule) & 1u) << CPT_PARAM_RULE_SHIFT))

/* descriptor sizes and addresses */
#define CPT_TD_BYTES 64u
#define CPT_SD_BYTES 32u
#define CPT_TD_ADDR(tex_base, index) \
  (((unsigned long long)(tex_base) << CPT_BASE_SHIFT) + (unsigned long long)(index) * CPT_TD_BYTES)
#define CPT_SD_ADDR(smp_base, index) \
  (((unsigned long long)(smp_base) << CPT_BASE_SHIFT) + (unsigned long long)(index) * CPT_SD_BYTES)

/* texture descriptor, bit positions in the little-endian 512-bit image */
#define CPT_TD_BASE_LSB 0u
#define CPT_TD_BASE_W 32u
#define CPT_TD_WM1_LSB 32u
#define CPT_TD_WM1_W 14u
#define CPT_TD_HM1_LSB 48u
#define CPT_TD_HM1_W 14u
#define CPT_TD_VALID_BIT 63u
#define CPT_TD_FMT_LSB 64u
#define CPT_TD_FMT_W 5u
#define CPT_TD_TYPE_LSB 72u
#define CPT_TD_TYPE_W 2u
#define CPT_TD_LEVELS_LSB 76u
#define CPT_TD_LEVELS_W 4u
#define CPT_TD_LAYM1_LSB 80u
#define CPT_TD_LAYM1_W 11u
#define CPT_TD_STRIDE_LSB 96u
#define CPT_TD_STRIDE_W 32u
#define CPT_TD_LOFF_LSB 128u
#define CPT_TD_LOFF_W 24u
#define CPT_TD_LOFF_N 14u
#define CPT_TD_LOFF_LSB_OF(level) (CPT_TD_LOFF_LSB + CPT_TD_LOFF_W * ((unsigned)(level) - 1u))
#define CPT_TD_LEVELS_MAX 15u

/* sampler descriptor, bit positions in the little-endian 256-bit image */
#define CPT_SD_FILTER_LSB 0u
#define CPT_SD_FILTER_W 3u
#define CPT_SD_PFILT_LSB 3u
#define CPT_SD_PFILT_W 2u
#define CPT_SD_MAXP_LSB 8u
#define CPT_SD_MAXP_W 4u
#define CPT_SD_PSET_LSB 12u
#define CPT_SD_PSET_W 2u
#define CPT_SD_WRAPU_LSB 16u
#define CPT_SD_WRAPV_LSB 20u
#define CPT_SD_WRAP_W 3u
#define CPT_SD_CMPEN_BIT 24u
#define CPT_SD_CMPF_LSB 25u
#define CPT_SD_CMPF_W 3u
#define CPT_SD_VALID_BIT 31u
#define CPT_SD_BIAS_LSB 32u
#define CPT_SD_BIAS_W 13u
#define CPT_SD_MINLOD_LSB 48u
#define CPT_SD_MAXLOD_LSB 64u
#define CPT_SD_CLAMP_W 12u
#define CPT_SD_BORDER_LSB 128u
#define CPT_SD_BORDER_W 128u

/* formats */
#define CPT_FMT_RGBA8_UNORM 0u
#define CPT_FMT_RGBA8_SNORM 1u
#define CPT_FMT_RGBA8_SRGB 2u
#define CPT_FMT_RGB10A2 3u
#define CPT_FMT_RG16 4u
#define CPT_FMT_RGBA16F 5u
#define CPT_FMT_R32F 6u
#define CPT_FMT_BC1 7u
#define CPT_FMT_BC3 8u
#define CPT_FMT_BC4 9u
#define CPT_FMT_BC5 10u
#define CPT_FMT_LAST 10u

/* texture types */
#define CPT_TYPE_2D 0u
#define CPT_TYPE_ARRAY 1u
#define CPT_TYPE_CUBE 2u

/* filter modes */
#define CPT_FILTER_POINT 0u
#define CPT_FILTER_BILINEAR 1u
#define CPT_FILTER_TRILINEAR 2u
#define CPT_FILTER_ANISO 3u

/* probe filters */
#define CPT_PFILT_BILINEAR 0u
#define CPT_PFILT_GAUSSIAN 1u

/* wrap modes */
#define CPT_WRAP_REPEAT 0u
#define CPT_WRAP_MIRROR 1u
#define CPT_WRAP_EDGE 2u
#define CPT_WRAP_BORDER 3u

#endif
