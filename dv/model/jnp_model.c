#include "jnp_model.h"

#include <stdlib.h>
#include <string.h>

/* The pooling stage is not in this release, so validation refuses every pooled layer. Tests of pooling itself
 * turn the refusal off at run time with jnp_set_pooling_built(). */
#define JNP_POOLING_BUILT 0
#define JNP_POOL_BUFFER_ENTRIES 640ul

static int pooling_built = JNP_POOLING_BUILT;

void jnp_set_pooling_built(int built)
{
    pooling_built = built != 0;
}

int jnp_pooling_built(void)
{
    return pooling_built;
}

/* FIELD HELPERS */
static unsigned field(uint32_t word, unsigned lsb, unsigned width)
{
    return (unsigned)((word >> lsb) & ((width >= 32) ? 0xffffffffu : ((1u << width) - 1u)));
}

static uint32_t read_le32(const uint8_t *bytes)
{
    return (uint32_t)bytes[0] | ((uint32_t)bytes[1] << 8) | ((uint32_t)bytes[2] << 16) |
           ((uint32_t)bytes[3] << 24);
}

unsigned jnp_prec_bits(unsigned code)
{
    return code == 0 ? 4u : (code == 1 ? 8u : 16u);
}

unsigned jnp_channel_words(unsigned channels, unsigned bits)
{
    unsigned per_word = 128u / bits;
    return (channels + per_word - 1u) / per_word;
}

/* DESCRIPTOR DECODE */
void jnp_desc_decode(const uint32_t *words, jnp_desc_t *desc)
{
    int slot;

    memset(desc, 0, sizeof(*desc));
    desc->type = field(words[0], 0, 4);
    desc->last = field(words[0], 4, 1);
    desc->act_prec = field(words[0], 8, 2);
    desc->wgt_prec = field(words[0], 10, 2);
    desc->out_prec = field(words[0], 12, 2);
    desc->fence_load_compute = field(words[0], 16, 1);
    desc->fence_load_store = field(words[0], 17, 1);
    desc->fence_compute_store = field(words[0], 18, 1);
    desc->skip_mode = field(words[1], 0, 2);
    desc->slice_order = field(words[1], 2, 2);
    desc->spec_en = field(words[1], 4, 1);
    desc->relu_en = field(words[1], 5, 1);
    desc->table_en = field(words[1], 6, 1);
    desc->bias_en = field(words[1], 7, 1);
    desc->pool_mode = field(words[1], 8, 2);
    desc->pool_size = field(words[1], 10, 2);
    desc->pool_stride = field(words[1], 12, 2);
    desc->in_h = field(words[2], 0, 16);
    desc->in_w = field(words[2], 16, 16);
    desc->in_c = field(words[3], 0, 16);
    desc->out_c = field(words[3], 16, 16);
    desc->kernel_h = field(words[4], 0, 4);
    desc->kernel_w = field(words[4], 4, 4);
    desc->stride = field(words[4], 8, 2);
    desc->pad_top = field(words[4], 12, 4);
    desc->pad_bottom = field(words[4], 16, 4);
    desc->pad_left = field(words[4], 20, 4);
    desc->pad_right = field(words[4], 24, 4);
    desc->out_h = field(words[5], 0, 16);
    desc->out_w = field(words[5], 16, 16);
    desc->act_base = field(words[6], 0, 19);
    desc->wgt_base = field(words[7], 0, 19);
    desc->out_base = field(words[8], 0, 19);
    desc->quant_base = field(words[9], 0, 19);
    desc->table_base = field(words[10], 0, 19);

    for (slot = 0; slot < JNP_SLOTS; slot++) {
        const uint32_t *xw = words + 16 + 12 * slot;
        jnp_xfer_t *xfer = &desc->xfer[slot];
        int dim;

        xfer->enable = field(xw[0], 0, 1);
        xfer->store = field(xw[0], 1, 1);
        xfer->ext_addr = (uint64_t)xw[1] | ((uint64_t)field(xw[2], 0, 8) << 32);
        xfer->spad_addr = field(xw[3], 0, 19);
        xfer->size0 = field(xw[4], 0, 16);
        xfer->count[0] = field(xw[4], 16, 16);
        xfer->count[1] = field(xw[5], 0, 16);
        xfer->count[2] = field(xw[5], 16, 16);
        for (dim = 0; dim < 3; dim++) {
            xfer->ext_stride[dim] = xw[6 + dim];
            xfer->spad_stride[dim] = field(xw[9 + dim], 0, 19);
        }
    }
}

/* Partial windows the post-processor keeps for a pooled layer: a slot per pooled row of one band of
 * eight output rows, plus the rows that reach the next band twice, times the pooled width and the
 * channel groups of 16. */
static unsigned long pool_entries(const jnp_desc_t *desc)
{
    unsigned long slots;
    unsigned long pooled_w = (desc->out_w - desc->pool_size) / desc->pool_stride + 1u;

    if (desc->pool_stride == 2)
        slots = desc->pool_size == 3 ? 5u : 4u;
    else
        slots = desc->pool_size == 3 ? 10u : 9u;
    return slots * pooled_w * ((desc->out_c + 15u) / 16u);
}

unsigned jnp_pooled_h(const jnp_desc_t *desc)
{
    if (desc->pool_mode == 0)
        return desc->out_h;
    return (desc->out_h - desc->pool_size) / desc->pool_stride + 1u;
}

unsigned jnp_pooled_w(const jnp_desc_t *desc)
{
    if (desc->pool_mode == 0)
        return desc->out_w;
    return (desc->out_w - desc->pool_size) / desc->pool_stride + 1u;
}

size_t jnp_acc_count(const jnp_desc_t *desc)
{
    return (size_t)desc->out_h * desc->out_w * desc->out_c;
}

/* VALIDATION */
static const uint32_t defined_bits[16] = {
    0x00073f1fu, /* word 0 */
    0x00003fffu, /* word 1 */
    0xffffffffu,
    0xffffffffu,
    0x0ffff3ffu, /* word 4 */
    0xffffffffu,
    0x0007ffffu,
    0x0007ffffu,
    0x0007ffffu,
    0x0007ffffu,
    0x0007ffffu,
    0u, 0u, 0u, 0u, 0u
};

static const uint32_t xfer_defined_bits[12] = {
    0x00000003u,
    0xffffffffu,
    0x000000ffu,
    0x0007ffffu,
    0xffffffffu,
    0xffffffffu,
    0xffffffffu,
    0xffffffffu,
    0xffffffffu,
    0x0007ffffu,
    0x0007ffffu,
    0x0007ffffu
};

static int region_past_end(uint32_t base, uint64_t words)
{
    return (uint64_t)base + words * 16u > JNP_SPAD_BYTES;
}

static int check_reserved(const uint32_t *words)
{
    int index;
    int slot;

    for (index = 0; index < 16; index++)
        if (words[index] & ~defined_bits[index])
            return 1;
    for (slot = 0; slot < JNP_SLOTS; slot++) {
        const uint32_t *xw = words + 16 + 12 * slot;
        int enabled = (int)(xw[0] & 1u);

        for (index = 0; index < 12; index++) {
            uint32_t allowed = enabled ? xfer_defined_bits[index] : 0u;

            if (xw[index] & ~allowed)
                return 1;
        }
    }
    return 0;
}

static int check_out_axis(unsigned in, unsigned pad_low, unsigned pad_high, unsigned kernel,
                          unsigned stride, unsigned out)
{
    unsigned span = in + pad_low + pad_high;

    if (span < kernel)
        return 1;
    return out != (span - kernel) / stride + 1u;
}

int jnp_desc_check(const uint32_t *words)
{
    jnp_desc_t d;
    unsigned act_bits, wgt_bits, out_bits;
    uint64_t wgt_words;
    int slot;

    if (check_reserved(words))
        return JNP_SUB_RESERVED;
    jnp_desc_decode(words, &d);

    if (d.type > 3)
        return JNP_SUB_LAYER_TYPE;
    if (d.act_prec == 3 || d.wgt_prec == 3 || d.out_prec == 3)
        return JNP_SUB_PRECISION;
    if (d.in_h == 0 || d.in_w == 0 || d.in_c == 0 || d.out_c == 0 || d.out_h == 0 || d.out_w == 0)
        return JNP_SUB_SHAPE;
    if (d.kernel_h == 0 || d.kernel_h > 7 || d.kernel_w == 0 || d.kernel_w > 7 ||
        (d.stride != 1 && d.stride != 2) || d.pad_top >= d.kernel_h || d.pad_bottom >= d.kernel_h ||
        d.pad_left >= d.kernel_w || d.pad_right >= d.kernel_w)
        return JNP_SUB_KERNEL;
    if (check_out_axis(d.in_h, d.pad_top, d.pad_bottom, d.kernel_h, d.stride, d.out_h) ||
        check_out_axis(d.in_w, d.pad_left, d.pad_right, d.kernel_w, d.stride, d.out_w))
        return JNP_SUB_OUT_SHAPE;

    {
        int one_by_one = d.kernel_h == 1 && d.kernel_w == 1 && d.stride == 1 && d.pad_top == 0 &&
                         d.pad_bottom == 0 && d.pad_left == 0 && d.pad_right == 0;

        if (d.type == JNP_TYPE_DEPTHWISE && d.in_c != d.out_c)
            return JNP_SUB_TYPE_RULE;
        if (d.type == JNP_TYPE_MATMUL && !one_by_one)
            return JNP_SUB_TYPE_RULE;
        if (d.type == JNP_TYPE_ADD && (!one_by_one || d.out_c != d.in_c || d.pool_mode != 0))
            return JNP_SUB_TYPE_RULE;
    }

    if (d.pool_mode == 3)
        return JNP_SUB_POOL;
    if (d.pool_mode != 0 &&
        ((d.pool_size != 2 && d.pool_size != 3) || (d.pool_stride != 1 && d.pool_stride != 2) ||
         d.out_h < d.pool_size || d.out_w < d.pool_size))
        return JNP_SUB_POOL;
    if (d.pool_mode != 0 && !pooling_built)
        return JNP_SUB_POOL;
    if (d.pool_mode != 0 && pool_entries(&d) > JNP_POOL_BUFFER_ENTRIES)
        return JNP_SUB_POOL;
    if (d.skip_mode == 3 || d.slice_order == 3)
        return JNP_SUB_OPTION;
    if ((d.act_base | d.wgt_base | d.out_base | d.quant_base) & 15u)
        return JNP_SUB_ALIGN;
    if (d.table_en && (d.table_base & 15u))
        return JNP_SUB_ALIGN;

    act_bits = jnp_prec_bits(d.act_prec);
    wgt_bits = jnp_prec_bits(d.wgt_prec);
    out_bits = jnp_prec_bits(d.out_prec);
    switch (d.type) {
    case JNP_TYPE_CONV:
    case JNP_TYPE_MATMUL:
        wgt_words = (uint64_t)d.out_c * d.kernel_h * d.kernel_w * jnp_channel_words(d.in_c, wgt_bits);
        break;
    case JNP_TYPE_DEPTHWISE:
        wgt_words = (uint64_t)d.kernel_h * d.kernel_w * jnp_channel_words(d.in_c, wgt_bits);
        break;
    default:
        wgt_words = (uint64_t)d.in_h * d.in_w * jnp_channel_words(d.in_c, wgt_bits);
        break;
    }
    if (region_past_end(d.act_base, (uint64_t)d.in_h * d.in_w * jnp_channel_words(d.in_c, act_bits)) ||
        region_past_end(d.wgt_base, wgt_words) ||
        region_past_end(d.out_base, (uint64_t)jnp_pooled_h(&d) * jnp_pooled_w(&d) *
                                        jnp_channel_words(d.out_c, out_bits)) ||
        region_past_end(d.quant_base, d.out_c) || (d.table_en && region_past_end(d.table_base, 16)))
        return JNP_SUB_SPAD_BOUNDS;

    for (slot = 0; slot < JNP_SLOTS; slot++) {
        const jnp_xfer_t *x = &d.xfer[slot];

        if (x->enable && (x->size0 == 0 || x->count[0] == 0 || x->count[1] == 0 || x->count[2] == 0))
            return JNP_SUB_XFER;
    }
    for (slot = 0; slot < JNP_SLOTS; slot++) {
        const jnp_xfer_t *x = &d.xfer[slot];
        uint64_t last;
        int dim;

        if (!x->enable)
            continue;
        last = (uint64_t)x->spad_addr + x->size0 - 1u;
        for (dim = 0; dim < 3; dim++)
            last += (uint64_t)(x->count[dim] - 1u) * x->spad_stride[dim];
        if (last > JNP_SPAD_BYTES - 1u)
            return JNP_SUB_XFER_BOUNDS;
    }
    return 0;
}

/* ELEMENT ACCESS */
static int32_t element(const uint8_t *spad, uint32_t base, uint64_t word, unsigned index, unsigned bits)
{
    uint32_t addr = base + (uint32_t)(word * 16u);

    if (bits == 16) {
        uint32_t raw = (uint32_t)spad[addr + 2 * index] | ((uint32_t)spad[addr + 2 * index + 1] << 8);
        return (int32_t)(int16_t)raw;
    }
    if (bits == 8)
        return (int32_t)(int8_t)spad[addr + index];
    {
        unsigned nibble = (spad[addr + index / 2] >> ((index & 1u) * 4u)) & 15u;
        return (nibble & 8u) ? (int32_t)nibble - 16 : (int32_t)nibble;
    }
}

static void put_element(uint8_t *word, unsigned index, unsigned bits, int32_t value)
{
    if (bits == 16) {
        word[2 * index] = (uint8_t)(value & 0xff);
        word[2 * index + 1] = (uint8_t)((value >> 8) & 0xff);
    } else if (bits == 8) {
        word[index] = (uint8_t)(value & 0xff);
    } else {
        unsigned shift = (index & 1u) * 4u;
        word[index / 2] = (uint8_t)((word[index / 2] & ~(15u << shift)) | (((unsigned)value & 15u) << shift));
    }
}

/* Reads a tensor of `vectors` rows of `channels` elements into a dense int32 array. */
static int32_t *unpack_tensor(const uint8_t *spad, uint32_t base, size_t vectors, unsigned channels,
                              unsigned bits)
{
    unsigned per_word = 128u / bits;
    unsigned words = jnp_channel_words(channels, bits);
    int32_t *out = (int32_t *)malloc((vectors * channels + 1) * sizeof(int32_t));
    size_t vector;
    unsigned c;

    if (!out)
        return NULL;
    for (vector = 0; vector < vectors; vector++)
        for (c = 0; c < channels; c++)
            out[vector * channels + c] = element(spad, base, vector * words + c / per_word, c % per_word, bits);
    return out;
}

/* ROUNDING */
static int64_t round_shift(int64_t value, unsigned shift)
{
    uint64_t magnitude;

    if (shift == 0)
        return value;
    magnitude = value < 0 ? (uint64_t)(-(value + 1)) + 1u : (uint64_t)value;
    magnitude = (magnitude + (1ull << (shift - 1))) >> shift;
    return value < 0 ? -(int64_t)magnitude : (int64_t)magnitude;
}

static int64_t round_divide(int64_t value, int64_t divisor)
{
    uint64_t magnitude = value < 0 ? (uint64_t)(-value) : (uint64_t)value;

    magnitude = (2u * magnitude + (uint64_t)divisor) / (2u * (uint64_t)divisor);
    return value < 0 ? -(int64_t)magnitude : (int64_t)magnitude;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : (value > high ? high : value);
}

/* POST-PROCESSING */
static int32_t post_process(const jnp_desc_t *d, const uint8_t *spad, uint32_t acc, unsigned channel)
{
    const uint8_t *entry = spad + d->quant_base + 16u * channel;
    uint32_t bias = read_le32(entry);
    int32_t multiplier = (int32_t)read_le32(entry + 4);
    unsigned shift = entry[8] & 63u;
    unsigned out_bits = jnp_prec_bits(d->out_prec);
    int32_t v;
    int64_t r;

    v = (int32_t)(d->bias_en ? acc + bias : acc);
    r = round_shift((int64_t)v * multiplier, shift);
    if (d->relu_en && r < 0)
        r = 0;
    if (d->table_en) {
        int32_t y = (int32_t)clamp64(r, INT32_MIN, INT32_MAX);
        unsigned segment = 0;
        unsigned index;
        const uint8_t *table = spad + d->table_base;
        int16_t slope;
        int32_t offset;

        for (index = 1; index < 16; index++)
            if ((int32_t)read_le32(table + 16u * index) <= y)
                segment++;
        slope = (int16_t)((uint16_t)table[16u * segment + 4] | ((uint16_t)table[16u * segment + 5] << 8));
        offset = (int32_t)read_le32(table + 16u * segment + 8);
        r = round_shift((int64_t)y * slope, 8) + offset;
    }
    return (int32_t)clamp64(r, -(1ll << (out_bits - 1)), (1ll << (out_bits - 1)) - 1);
}

/* LAYER COMPUTE */
int jnp_layer_compute(const jnp_desc_t *d, uint8_t *spad, int32_t *acc)
{
    unsigned act_bits = jnp_prec_bits(d->act_prec);
    unsigned wgt_bits = jnp_prec_bits(d->wgt_prec);
    unsigned out_bits = jnp_prec_bits(d->out_prec);
    unsigned out_h = d->out_h, out_w = d->out_w, out_c = d->out_c, in_c = d->in_c;
    size_t pixels = (size_t)out_h * out_w;
    size_t wgt_vectors;
    int32_t *act;
    int32_t *wgt;
    uint32_t *sums;
    int32_t *quantized;
    unsigned y, x, o;

    switch (d->type) {
    case JNP_TYPE_CONV:
    case JNP_TYPE_MATMUL:
        wgt_vectors = (size_t)out_c * d->kernel_h * d->kernel_w;
        break;
    case JNP_TYPE_DEPTHWISE:
        wgt_vectors = (size_t)d->kernel_h * d->kernel_w;
        break;
    default:
        wgt_vectors = (size_t)d->in_h * d->in_w;
        break;
    }
    act = unpack_tensor(spad, d->act_base, (size_t)d->in_h * d->in_w, in_c, act_bits);
    wgt = unpack_tensor(spad, d->wgt_base, wgt_vectors, in_c, wgt_bits);
    sums = (uint32_t *)malloc((pixels * out_c + 1) * sizeof(uint32_t));
    quantized = (int32_t *)malloc((pixels * out_c + 1) * sizeof(int32_t));
    if (!act || !wgt || !sums || !quantized) {
        free(act);
        free(wgt);
        free(sums);
        free(quantized);
        return -1;
    }

    /* accumulation, wrapping modulo 2^32 */
    for (y = 0; y < out_h; y++) {
        for (x = 0; x < out_w; x++) {
            uint32_t *out = sums + ((size_t)y * out_w + x) * out_c;

            if (d->type == JNP_TYPE_ADD) {
                const int32_t *a = act + ((size_t)y * d->in_w + x) * in_c;
                const int32_t *b = wgt + ((size_t)y * d->in_w + x) * in_c;

                for (o = 0; o < out_c; o++)
                    out[o] = (uint32_t)a[o] + (uint32_t)b[o];
                continue;
            }
            for (o = 0; o < out_c; o++)
                out[o] = 0;
            {
                unsigned ky, kx, c;

                for (ky = 0; ky < d->kernel_h; ky++) {
                    long iy = (long)y * d->stride + ky - d->pad_top;

                    if (iy < 0 || iy >= (long)d->in_h)
                        continue;
                    for (kx = 0; kx < d->kernel_w; kx++) {
                        long ix = (long)x * d->stride + kx - d->pad_left;
                        const int32_t *a;

                        if (ix < 0 || ix >= (long)d->in_w)
                            continue;
                        a = act + ((size_t)iy * d->in_w + (size_t)ix) * in_c;
                        if (d->type == JNP_TYPE_DEPTHWISE) {
                            const int32_t *w = wgt + ((size_t)ky * d->kernel_w + kx) * in_c;

                            for (c = 0; c < in_c; c++)
                                out[c] += (uint32_t)(a[c] * w[c]);
                        } else {
                            for (o = 0; o < out_c; o++) {
                                const int32_t *w = wgt + (((size_t)o * d->kernel_h + ky) * d->kernel_w + kx) * in_c;
                                uint32_t sum = 0;

                                for (c = 0; c < in_c; c++)
                                    sum += (uint32_t)(a[c] * w[c]);
                                out[o] += sum;
                            }
                        }
                    }
                }
            }
        }
    }

    for (o = 0; o < pixels * out_c; o++) {
        if (acc)
            acc[o] = (int32_t)sums[o];
        quantized[o] = post_process(d, spad, sums[o], o % out_c);
    }

    /* pooling and output words */
    {
        unsigned pooled_h = jnp_pooled_h(d);
        unsigned pooled_w = jnp_pooled_w(d);
        unsigned words = jnp_channel_words(out_c, out_bits);
        unsigned per_word = 128u / out_bits;
        unsigned py, px, j, e;

        for (py = 0; py < pooled_h; py++) {
            for (px = 0; px < pooled_w; px++) {
                for (j = 0; j < words; j++) {
                    uint8_t word[16];

                    memset(word, 0, sizeof(word));
                    for (e = 0; e < per_word; e++) {
                        unsigned c = j * per_word + e;
                        int64_t value;

                        if (c >= out_c)
                            break;
                        if (d->pool_mode == 0) {
                            value = quantized[((size_t)py * out_w + px) * out_c + c];
                        } else {
                            unsigned p = d->pool_size, s = d->pool_stride, dy, dx;
                            int64_t best = INT64_MIN, total = 0;

                            for (dy = 0; dy < p; dy++)
                                for (dx = 0; dx < p; dx++) {
                                    int32_t q = quantized[(((size_t)py * s + dy) * out_w + px * s + dx) * out_c + c];
                                    total += q;
                                    if (q > best)
                                        best = q;
                                }
                            value = d->pool_mode == 1 ? best : round_divide(total, (int64_t)p * p);
                        }
                        put_element(word, e, out_bits, (int32_t)value);
                    }
                    memcpy(spad + d->out_base + (((size_t)py * pooled_w + px) * words + j) * 16u, word, 16);
                }
            }
        }
    }

    free(act);
    free(wgt);
    free(sums);
    free(quantized);
    return 0;
}

/* SKIPPED ACTIVATION SLICES */
static unsigned zero_slices(const uint8_t *word, unsigned bits)
{
    unsigned count = 0;
    unsigned element;

    for (element = 0; element < 128u / bits; element++) {
        unsigned carry = 0;
        unsigned digit;

        for (digit = 0; digit < bits / 4u; digit++) {
            unsigned position = element * (bits / 4u) + digit;
            unsigned nibble = (word[position / 2u] >> ((position & 1u) * 4u)) & 15u;
            int value = (nibble & 8u) ? (int)nibble - 16 : (int)nibble;

            if (value + (int)carry == 0)
                count++;
            carry = nibble >> 3;
        }
    }
    return count;
}

uint64_t jnp_skip_act(const jnp_desc_t *d, const uint8_t *spad)
{
    unsigned act_bits = jnp_prec_bits(d->act_prec);
    unsigned blocks = jnp_channel_words(d->in_c, act_bits);
    unsigned tiles = (d->out_c + 128u / jnp_prec_bits(d->wgt_prec) - 1u) / (128u / jnp_prec_bits(d->wgt_prec));
    uint64_t total = 0;
    unsigned y, x, ky, kx, block;

    for (y = 0; y < d->out_h; y++)
        for (x = 0; x < d->out_w; x++)
            for (ky = 0; ky < d->kernel_h; ky++)
                for (kx = 0; kx < d->kernel_w; kx++) {
                    long iy = (long)y * d->stride + ky - d->pad_top;
                    long ix = (long)x * d->stride + kx - d->pad_left;

                    if (iy < 0 || iy >= (long)d->in_h || ix < 0 || ix >= (long)d->in_w) {
                        total += 32u * blocks;
                        continue;
                    }
                    for (block = 0; block < blocks; block++)
                        total += zero_slices(spad + d->act_base +
                                                 (((size_t)iy * d->in_w + (size_t)ix) * blocks + block) * 16u,
                                             act_bits);
                }
    return total * tiles;
}

int jnp_layer_compute_words(const uint32_t *words, uint8_t *spad, int32_t *acc)
{
    jnp_desc_t desc;

    jnp_desc_decode(words, &desc);
    return jnp_layer_compute(&desc, spad, acc);
}

/* SPARSE MEMORY */
#define PAGE_BYTES 4096u
#define PAGE_BEATS (PAGE_BYTES / JNP_BEAT_BYTES)
#define OWNERS 4

typedef struct {
    uint64_t number;
    uint8_t bytes[PAGE_BYTES];
    uint8_t dirty[OWNERS][PAGE_BEATS / 8];
} page_t;

struct jnp_mem {
    page_t **slots;
    size_t capacity;
    size_t used;
};

static size_t page_hash(uint64_t number, size_t capacity)
{
    return (size_t)((number * 0x9e3779b97f4a7c15ull) >> 20) & (capacity - 1u);
}

jnp_mem_t *jnp_mem_new(void)
{
    jnp_mem_t *mem = (jnp_mem_t *)calloc(1, sizeof(*mem));

    if (!mem)
        return NULL;
    mem->capacity = 1024;
    mem->slots = (page_t **)calloc(mem->capacity, sizeof(page_t *));
    if (!mem->slots) {
        free(mem);
        return NULL;
    }
    return mem;
}

void jnp_mem_clear(jnp_mem_t *mem)
{
    size_t index;

    for (index = 0; index < mem->capacity; index++) {
        free(mem->slots[index]);
        mem->slots[index] = NULL;
    }
    mem->used = 0;
}

void jnp_mem_free(jnp_mem_t *mem)
{
    if (!mem)
        return;
    jnp_mem_clear(mem);
    free(mem->slots);
    free(mem);
}

static page_t *find_page(jnp_mem_t *mem, uint64_t number)
{
    size_t index = page_hash(number, mem->capacity);

    while (mem->slots[index]) {
        if (mem->slots[index]->number == number)
            return mem->slots[index];
        index = (index + 1u) & (mem->capacity - 1u);
    }
    return NULL;
}

static void insert_page(page_t **slots, size_t capacity, page_t *page)
{
    size_t index = page_hash(page->number, capacity);

    while (slots[index])
        index = (index + 1u) & (capacity - 1u);
    slots[index] = page;
}

static page_t *make_page(jnp_mem_t *mem, uint64_t number)
{
    page_t *page = find_page(mem, number);

    if (page)
        return page;
    if (2u * (mem->used + 1u) > mem->capacity) {
        size_t capacity = mem->capacity * 2u;
        page_t **slots = (page_t **)calloc(capacity, sizeof(page_t *));
        size_t index;

        if (!slots)
            abort();
        for (index = 0; index < mem->capacity; index++)
            if (mem->slots[index])
                insert_page(slots, capacity, mem->slots[index]);
        free(mem->slots);
        mem->slots = slots;
        mem->capacity = capacity;
    }
    page = (page_t *)calloc(1, sizeof(*page));
    if (!page)
        abort();
    page->number = number;
    insert_page(mem->slots, mem->capacity, page);
    mem->used++;
    return page;
}

uint8_t jnp_mem_read(jnp_mem_t *mem, uint64_t addr)
{
    page_t *page;

    addr &= JNP_ADDR_MASK;
    page = find_page(mem, addr / PAGE_BYTES);
    return page ? page->bytes[addr % PAGE_BYTES] : 0u;
}

void jnp_mem_write(jnp_mem_t *mem, uint64_t addr, uint8_t value, int owner)
{
    page_t *page;
    unsigned offset;

    addr &= JNP_ADDR_MASK;
    page = make_page(mem, addr / PAGE_BYTES);
    offset = (unsigned)(addr % PAGE_BYTES);
    page->bytes[offset] = value;
    if (owner >= 0 && owner < OWNERS) {
        unsigned beat = offset / JNP_BEAT_BYTES;
        page->dirty[owner][beat / 8] |= (uint8_t)(1u << (beat % 8));
    }
}

size_t jnp_mem_dirty_list(jnp_mem_t *mem, int owner, uint64_t *beats, size_t max)
{
    size_t count = 0;
    size_t index;
    unsigned beat;

    if (owner < 0 || owner >= OWNERS)
        return 0;
    for (index = 0; index < mem->capacity; index++) {
        page_t *page = mem->slots[index];

        if (!page)
            continue;
        for (beat = 0; beat < PAGE_BEATS; beat++) {
            if (!(page->dirty[owner][beat / 8] & (1u << (beat % 8))))
                continue;
            if (beats && count < max)
                beats[count] = page->number * PAGE_BYTES + (uint64_t)beat * JNP_BEAT_BYTES;
            count++;
        }
    }
    return count;
}

size_t jnp_mem_dirty_count(jnp_mem_t *mem, int owner)
{
    return jnp_mem_dirty_list(mem, owner, NULL, 0);
}

void jnp_mem_dirty_clear(jnp_mem_t *mem, int owner)
{
    size_t index;

    if (owner < 0 || owner >= OWNERS)
        return;
    for (index = 0; index < mem->capacity; index++)
        if (mem->slots[index])
            memset(mem->slots[index]->dirty[owner], 0, PAGE_BEATS / 8);
}

/* TRANSFERS */
static void xfer_rows(const jnp_xfer_t *x, jnp_mem_t *mem, uint8_t *spad, int store, int owner)
{
    uint32_t i1, i2, i3, byte;

    for (i3 = 0; i3 < x->count[2]; i3++)
        for (i2 = 0; i2 < x->count[1]; i2++)
            for (i1 = 0; i1 < x->count[0]; i1++) {
                uint64_t ext = x->ext_addr + (uint64_t)i1 * x->ext_stride[0] + (uint64_t)i2 * x->ext_stride[1] +
                               (uint64_t)i3 * x->ext_stride[2];
                uint64_t local = (uint64_t)x->spad_addr + (uint64_t)i1 * x->spad_stride[0] +
                                 (uint64_t)i2 * x->spad_stride[1] + (uint64_t)i3 * x->spad_stride[2];

                for (byte = 0; byte < x->size0; byte++) {
                    uint64_t spad_byte = (local + byte) % JNP_SPAD_BYTES;

                    if (store)
                        jnp_mem_write(mem, ext + byte, spad[spad_byte], owner);
                    else
                        spad[spad_byte] = jnp_mem_read(mem, ext + byte);
                }
            }
}

void jnp_xfer_load(const jnp_xfer_t *xfer, jnp_mem_t *mem, uint8_t *spad)
{
    xfer_rows(xfer, mem, spad, 0, -1);
}

void jnp_xfer_store(const jnp_xfer_t *xfer, const uint8_t *spad, jnp_mem_t *mem, int owner)
{
    xfer_rows(xfer, mem, (uint8_t *)spad, 1, owner);
}

/* JOBS */
void jnp_job_run(jnp_mem_t *mem, uint8_t *spad, int owner, uint64_t ring_base, uint32_t ring_size,
                 uint32_t head, uint32_t tail, int32_t *acc, size_t acc_max, jnp_job_result_t *result)
{
    uint32_t entry = head;

    memset(result, 0, sizeof(*result));
    result->head = head;
    result->skip_act_known = 1;
    if (ring_size == 0 || tail >= ring_size || tail == head)
        return;

    for (;;) {
        uint64_t addr = (ring_base + (uint64_t)JNP_DESC_BYTES * entry) & JNP_ADDR_MASK;
        uint32_t words[JNP_DESC_WORDS];
        jnp_desc_t desc;
        int sub;
        int slot;
        unsigned index;

        for (index = 0; index < JNP_DESC_WORDS; index++) {
            uint8_t bytes[4];
            unsigned byte;

            for (byte = 0; byte < 4; byte++)
                bytes[byte] = jnp_mem_read(mem, addr + 4u * index + byte);
            words[index] = read_le32(bytes);
        }
        sub = jnp_desc_check(words);
        if (sub == 0 && (entry + 1u) % ring_size == tail && !(words[0] & 0x10u))
            sub = JNP_SUB_PAST_TAIL;
        if (sub) {
            result->code = JNP_ERR_DESC_INVALID;
            result->sub_code = sub;
            result->err_addr = addr;
            result->head = tail;
            return;
        }

        jnp_desc_decode(words, &desc);
        for (slot = 0; slot < JNP_SLOTS; slot++)
            if (desc.xfer[slot].enable && !desc.xfer[slot].store)
                jnp_xfer_load(&desc.xfer[slot], mem, spad);
        if (desc.type == JNP_TYPE_CONV || desc.type == JNP_TYPE_MATMUL)
            result->skip_act += jnp_skip_act(&desc, spad);
        else
            result->skip_act_known = 0;
        if (acc && jnp_acc_count(&desc) <= acc_max) {
            jnp_layer_compute(&desc, spad, acc);
            result->acc_count = jnp_acc_count(&desc);
        } else {
            jnp_layer_compute(&desc, spad, NULL);
            result->acc_count = 0;
        }
        for (slot = 0; slot < JNP_SLOTS; slot++)
            if (desc.xfer[slot].enable && desc.xfer[slot].store)
                jnp_xfer_store(&desc.xfer[slot], spad, mem, owner);
        result->layers++;

        entry = (entry + 1u) % ring_size;
        if (desc.last) {
            result->head = entry;
            return;
        }
    }
}
