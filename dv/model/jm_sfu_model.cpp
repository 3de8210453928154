#include "jm_sfu_model.h"

namespace jm {

namespace {

// constants from rtl/sfu/jm_sfu_table.py, the same table as jm_sfu_table_pkg
constexpr int64_t inv_gain = 0x1351E87200EF;
constexpr int64_t gain = 0xD402407B335;
constexpr int64_t ln2 = 0xB17217F7D1CF8;
constexpr int64_t log2e = 0x17154;
constexpr int64_t gelu_a = 0x19884533D;
constexpr int64_t gelu_b = 0x12444F2A;
constexpr int64_t atanh_table[] = {
    0x0, 0x8C9F53D5682, 0x4162BBEA045, 0x202B12393D6,
    0x1005588AD37, 0x800AAC448D, 0x4001556223, 0x20002AAB11,
    0x1000055559, 0x80000AAAB, 0x400001555, 0x2000002AB,
    0x100000055, 0x8000000B, 0x40000001, 0x20000000,
    0x10000000, 0x8000000, 0x4000000, 0x2000000,
    0x1000000, 0x800000, 0x400000, 0x200000,
    0x100000, 0x80000, 0x40000, 0x20000,
    0x10000, 0x8000, 0x4000, 0x2000,
    0x1000, 0x800, 0x400, 0x200,
    0x100, 0x80, 0x40, 0x20,
    0x10,
};

constexpr int fraction = 44;
constexpr int64_t one = int64_t{1} << fraction;
constexpr int hyperbolic_last = 40;
constexpr int division_stages = 30;

constexpr uint32_t canonical_nan = 0x7FC00000u;
constexpr uint32_t positive_inf = 0x7F800000u;
constexpr uint32_t negative_inf = 0xFF800000u;
constexpr uint32_t positive_one = 0x3F800000u;
constexpr uint32_t negative_one = 0xBF800000u;
constexpr uint32_t negative_zero = 0x80000000u;

enum class Mode { kPass, kRotate, kVector };

int leading_zeros(uint64_t value, int width) {
    int zeros = 0;
    for (int bit = width - 1; bit >= 0 && !((value >> bit) & 1); --bit) {
        ++zeros;
    }
    return zeros;
}

uint64_t shift_right(uint64_t value, int amount) {
    return amount >= 64 ? 0 : value >> amount;
}

int64_t arith_right(int64_t value, int amount) {
    return amount >= 63 ? (value < 0 ? -1 : 0) : value >> amount;
}

// (a * b) >> shift for a product below 2^96 whose shifted value fits 64 bits
uint64_t product_shift(uint64_t a, uint64_t b, int shift) {
    const uint64_t a_low = a & 0xFFFFFFFFu;
    const uint64_t a_high = a >> 32;
    const uint64_t b_low = b & 0xFFFFFFFFu;
    const uint64_t b_high = b >> 32;
    const uint64_t low = a_low * b_low;
    const uint64_t middle = a_high * b_low + a_low * b_high + (low >> 32);
    const uint64_t high = a_high * b_high + (middle >> 32);
    const uint64_t word0 = (middle << 32) | (low & 0xFFFFFFFFu);
    if (shift == 0) {
        return word0;
    }
    return (word0 >> shift) | (high << (64 - shift));
}

// magnitude of a finite argument with the given fraction bits, saturated at limit
uint64_t to_fixed(uint32_t significand, int exponent, int bits, uint64_t limit) {
    const int shift = exponent - 23 + bits;
    uint64_t value = 0;
    if (shift >= 0) {
        value = shift >= 40 ? limit : uint64_t{significand} << shift;
    } else {
        value = shift_right(significand, -shift);
    }
    return value > limit ? limit : value;
}

// round to nearest even, value = mantissa * 2^scale
uint32_t round_pack(bool sign, uint64_t mantissa, int scale) {
    if (mantissa == 0) {
        return sign ? negative_zero : 0;
    }
    const int zeros = leading_zeros(mantissa, 64);
    uint64_t normal = mantissa << zeros;
    int biased = scale + 63 - zeros + 127;
    bool sticky = false;
    if (biased < 1) {
        const int amount = 1 - biased;
        sticky = amount >= 64 ? normal != 0 : (normal & ((uint64_t{1} << amount) - 1)) != 0;
        normal = shift_right(normal, amount);
        biased = 1;
    }
    uint64_t significand = normal >> 40;
    const bool guard = (normal >> 39) & 1;
    sticky = sticky || (normal & ((uint64_t{1} << 39) - 1)) != 0;
    significand += guard && (sticky || (significand & 1)) ? 1 : 0;
    uint64_t encoded = (uint64_t(biased - 1) << 23) + significand;
    if (biased >= 255 || encoded >= positive_inf) {
        encoded = positive_inf;
    }
    return (sign ? 0x80000000u : 0) | uint32_t(encoded);
}

}  // namespace

uint32_t sfu_eval(SfuFn fn, uint32_t arg) {
    if (fn == SfuFn::kNone) {
        return arg;
    }

    // decode
    const bool sign = arg >> 31;
    const int biased = (arg >> 23) & 0xFF;
    const uint32_t mantissa = arg & 0x7FFFFF;
    const bool nan = biased == 255 && mantissa != 0;
    const bool inf = biased == 255 && mantissa == 0;
    const bool zero = biased == 0 && mantissa == 0;
    const uint32_t significand = (biased != 0 ? 0x800000u : 0) | mantissa;
    const int exponent = (biased == 0 ? 1 : biased) - 127;

    const int normal_shift = leading_zeros(significand, 24);
    const uint32_t normal = significand << normal_shift;
    const int normal_exponent = exponent - normal_shift;

    const uint64_t limit = uint64_t{1} << 51;
    const uint64_t magnitude = biased >= 134 ? limit : to_fixed(significand, exponent, fraction, limit);

    // gelu argument of the exponential, 32 fraction bits
    const bool gelu_big = biased >= 131;
    const uint64_t gelu_x = gelu_big ? 0 : to_fixed(significand, exponent, 32, uint64_t{1} << 36);
    const uint64_t square = product_shift(gelu_x, gelu_x, 32);
    const uint64_t poly = gelu_a + product_shift(gelu_b, square, 32);
    uint64_t gelu_w = product_shift(poly, gelu_x, 32);
    if (gelu_big || gelu_w > (uint64_t{1} << 39)) {
        gelu_w = uint64_t{1} << 39;
    }

    // exponential argument
    int64_t u = 0;
    switch (fn) {
        case SfuFn::kExp:
            u = sign ? -int64_t(magnitude) : int64_t(magnitude);
            break;
        case SfuFn::kSigmoid:
        case SfuFn::kSilu:
            u = sign ? int64_t(magnitude) : -int64_t(magnitude);
            break;
        case SfuFn::kTanh:
            u = int64_t(magnitude << 1 > limit ? limit : magnitude << 1);
            break;
        case SfuFn::kGelu:
            u = sign ? int64_t(gelu_w << 12) : -int64_t(gelu_w << 12);
            break;
        default:
            break;
    }

    // range reduction, u = k ln2 + r
    const int64_t coarse = arith_right(u, 36);
    const int64_t k = (coarse * log2e + (int64_t{1} << 23)) >> 24;
    const int64_t r = u - ((k * ln2) >> 8);

    // hyperbolic phase
    const bool tanh_small = fn == SfuFn::kTanh && biased < 126;
    const int rsqrt_exponent = (normal_exponent & 1) ? normal_exponent + 1 : normal_exponent;
    Mode mode = Mode::kRotate;
    int64_t x = inv_gain;
    int64_t y = 0;
    int64_t z = tanh_small ? int64_t(magnitude) : r;
    if (fn == SfuFn::kRsqrt) {
        const int64_t a = int64_t(normal) << ((normal_exponent & 1) ? 20 : 21);
        mode = Mode::kVector;
        x = a + (one >> 2);
        y = a - (one >> 2);
        z = 0;
    } else if (fn == SfuFn::kRecip) {
        mode = Mode::kPass;
        x = int64_t(normal) << 21;
        y = one;
        z = 0;
    }

    for (int i = 1; i <= hyperbolic_last; ++i) {
        for (int repeat = 0; repeat < ((i == 4 || i == 13 || i == 40) ? 2 : 1); ++repeat) {
            if (mode == Mode::kPass) {
                continue;
            }
            const bool up = mode == Mode::kRotate ? z >= 0 : y < 0;
            const int64_t x_step = y >> i;
            const int64_t y_step = x >> i;
            if (up) {
                x += x_step;
                y += y_step;
                z -= atanh_table[i];
            } else {
                x -= x_step;
                y -= y_step;
                z += atanh_table[i];
            }
        }
    }

    // division operands
    const bool exp_family = fn == SfuFn::kExp || fn == SfuFn::kSigmoid || fn == SfuFn::kSilu ||
                            fn == SfuFn::kGelu || (fn == SfuFn::kTanh && !tanh_small);
    const int64_t sum = x + y;
    int64_t numerator = y;
    int64_t denominator = x;
    int scale = 0;
    if (fn == SfuFn::kExp) {
        numerator = sum;
        scale = int(k);
    } else if (exp_family) {
        numerator = one;
        if (k >= 0) {
            denominator = sum + arith_right(one, int(k));
            scale = -int(k);
        } else {
            denominator = one + arith_right(sum, int(-k));
        }
    } else if (fn == SfuFn::kRsqrt) {
        numerator = gain;
    }

    if (fn != SfuFn::kExp) {
        if (denominator >= 2 * one) {
            denominator >>= 1;
            scale -= 1;
        } else if (denominator < one) {
            denominator <<= 1;
            scale += 1;
        }
        if (numerator > 0 && numerator < one) {
            const int shift = leading_zeros(uint64_t(numerator), 48) - 3;
            numerator <<= shift;
            scale -= shift;
        }

        // linear vectoring, z converges to numerator / denominator
        y = numerator;
        x = denominator;
        z = 0;
        for (int i = 0; i < division_stages; ++i) {
            if (y >= 0) {
                y -= x >> i;
                z += one >> i;
            } else {
                y += x >> i;
                z -= one >> i;
            }
        }
    }

    // result mantissa and scale
    uint64_t result_mantissa = uint64_t(z);
    int result_scale = scale - fraction;
    bool result_sign = sign;
    switch (fn) {
        case SfuFn::kExp:
            result_mantissa = uint64_t(numerator);
            result_sign = false;
            break;
        case SfuFn::kSigmoid:
        case SfuFn::kRsqrt:
            result_sign = false;
            if (fn == SfuFn::kRsqrt) {
                result_scale -= rsqrt_exponent / 2;
            }
            break;
        case SfuFn::kTanh:
            if (!tanh_small) {
                int shift = -scale - 1;
                shift = shift < 0 ? 0 : (shift > 63 ? 63 : shift);
                result_mantissa = uint64_t(one - (z >> shift));
                result_scale = -fraction;
            }
            break;
        case SfuFn::kRecip:
            result_scale -= normal_exponent;
            break;
        case SfuFn::kGelu:
        case SfuFn::kSilu:
            result_mantissa = uint64_t{significand} * uint64_t(z >> 16);
            result_scale = scale - 28 + exponent - 23;
            break;
        default:
            break;
    }
    const uint32_t computed = round_pack(result_sign, result_mantissa, result_scale);

    // special values
    if (nan) {
        return canonical_nan;
    }
    switch (fn) {
        case SfuFn::kExp:
            return inf ? (sign ? 0 : positive_inf) : computed;
        case SfuFn::kTanh:
            if (biased < 115) {
                return arg;
            }
            if (biased >= 131) {
                return sign ? negative_one : positive_one;
            }
            return computed;
        case SfuFn::kSigmoid:
            return inf ? (sign ? 0 : positive_one) : computed;
        case SfuFn::kSilu:
            if (sign && biased >= 134) {
                return negative_zero;
            }
            return inf ? positive_inf : computed;
        case SfuFn::kGelu:
            if (sign && biased >= 131) {
                return negative_zero;
            }
            return inf ? positive_inf : computed;
        case SfuFn::kRecip:
            if (zero) {
                return sign ? negative_inf : positive_inf;
            }
            return inf ? (sign ? negative_zero : 0) : computed;
        case SfuFn::kRsqrt:
            if (zero) {
                return sign ? negative_inf : positive_inf;
            }
            if (sign) {
                return canonical_nan;
            }
            return inf ? 0 : computed;
        default:
            return computed;
    }
}

}  // namespace jm
