#include "jnp_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define JNP_POOL_BUFFER_ENTRIES 640ul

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
/* Zero digits among the lowest `digits` digits of every element of a word. */
static unsigned zero_digits(const uint8_t *word, unsigned bits, unsigned digits)
{
    unsigned count = 0;
    unsigned element;

    for (element = 0; element < 128u / bits; element++) {
        unsigned carry = 0;
        unsigned digit;

        for (digit = 0; digit < digits; digit++) {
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

static unsigned zero_slices(const uint8_t *word, unsigned bits)
{
    return zero_digits(word, bits, bits / 4u);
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
    jnp_modes_clear(owner);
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
        else if (desc.type == JNP_TYPE_DEPTHWISE)
            result->skip_act_known = 0;
        jnp_modes_layer(owner, &desc, spad);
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

/* SPECULATION */
/* Top digit of a recoded element times its weight 16^(N-1): the element minus its lower digits, which
 * sum to the sign-extended low 4(N-1) bits. */
static int64_t spec_top_part(int32_t value, unsigned bits)
{
    unsigned low_bits = bits - 4u;
    int64_t low = (int64_t)(value & (int32_t)((1u << low_bits) - 1u));

    if (low & (1ll << (low_bits - 1u)))
        low -= 1ll << low_bits;
    return (int64_t)value - low;
}

static int spec_layer_allows(const jnp_desc_t *d)
{
    if (d->type != JNP_TYPE_CONV && d->type != JNP_TYPE_MATMUL)
        return 0;
    if (!d->spec_en || d->table_en)
        return 0;
    return d->relu_en || d->pool_mode == 1u;
}

static int spec_layer_applies(const jnp_desc_t *d, unsigned streamed_bits)
{
    return streamed_bits != 4u && spec_layer_allows(d);
}

/* Zero digits below the top digit of every element of a word. */
static unsigned lower_zero_slices(const uint8_t *word, unsigned bits)
{
    return zero_digits(word, bits, bits / 4u - 1u);
}

/* Top-pass partial P, lower-pass bound R, qualification and the ReLU rule of every output in one mode,
 * indexed (y * OUT_W + x) * OUT_C + o. */
typedef struct {
    int64_t *partial;
    int64_t *bound;
    unsigned char *qualified;
    unsigned char *relu;
} spec_outputs_t;

static void spec_outputs_free(spec_outputs_t *s)
{
    free(s->partial);
    free(s->bound);
    free(s->qualified);
    free(s->relu);
    memset(s, 0, sizeof(*s));
}

static int spec_outputs_build(const jnp_desc_t *d, const uint8_t *spad, unsigned mode_w, spec_outputs_t *s)
{
    unsigned act_bits = jnp_prec_bits(d->act_prec);
    unsigned wgt_bits = jnp_prec_bits(d->wgt_prec);
    unsigned streamed_bits = mode_w ? wgt_bits : act_bits;
    unsigned act_elems = 128u / act_bits;
    unsigned out_h = d->out_h, out_w = d->out_w, out_c = d->out_c, in_c = d->in_c;
    unsigned taps = d->kernel_h * d->kernel_w;
    unsigned act_words = jnp_channel_words(in_c, act_bits);
    size_t count = (size_t)out_h * out_w * out_c;
    int64_t remaining_factor = streamed_bits == 8u ? 8 : 2184;
    int32_t *act, *wgt;
    uint64_t *magnitude;
    unsigned y, x, o;

    memset(s, 0, sizeof(*s));
    act = unpack_tensor(spad, d->act_base, (size_t)d->in_h * d->in_w, in_c, act_bits);
    wgt = unpack_tensor(spad, d->wgt_base, (size_t)out_c * taps, in_c, wgt_bits);
    magnitude = (uint64_t *)malloc((count + 1) * sizeof(uint64_t));
    s->partial = (int64_t *)malloc((count + 1) * sizeof(int64_t));
    s->bound = (int64_t *)malloc((count + 1) * sizeof(int64_t));
    s->qualified = (unsigned char *)calloc(count + 1, 1);
    s->relu = (unsigned char *)calloc(count + 1, 1);
    if (!act || !wgt || !magnitude || !s->partial || !s->bound || !s->qualified || !s->relu) {
        free(act);
        free(wgt);
        free(magnitude);
        spec_outputs_free(s);
        return -1;
    }

    /* partials and magnitude sums */
    for (y = 0; y < out_h; y++) {
        for (x = 0; x < out_w; x++) {
            size_t out = ((size_t)y * out_w + x) * out_c;
            uint64_t pixel_sum = 0;
            unsigned ky, kx, c, e;

            for (ky = 0; ky < d->kernel_h; ky++) {
                for (kx = 0; kx < d->kernel_w; kx++) {
                    long iy = (long)y * d->stride + ky - d->pad_top;
                    long ix = (long)x * d->stride + kx - d->pad_left;
                    uint64_t position = (uint64_t)(iy * d->in_w + ix);

                    if (iy < 0 || ix < 0 || iy >= (long)d->in_h || ix >= (long)d->in_w)
                        continue;
                    for (e = 0; e < act_words * act_elems; e++) {
                        int32_t stored = element(spad, d->act_base, position * act_words + e / act_elems,
                                                 e % act_elems, act_bits);
                        pixel_sum += (uint64_t)(stored < 0 ? -(int64_t)stored : stored);
                    }
                }
            }
            for (o = 0; o < out_c; o++) {
                int64_t top = 0;
                uint64_t channel_sum = 0;

                for (ky = 0; ky < d->kernel_h; ky++) {
                    for (kx = 0; kx < d->kernel_w; kx++) {
                        long iy = (long)y * d->stride + ky - d->pad_top;
                        long ix = (long)x * d->stride + kx - d->pad_left;
                        const int32_t *w = wgt + ((size_t)o * taps + ky * d->kernel_w + kx) * in_c;
                        int inside = iy >= 0 && ix >= 0 && iy < (long)d->in_h && ix < (long)d->in_w;
                        const int32_t *a = act + ((size_t)(inside ? iy * d->in_w + ix : 0)) * in_c;

                        for (c = 0; c < in_c; c++) {
                            channel_sum += (uint64_t)(w[c] < 0 ? -(int64_t)w[c] : w[c]);
                            if (!inside)
                                continue;
                            if (mode_w)
                                top += spec_top_part(w[c], wgt_bits) * a[c];
                            else
                                top += spec_top_part(a[c], act_bits) * w[c];
                        }
                    }
                }
                s->partial[out + o] = top;
                magnitude[out + o] = mode_w ? pixel_sum : channel_sum;
            }
        }
    }

    /* qualification and the ReLU rule */
    for (o = 0; o < out_c; o++) {
        const uint8_t *entry = spad + d->quant_base + 16u * o;
        int64_t bias = d->bias_en ? (int64_t)(int32_t)read_le32(entry) : 0;
        int32_t multiplier = (int32_t)read_le32(entry + 4);
        uint64_t bias_size = (uint64_t)(bias < 0 ? -bias : bias);
        size_t p;

        for (p = 0; p < (size_t)out_h * out_w; p++) {
            size_t i = p * out_c + o;
            uint64_t sum = magnitude[i];

            s->bound[i] = remaining_factor * (int64_t)(sum < (1ull << 40) ? sum : (1ull << 40));
            if (multiplier <= 0 || sum >= (1ull << 31))
                continue;
            if ((sum << (streamed_bits - 1u)) + bias_size >= (1ull << 31))
                continue;
            s->qualified[i] = 1;
            if (d->relu_en && s->partial[i] + bias + s->bound[i] <= 0)
                s->relu[i] = 1;
        }
    }

    free(act);
    free(wgt);
    free(magnitude);
    return 0;
}

/* SUPER-TILE GEOMETRY */
typedef struct {
    unsigned act_bits, wgt_bits;
    unsigned e_a, e_w;
    unsigned act_cw, wgt_cw;
    unsigned tile_w, tile_h;
    unsigned blocks_h, blocks_w;
    unsigned taps;
    unsigned first, channels; /* output channels of the super-tile's range */
} tile_geometry_t;

static void tile_geometry(const jnp_desc_t *d, unsigned width_log2, unsigned range, tile_geometry_t *g)
{
    g->act_bits = jnp_prec_bits(d->act_prec);
    g->wgt_bits = jnp_prec_bits(d->wgt_prec);
    g->e_a = 128u / g->act_bits;
    g->e_w = 128u / g->wgt_bits;
    g->act_cw = jnp_channel_words(d->in_c, g->act_bits);
    g->wgt_cw = jnp_channel_words(d->in_c, g->wgt_bits);
    g->tile_w = 1u << width_log2;
    g->tile_h = 64u >> width_log2;
    g->blocks_h = (d->out_h + g->tile_h - 1u) / g->tile_h;
    g->blocks_w = (d->out_w + g->tile_w - 1u) / g->tile_w;
    g->taps = d->kernel_h * d->kernel_w;
    g->first = 64u * range;
    g->channels = d->out_c - g->first < 64u ? d->out_c - g->first : 64u;
}

/* PE group of an output pixel: the pixel itself in mode A, and in mode W its 64-pixel block and the run of
 * E_a pixels inside the block. */
static unsigned long spec_group_of(const jnp_desc_t *d, const tile_geometry_t *g, unsigned y, unsigned x,
                                   unsigned mode_w)
{
    unsigned long block = (unsigned long)(y / g->tile_h) * g->blocks_w + x / g->tile_w;
    unsigned index = (y % g->tile_h) * g->tile_w + x % g->tile_w;

    if (!mode_w)
        return (unsigned long)y * d->out_w + x;
    return block * (64u / g->e_a) + index / g->e_a;
}

/* Irrelevant outputs of one mode and tile width. A max-pooling window decides a drop only when it lies
 * inside the output's PE group, which a mode A group of one pixel never holds. */
static void spec_irrelevant(const jnp_desc_t *d, const spec_outputs_t *s, unsigned mode_w, unsigned width_log2,
                            unsigned char *irrelevant)
{
    tile_geometry_t g;
    unsigned out_h = d->out_h, out_w = d->out_w, out_c = d->out_c;
    unsigned size = d->pool_size, step = d->pool_stride;
    unsigned pooled_h = 0, pooled_w = 0;
    unsigned y, x, o;

    memcpy(irrelevant, s->relu, (size_t)out_h * out_w * out_c);
    if (d->pool_mode != 1u)
        return;
    tile_geometry(d, width_log2, 0, &g);
    pooled_h = (out_h - size) / step + 1u;
    pooled_w = (out_w - size) / step + 1u;

    for (y = 0; y < out_h; y++) {
        for (x = 0; x < out_w; x++) {
            unsigned long group = spec_group_of(d, &g, y, x, mode_w);

            for (o = 0; o < out_c; o++) {
                size_t i = ((size_t)y * out_w + x) * out_c + o;
                int64_t upper = s->partial[i] + s->bound[i];
                int windows = 0, decided = 1;
                unsigned py, px, wy, wx;

                if (irrelevant[i] || !s->qualified[i])
                    continue;
                for (py = 0; py < pooled_h && decided; py++) {
                    if (y < py * step || y >= py * step + size)
                        continue;
                    for (px = 0; px < pooled_w && decided; px++) {
                        int dominated = 0, inside = 1;

                        if (x < px * step || x >= px * step + size)
                            continue;
                        windows++;
                        for (wy = py * step; wy < py * step + size; wy++) {
                            for (wx = px * step; wx < px * step + size; wx++) {
                                size_t j = ((size_t)wy * out_w + wx) * out_c + o;

                                if (spec_group_of(d, &g, wy, wx, mode_w) != group)
                                    inside = 0;
                                if (j != i && s->qualified[j] && s->partial[j] - s->bound[j] >= upper)
                                    dominated = 1;
                            }
                        }
                        decided = inside && dominated;
                    }
                }
                if (windows == 0 || decided)
                    irrelevant[i] = 1;
            }
        }
    }
}

/* Groups of one super-tile that are dropped when it runs high-first in one mode, and the zero slices of
 * their lower passes, which the skip counter of that mode then need not count. A mode A group is a pixel
 * with the E_w channels of a tile, and a mode W group a channel with the E_a pixels of a tile. */
static void spec_super_tile(const jnp_desc_t *d, const uint8_t *spad, const unsigned char *irrelevant,
                            unsigned mode_w, unsigned width_log2, unsigned by, unsigned bx, unsigned range,
                            uint64_t *groups, uint64_t *lower)
{
    tile_geometry_t g;
    unsigned last;
    unsigned out_w = d->out_w, out_c = d->out_c;
    unsigned i, o, tap, word, tile;

    tile_geometry(d, width_log2, range, &g);
    last = g.first + g.channels;

    *groups = 0;
    *lower = 0;
    if (!mode_w) {
        for (i = 0; i < 64u; i++) {
            unsigned y = by * g.tile_h + (i >> width_log2);
            unsigned x = bx * g.tile_w + (i & (g.tile_w - 1u));
            uint64_t pixel_lower = 0;
            int counted = 0;

            if (y >= d->out_h || x >= out_w)
                continue;
            for (tile = g.first; tile < last; tile += g.e_w) {
                unsigned all = 1;

                for (o = tile; o < tile + g.e_w && o < last; o++)
                    all &= irrelevant[((size_t)y * out_w + x) * out_c + o];
                if (!all)
                    continue;
                if (!counted) {
                    for (tap = 0; tap < g.taps; tap++) {
                        long iy = (long)y * d->stride + (long)(tap / d->kernel_w) - (long)d->pad_top;
                        long ix = (long)x * d->stride + (long)(tap % d->kernel_w) - (long)d->pad_left;
                        int padded = iy < 0 || iy >= (long)d->in_h || ix < 0 || ix >= (long)d->in_w;

                        for (word = 0; word < g.act_cw; word++)
                            pixel_lower += padded ? (g.act_bits / 4u - 1u) * g.e_a
                                                  : lower_zero_slices(spad + d->act_base +
                                                                          (((uint64_t)iy * d->in_w + ix) * g.act_cw +
                                                                           word) * 16u,
                                                                      g.act_bits);
                    }
                    counted = 1;
                }
                *groups += 1;
                *lower += pixel_lower;
            }
        }
        return;
    }

    for (o = g.first; o < last; o++) {
        uint64_t channel_lower = 0;

        for (tap = 0; tap < g.taps; tap++)
            for (word = 0; word < g.wgt_cw; word++)
                channel_lower += lower_zero_slices(
                    spad + d->wgt_base + (((uint64_t)o * g.taps + tap) * g.wgt_cw + word) * 16u, g.wgt_bits);
        for (tile = 0; tile < 64u / g.e_a; tile++) {
            unsigned all = 1, held = 0;

            for (i = tile * g.e_a; i < (tile + 1u) * g.e_a; i++) {
                unsigned y = by * g.tile_h + (i >> width_log2);
                unsigned x = bx * g.tile_w + (i & (g.tile_w - 1u));

                if (y >= d->out_h || x >= out_w)
                    continue;
                held = 1;
                all &= irrelevant[((size_t)y * out_w + x) * out_c + o];
            }
            if (held && all) {
                *groups += 1;
                *lower += channel_lower;
            }
        }
    }
}

/* GROUPS_DROPPED of one layer whose tiles all run high-first in the given skip mode, with the
 * sequencer's tile width 2^width_log2. Returns -1 when memory runs out. */
long jnp_spec_groups_dropped(const jnp_desc_t *d, const uint8_t *spad, unsigned mode_w, unsigned width_log2)
{
    unsigned streamed_bits = jnp_prec_bits(mode_w ? d->wgt_prec : d->act_prec);
    tile_geometry_t g;
    spec_outputs_t outputs;
    unsigned char *irrelevant;
    unsigned by, bx, range;
    long dropped = 0;

    if (!spec_layer_applies(d, streamed_bits))
        return 0;
    if (spec_outputs_build(d, spad, mode_w, &outputs))
        return -1;
    irrelevant = (unsigned char *)malloc((size_t)d->out_h * d->out_w * d->out_c + 1);
    if (!irrelevant) {
        spec_outputs_free(&outputs);
        return -1;
    }
    spec_irrelevant(d, &outputs, mode_w, width_log2, irrelevant);
    tile_geometry(d, width_log2, 0, &g);
    for (by = 0; by < g.blocks_h; by++)
        for (bx = 0; bx < g.blocks_w; bx++)
            for (range = 0; range < (d->out_c + 63u) / 64u; range++) {
                uint64_t groups, lower;

                spec_super_tile(d, spad, irrelevant, mode_w, width_log2, by, bx, range, &groups, &lower);
                dropped += (long)groups;
            }
    free(irrelevant);
    spec_outputs_free(&outputs);
    return dropped;
}

long jnp_spec_groups_dropped_words(const uint32_t *words, const uint8_t *spad, unsigned mode_w, unsigned width_log2)
{
    jnp_desc_t desc;

    jnp_desc_decode(words, &desc);
    return jnp_spec_groups_dropped(&desc, spad, mode_w, width_log2);
}

/* SKIP MODES AND THE SPARSITY MONITOR */
/* The tile shape and the issue order of super-tiles are left to the design, so every shape is kept as a
 * candidate per layer and the issue order as a candidate per job. */
#define MODE_OWNERS 4
#define MODE_LAYERS 256
#define MODE_SHAPES 7
#define MODE_ORDERS 4
#define MODE_SET_MAX 200000u
#define MODE_FIELDS 14

enum {
    FIELD_TILES_A,
    FIELD_TILES_W,
    FIELD_MERGED,
    FIELD_HIGH_FIRST,
    FIELD_SKIP_ACT,
    FIELD_SKIP_WGT,
    FIELD_ZEROS_ACT,
    FIELD_ZEROS_WGT,
    FIELD_ESTIMATE_A,
    FIELD_ESTIMATE_W,
    FIELD_SUPER_TILE,
    FIELD_DROPPED,
    FIELD_SKIP_ACT_LOW,   /* SKIP_ACT without the lower passes of dropped groups */
    FIELD_SKIP_WGT_LOW
};

typedef struct {
    uint64_t act_a_zeros, act_a_words;  /* mode A, every tile of the super-tile */
    uint64_t act_h_zeros, act_h_words;  /* mode A with a held patch, one tile */
    uint64_t wgt_a_zeros, wgt_a_words;
    uint64_t act_w_zeros, act_w_words;
    uint64_t wgt_w_zeros, wgt_w_words;
    uint64_t wgt_h_zeros, wgt_h_words;  /* mode W with held weights, one tile */
    uint64_t dense;
    uint64_t skip_a, skip_w;
    uint64_t dropped_a, dropped_w;      /* groups dropped when the super-tile runs high-first */
    uint64_t lower_a, lower_w;          /* zero slices of the lower passes of those groups */
    unsigned tiles_a, tiles_w;
} super_tile_t;

typedef struct {
    jnp_desc_t desc;
    int array;
    unsigned ranges;
    unsigned blocks_y[MODE_SHAPES];
    unsigned blocks_x[MODE_SHAPES];
    int patch_fits[MODE_SHAPES];
    int weights_fit;
    super_tile_t *supers[MODE_SHAPES];  /* index (by * blocks_x + bx) * ranges + range */
} mode_layer_t;

static mode_layer_t mode_layers[MODE_OWNERS][MODE_LAYERS];
static int mode_layer_count[MODE_OWNERS];
static int mode_overflow[MODE_OWNERS];
static long mode_dropped[MODE_OWNERS];

static unsigned value_zero_digits(int32_t value, unsigned bits)
{
    unsigned count = 0;
    unsigned carry = 0;
    unsigned digit;

    for (digit = 0; digit < bits / 4u; digit++) {
        unsigned nibble = ((uint32_t)value >> (4u * digit)) & 15u;
        int signed_nibble = (nibble & 8u) ? (int)nibble - 16 : (int)nibble;

        if (signed_nibble + (int)carry == 0)
            count++;
        carry = nibble >> 3;
    }
    return count;
}

static uint64_t word_zeros(const uint8_t *spad, uint32_t base, uint64_t word, unsigned bits)
{
    return zero_slices(spad + base + word * 16u, bits);
}

static uint64_t monitor_estimate(uint64_t words, uint64_t zeros, uint64_t dense)
{
    uint64_t d = 32u * words;
    unsigned length = 0;
    unsigned shift;
    uint64_t fraction;

    if (d == 0)
        return 0;
    while (length < 63u && (1ull << length) <= d)
        length++;
    shift = length > 16u ? length - 16u : 0u;
    fraction = 256u * ((d - zeros) >> shift) / (d >> shift);
    return 2u * ((dense * fraction) / 512u);
}

static long positive_mod(long value, long divisor)
{
    long r = value % divisor;
    return r < 0 ? r + divisor : r;
}

static void mode_layer_free(mode_layer_t *layer)
{
    int shape;

    for (shape = 0; shape < MODE_SHAPES; shape++) {
        free(layer->supers[shape]);
        layer->supers[shape] = NULL;
    }
}

void jnp_modes_clear(int owner)
{
    int k;

    if (owner < 0 || owner >= MODE_OWNERS)
        return;
    for (k = 0; k < mode_layer_count[owner]; k++)
        mode_layer_free(&mode_layers[owner][k]);
    mode_layer_count[owner] = 0;
    mode_overflow[owner] = 0;
}

/* Counts of one super-tile of a convolution or matrix multiply in both modes. */
static void conv_super_tile(const jnp_desc_t *d, const uint8_t *spad, unsigned width_log2, unsigned by,
                            unsigned bx, unsigned range, super_tile_t *s)
{
    tile_geometry_t g;
    unsigned per_block, act_per_wgt, tiles, patch_h, patch_w;
    long y0, x0;
    uint64_t one_tile = 0;
    uint64_t skip_tile = 0;
    unsigned py, px, block, o, tap, part, p, word;

    tile_geometry(d, width_log2, range, &g);
    per_block = g.e_a > g.e_w ? g.e_a / g.e_w : 1u;
    act_per_wgt = g.e_w > g.e_a ? g.e_w / g.e_a : 1u;
    tiles = (g.channels + g.e_w - 1u) / g.e_w;
    patch_h = (g.tile_h - 1u) * d->stride + d->kernel_h;
    patch_w = (g.tile_w - 1u) * d->stride + d->kernel_w;
    y0 = (long)(by * g.tile_h);
    x0 = (long)(bx * g.tile_w);

    memset(s, 0, sizeof(*s));
    s->tiles_a = tiles;
    s->tiles_w = 64u / g.e_a;
    s->dense = 32u * (uint64_t)tiles * g.act_cw * g.taps;

    /* mode A activations, one tile */
    for (py = 0; py < patch_h; py++)
        for (px = 0; px < patch_w; px++) {
            long iy = y0 * d->stride - (long)d->pad_top + py;
            long ix = x0 * d->stride - (long)d->pad_left + px;

            for (block = 0; block < g.act_cw; block++)
                one_tile += (iy < 0 || iy >= (long)d->in_h || ix < 0 || ix >= (long)d->in_w)
                                ? 32u
                                : word_zeros(spad, d->act_base, ((uint64_t)iy * d->in_w + ix) * g.act_cw + block,
                                             g.act_bits);
        }
    s->act_h_zeros = one_tile;
    s->act_h_words = (uint64_t)patch_h * patch_w * g.act_cw;
    s->act_a_zeros = one_tile * tiles;
    s->act_a_words = s->act_h_words * tiles;

    /* mode A weights */
    for (o = g.first; o < g.first + tiles * g.e_w; o++)
        for (tap = 0; tap < g.taps; tap++)
            for (block = 0; block < g.act_cw; block++)
                for (part = 0; part < per_block; part++) {
                    word = g.e_a > g.e_w ? block * per_block + part : block * g.e_a / g.e_w;
                    s->wgt_a_zeros += (o >= d->out_c || word >= g.wgt_cw)
                                          ? 32u
                                          : word_zeros(spad, d->wgt_base,
                                                       ((uint64_t)o * g.taps + tap) * g.wgt_cw + word, g.wgt_bits);
                }
    s->wgt_a_words = (uint64_t)tiles * g.e_w * g.act_cw * g.taps * per_block;

    /* mode W weights, the same for every tile */
    for (o = g.first; o < g.first + 64u; o++)
        for (word = 0; word < g.wgt_cw; word++)
            for (tap = 0; tap < g.taps; tap++) {
                uint64_t zeros = o >= d->out_c
                                     ? 32u
                                     : word_zeros(spad, d->wgt_base, ((uint64_t)o * g.taps + tap) * g.wgt_cw + word,
                                                  g.wgt_bits);

                s->wgt_w_zeros += zeros * (64u / g.e_a);
                if (o < d->out_c)
                    s->skip_w += zeros * (64u / g.e_a);
            }
    s->wgt_w_words = (uint64_t)(64u / g.e_a) * 64u * g.wgt_cw * g.taps;
    s->wgt_h_zeros = s->wgt_w_zeros / (64u / g.e_a);
    s->wgt_h_words = s->wgt_w_words / (64u / g.e_a);

    /* mode W activations and the SKIP_ACT of one mode A tile, pixel by pixel */
    for (p = 0; p < 64u; p++) {
        long y = y0 + (long)(p >> width_log2);
        long x = x0 + (long)(p & (g.tile_w - 1u));
        int inside = y < (long)d->out_h && x < (long)d->out_w;

        for (tap = 0; tap < g.taps; tap++) {
            long iy = y * d->stride + (long)(tap / d->kernel_w) - (long)d->pad_top;
            long ix = x * d->stride + (long)(tap % d->kernel_w) - (long)d->pad_left;
            int padded = iy < 0 || iy >= (long)d->in_h || ix < 0 || ix >= (long)d->in_w;

            if (inside)
                for (block = 0; block < g.act_cw; block++)
                    skip_tile += padded ? 32u
                                        : word_zeros(spad, d->act_base,
                                                     ((uint64_t)iy * d->in_w + ix) * g.act_cw + block, g.act_bits);
            for (word = 0; word < g.wgt_cw; word++)
                for (part = 0; part < act_per_wgt; part++) {
                    unsigned act_word = g.e_w > g.e_a ? word * act_per_wgt + part : word * g.e_w / g.e_a;

                    s->act_w_zeros += (!inside || padded || act_word >= g.act_cw)
                                          ? 32u
                                          : word_zeros(spad, d->act_base,
                                                       ((uint64_t)iy * d->in_w + ix) * g.act_cw + act_word, g.act_bits);
                }
        }
    }
    s->act_w_words = 64u * (uint64_t)g.wgt_cw * g.taps * act_per_wgt;
    s->skip_a = skip_tile * tiles;
}

/* Counts of one depthwise super-tile, which always runs in mode A. */
static void depthwise_super_tile(const jnp_desc_t *d, const uint8_t *spad, unsigned width_log2, unsigned by,
                                 unsigned bx, unsigned range, super_tile_t *s)
{
    tile_geometry_t g;
    unsigned wide, e, tiles, patch_h, patch_w;
    long y0, x0;
    unsigned tile, py, px, c, tap;

    tile_geometry(d, width_log2, range, &g);
    wide = g.act_bits > g.wgt_bits ? g.act_bits : g.wgt_bits;
    e = g.e_a < g.e_w ? g.e_a : g.e_w;
    tiles = (g.channels + e - 1u) / e;
    patch_h = (g.tile_h - 1u) * d->stride + d->kernel_h;
    patch_w = (g.tile_w - 1u) * d->stride + d->kernel_w;
    y0 = (long)(by * g.tile_h);
    x0 = (long)(bx * g.tile_w);

    memset(s, 0, sizeof(*s));
    s->tiles_a = tiles;
    s->dense = (uint64_t)tiles * g.taps * 32u / e;
    for (tile = 0; tile < tiles; tile++) {
        unsigned c0 = g.first + tile * e;

        for (py = 0; py < patch_h; py++)
            for (px = 0; px < patch_w; px++) {
                long iy = y0 * d->stride - (long)d->pad_top + py;
                long ix = x0 * d->stride - (long)d->pad_left + px;

                if (iy < 0 || iy >= (long)d->in_h || ix < 0 || ix >= (long)d->in_w) {
                    s->act_a_zeros += 32u;
                    continue;
                }
                for (c = c0; c < c0 + e; c++)
                    s->act_a_zeros += value_zero_digits(
                        element(spad, d->act_base, ((uint64_t)iy * d->in_w + ix) * g.act_cw + c / g.e_a, c % g.e_a,
                                g.act_bits),
                        wide);
            }
        for (tap = 0; tap < g.taps; tap++)
            for (c = c0; c < c0 + e; c++)
                s->wgt_a_zeros += value_zero_digits(
                    element(spad, d->wgt_base, (uint64_t)tap * g.wgt_cw + c / g.e_w, c % g.e_w, g.wgt_bits), wide);
    }
    s->act_a_words = (uint64_t)tiles * patch_h * patch_w;
    s->wgt_a_words = (uint64_t)tiles * g.taps;
    s->act_h_zeros = s->act_a_zeros;
    s->act_h_words = s->act_a_words;
}

/* Drops and lower-pass zero slices of every super-tile in both modes, for every tile shape. */
static int spec_layer_counts(mode_layer_t *layer, const uint8_t *spad)
{
    const jnp_desc_t *d = &layer->desc;
    unsigned char *irrelevant = (unsigned char *)malloc((size_t)d->out_h * d->out_w * d->out_c + 1);
    unsigned mode_w, shape, by, bx, range;

    if (!irrelevant)
        return -1;
    for (mode_w = 0; mode_w < 2; mode_w++) {
        spec_outputs_t outputs;

        if (!spec_layer_applies(d, jnp_prec_bits(mode_w ? d->wgt_prec : d->act_prec)))
            continue;
        if (spec_outputs_build(d, spad, mode_w, &outputs)) {
            free(irrelevant);
            return -1;
        }
        for (shape = 0; shape < MODE_SHAPES; shape++) {
            spec_irrelevant(d, &outputs, mode_w, shape, irrelevant);
            for (by = 0; by < layer->blocks_y[shape]; by++)
                for (bx = 0; bx < layer->blocks_x[shape]; bx++)
                    for (range = 0; range < layer->ranges; range++) {
                        super_tile_t *s =
                            &layer->supers[shape][((size_t)by * layer->blocks_x[shape] + bx) * layer->ranges + range];

                        spec_super_tile(d, spad, irrelevant, mode_w, shape, by, bx, range,
                                        mode_w ? &s->dropped_w : &s->dropped_a, mode_w ? &s->lower_w : &s->lower_a);
                    }
        }
        spec_outputs_free(&outputs);
    }
    free(irrelevant);
    return 0;
}

void jnp_modes_layer(int owner, const jnp_desc_t *d, const uint8_t *spad)
{
    mode_layer_t *layer;
    unsigned shape;

    if (owner < 0 || owner >= MODE_OWNERS)
        return;
    if (mode_layer_count[owner] >= MODE_LAYERS) {
        mode_overflow[owner] = 1;
        return;
    }
    layer = &mode_layers[owner][mode_layer_count[owner]++];
    memset(layer, 0, sizeof(*layer));
    layer->desc = *d;
    layer->array = d->type == JNP_TYPE_CONV || d->type == JNP_TYPE_DEPTHWISE || d->type == JNP_TYPE_MATMUL;
    if (!layer->array)
        return;
    layer->ranges = (d->out_c + 63u) / 64u;
    layer->weights_fit = d->type != JNP_TYPE_DEPTHWISE &&
                         64u * (uint64_t)jnp_channel_words(d->in_c, jnp_prec_bits(d->wgt_prec)) * d->kernel_h *
                                 d->kernel_w <=
                             4096u;
    for (shape = 0; shape < MODE_SHAPES; shape++) {
        tile_geometry_t g;
        unsigned rows, columns;
        long pitch;
        unsigned by, bx, range;
        size_t count;

        tile_geometry(d, shape, 0, &g);
        rows = (g.tile_h - 1u) * d->stride + d->kernel_h;
        columns = (g.tile_w - 1u) * d->stride + d->kernel_w;
        pitch = (long)((columns + d->stride - 1u) / d->stride);
        if (g.tile_w < 8u)
            pitch += positive_mod((long)g.tile_w - pitch, 8);
        layer->patch_fits[shape] = d->type != JNP_TYPE_DEPTHWISE &&
                                  (uint64_t)g.act_cw * rows * (uint64_t)pitch * (d->stride == 1 ? 1u : 2u) <= 512u;
        layer->blocks_y[shape] = g.blocks_h;
        layer->blocks_x[shape] = g.blocks_w;
        count = (size_t)layer->blocks_y[shape] * layer->blocks_x[shape] * layer->ranges;
        layer->supers[shape] = (super_tile_t *)calloc(count ? count : 1u, sizeof(super_tile_t));
        if (!layer->supers[shape]) {
            mode_overflow[owner] = 1;
            return;
        }
        for (by = 0; by < layer->blocks_y[shape]; by++)
            for (bx = 0; bx < layer->blocks_x[shape]; bx++)
                for (range = 0; range < layer->ranges; range++) {
                    super_tile_t *s =
                        &layer->supers[shape][((size_t)by * layer->blocks_x[shape] + bx) * layer->ranges + range];

                    if (d->type == JNP_TYPE_DEPTHWISE)
                        depthwise_super_tile(d, spad, shape, by, bx, range, s);
                    else
                        conv_super_tile(d, spad, shape, by, bx, range, s);
                }
    }
    if (spec_layer_allows(d) && spec_layer_counts(layer, spad))
        mode_overflow[owner] = 1;
}

/* Runs the monitor's choice over one layer for one tile shape and issue order. The order bit 0 puts the
 * channel range outside the pixel blocks, and bit 1 walks the blocks by column. */
static void mode_layer_run(const mode_layer_t *layer, unsigned shape, unsigned order, unsigned margin,
                           unsigned threshold, uint64_t *fields)
{
    const jnp_desc_t *d = &layer->desc;
    unsigned blocks_y = layer->blocks_y[shape];
    unsigned blocks_x = layer->blocks_x[shape];
    unsigned ranges = layer->ranges;
    size_t total = (size_t)blocks_y * blocks_x * ranges;
    int depthwise = d->type == JNP_TYPE_DEPTHWISE;
    int mode_w = !depthwise && d->skip_mode == 2u;
    int high_first = !depthwise && d->slice_order == 2u && (mode_w ? d->wgt_prec : d->act_prec) != 0u;
    unsigned e_a = 128u / jnp_prec_bits(d->act_prec);
    unsigned e_w = 128u / jnp_prec_bits(d->wgt_prec);
    size_t k;

    memset(fields, 0, MODE_FIELDS * sizeof(uint64_t));
    for (k = 0; k < total; k++) {
        size_t range, block, by, bx;
        const super_tile_t *s;
        uint64_t act_zeros, act_words, wgt_zeros, wgt_words, estimate_a, estimate_w, estimate, floor_w;
        unsigned tiles;
        int int4_next;
        int speculate;

        if (order & 1u) {
            range = k / ((size_t)blocks_y * blocks_x);
            block = k % ((size_t)blocks_y * blocks_x);
        } else {
            range = k % ranges;
            block = k / ranges;
        }
        if (order & 2u) {
            bx = block / blocks_y;
            by = block % blocks_y;
        } else {
            by = block / blocks_x;
            bx = block % blocks_x;
        }
        s = &layer->supers[shape][(by * blocks_x + bx) * ranges + range];

        speculate = high_first && spec_layer_allows(d);
        if (mode_w) {
            int hold = layer->weights_fit && !high_first;

            tiles = s->tiles_w;
            fields[FIELD_TILES_W] += tiles;
            fields[FIELD_SKIP_WGT] += s->skip_w;
            fields[FIELD_SKIP_WGT_LOW] += s->skip_w - (speculate ? s->lower_w : 0);
            fields[FIELD_DROPPED] += speculate ? s->dropped_w : 0;
            act_zeros = s->act_w_zeros;
            act_words = s->act_w_words;
            wgt_zeros = hold ? s->wgt_h_zeros : s->wgt_w_zeros;
            wgt_words = hold ? s->wgt_h_words : s->wgt_w_words;
        } else {
            int hold = layer->patch_fits[shape] && !high_first;

            tiles = s->tiles_a;
            fields[FIELD_TILES_A] += tiles;
            fields[FIELD_SKIP_ACT] += s->skip_a;
            fields[FIELD_SKIP_ACT_LOW] += s->skip_a - (speculate ? s->lower_a : 0);
            fields[FIELD_DROPPED] += speculate ? s->dropped_a : 0;
            act_zeros = hold ? s->act_h_zeros : s->act_a_zeros;
            act_words = hold ? s->act_h_words : s->act_a_words;
            wgt_zeros = s->wgt_a_zeros;
            wgt_words = s->wgt_a_words;
        }
        fields[high_first ? FIELD_HIGH_FIRST : FIELD_MERGED] += tiles;
        estimate_a = monitor_estimate(act_words, act_zeros, s->dense);
        estimate_w = monitor_estimate(wgt_words, wgt_zeros, s->dense);
        fields[FIELD_ZEROS_ACT] = act_zeros;
        fields[FIELD_ZEROS_WGT] = wgt_zeros;
        fields[FIELD_ESTIMATE_A] = estimate_a;
        fields[FIELD_ESTIMATE_W] = estimate_w;
        fields[FIELD_SUPER_TILE] = 0x10000u | (k & 0xffffu);
        if (depthwise)
            continue;

        /* choice for the next super-tile, with mode W no faster than its weight fetches allow */
        if (!layer->weights_fit || (d->slice_order == 2u && d->wgt_prec != 0u)) {
            floor_w = 2u * s->dense;
        } else if (mode_w) {
            floor_w = s->dense * (e_a > e_w ? e_a : e_w) / 32u;
            if (floor_w < estimate_w)
                floor_w = estimate_w;
        } else {
            uint64_t share = estimate_w * e_a / 64u;
            uint64_t fetch = s->dense * e_a / 32u;
            uint64_t hidden = s->dense * e_w / 64u;
            uint64_t wait = fetch > hidden ? fetch - hidden : 0u;

            floor_w = estimate_w - share + (wait > share ? wait : share);
        }
        if (floor_w > 0xffffffffu)
            floor_w = 0xffffffffu;
        if (d->skip_mode == 1u)
            mode_w = 0;
        else if (d->skip_mode == 2u)
            mode_w = 1;
        else if (!mode_w && floor_w < estimate_a && estimate_a - floor_w >= threshold)
            mode_w = 1;
        else if (mode_w && estimate_a < floor_w && floor_w - estimate_a >= threshold)
            mode_w = 0;
        int4_next = (mode_w ? d->wgt_prec : d->act_prec) == 0u;
        estimate = mode_w ? estimate_w : estimate_a;
        if (d->slice_order == 1u)
            high_first = 0;
        else if (d->slice_order == 2u)
            high_first = !int4_next;
        else if (!d->spec_en)
            high_first = 0;
        else
            high_first = !mode_w && !int4_next && s->dense / 2u <= estimate + estimate * margin / 64u;
    }
}

static int compare_fields(const void *a, const void *b)
{
    const uint64_t *x = (const uint64_t *)a;
    const uint64_t *y = (const uint64_t *)b;
    int i;

    for (i = 0; i < MODE_FIELDS; i++)
        if (x[i] != y[i])
            return x[i] < y[i] ? -1 : 1;
    return 0;
}

static size_t unique_fields(uint64_t *set, size_t count)
{
    size_t kept = 0;
    size_t i;

    if (count == 0)
        return 0;
    qsort(set, count, MODE_FIELDS * sizeof(uint64_t), compare_fields);
    for (i = 1; i < count; i++)
        if (compare_fields(&set[MODE_FIELDS * i], &set[MODE_FIELDS * kept]) != 0) {
            kept++;
            memmove(&set[MODE_FIELDS * kept], &set[MODE_FIELDS * i], MODE_FIELDS * sizeof(uint64_t));
        }
    return kept + 1;
}

/* Whether a layer of the last job meets the layer conditions of speculation. */
int jnp_modes_may_drop(int owner)
{
    int k;

    if (owner < 0 || owner >= MODE_OWNERS)
        return 1;
    for (k = 0; k < mode_layer_count[owner]; k++) {
        const jnp_desc_t *d = &mode_layers[owner][k].desc;

        if ((d->type == JNP_TYPE_CONV || d->type == JNP_TYPE_MATMUL) && d->spec_en && !d->table_en &&
            (d->relu_en || d->pool_mode == 1u))
            return 1;
    }
    return 0;
}

/* Compares the counters of the last job with every candidate. Elementwise add layers run no array tiles and
 * add nothing. SKIP_ACT is compared only when no layer is depthwise, and the MONITOR registers only when the
 * last layer of the job runs on the array. GROUPS_DROPPED is exact, and SKIP_ACT and
 * SKIP_WGT may lie anywhere between the counts without the lower passes of the dropped groups and the counts
 * without speculation. Returns 1 on a match, 0 on none and -1 when the model cannot decide. */
int jnp_modes_match(int owner, unsigned margin, unsigned threshold, const uint64_t *seen, char *text, size_t size)
{
    int layers;
    int skip_known = 1;
    int monitor_known;
    int best_misses = 100;
    long fewest_dropped = -1;
    unsigned order;
    int k;

    if (text && size)
        text[0] = '\0';
    if (owner < 0 || owner >= MODE_OWNERS)
        return -1;
    mode_dropped[owner] = -1;
    if (mode_overflow[owner])
        return -1;
    layers = mode_layer_count[owner];
    for (k = 0; k < layers; k++) {
        unsigned type = mode_layers[owner][k].desc.type;

        skip_known &= type != JNP_TYPE_DEPTHWISE;
    }
    monitor_known = layers > 0 && mode_layers[owner][layers - 1].array;

    for (order = 0; order < MODE_ORDERS; order++) {
        uint64_t *set = (uint64_t *)calloc(MODE_FIELDS, sizeof(uint64_t));
        size_t count = 1;
        size_t i;

        if (!set)
            return -1;
        for (k = 0; k < layers; k++) {
            const mode_layer_t *layer = &mode_layers[owner][k];
            uint64_t options[MODE_SHAPES * MODE_FIELDS];
            size_t option_count = 0;
            uint64_t *next;
            size_t j, o;
            unsigned shape;

            if (!layer->array)
                continue;
            for (shape = 0; shape < MODE_SHAPES; shape++) {
                mode_layer_run(layer, shape, order, margin, threshold, &options[MODE_FIELDS * option_count]);
                option_count++;
            }
            option_count = unique_fields(options, option_count);
            if (count * option_count > MODE_SET_MAX) {
                free(set);
                return -1;
            }
            next = (uint64_t *)malloc(count * option_count * MODE_FIELDS * sizeof(uint64_t));
            if (!next) {
                free(set);
                return -1;
            }
            for (j = 0; j < count; j++)
                for (o = 0; o < option_count; o++) {
                    uint64_t *out = &next[MODE_FIELDS * (j * option_count + o)];
                    int f;

                    for (f = 0; f < MODE_FIELDS; f++) {
                        int report = f >= FIELD_ZEROS_ACT && f <= FIELD_SUPER_TILE;

                        out[f] = report ? options[MODE_FIELDS * o + f]
                                        : set[MODE_FIELDS * j + f] + options[MODE_FIELDS * o + f];
                    }
                }
            free(set);
            set = next;
            count = unique_fields(set, count * option_count);
        }

        for (i = 0; i < count; i++) {
            const uint64_t *want = &set[MODE_FIELDS * i];
            int misses = 0;
            int f;

            if (fewest_dropped < 0 || want[FIELD_DROPPED] < (uint64_t)fewest_dropped)
                fewest_dropped = (long)want[FIELD_DROPPED];
            for (f = 0; f < JNP_MODE_FIELDS; f++) {
                int differs = seen[f] != want[f];

                if (f == FIELD_SKIP_ACT)
                    differs = skip_known && (seen[f] < want[FIELD_SKIP_ACT_LOW] || seen[f] > want[f]);
                if (f == FIELD_SKIP_WGT)
                    differs = seen[f] < want[FIELD_SKIP_WGT_LOW] || seen[f] > want[f];
                if (f >= FIELD_ZEROS_ACT && f <= FIELD_SUPER_TILE && !monitor_known)
                    differs = 0;
                misses += differs;
            }
            if (misses < best_misses && text && size) {
                best_misses = misses;
                snprintf(text, size,
                         "tiles A %llu W %llu merged %llu high-first %llu, skipped %llu..%llu/%llu..%llu, "
                         "dropped %llu, monitor zeros %llu/%llu estimates %llu/%llu super-tile 0x%llx (issue "
                         "order %u)",
                         (unsigned long long)want[FIELD_TILES_A], (unsigned long long)want[FIELD_TILES_W],
                         (unsigned long long)want[FIELD_MERGED], (unsigned long long)want[FIELD_HIGH_FIRST],
                         (unsigned long long)want[FIELD_SKIP_ACT_LOW], (unsigned long long)want[FIELD_SKIP_ACT],
                         (unsigned long long)want[FIELD_SKIP_WGT_LOW], (unsigned long long)want[FIELD_SKIP_WGT],
                         (unsigned long long)want[FIELD_DROPPED], (unsigned long long)want[FIELD_ZEROS_ACT],
                         (unsigned long long)want[FIELD_ZEROS_WGT], (unsigned long long)want[FIELD_ESTIMATE_A],
                         (unsigned long long)want[FIELD_ESTIMATE_W], (unsigned long long)want[FIELD_SUPER_TILE],
                         order);
            }
            if (misses == 0) {
                mode_dropped[owner] = (long)want[FIELD_DROPPED];
                free(set);
                return 1;
            }
        }
        free(set);
    }
    mode_dropped[owner] = fewest_dropped;
    return 0;
}

/* GROUPS_DROPPED of the candidate that the last comparison matched, or the fewest of any candidate when
 * none matched. */
long jnp_modes_dropped(int owner)
{
    if (owner < 0 || owner >= MODE_OWNERS)
        return -1;
    return mode_dropped[owner];
}
