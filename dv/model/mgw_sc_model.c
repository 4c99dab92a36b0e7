/* Staircase reference model */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "mgw_internal.h"
#include "mgw_model.h"
#include "mgw_sc_model.h"

#define HALF        MGW_SC_N
#define RING        16
#define SLOTS       4
#define DECODES     4
#define FLUSH_STEPS 6
#define FINAL_STEP  6
#define RES_SIZE    24
#define CNT_SIZE    16

/* Slots of a step in issue order: pairs k-4, k-2, k, k-5 */
static const int slot_lag[SLOTS] = {4, 2, 0, 5};
static const int slot_decode[SLOTS] = {3, 2, 1, 4};

struct sc_slot {
    int pair;
    int decode;
    int first_lo;
    int first_hi;
    int force;
};

struct sc_block {
    unsigned char ch[MGW_SC_BITS];
    unsigned char st[MGW_SC_BITS];
    int           cfg[RES_SIZE];
    int           seq;
    int           limit;
    int           runs;
    int           last_fails;
    int           fails[DECODES];
    int           vetoes[DECODES];
    int           forced;
};

struct sc_done {
    char info[MGW_SC_INFO_BITS];
    char h[MGW_SC_BITS];
    int  res[RES_SIZE];
};

static struct sc_block ring[RING];
static struct sc_done *queue;
static int             queue_head;
static int             queue_tail;
static int             queue_size;
static struct sc_done  last_popped;
static int             counters[CNT_SIZE];
static int             chain_open;
static int             chain_blocks;

static int clamp_decodes(const int *cfg)
{
    return cfg[1] < 1 ? 1 : cfg[1] > DECODES ? DECODES : cfg[1];
}

static int clamp_window(const int *cfg)
{
    return cfg[2] > DECODES ? DECODES : cfg[2];
}

/* Place slot i of step k in a chain of the given blocks, returning 0 for a skipped pair.
   The decode limit of the pair's block is left to the caller. */
static int plan_slot(int step, int slot, int blocks, int single, struct sc_slot *out)
{
    out->pair = step - slot_lag[slot];
    out->decode = slot_decode[slot];
    out->first_hi = out->decode == 1;
    out->first_lo = out->decode == 1 && out->pair == 1;
    out->force = 0;

    /* Give a chain of one block its state through the slot of pair 1, decode 1 */
    if (single && step == 1 && slot == 2) {
        out->force = 1;
        out->first_lo = 1;
        out->first_hi = 1;
        return 1;
    }
    return out->pair >= 1 && out->pair < blocks;
}

static struct sc_block *block_at(int index)
{
    return &ring[index % RING];
}

/* Queue of finished blocks */
static struct sc_done *queue_add(void)
{
    if (queue_tail == queue_size) {
        if (queue_head > 0) {
            memmove(queue, queue + queue_head, (size_t)(queue_tail - queue_head) * sizeof *queue);
            queue_tail -= queue_head;
            queue_head = 0;
        } else {
            int             size = queue_size ? 2 * queue_size : 16;
            struct sc_done *grown = (struct sc_done *)realloc(queue, (size_t)size * sizeof *queue);

            if (!grown)
                abort();
            queue = grown;
            queue_size = size;
        }
    }
    return &queue[queue_tail++];
}

static int queue_count(void)
{
    return queue_tail - queue_head;
}

/* Decode one pair slot on the stored blocks */
static void run_slot(const struct sc_slot *slot)
{
    struct sc_block       *lo = block_at(slot->pair - 1);
    struct sc_block       *hi = slot->force ? NULL : block_at(slot->pair);
    const int             *cfg = hi ? hi->cfg : lo->cfg;
    struct mgw_lane_config lane;
    unsigned char          cw_ch[MGW_N];
    unsigned char          cw_st[MGW_N];
    unsigned char          cw_out[MGW_N];
    int                    fails = 0;
    int                    vetoes = 0;

    memset(&lane, 0, sizeof lane);
    lane.hard = cfg[0] != 0;
    lane.first_lo = slot->first_lo;
    lane.first_hi = slot->first_hi;
    lane.force = slot->force;
    lane.weight = cfg[4 + slot->decode];
    lane.thresh = cfg[8 + slot->decode];
    lane.veto = !lane.hard && slot->decode <= clamp_window(cfg);

    for (int r = 0; r < HALF; r++) {
        struct mgw_lane_result out;

        /* Gather column r of the previous block and row r of the pair's block */
        for (int q = 0; q < HALF; q++) {
            cw_ch[q] = lo->ch[q * HALF + r];
            cw_st[q] = lo->st[q * HALF + r];
            cw_ch[HALF + q] = hi ? hi->ch[r * HALF + q] : 0;
            cw_st[HALF + q] = hi ? hi->st[r * HALF + q] : 0;
        }

        mgw_lane_run(&lane, cw_ch, cw_st, cw_out, &out);

        /* Write back the enabled halves */
        for (int q = 0; q < HALF; q++) {
            lo->st[q * HALF + r] = cw_out[q];
            if (hi)
                hi->st[r * HALF + q] = cw_out[HALF + q];
        }
        fails += !out.ok;
        vetoes += out.vetoed;
    }

    /* The forced slot counts nothing */
    if (!hi) {
        lo->forced = 1;
        return;
    }
    hi->runs++;
    hi->last_fails = fails;
    hi->fails[slot->decode - 1] = fails;
    hi->vetoes[slot->decode - 1] = vetoes;
    counters[slot->decode - 1] += fails;
    counters[DECODES + slot->decode - 1] += vetoes;
}

static void run_step(int step, int single)
{
    for (int i = 0; i < SLOTS; i++) {
        struct sc_slot slot;

        if (!plan_slot(step, i, chain_blocks, single, &slot))
            continue;
        if (!slot.force && slot.decode > block_at(slot.pair)->limit)
            continue;
        run_slot(&slot);
    }
}

/* Check every row codeword of pair j on the final decisions */
static int row_check_fails(const struct sc_block *prev, const struct sc_block *block)
{
    unsigned char word[MGW_N];

    for (int r = 0; r < HALF; r++) {
        for (int q = 0; q < HALF; q++) {
            word[q] = prev->st[q * HALF + r] & 1;
            word[HALF + q] = block->st[r * HALF + q] & 1;
        }
        if (!mgw_is_codeword(word))
            return 1;
    }
    return 0;
}

static void finish_block(int index, int chain_end)
{
    struct sc_block *block = block_at(index);
    struct sc_block *next = chain_end ? NULL : block_at(index + 1);
    struct sc_done  *done = queue_add();
    int             *res = done->res;
    int              start = index == 0;
    int              hard = block->cfg[0] != 0;
    unsigned         status;

    memset(res, 0, RES_SIZE * sizeof *res);
    res[1] = block->seq & 0xFFFF;
    res[3] = start;
    res[6] = chain_end;
    res[7] = block->forced;
    res[19] = index;

    /* Sum the decodes that wrote the block */
    if (!start) {
        res[2] += block->runs;
        res[20] = block->last_fails;
        for (int d = 0; d < DECODES; d++) {
            res[10 + d] = block->fails[d];
            res[14 + d] = block->vetoes[d];
        }
        res[18] = row_check_fails(block_at(index - 1), block);
    }
    if (next) {
        res[2] += next->runs;
        res[21] = next->last_fails;
    }
    res[4] = res[20] + res[21];
    res[5] = res[4] != 0 || res[18] || block->forced;

    /* Take decisions, information and corrected counts */
    for (int i = 0; i < MGW_SC_BITS; i++) {
        int sign = hard ? block->ch[i] & 1 : (block->ch[i] >> 3) & 1;
        int h = block->st[i] & 1;

        done->h[i] = (char)h;
        res[8] += sign && !h;
        res[9] += !sign && h;
    }
    for (int r = 0; r < HALF; r++)
        for (int c = 0; c < MGW_SC_K; c++)
            done->info[r * MGW_SC_K + c] = done->h[r * HALF + c];

    status = (unsigned)res[1];
    status |= ((unsigned)res[2] & 0xFu) << 16;
    status |= (unsigned)res[3] << 20;
    status |= ((unsigned)res[4] & 0x1FFu) << 21;
    status |= (unsigned)res[5] << 30;
    status |= (unsigned)res[6] << 31;
    res[0] = (int)status;

    counters[8] += res[8];
    counters[9] += res[9];
    counters[11]++;
    counters[12] += res[5];
    counters[14] += res[7];
}

void mgw_sc_reset(void)
{
    free(queue);
    queue = NULL;
    queue_head = queue_tail = queue_size = 0;
    memset(&last_popped, 0, sizeof last_popped);
    memset(counters, 0, sizeof counters);
    chain_open = 0;
    chain_blocks = 0;
}

int mgw_sc_end_chain(void)
{
    int single = chain_blocks == 1;
    int last = chain_blocks - 1;

    if (!chain_open)
        return queue_count();

    /* Run steps e+1 to e+6, each making one more block final */
    for (int step = chain_blocks; step < chain_blocks + FLUSH_STEPS; step++) {
        run_step(step, single);
        if (step - FINAL_STEP >= 0)
            finish_block(step - FINAL_STEP, step - FINAL_STEP == last);
    }
    chain_open = 0;
    counters[13]++;
    return queue_count();
}

int mgw_sc_push(const char *llr, const int *cfg, int seq, int chain_start)
{
    struct sc_block *block;
    int              step;

    mgw_init();
    if (chain_start) {
        mgw_sc_end_chain();
        chain_open = 1;
        chain_blocks = 0;
    } else if (!chain_open) {
        return -1;
    }

    /* Store the channel values with the block's own scale */
    step = chain_blocks++;
    block = block_at(step);
    memset(block, 0, sizeof *block);
    memcpy(block->cfg, cfg, sizeof block->cfg);
    block->seq = seq;
    block->limit = clamp_decodes(cfg);
    for (int i = 0; i < MGW_SC_BITS; i++) {
        int x = (signed char)llr[i];

        block->ch[i] = (unsigned char)(cfg[0] ? (x & 1) : mgw_model_store_llr(x, cfg[4]));
    }
    counters[10]++;

    run_step(step, 0);
    if (step >= FINAL_STEP)
        finish_block(step - FINAL_STEP, 0);
    return queue_count();
}

int mgw_sc_pop(char *info, int *res)
{
    if (!queue_count())
        return 0;
    last_popped = queue[queue_head++];
    memcpy(info, last_popped.info, sizeof last_popped.info);
    memcpy(res, last_popped.res, sizeof last_popped.res);
    return 1;
}

void mgw_sc_decisions(char *h)
{
    memcpy(h, last_popped.h, sizeof last_popped.h);
}

void mgw_sc_counters(int *cnt)
{
    memcpy(cnt, counters, sizeof counters);
}

/* Encoder */
void mgw_sc_encode_block(const char *prev, const char *info, char *code)
{
    unsigned char word[MGW_N];

    mgw_init();
    for (int r = 0; r < HALF; r++) {
        memset(word, 0, sizeof word);
        for (int q = 0; q < HALF; q++)
            word[q] = (unsigned char)(prev[q * HALF + r] & 1);
        for (int c = 0; c < MGW_SC_K; c++)
            word[HALF + c] = (unsigned char)(info[r * MGW_SC_K + c] & 1);
        mgw_encode_line(word, 1);
        for (int c = 0; c < HALF; c++)
            code[r * HALF + c] = (char)word[HALF + c];
    }
}

void mgw_sc_encode(const char *info, int blocks, char *code)
{
    static const char zero[MGW_SC_BITS] = {0};

    for (int j = 0; j < blocks; j++)
        mgw_sc_encode_block(j ? code + (size_t)(j - 1) * MGW_SC_BITS : zero,
                            info + (size_t)j * MGW_SC_INFO_BITS, code + (size_t)j * MGW_SC_BITS);
}

/* Channel */
static void awgn_block(struct mgw_rng *rng, const char *code, double ebn0_db, double *llr)
{
    double rate = (double)MGW_SC_K / (double)MGW_SC_N;
    double noise_var = 1.0 / (2.0 * rate * pow(10.0, ebn0_db / 10.0));

    for (int i = 0; i < MGW_SC_BITS; i++) {
        double y = (code[i] ? -1.0 : 1.0) + sqrt(noise_var) * mgw_rng_normal(rng);

        llr[i] = 2.0 * y / noise_var;
    }
}

void mgw_sc_channel_float(const char *code, double ebn0_db, int seed, double *llr)
{
    struct mgw_rng rng;

    mgw_rng_seed(&rng, (uint64_t)(uint32_t)seed);
    awgn_block(&rng, code, ebn0_db, llr);
}

void mgw_sc_channel(const char *code, int snr_cdb, int seed, char *llr)
{
    static double value[MGW_SC_BITS];

    mgw_sc_channel_float(code, snr_cdb / 100.0, seed, value);
    for (int i = 0; i < MGW_SC_BITS; i++)
        llr[i] = (char)mgw_quantize(value[i]);
}

void mgw_sc_chain(int blocks, int snr_cdb, int seed, char *info, char *code, char *llr)
{
    static double  value[MGW_SC_BITS];
    struct mgw_rng rng;
    size_t         bits = (size_t)blocks * MGW_SC_INFO_BITS;
    uint64_t       word = 0;

    /* Draw every block's information before any noise */
    mgw_rng_seed(&rng, (uint64_t)(uint32_t)seed);
    for (size_t i = 0; i < bits; i++) {
        if ((i & 63) == 0)
            word = mgw_rng_next(&rng);
        info[i] = (char)((word >> (i & 63)) & 1);
    }
    mgw_sc_encode(info, blocks, code);

    for (int j = 0; j < blocks; j++) {
        awgn_block(&rng, code + (size_t)j * MGW_SC_BITS, snr_cdb / 100.0, value);
        for (int i = 0; i < MGW_SC_BITS; i++)
            llr[(size_t)j * MGW_SC_BITS + i] = (char)mgw_quantize(value[i]);
    }
}

/* Floating-point decoders on the same schedule */
struct float_chain {
    int            algorithm;
    double         weight[DECODES];
    double         thresh[DECODES];
    int            window;
    const double  *llr;
    const char    *code;
    unsigned char *h;
    unsigned char *f;
};

static int float_slot(struct float_chain *chain, const struct sc_slot *slot)
{
    size_t lo = (size_t)(slot->pair - 1) * MGW_SC_BITS;
    size_t hi = (size_t)slot->pair * MGW_SC_BITS;
    int    soft = chain->algorithm == MGW_SC_FLOAT_SABM;
    int    genie = chain->algorithm == MGW_SC_FLOAT_GENIE;
    double weight = chain->weight[slot->decode - 1];
    double thresh = chain->thresh[slot->decode - 1];
    int    veto = soft && slot->decode <= chain->window;
    int    fails = 0;

    for (int r = 0; r < HALF; r++) {
        size_t           at[MGW_N];
        unsigned char    y[MGW_N];
        unsigned char    input[MGW_N];
        unsigned char    reliable[MGW_N];
        struct mgw_flips flips;
        double           lr_mag = INFINITY;
        int              lr = 0;
        int              vetoed;
        int              ok;
        int              width = slot->force ? HALF : MGW_N;

        for (int q = 0; q < HALF; q++) {
            at[q] = lo + (size_t)q * HALF + r;
            at[HALF + q] = hi + (size_t)r * HALF + q;
        }

        /* Form hard input, marks and least reliable bit */
        memset(y, 0, sizeof y);
        memset(reliable, 0, sizeof reliable);
        for (int j = 0; j < width; j++) {
            int    first = j < HALF ? slot->first_lo : slot->first_hi;
            double llr = chain->llr[at[j]];
            int    ref = first ? llr < 0 : chain->h[at[j]];
            double mu = (first || !chain->f[at[j]]) ? 0.0 : (chain->h[at[j]] ? -1.0 : 1.0);
            double sr = soft ? weight * mu + llr : 0.0;

            y[j] = soft ? (sr < 0 ? 1 : sr > 0 ? 0 : (unsigned char)ref) : (unsigned char)ref;
            reliable[j] = soft && fabs(sr) >= thresh;
            if (soft && fabs(sr) < lr_mag) {
                lr_mag = fabs(sr);
                lr = j;
            }
        }

        /* Decode, the genie rejecting a wrong codeword */
        memcpy(input, y, sizeof input);
        ok = !slot->force && mgw_choose(y, reliable, lr, soft, veto, &flips, &vetoed);
        for (int i = 0; ok && i < flips.count; i++)
            y[flips.pos[i]] ^= 1;
        for (int j = 0; ok && genie && j < MGW_N; j++)
            if (y[j] != (unsigned char)chain->code[at[j]])
                ok = 0;
        if (!ok)
            memcpy(y, input, sizeof y);
        fails += !ok;

        for (int j = 0; j < width; j++) {
            chain->h[at[j]] = y[j];
            chain->f[at[j]] = (unsigned char)ok;
        }
    }
    return slot->force ? 0 : fails;
}

int mgw_sc_float_decode(int algorithm, const int *cfg, int blocks, const double *llr, const char *code,
                        char *out)
{
    struct float_chain chain;
    size_t             bits = (size_t)blocks * MGW_SC_BITS;
    double             unit = 16.0 / (MGW_QUANT_GAIN * (cfg[4] ? cfg[4] : 1));
    int                limit = clamp_decodes(cfg);
    int                fails = 0;

    mgw_init();
    if (blocks < 1)
        return 0;
    chain.algorithm = algorithm;
    chain.window = clamp_window(cfg);
    for (int d = 0; d < DECODES; d++) {
        chain.weight[d] = cfg[5 + d] * unit;
        chain.thresh[d] = cfg[9 + d] * unit;
    }
    chain.llr = llr;
    chain.code = code;
    chain.h = (unsigned char *)calloc(bits, 1);
    chain.f = (unsigned char *)calloc(bits, 1);
    if (!chain.h || !chain.f)
        abort();

    for (int step = 0; step < blocks + FLUSH_STEPS; step++) {
        for (int i = 0; i < SLOTS; i++) {
            struct sc_slot slot;

            if (!plan_slot(step, i, blocks, blocks == 1, &slot))
                continue;
            if (!slot.force && slot.decode > limit)
                continue;
            fails += float_slot(&chain, &slot);
        }
    }

    for (size_t i = 0; i < bits; i++)
        out[i] = (char)chain.h[i];
    free(chain.h);
    free(chain.f);
    return fails;
}
