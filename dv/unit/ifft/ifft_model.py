# ============================================================================
# ifft_model.py : exact model of the inverse FFT
# ============================================================================
"""Bit-exact radix-2^2 inverse FFT of the interface specification, section 7.7."""

import math

XF_MAX = (1 << 17) - 1
XF_MIN = -(1 << 17)


def round_away(value):
    if value >= 0:
        return int(math.floor(value + 0.5))
    return -int(math.floor(-value + 0.5))


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def twiddle(index, size):
    angle = 2.0 * math.pi * index / size
    return round_away(65536.0 * math.cos(angle)), round_away(65536.0 * math.sin(angle))


def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def ifft_exact(samples):
    """samples: list of (re, im) integer pairs, length 256 or 1024."""
    size = len(samples)
    stages = size.bit_length() - 1
    x = [tuple(pair) for pair in samples]
    for stage in range(stages):
        span = size >> (stage + 1)
        for base in range(0, size, 2 * span):
            for i in range(span):
                a_re, a_im = x[base + i]
                b_re, b_im = x[base + i + span]
                x[base + i] = ((a_re + b_re + 1) >> 1, (a_im + b_im + 1) >> 1)
                d_re = sat((a_re - b_re + 1) >> 1, 18)
                d_im = sat((a_im - b_im + 1) >> 1, 18)
                if stage % 2 == 0 and i >= span // 2:
                    d_re, d_im = -d_im, d_re
                x[base + i + span] = (d_re, d_im)

        # twiddles of the pair, over blocks of four times the stage span
        if stage % 2 == 1:
            block = 4 * span
            for base in range(0, size, block):
                for r in range(block):
                    q = r % (block // 4)
                    k = (0, 2, 1, 3)[r // (block // 4)]
                    t_re, t_im = twiddle((k * q) << (stage - 1), size)
                    v_re, v_im = x[base + r]
                    p_re = v_re * t_re - v_im * t_im
                    p_im = v_re * t_im + v_im * t_re
                    x[base + r] = (sat(rnd(p_re, 16), 18), sat(rnd(p_im, 16), 18))
    return [x[bitrev(n, stages)] for n in range(size)]
