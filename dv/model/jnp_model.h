#ifndef JNP_MODEL_H
#define JNP_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define JNP_SPAD_BYTES 524288u
#define JNP_DESC_WORDS 64
#define JNP_DESC_BYTES 256u
#define JNP_SLOTS 4
#define JNP_ADDR_MASK 0xffffffffffull
#define JNP_BEAT_BYTES 32u

/* LAYER TYPES */
enum {
    JNP_TYPE_CONV = 0,
    JNP_TYPE_DEPTHWISE = 1,
    JNP_TYPE_MATMUL = 2,
    JNP_TYPE_ADD = 3
};

/* ERROR CODES */
enum {
    JNP_ERR_NONE = 0,
    JNP_ERR_DESC_INVALID = 1,
    JNP_ERR_AXI_READ = 2,
    JNP_ERR_AXI_WRITE = 3,
    JNP_ERR_SPAD_DED = 4,
    JNP_ERR_ACC_DED = 5,
    JNP_ERR_RESIDUE = 6,
    JNP_ERR_WATCHDOG = 7,
    JNP_ERR_ABORTED = 8
};

/* VALIDATION SUB-CODES */
enum {
    JNP_SUB_RESERVED = 1,
    JNP_SUB_LAYER_TYPE = 2,
    JNP_SUB_PRECISION = 3,
    JNP_SUB_SHAPE = 4,
    JNP_SUB_KERNEL = 5,
    JNP_SUB_OUT_SHAPE = 6,
    JNP_SUB_TYPE_RULE = 7,
    JNP_SUB_POOL = 8,
    JNP_SUB_OPTION = 9,
    JNP_SUB_ALIGN = 10,
    JNP_SUB_SPAD_BOUNDS = 11,
    JNP_SUB_XFER = 12,
    JNP_SUB_XFER_BOUNDS = 13,
    JNP_SUB_PAST_TAIL = 14
};

typedef struct {
    unsigned enable;
    unsigned store;
    uint64_t ext_addr;
    uint32_t spad_addr;
    uint32_t size0;
    uint32_t count[3];       /* COUNT1 to COUNT3 */
    uint32_t ext_stride[3];
    uint32_t spad_stride[3];
} jnp_xfer_t;

typedef struct {
    unsigned type;
    unsigned last;
    unsigned act_prec;
    unsigned wgt_prec;
    unsigned out_prec;
    unsigned fence_load_compute;
    unsigned fence_load_store;
    unsigned fence_compute_store;
    unsigned skip_mode;
    unsigned slice_order;
    unsigned spec_en;
    unsigned relu_en;
    unsigned table_en;
    unsigned bias_en;
    unsigned pool_mode;
    unsigned pool_size;
    unsigned pool_stride;
    unsigned in_h;
    unsigned in_w;
    unsigned in_c;
    unsigned out_c;
    unsigned kernel_h;
    unsigned kernel_w;
    unsigned stride;
    unsigned pad_top;
    unsigned pad_bottom;
    unsigned pad_left;
    unsigned pad_right;
    unsigned out_h;
    unsigned out_w;
    uint32_t act_base;
    uint32_t wgt_base;
    uint32_t out_base;
    uint32_t quant_base;
    uint32_t table_base;
    jnp_xfer_t xfer[JNP_SLOTS];
} jnp_desc_t;

typedef struct jnp_mem jnp_mem_t;

typedef struct {
    int code;
    int sub_code;
    uint64_t err_addr;
    uint32_t head;
    int layers;
    size_t acc_count;        /* accumulators of the last layer kept in acc */
    uint64_t skip_act;       /* SKIP_ACT of the job */
    int skip_act_known;      /* 0 when a layer type has no SKIP_ACT rule in the model */
} jnp_job_result_t;

/* DESCRIPTORS */
void jnp_desc_decode(const uint32_t *words, jnp_desc_t *desc);
int jnp_desc_check(const uint32_t *words);
unsigned jnp_prec_bits(unsigned code);
unsigned jnp_channel_words(unsigned channels, unsigned bits);
unsigned jnp_pooled_h(const jnp_desc_t *desc);
unsigned jnp_pooled_w(const jnp_desc_t *desc);
size_t jnp_acc_count(const jnp_desc_t *desc);

/* LAYER COMPUTE */
int jnp_layer_compute(const jnp_desc_t *desc, uint8_t *spad, int32_t *acc);
uint64_t jnp_skip_act(const jnp_desc_t *desc, const uint8_t *spad);
int jnp_layer_compute_words(const uint32_t *words, uint8_t *spad, int32_t *acc);
long jnp_spec_groups_dropped(const jnp_desc_t *desc, const uint8_t *spad, unsigned mode_w,
                             unsigned width_log2);
long jnp_spec_groups_dropped_words(const uint32_t *words, const uint8_t *spad, unsigned mode_w,
                                   unsigned width_log2);

/* SPARSE MEMORY */
jnp_mem_t *jnp_mem_new(void);
void jnp_mem_free(jnp_mem_t *mem);
void jnp_mem_clear(jnp_mem_t *mem);
uint8_t jnp_mem_read(jnp_mem_t *mem, uint64_t addr);
void jnp_mem_write(jnp_mem_t *mem, uint64_t addr, uint8_t value, int owner);
size_t jnp_mem_dirty_count(jnp_mem_t *mem, int owner);
size_t jnp_mem_dirty_list(jnp_mem_t *mem, int owner, uint64_t *beats, size_t max);
void jnp_mem_dirty_clear(jnp_mem_t *mem, int owner);

/* TRANSFERS AND JOBS */
void jnp_xfer_load(const jnp_xfer_t *xfer, jnp_mem_t *mem, uint8_t *spad);
void jnp_xfer_store(const jnp_xfer_t *xfer, const uint8_t *spad, jnp_mem_t *mem, int owner);
void jnp_job_run(jnp_mem_t *mem, uint8_t *spad, int owner, uint64_t ring_base, uint32_t ring_size,
                 uint32_t head, uint32_t tail, int32_t *acc, size_t acc_max, jnp_job_result_t *result);

/* SKIP MODES AND THE SPARSITY MONITOR */
#define JNP_MODE_FIELDS 12   /* TILES A, W, merged, high-first, SKIP_ACT, SKIP_WGT, MONITOR from 0x0C0,
                                GROUPS_DROPPED */
void jnp_modes_clear(int owner);
void jnp_modes_layer(int owner, const jnp_desc_t *desc, const uint8_t *spad);
int jnp_modes_may_drop(int owner);
int jnp_modes_match(int owner, unsigned margin, unsigned threshold, const uint64_t *seen, char *text, size_t size);
long jnp_modes_dropped(int owner);

#ifdef __cplusplus
}
#endif

#endif
