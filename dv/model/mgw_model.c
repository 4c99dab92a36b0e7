/* Decoder reference model */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "mgw_internal.h"
#include "mgw_model.h"

#define GF_POLY     0x11D
#define GF_ORDER    255
#define BDD_FAIL    3
#define TWO_PI      6.283185307179586476925286766559

struct bdd_entry {
    unsigned char errors;
    unsigned char pos[2];
};

static int              ready;
static int              gf_exp[2 * GF_ORDER];
static int              gf_log[256];
static int              syn1[MGW_N];
static int              syn3[MGW_N];
static uint16_t         parity_rem[MGW_K];
static struct bdd_entry bdd_table[256 * 256];

static int gf_mul(int a, int b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static int gf_div(int a, int b)
{
    if (a == 0)
        return 0;
    return gf_exp[gf_log[a] + GF_ORDER - gf_log[b]];
}

static int gf_pow(int a, int n)
{
    if (a == 0)
        return 0;
    return gf_exp[(gf_log[a] * n) % GF_ORDER];
}

/* Build g(x) from the minimal polynomials of alpha and alpha^3 */
static uint32_t build_generator(void)
{
    int      poly[MGW_N + 1];
    int      degree = 0;
    uint32_t gen = 0;
    int      seen[GF_ORDER];
    int      roots[2] = {1, 3};

    memset(seen, 0, sizeof seen);
    poly[0] = 1;
    for (int r = 0; r < 2; r++) {
        int e = roots[r];

        while (!seen[e]) {
            int root = gf_exp[e];

            seen[e] = 1;
            poly[degree + 1] = 0;
            for (int i = degree + 1; i > 0; i--)
                poly[i] = poly[i - 1] ^ gf_mul(poly[i], root);
            poly[0] = gf_mul(poly[0], root);
            degree++;
            e = (2 * e) % GF_ORDER;
        }
    }

    /* Pack the coefficients, which lie in GF(2) once every conjugate is in */
    for (int i = 0; i <= degree; i++)
        if (poly[i])
            gen |= 1u << i;
    return gen;
}

/* Search the 255 positions for roots of 1 + S1 x + sigma2 x^2 */
static void build_bdd_entry(int s1, int s3, struct bdd_entry *entry)
{
    int sigma2;
    int found = 0;

    entry->errors = BDD_FAIL;
    entry->pos[0] = 0;
    entry->pos[1] = 0;
    if (s1 == 0) {
        if (s3 == 0)
            entry->errors = 0;
        return;
    }

    sigma2 = gf_div(s3 ^ gf_pow(s1, 3), s1);
    for (int i = 0; i < GF_ORDER; i++) {
        int x_inv = gf_exp[(GF_ORDER - i) % GF_ORDER];
        int value = 1 ^ gf_mul(s1, x_inv) ^ gf_mul(sigma2, gf_mul(x_inv, x_inv));

        if (value == 0 && found < 2)
            entry->pos[found++] = (unsigned char)(254 - i);
    }

    if (sigma2 == 0 && found == 1)
        entry->errors = 1;
    else if (sigma2 != 0 && found == 2)
        entry->errors = 2;
}

void mgw_init(void)
{
    uint32_t gen;
    int      x = 1;

    if (ready)
        return;

    /* Build GF(2^8) log and antilog tables */
    for (int i = 0; i < GF_ORDER; i++) {
        gf_exp[i] = x;
        gf_exp[i + GF_ORDER] = x;
        gf_log[x] = i;
        x <<= 1;
        if (x & 0x100)
            x ^= GF_POLY;
    }
    gf_log[0] = -1;

    /* Tabulate syndrome terms per position */
    for (int j = 0; j < GF_ORDER; j++) {
        syn1[j] = gf_exp[254 - j];
        syn3[j] = gf_exp[(3 * (254 - j)) % GF_ORDER];
    }
    syn1[MGW_PARITY] = 0;
    syn3[MGW_PARITY] = 0;

    /* Tabulate parity of each information bit */
    gen = build_generator();
    for (int j = 0; j < MGW_K; j++) {
        uint32_t rem = 0;

        for (int i = 0; i <= 254 - j; i++) {
            int top = (i == 0);

            rem = (rem << 1) | (uint32_t)top;
            if (rem & 0x10000)
                rem ^= gen;
        }
        parity_rem[j] = (uint16_t)rem;
    }

    /* Decode every syndrome pair */
    for (int s1 = 0; s1 < 256; s1++)
        for (int s3 = 0; s3 < 256; s3++)
            build_bdd_entry(s1, s3, &bdd_table[(s1 << 8) | s3]);

    ready = 1;
}

int mgw_lr_s1(int pos)
{
    return syn1[pos];
}

int mgw_lr_s3(int pos)
{
    return syn3[pos];
}

void mgw_syndrome(const unsigned char *y, int *s1, int *s3, int *p)
{
    int a = 0;
    int b = 0;
    int parity = 0;

    for (int j = 0; j < MGW_N; j++) {
        int mask = -(int)(y[j] & 1);

        a ^= syn1[j] & mask;
        b ^= syn3[j] & mask;
        parity ^= y[j] & 1;
    }
    *s1 = a;
    *s3 = b;
    *p = parity;
}

/* Apply the extended-parity rule */
void mgw_bdd(int s1, int s3, int p, struct mgw_flips *out)
{
    const struct bdd_entry *entry = &bdd_table[(s1 << 8) | s3];

    out->ok = 0;
    out->count = 0;
    if (entry->errors == BDD_FAIL)
        return;

    if (!p) {
        if (entry->errors == 1) {
            out->pos[out->count++] = entry->pos[0];
            out->pos[out->count++] = MGW_PARITY;
        } else if (entry->errors == 2) {
            out->pos[out->count++] = entry->pos[0];
            out->pos[out->count++] = entry->pos[1];
        }
    } else {
        if (entry->errors == 2)
            return;
        if (entry->errors == 0)
            out->pos[out->count++] = MGW_PARITY;
        else
            out->pos[out->count++] = entry->pos[0];
    }
    out->ok = 1;
}

int mgw_is_codeword(const unsigned char *y)
{
    int s1, s3, p;

    mgw_syndrome(y, &s1, &s3, &p);
    return s1 == 0 && s3 == 0 && p == 0;
}

int mgw_reduce_msb3(int value)
{
    int kept = 0;
    int ones = 0;

    for (int bit = 30; bit >= 0 && ones < 3; bit--) {
        if (value & (1 << bit)) {
            kept |= 1 << bit;
            ones++;
        }
    }
    return kept;
}

int mgw_model_store_llr(int x, int scale)
{
    int sign = x < 0;
    int mag = (abs(x) * scale + 8) >> 4;

    if (mag > 7)
        mag = 7;
    return (sign << 3) | mag;
}

/* Toggle a position in a flip list */
static void toggle_flip(struct mgw_flips *flips, int pos)
{
    for (int i = 0; i < flips->count; i++) {
        if (flips->pos[i] == pos) {
            flips->pos[i] = flips->pos[--flips->count];
            return;
        }
    }
    flips->pos[flips->count++] = pos;
}

static int hits_reliable(const struct mgw_flips *flips, const unsigned char *reliable)
{
    for (int i = 0; i < flips->count; i++)
        if (reliable[flips->pos[i]])
            return 1;
    return 0;
}

int mgw_choose(const unsigned char *y, const unsigned char *reliable, int lr, int soft, int veto,
               struct mgw_flips *chosen, int *vetoed)
{
    struct mgw_flips b;
    int              s1, s3, p;

    /* Try B only after A fails, because A wins whenever it decodes */
    *vetoed = 0;
    mgw_syndrome(y, &s1, &s3, &p);
    mgw_bdd(s1, s3, p, chosen);
    if (chosen->ok) {
        if (veto && hits_reliable(chosen, reliable)) {
            *vetoed = 1;
            return 0;
        }
        return 1;
    }
    if (!soft)
        return 0;

    mgw_bdd(s1 ^ syn1[lr], s3 ^ syn3[lr], p ^ 1, &b);
    if (!b.ok)
        return 0;
    toggle_flip(&b, lr);
    if (veto && hits_reliable(&b, reliable)) {
        *vetoed = 1;
        return 0;
    }
    *chosen = b;
    return 1;
}

void mgw_lane_run(const struct mgw_lane_config *cfg, const unsigned char *ch, const unsigned char *st_in,
                  unsigned char *st_out, struct mgw_lane_result *res)
{
    unsigned char    y[MGW_N];
    unsigned char    reliable[MGW_N];
    unsigned char    sign[MGW_N];
    struct mgw_flips a, none;
    struct mgw_flips *chosen;
    int              lr = 0;
    int              lr_mag = 1 << 30;
    int              differs = 0;

    memset(&none, 0, sizeof none);
    memset(res, 0, sizeof *res);

    /* Form hard input, marks and least reliable bit */
    for (int j = 0; j < MGW_N; j++) {
        int first = cfg->first || (j < MGW_N / 2 ? cfg->first_lo : cfg->first_hi);
        int ref, mag, mu, sr, size;

        if (cfg->hard) {
            sign[j] = ch[j] & 1;
            y[j] = first ? sign[j] : (st_in[j] & 1);
            reliable[j] = 0;
            continue;
        }

        sign[j] = (ch[j] >> 3) & 1;
        ref = first ? sign[j] : (st_in[j] & 1);
        mag = ch[j] & 7;
        mu = 0;
        if (!first && (st_in[j] & 2))
            mu = (st_in[j] & 1) ? -1 : 1;
        sr = cfg->weight * mu + (sign[j] ? -mag : mag);
        y[j] = sr < 0 ? 1 : sr > 0 ? 0 : (unsigned char)ref;
        differs |= y[j] != ref;

        size = abs(sr);
        reliable[j] = size >= cfg->thresh;
        if (size < lr_mag) {
            lr_mag = size;
            lr = j;
        }
    }

    /* Run attempts A and B */
    chosen = mgw_choose(y, reliable, lr, !cfg->hard, cfg->veto, &a, &res->vetoed) ? &a : &none;
    if (cfg->force) {
        chosen = &none;
        res->vetoed = 0;
    }

    /* Write new state and counts */
    for (int i = 0; i < chosen->count; i++)
        y[chosen->pos[i]] ^= 1;
    res->ok = chosen != &none;
    res->changed = differs || chosen->count > 0;
    res->lr = cfg->hard ? 0 : lr;
    for (int j = 0; j < MGW_N; j++) {
        int one = sign[j] && !y[j];
        int zero = !sign[j] && y[j];

        st_out[j] = (unsigned char)(cfg->hard ? y[j] : ((res->ok << 1) | y[j]));
        res->ones += one;
        res->zeros += zero;
        if (j < MGW_N / 2) {
            res->ones_lo += one;
            res->zeros_lo += zero;
        }
    }
}

void mgw_model_lane(const int *lcfg, const char *ch, const char *st_in, char *st_out, int *flags)
{
    struct mgw_lane_config cfg;
    struct mgw_lane_result res;

    mgw_init();
    cfg.hard = lcfg[0] != 0;
    cfg.first = lcfg[1] != 0;
    cfg.weight = lcfg[2];
    cfg.thresh = lcfg[3];
    cfg.veto = lcfg[4] != 0;
    cfg.first_lo = lcfg[5] != 0;
    cfg.first_hi = lcfg[6] != 0;
    cfg.force = lcfg[7] != 0;
    mgw_lane_run(&cfg, (const unsigned char *)ch, (const unsigned char *)st_in, (unsigned char *)st_out, &res);

    flags[0] = res.ok;
    flags[1] = res.changed;
    flags[2] = res.vetoed;
    flags[3] = res.ones;
    flags[4] = res.zeros;
    flags[5] = res.lr;
    flags[6] = res.ones_lo;
    flags[7] = res.zeros_lo;
}

/* Weight and threshold of iteration 1 to 6 */
int mgw_iter_weight(const int *cfg, int iter)
{
    return iter <= 4 ? cfg[4 + iter] : cfg[14 + iter - 5];
}

int mgw_iter_thresh(const int *cfg, int iter)
{
    return iter <= 4 ? cfg[8 + iter] : cfg[16 + iter - 5];
}

int mgw_half_weight(const int *cfg, int half)
{
    return mgw_iter_weight(cfg, half < 1 ? 1 : (half - 1) / 2 + 1);
}

int mgw_iter_limit(const int *cfg)
{
    return cfg[13] ? 6 : 4;
}

int mgw_iterations(const int *cfg)
{
    int limit = mgw_iter_limit(cfg);

    return cfg[1] < 1 ? 1 : cfg[1] > limit ? limit : cfg[1];
}

void mgw_model_decode(const int *cfg, const char *in, char *info, int *res)
{
    static unsigned char ch[MGW_FRAME];
    static unsigned char st[MGW_FRAME];
    unsigned char        cw_ch[MGW_N];
    unsigned char        cw_st[MGW_N];
    unsigned char        cw_out[MGW_N];
    int                  hard = cfg[0] != 0;
    int                  iterations = mgw_iterations(cfg);
    int                  window = cfg[2] < mgw_iter_limit(cfg) ? cfg[2] : mgw_iter_limit(cfg);
    int                  halves = 2 * iterations;
    int                  prev_all_ok = 0;
    int                  last_fails = 0;
    int                  ones = 0;
    int                  zeros = 0;
    int                  run = halves;
    int                  early = 0;

    mgw_init();
    memset(res, 0, 24 * sizeof(int));

    /* Fill the channel store */
    for (int i = 0; i < MGW_FRAME; i++) {
        int x = (signed char)in[i];

        ch[i] = (unsigned char)(hard ? (x & 1) : mgw_model_store_llr(x, cfg[4]));
        st[i] = 0;
    }

    for (int half = 0; half < halves; half++) {
        struct mgw_lane_config lane;
        int                column = half & 1;
        int                iter = half / 2 + 1;
        int                fails = 0;
        int                vetoes = 0;
        int                changed = 0;
        int                stop;

        memset(&lane, 0, sizeof lane);
        lane.hard = hard;
        lane.first = half == 0;
        lane.weight = mgw_half_weight(cfg, half);
        lane.thresh = mgw_iter_thresh(cfg, iter);
        lane.veto = !hard && iter <= window;
        ones = 0;
        zeros = 0;

        /* Decode every codeword of the half */
        for (int cw = 0; cw < MGW_N; cw++) {
            struct mgw_lane_result out;
            int                base = column ? cw : cw * MGW_N;
            int                step = column ? MGW_N : 1;

            for (int j = 0; j < MGW_N; j++) {
                cw_ch[j] = ch[base + j * step];
                cw_st[j] = st[base + j * step];
            }
            mgw_lane_run(&lane, cw_ch, cw_st, cw_out, &out);
            for (int j = 0; j < MGW_N; j++)
                st[base + j * step] = cw_out[j];

            fails += !out.ok;
            vetoes += out.vetoed;
            changed |= out.changed;
            ones += out.ones;
            zeros += out.zeros;
        }
        res[iter <= 4 ? 5 + iter : 9 + iter] += fails;
        res[iter <= 4 ? 9 + iter : 11 + iter] += vetoes;
        last_fails = fails;

        /* Check the early stop */
        stop = cfg[3] && half >= 1 && half <= halves - 2 && prev_all_ok && fails == 0 && !changed;
        if (stop && !hard)
            for (int later = half + 1; later < halves; later++)
                if (mgw_half_weight(cfg, later) < mgw_half_weight(cfg, half))
                    stop = 0;
        prev_all_ok = fails == 0;
        if (stop) {
            run = half + 1;
            early = 1;
            break;
        }
    }

    res[0] = run;
    res[1] = early;
    res[2] = last_fails;
    res[4] = ones;
    res[5] = zeros;

    /* Check every output row */
    {
        unsigned char row[MGW_N];
        int           bad = 0;

        for (int r = 0; r < MGW_N && !bad; r++) {
            for (int c = 0; c < MGW_N; c++)
                row[c] = st[r * MGW_N + c] & 1;
            bad = !mgw_is_codeword(row);
        }
        res[3] = last_fails != 0 || bad;
    }

    for (int r = 0; r < MGW_K; r++)
        for (int c = 0; c < MGW_K; c++)
            info[r * MGW_K + c] = (char)(st[r * MGW_N + c] & 1);
}

int mgw_model_status(const int *res, int seq)
{
    unsigned status = 0;

    status |= (unsigned)seq & 0xFFFFu;
    status |= ((unsigned)res[0] & 0xFu) << 16;
    status |= ((unsigned)res[1] & 1u) << 20;
    status |= ((unsigned)res[2] & 0x1FFu) << 21;
    status |= ((unsigned)res[3] & 1u) << 30;
    return (int)status;
}

/* Encode one row or column in place */
void mgw_encode_line(unsigned char *line, int stride)
{
    uint32_t rem = 0;
    int      parity = 0;

    for (int j = 0; j < MGW_K; j++)
        if (line[j * stride] & 1)
            rem ^= parity_rem[j];
    for (int j = 0; j < 16; j++)
        line[(MGW_K + j) * stride] = (unsigned char)((rem >> (15 - j)) & 1);
    for (int j = 0; j < MGW_PARITY; j++)
        parity ^= line[j * stride] & 1;
    line[MGW_PARITY * stride] = (unsigned char)parity;
}

void mgw_model_encode(const char *info, char *code)
{
    unsigned char *frame = (unsigned char *)code;

    mgw_init();
    memset(frame, 0, MGW_FRAME);
    for (int r = 0; r < MGW_K; r++)
        for (int c = 0; c < MGW_K; c++)
            frame[r * MGW_N + c] = (unsigned char)(info[r * MGW_K + c] & 1);

    for (int r = 0; r < MGW_K; r++)
        mgw_encode_line(frame + r * MGW_N, 1);
    for (int c = 0; c < MGW_N; c++)
        mgw_encode_line(frame + c, MGW_N);
}

/* Seed xoshiro256** through splitmix64 */
static uint64_t splitmix64(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

void mgw_rng_seed(struct mgw_rng *rng, uint64_t seed)
{
    uint64_t state = seed;

    for (int i = 0; i < 4; i++)
        rng->s[i] = splitmix64(&state);
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

uint64_t mgw_rng_next(struct mgw_rng *rng)
{
    uint64_t *s = rng->s;
    uint64_t  result = rotl(s[1] * 5, 7) * 9;
    uint64_t  t = s[1] << 17;

    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

double mgw_rng_uniform(struct mgw_rng *rng)
{
    return (double)(mgw_rng_next(rng) >> 11) / 9007199254740992.0;
}

/* Draw one Box-Muller value per call so the stream never depends on how calls pair up */
double mgw_rng_normal(struct mgw_rng *rng)
{
    double u1 = 1.0 - mgw_rng_uniform(rng);
    double u2 = mgw_rng_uniform(rng);

    return sqrt(-2.0 * log(u1)) * cos(TWO_PI * u2);
}

void mgw_random_info(struct mgw_rng *rng, char *info)
{
    uint64_t word = 0;

    for (int i = 0; i < MGW_INFO; i++) {
        if ((i & 63) == 0)
            word = mgw_rng_next(rng);
        info[i] = (char)((word >> (i & 63)) & 1);
    }
}

/* Demap one Gray 4-PAM coordinate (00 +3, 01 +1, 11 -1, 10 -3) */
static void pam4_llr(double y, double noise_var, double *llr0, double *llr1)
{
    static const double level[4] = {3.0, 1.0, -1.0, -3.0};
    static const int    bit0[4] = {0, 0, 1, 1};
    static const int    bit1[4] = {0, 1, 1, 0};
    double              best[2][2] = {{1e300, 1e300}, {1e300, 1e300}};

    for (int i = 0; i < 4; i++) {
        double d = (y - level[i]) * (y - level[i]);

        if (d < best[0][bit0[i]])
            best[0][bit0[i]] = d;
        if (d < best[1][bit1[i]])
            best[1][bit1[i]] = d;
    }
    *llr0 = (best[0][1] - best[0][0]) / (2.0 * noise_var);
    *llr1 = (best[1][1] - best[1][0]) / (2.0 * noise_var);
}

static double pam4_level(int b0, int b1)
{
    return b0 ? (b1 ? -1.0 : -3.0) : (b1 ? 1.0 : 3.0);
}

void mgw_channel_float(int kind, double ebn0_db, int seed, char *code, double *llr)
{
    static char    info[MGW_INFO];
    struct mgw_rng rng;
    double         rate = (double)MGW_INFO / (double)MGW_FRAME;
    double         ebn0 = pow(10.0, ebn0_db / 10.0);

    mgw_init();
    mgw_rng_seed(&rng, (uint64_t)(uint32_t)seed);
    mgw_random_info(&rng, info);
    mgw_model_encode(info, code);

    if (kind == 0) {
        double noise_var = 1.0 / (2.0 * rate * ebn0);

        for (int i = 0; i < MGW_FRAME; i++) {
            double y = (code[i] ? -1.0 : 1.0) + sqrt(noise_var) * mgw_rng_normal(&rng);

            llr[i] = 2.0 * y / noise_var;
        }
        return;
    }

    /* Send four bits per 16QAM symbol, mean energy 10 */
    {
        double noise_var = 10.0 / (2.0 * 4.0 * rate * ebn0);

        for (int i = 0; i < MGW_FRAME; i += 4) {
            double yi = pam4_level(code[i], code[i + 1]) + sqrt(noise_var) * mgw_rng_normal(&rng);
            double yq = pam4_level(code[i + 2], code[i + 3]) + sqrt(noise_var) * mgw_rng_normal(&rng);

            pam4_llr(yi, noise_var, &llr[i], &llr[i + 1]);
            pam4_llr(yq, noise_var, &llr[i + 2], &llr[i + 3]);
        }
    }
}

int mgw_quantize(double llr)
{
    double x = floor(llr * MGW_QUANT_GAIN + 0.5);

    if (x < -32.0)
        x = -32.0;
    if (x > 31.0)
        x = 31.0;
    return (int)x;
}

void mgw_model_channel(int kind, int snr_cdb, int seed, char *code, char *llr)
{
    static double value[MGW_FRAME];

    mgw_channel_float(kind, snr_cdb / 100.0, seed, code, value);
    for (int i = 0; i < MGW_FRAME; i++)
        llr[i] = (char)mgw_quantize(value[i]);
}
