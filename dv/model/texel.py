from .fp import f32_floor_scaled, f32_is_inf, f32_is_nan, f32_sign

WRAP_REPEAT = 0
WRAP_MIRROR = 1
WRAP_CLAMP_EDGE = 2
WRAP_CLAMP_BORDER = 3

ONE = 1 << 32


# clamp to border keeps U in [-1, 2) so that the position stays narrow
BORDER_LOW = -ONE
BORDER_HIGH = 2 * ONE - 1


def wrapped_coordinate(bits, wrap):
    """Wrapped coordinate m, 32 fraction bits, 0 <= m <= 2**32 (-2**32 <= m < 2**33 for clamp to border)."""
    if f32_is_nan(bits):
        coordinate = 0
    elif f32_is_inf(bits):
        if wrap == WRAP_CLAMP_EDGE:
            return 0 if f32_sign(bits) else ONE
        if wrap == WRAP_CLAMP_BORDER:
            return BORDER_LOW if f32_sign(bits) else BORDER_HIGH
        coordinate = 0
    else:
        coordinate = f32_floor_scaled(bits, 32)
    if wrap == WRAP_REPEAT:
        return coordinate % ONE
    if wrap == WRAP_MIRROR:
        fraction = coordinate % ONE
        odd = (coordinate // ONE) % 2
        return ONE - fraction if odd else fraction
    if wrap == WRAP_CLAMP_BORDER:
        return min(max(coordinate, BORDER_LOW), BORDER_HIGH)
    return min(max(coordinate, 0), ONE)


def wrap_index(index, size, wrap):
    """Texel index in the level, or None for a border texel."""
    if wrap == WRAP_CLAMP_BORDER:
        return index if 0 <= index < size else None
    if index == -1:
        return size - 1 if wrap == WRAP_REPEAT else 0
    if index == size:
        return 0 if wrap == WRAP_REPEAT else size - 1
    return index


def axis_texels(bits, size, wrap, point):
    """Column (or row) pair and fraction (i0, i1, f) for one level."""
    m = wrapped_coordinate(bits, wrap)
    t = (m * size) >> 24
    if point:
        i0 = wrap_index(t >> 8, size, wrap)
        return i0, i0, 0
    shifted = t - 128
    i0 = shifted >> 8
    fraction = shifted & 255
    return wrap_index(i0, size, wrap), wrap_index(i0 + 1, size, wrap), fraction


def layer_index(bits, layer_count):
    """floor(r + 0.5) clamped to [0, layer_count - 1]."""
    if f32_is_nan(bits):
        return 0
    if f32_is_inf(bits):
        return 0 if f32_sign(bits) else layer_count - 1
    # floor(r + 0.5) = floor((2r + 1) / 2) on the exact value
    doubled = f32_floor_scaled(bits, 1)
    layer = (doubled + 1) >> 1
    return min(max(layer, 0), layer_count - 1)
