#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "jnp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define INSTANCES 4
#define ACC_CAPACITY (1u << 22)

static jnp_mem_t *memory;
static uint8_t spad[INSTANCES][JNP_SPAD_BYTES];
static int32_t *acc[INSTANCES];
static size_t acc_count[INSTANCES];
static long long skip_act[INSTANCES];
static uint64_t *dirty;
static size_t dirty_count;

static jnp_mem_t *model_memory(void)
{
    if (!memory)
        memory = jnp_mem_new();
    if (!memory)
        abort();
    return memory;
}

static int valid_instance(int inst)
{
    return inst >= 0 && inst < INSTANCES;
}

/* STATE */
void jnp_dpi_init(void)
{
    int inst;

    jnp_mem_clear(model_memory());
    for (inst = 0; inst < INSTANCES; inst++) {
        memset(spad[inst], 0, JNP_SPAD_BYTES);
        acc_count[inst] = 0;
    }
}

void jnp_dpi_spad_clear(int inst)
{
    if (valid_instance(inst))
        memset(spad[inst], 0, JNP_SPAD_BYTES);
}

/* MEMORY */
void jnp_dpi_mem_write_beat(long long addr, const svBitVecVal *data, const svBitVecVal *strb)
{
    unsigned byte;

    for (byte = 0; byte < JNP_BEAT_BYTES; byte++)
        if ((strb[0] >> byte) & 1u)
            jnp_mem_write(model_memory(), (uint64_t)addr + byte,
                          (uint8_t)(data[byte / 4] >> (8 * (byte % 4))), -1);
}

void jnp_dpi_mem_read_beat(long long addr, svBitVecVal *data)
{
    unsigned byte;

    memset(data, 0, JNP_BEAT_BYTES);
    for (byte = 0; byte < JNP_BEAT_BYTES; byte++)
        data[byte / 4] |= (svBitVecVal)jnp_mem_read(model_memory(), (uint64_t)addr + byte) << (8 * (byte % 4));
}

void jnp_dpi_mem_write_byte(long long addr, int value)
{
    jnp_mem_write(model_memory(), (uint64_t)addr, (uint8_t)value, -1);
}

int jnp_dpi_mem_read_byte(long long addr)
{
    return jnp_mem_read(model_memory(), (uint64_t)addr);
}

/* SCRATCHPAD */
void jnp_dpi_spad_read_word(int inst, int waddr, svBitVecVal *data)
{
    memset(data, 0, 16);
    if (!valid_instance(inst) || waddr < 0 || (unsigned)waddr >= JNP_SPAD_BYTES / 16u)
        return;
    memcpy(data, spad[inst] + 16u * (unsigned)waddr, 16);
}

void jnp_dpi_spad_write_word(int inst, int waddr, const svBitVecVal *data)
{
    unsigned byte;

    if (!valid_instance(inst) || waddr < 0 || (unsigned)waddr >= JNP_SPAD_BYTES / 16u)
        return;
    for (byte = 0; byte < 16; byte++)
        spad[inst][16u * (unsigned)waddr + byte] = (uint8_t)(data[byte / 4] >> (8 * (byte % 4)));
}

/* JOBS */
int jnp_dpi_run_job(int inst, long long ring_base, int ring_size, int head, int tail, int *code, int *sub_code,
                    long long *err_addr, int *new_head)
{
    jnp_job_result_t result;

    if (!valid_instance(inst))
        return -1;
    if (!acc[inst])
        acc[inst] = (int32_t *)malloc(ACC_CAPACITY * sizeof(int32_t));
    jnp_mem_dirty_clear(model_memory(), inst);
    jnp_job_run(model_memory(), spad[inst], inst, (uint64_t)ring_base, (uint32_t)ring_size, (uint32_t)head,
                (uint32_t)tail, acc[inst], acc[inst] ? ACC_CAPACITY : 0, &result);
    acc_count[inst] = result.acc_count;
    skip_act[inst] = result.skip_act_known && result.code == 0 ? (long long)result.skip_act : -1;
    *code = result.code;
    *sub_code = result.sub_code;
    *err_addr = (long long)result.err_addr;
    *new_head = (int)result.head;
    return result.layers;
}

int jnp_dpi_layer_compute(int inst, const svBitVecVal *words)
{
    if (!valid_instance(inst))
        return -1;
    return jnp_layer_compute_words((const uint32_t *)words, spad[inst], NULL);
}


int jnp_dpi_desc_check(const svBitVecVal *words)
{
    return jnp_desc_check((const uint32_t *)words);
}

long long jnp_dpi_skip_act(int inst)
{
    return valid_instance(inst) ? skip_act[inst] : -1;
}

/* SPECULATION */
/* The scratchpad of the instance must still hold the layer's inputs, so call it before the layer
   is computed. */
long long jnp_dpi_spec_groups_dropped(int inst, const svBitVecVal *words, int mode_w, int width_log2)
{
    jnp_desc_t desc;

    if (!valid_instance(inst))
        return -1;
    jnp_desc_decode((const uint32_t *)words, &desc);
    return (long long)jnp_spec_groups_dropped(&desc, spad[inst], (unsigned)mode_w, (unsigned)width_log2);
}

int jnp_dpi_acc_count(int inst)
{
    return valid_instance(inst) ? (int)acc_count[inst] : 0;
}

int jnp_dpi_acc(int inst, int index)
{
    if (!valid_instance(inst) || index < 0 || (size_t)index >= acc_count[inst])
        return 0;
    return acc[inst][index];
}

/* SKIP MODES AND THE MONITOR */
static char modes_text[512];

int jnp_dpi_modes_check(int inst, int margin, int threshold, long long tiles_a, long long tiles_w, long long merged,
                        long long high_first, long long skip_act, long long skip_wgt, long long zeros_act,
                        long long zeros_wgt, long long estimate_a, long long estimate_w, long long super_tile,
                        long long dropped)
{
    uint64_t seen[JNP_MODE_FIELDS] = {(uint64_t)tiles_a, (uint64_t)tiles_w, (uint64_t)merged,
                                      (uint64_t)high_first, (uint64_t)skip_act, (uint64_t)skip_wgt,
                                      (uint64_t)zeros_act, (uint64_t)zeros_wgt, (uint64_t)estimate_a,
                                      (uint64_t)estimate_w, (uint64_t)super_tile, (uint64_t)dropped};

    return jnp_modes_match(inst, (unsigned)margin, (unsigned)threshold, seen, modes_text, sizeof(modes_text));
}

int jnp_dpi_modes_may_drop(int inst)
{
    return jnp_modes_may_drop(inst);
}

long long jnp_dpi_modes_dropped(int inst)
{
    return jnp_modes_dropped(inst);
}

const char *jnp_dpi_modes_text(void)
{
    return modes_text;
}

/* STORED BEATS */
int jnp_dpi_dirty_snapshot(int inst)
{
    free(dirty);
    dirty = NULL;
    dirty_count = jnp_mem_dirty_count(model_memory(), inst);
    if (dirty_count) {
        dirty = (uint64_t *)malloc(dirty_count * sizeof(uint64_t));
        if (!dirty)
            abort();
        jnp_mem_dirty_list(model_memory(), inst, dirty, dirty_count);
    }
    return (int)dirty_count;
}

long long jnp_dpi_dirty_addr(int index)
{
    if (index < 0 || (size_t)index >= dirty_count)
        return -1;
    return (long long)dirty[index];
}

void jnp_dpi_dirty_clear(int inst)
{
    jnp_mem_dirty_clear(model_memory(), inst);
}

#ifdef __cplusplus
}
#endif
