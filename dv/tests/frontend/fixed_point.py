"""Integer helpers shared by the front-end models."""


def round_shift(value, shift):
    """value / 2^shift rounded half to even (Python integers)."""
    if shift <= 0:
        return value << -shift
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def saturate(value, width):
    """Clamp to a signed width; returns (value, saturated)."""
    top = (1 << (width - 1)) - 1
    if value > top:
        return top, True
    if value < -top - 1:
        return -top - 1, True
    return value, False


def round_sat(value, shift, width):
    return saturate(round_shift(value, shift), width)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value
