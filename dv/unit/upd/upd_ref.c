/* Golden values for the emp_upd testbench, written from the update numerics
 * of the interface specification. Plain binary32 arithmetic, so it must be
 * built with -ffp-contract=off and without fast-math. */
#include <math.h>
#include <stdint.h>
#include <string.h>

/* Verilator builds this file as C++, so the DPI names keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define REF_DOMAINS 8
#define REF_MAX_DIM 512
#define REF_LANES 16
#define REF_PARTIALS 4
#define REF_QNAN 0x7FC00000u

static float bag_grad[REF_DOMAINS][REF_MAX_DIM];
static float bag_mean[REF_DOMAINS];

static float from_bits(uint32_t bits)
{
    float value;
    memcpy(&value, &bits, sizeof value);
    return value;
}

static uint32_t to_bits(float value)
{
    uint32_t bits;
    if (isnan(value)) {
        return REF_QNAN;
    }
    memcpy(&bits, &value, sizeof bits);
    return bits;
}

/* Exact widening of a stored FP16 or BF16 element (fmt 1 or 2) */
uint32_t upd_ref_widen(int fmt, uint32_t bits)
{
    uint32_t sign, exponent, fraction;

    if (fmt == 2) {
        return (bits & 0xFFFFu) << 16;
    }
    if (fmt != 1) {
        return bits;
    }
    sign = (bits >> 15) & 1u;
    exponent = (bits >> 10) & 0x1Fu;
    fraction = bits & 0x3FFu;
    if (exponent == 0x1Fu) {
        return (sign << 31) | 0x7F800000u | (fraction << 13);
    }
    if (exponent == 0) {
        /* Subnormal FP16 values are normal in binary32 */
        float value = (float)fraction * 0x1p-24f;
        return (sign << 31) | to_bits(value);
    }
    return (sign << 31) | ((exponent + 112u) << 23) | (fraction << 13);
}

uint32_t upd_ref_mean_scale(int len)
{
    return to_bits(1.0f / (float)len);
}

/* Stores the bag's gradient and forms G from Q in the stated order:
 * four partials per lane, then the lanes pairwise */
void upd_ref_grad(int domain, int dim, const uint32_t *grad)
{
    float part[REF_LANES][REF_PARTIALS];
    float lane_sum[REF_LANES];
    int d, k, width;

    for (k = 0; k < REF_LANES; k++) {
        for (d = 0; d < REF_PARTIALS; d++) {
            part[k][d] = 0.0f;
        }
    }
    for (d = 0; d < dim; d++) {
        float g = from_bits(grad[d]);
        float square = g * g;
        int group = d / REF_LANES;
        bag_grad[domain][d] = g;
        part[d % REF_LANES][group % REF_PARTIALS] = part[d % REF_LANES][group % REF_PARTIALS] + square;
    }
    for (k = 0; k < REF_LANES; k++) {
        float low = part[k][0] + part[k][1];
        float high = part[k][2] + part[k][3];
        lane_sum[k] = low + high;
    }
    for (width = REF_LANES; width > 1; width /= 2) {
        for (k = 0; k < width / 2; k++) {
            lane_sum[k] = lane_sum[2 * k] + lane_sum[2 * k + 1];
        }
    }
    bag_mean[domain] = lane_sum[0] * (1.0f / (float)dim);
}

/* One row of the domain's current bag. Elements past dim come back as zero
 * up to the next multiple of 16. */
void upd_ref_row(int domain, int adagrad, uint32_t scale_bits, uint32_t lr_bits, uint32_t eps_bits,
                 uint32_t state_bits, int dim, const uint32_t *row, uint32_t *updated, uint32_t *new_state)
{
    float scale = from_bits(scale_bits);
    float lr = from_bits(lr_bits);
    float lr_scale = lr * scale;
    float step = lr_scale;
    int d;

    *new_state = 0;
    if (adagrad) {
        float scale_sq = scale * scale;
        float m = scale_sq * bag_mean[domain];
        float state = from_bits(state_bits) + m;
        float root = sqrtf(state);
        float denom = root + from_bits(eps_bits);
        float r = 1.0f / denom;
        step = lr_scale * r;
        *new_state = to_bits(state);
    }
    for (d = 0; d < REF_MAX_DIM; d++) {
        if (d < dim) {
            float product = step * bag_grad[domain][d];
            updated[d] = to_bits(from_bits(row[d]) - product);
        } else {
            updated[d] = 0;
        }
    }
}

#ifdef __cplusplus
}
#endif
