/* Post-FEC BER of the model and baselines */
#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "mgw_internal.h"
#include "mgw_model.h"
#include "mgw_sc_model.h"

#define MAX_POINTS   64
#define TARGET_BER   1e-4
#define DROP_BER     1e-6
#define TARGET_GAP   0.2

enum { DEC_MODEL, DEC_FLOAT, DEC_IBDD, DEC_GENIE, DEC_FOUR, DEC_COUNT };

static const char *dec_name[DEC_COUNT] = {"model", "float", "iBDD", "genie iBDD", "model N=4"};

struct options {
    int    cfg[24];
    int    frames;
    int    jobs;
    int    kind;
    int    seed;
    int    use[DEC_COUNT];
    double snr_first;
    double snr_last;
    double snr_step;
};

struct tally {
    double errors[DEC_COUNT];
    double bad_frames[DEC_COUNT];
    double halves[DEC_COUNT];
};

/* Read MGW_RST_* reset values */
static void read_defaults(const char *path, int *cfg)
{
    static const char *name[] = {"ITERS", "WINDOW", "ES", "SCALE", "W1", "W2", "W3", "W4", "T1",
                                 "T2", "T3", "T4", "MODE", "W5", "W6", "T5", "T6"};
    char  line[256];
    FILE *file = fopen(path, "r");

    if (!file) {
        fprintf(stderr, "ber: cannot read %s\n", path);
        exit(2);
    }
    while (fgets(line, sizeof line, file)) {
        char  key[64], literal[64];
        char *tick;

        if (sscanf(line, "`define MGW_RST_%63s %63s", key, literal) != 2)
            continue;
        tick = strchr(literal, '\'');
        if (!tick)
            continue;
        for (int i = 0; i < (int)(sizeof name / sizeof name[0]); i++) {
            if (strcmp(key, name[i]) == 0) {
                int base = tick[1] == 'h' ? 16 : tick[1] == 'b' ? 2 : 10;

                cfg[1 + i] = (int)strtol(tick + 2, NULL, base);
            }
        }
    }
    fclose(file);
}

static int stop_allowed(const int *cfg, int half, int halves, int hard)
{
    if (!cfg[3] || half < 1 || half > halves - 2)
        return 0;
    for (int later = half + 1; later < halves && !hard; later++)
        if (mgw_half_weight(cfg, later) < mgw_half_weight(cfg, half))
            return 0;
    return 1;
}

/* Decode SABM-SR in floating point */
static int decode_float(const int *cfg, const double *llr, unsigned char *h)
{
    static unsigned char f[MGW_FRAME];
    double               unit = 16.0 / (MGW_QUANT_GAIN * cfg[4]);
    int                  halves = 2 * mgw_iterations(cfg);
    int                  prev_all_ok = 0;

    for (int half = 0; half < halves; half++) {
        double weight = mgw_half_weight(cfg, half) * unit;
        double thresh = mgw_iter_thresh(cfg, half / 2 + 1) * unit;
        int    veto = half / 2 + 1 <= cfg[2];
        int    fails = 0;
        int    changed = 0;

        for (int cw = 0; cw < MGW_N; cw++) {
            unsigned char    y[MGW_N], reliable[MGW_N];
            struct mgw_flips flips;
            int              base = (half & 1) ? cw : cw * MGW_N;
            int              step = (half & 1) ? MGW_N : 1;
            int              lr = 0, vetoed, ok;
            double           lr_mag = INFINITY;

            for (int j = 0; j < MGW_N; j++) {
                int    at = base + j * step;
                int    ref = half == 0 ? llr[at] < 0 : h[at];
                double mu = (half == 0 || !f[at]) ? 0.0 : (h[at] ? -1.0 : 1.0);
                double sr = weight * mu + llr[at];

                y[j] = sr < 0 ? 1 : sr > 0 ? 0 : (unsigned char)ref;
                changed |= y[j] != ref;
                reliable[j] = fabs(sr) >= thresh;
                if (fabs(sr) < lr_mag) {
                    lr_mag = fabs(sr);
                    lr = j;
                }
            }

            ok = mgw_choose(y, reliable, lr, 1, veto, &flips, &vetoed);
            for (int i = 0; ok && i < flips.count; i++)
                y[flips.pos[i]] ^= 1;
            changed |= ok && flips.count > 0;
            fails += !ok;
            for (int j = 0; j < MGW_N; j++) {
                h[base + j * step] = y[j];
                f[base + j * step] = (unsigned char)ok;
            }
        }

        if (stop_allowed(cfg, half, halves, 0) && prev_all_ok && !fails && !changed)
            return half + 1;
        prev_all_ok = !fails;
    }
    return halves;
}

/* Decode iBDD, the genie rejecting miscorrections */
static int decode_ibdd(const int *cfg, const double *llr, const char *code, int genie, unsigned char *h)
{
    int halves = 2 * mgw_iterations(cfg);
    int prev_all_ok = 0;

    for (int i = 0; i < MGW_FRAME; i++)
        h[i] = llr[i] < 0;

    for (int half = 0; half < halves; half++) {
        int fails = 0;
        int changed = 0;

        for (int cw = 0; cw < MGW_N; cw++) {
            unsigned char    y[MGW_N], none[MGW_N];
            struct mgw_flips flips;
            int              base = (half & 1) ? cw : cw * MGW_N;
            int              step = (half & 1) ? MGW_N : 1;
            int              vetoed, ok;

            memset(none, 0, sizeof none);
            for (int j = 0; j < MGW_N; j++)
                y[j] = h[base + j * step];
            ok = mgw_choose(y, none, 0, 0, 0, &flips, &vetoed);
            for (int i = 0; ok && i < flips.count; i++)
                y[flips.pos[i]] ^= 1;
            for (int j = 0; ok && genie && j < MGW_N; j++)
                if (y[j] != (unsigned char)code[base + j * step])
                    ok = 0;
            fails += !ok;
            if (!ok)
                continue;
            changed |= flips.count > 0;
            for (int j = 0; j < MGW_N; j++)
                h[base + j * step] = y[j];
        }

        if (stop_allowed(cfg, half, halves, 1) && prev_all_ok && !fails && !changed)
            return half + 1;
        prev_all_ok = !fails;
    }
    return halves;
}

static int info_errors(const char *code, const unsigned char *h)
{
    int errors = 0;

    for (int r = 0; r < MGW_K; r++)
        for (int c = 0; c < MGW_K; c++)
            errors += (h[r * MGW_N + c] & 1) != code[r * MGW_N + c];
    return errors;
}

static void run_frames(const struct options *opt, double snr, int job, struct tally *out)
{
    static char          code[MGW_FRAME], quant[MGW_FRAME], info[MGW_INFO];
    static double        llr[MGW_FRAME];
    static unsigned char h[MGW_FRAME];

    memset(out, 0, sizeof *out);
    for (int frame = job; frame < opt->frames; frame += opt->jobs) {
        int count[DEC_COUNT] = {0};
        int halves[DEC_COUNT] = {0};
        int res[24];

        mgw_channel_float(opt->kind, snr, opt->seed + frame, code, llr);

        /* Decode with each selected decoder */
        for (int i = 0; i < MGW_FRAME; i++)
            quant[i] = (char)mgw_quantize(llr[i]);
        if (opt->use[DEC_MODEL]) {
            mgw_model_decode(opt->cfg, quant, info, res);
            for (int r = 0; r < MGW_K; r++)
                for (int c = 0; c < MGW_K; c++)
                    count[DEC_MODEL] += info[r * MGW_K + c] != code[r * MGW_N + c];
            halves[DEC_MODEL] = res[0];
        }
        if (opt->use[DEC_FOUR]) {
            int four[24];

            /* Run the four-iteration mode with the settings of iterations 1 to 4 */
            memcpy(four, opt->cfg, sizeof four);
            four[1] = 4;
            four[13] = 0;
            mgw_model_decode(four, quant, info, res);
            for (int r = 0; r < MGW_K; r++)
                for (int c = 0; c < MGW_K; c++)
                    count[DEC_FOUR] += info[r * MGW_K + c] != code[r * MGW_N + c];
            halves[DEC_FOUR] = res[0];
        }
        if (opt->use[DEC_FLOAT]) {
            halves[DEC_FLOAT] = decode_float(opt->cfg, llr, h);
            count[DEC_FLOAT] = info_errors(code, h);
        }
        if (opt->use[DEC_IBDD]) {
            halves[DEC_IBDD] = decode_ibdd(opt->cfg, llr, code, 0, h);
            count[DEC_IBDD] = info_errors(code, h);
        }
        if (opt->use[DEC_GENIE]) {
            halves[DEC_GENIE] = decode_ibdd(opt->cfg, llr, code, 1, h);
            count[DEC_GENIE] = info_errors(code, h);
        }

        for (int d = 0; d < DEC_COUNT; d++) {
            out->errors[d] += count[d];
            out->bad_frames[d] += count[d] > 0;
            out->halves[d] += halves[d];
        }
    }
}

/* Fork one worker per job, each writing its part to a pipe, and merge the parts in job order */
typedef void (*pool_work_fn)(const void *context, int job, void *part);
typedef void (*pool_merge_fn)(void *total, const void *part);

static void run_pool(const char *program, int jobs, size_t part_size, pool_work_fn work,
                     pool_merge_fn merge, const void *context, void *total)
{
    int   pipes[64][2];
    pid_t pids[64];
    void *part = malloc(part_size);

    if (!part) {
        fprintf(stderr, "%s: out of memory\n", program);
        exit(2);
    }

    /* Start the workers */
    for (int job = 0; job < jobs; job++) {
        if (pipe(pipes[job]) != 0) {
            fprintf(stderr, "%s: ", program);
            perror("pipe");
            exit(2);
        }
        pids[job] = fork();
        if (pids[job] < 0) {
            fprintf(stderr, "%s: ", program);
            perror("fork");
            exit(2);
        }
        if (pids[job] == 0) {
            close(pipes[job][0]);
            work(context, job, part);
            if (write(pipes[job][1], part, part_size) != (ssize_t)part_size)
                _exit(1);
            _exit(0);
        }
        close(pipes[job][1]);
    }

    /* Collect and merge their parts */
    for (int job = 0; job < jobs; job++) {
        int status;

        if (read(pipes[job][0], part, part_size) != (ssize_t)part_size) {
            fprintf(stderr, "%s: worker %d failed\n", program, job);
            exit(2);
        }
        close(pipes[job][0]);
        waitpid(pids[job], &status, 0);
        merge(total, part);
    }
    free(part);
}

struct point_context {
    const struct options *opt;
    double                snr;
};

static void point_work(const void *context, int job, void *part)
{
    const struct point_context *point = context;

    run_frames(point->opt, point->snr, job, part);
}

static void point_merge(void *total, const void *part)
{
    struct tally       *sum = total;
    const struct tally *add = part;

    for (int d = 0; d < DEC_COUNT; d++) {
        sum->errors[d] += add->errors[d];
        sum->bad_frames[d] += add->bad_frames[d];
        sum->halves[d] += add->halves[d];
    }
}

/* Split one point over forked workers */
static void run_point(const struct options *opt, double snr, struct tally *total)
{
    struct point_context point = {opt, snr};

    memset(total, 0, sizeof *total);
    run_pool("ber", opt->jobs, sizeof *total, point_work, point_merge, &point, total);
}

/* Interpolate the first target crossing in log BER */
static double crossing(const double *snr, const double *ber, int count, double floor_ber)
{
    for (int i = 1; i < count; i++) {
        if (ber[i - 1] >= TARGET_BER && ber[i] < TARGET_BER && ber[i - 1] > 0) {
            double high = log10(ber[i - 1]);
            double low = log10(ber[i] > 0 ? ber[i] : floor_ber);
            double t = (high - log10(TARGET_BER)) / (high - low);

            return snr[i - 1] + t * (snr[i] - snr[i - 1]);
        }
    }
    return NAN;
}

static void usage(void)
{
    fprintf(stderr,
            "usage: ber [--defs FILE] [--frames N] [--jobs N] [--snr FIRST:LAST:STEP] [--kind 0|1]\n"
            "           [--seed N] [--decoders model,float,ibdd,genie,four] [--mode 4|6] [--iters N]\n"
            "           [--window L] [--es 0|1] [--scale S] [--weights W1,...,W6] [--thresh T1,...,T6]\n"
            "       ber --staircase [options of the staircase mode]\n");
    exit(2);
}

/* Read up to six per-iteration values into their configuration slots */
static void parse_iter_list(const char *text, int *cfg, int first, int later)
{
    char *end;

    for (int i = 0; i < 6 && *text; i++) {
        cfg[i < 4 ? first + i : later + i - 4] = (int)strtol(text, &end, 0);
        if (end == text)
            usage();
        text = *end ? end + 1 : end;
    }
}

/* Staircase mode */

/* Leave out two blocks at each end of a chain, because the end blocks lie in one component code
   and their neighbours pick up a few of their errors */
#define SC_EDGE 2

enum { SC_MODEL, SC_FLOAT, SC_IBDD, SC_GENIE, SC_PRODUCT, SC_COUNT };

static const char *sc_name[SC_COUNT] = {"model", "float", "iBDD", "genie iBDD", "product model"};

struct sc_options {
    int    cfg[24];
    int    blocks;
    int    chain;
    int    frames;
    int    jobs;
    int    kind;
    int    seed;
    int    use[SC_COUNT];
    double snr_first;
    double snr_last;
    double snr_step;
};

struct sc_tally {
    double errors[SC_COUNT];
    double bad_units[SC_COUNT];
    double edge_errors[SC_COUNT];
};

struct sc_buffers {
    char   *info;
    char   *code;
    char   *decided;
    double *llr;
};

static void sc_fail(const char *message)
{
    fprintf(stderr, "ber: %s\n", message);
    exit(2);
}

static int sc_chains(const struct sc_options *opt)
{
    return (opt->blocks + opt->chain - 1) / opt->chain;
}

static int sc_chain_length(const struct sc_options *opt, int chain)
{
    int left = opt->blocks - chain * opt->chain;

    return left < opt->chain ? left : opt->chain;
}

/* Sum the counted information bits, edge blocks left out */
static double sc_counted_bits(const struct sc_options *opt)
{
    double blocks = 0;

    for (int c = 0; c < sc_chains(opt); c++) {
        int length = sc_chain_length(opt, c);

        blocks += length > 2 * SC_EDGE ? length - 2 * SC_EDGE : 0;
    }
    return blocks * MGW_SC_INFO_BITS;
}

/* Draw a chain's information, encode it and send it over the channel */
static void sc_make_chain(const struct sc_options *opt, double snr, int chain, int length,
                          struct sc_buffers *buf)
{
    struct mgw_rng rng;
    size_t         bits = (size_t)length * MGW_SC_INFO_BITS;
    size_t         total = (size_t)length * MGW_SC_BITS;
    double         rate = (double)MGW_SC_K / (double)MGW_SC_N;
    double         ebn0 = pow(10.0, snr / 10.0);
    uint64_t       word = 0;

    mgw_rng_seed(&rng, (uint64_t)(uint32_t)(opt->seed + chain));
    for (size_t i = 0; i < bits; i++) {
        if ((i & 63) == 0)
            word = mgw_rng_next(&rng);
        buf->info[i] = (char)((word >> (i & 63)) & 1);
    }
    mgw_sc_encode(buf->info, length, buf->code);

    if (opt->kind == 0) {
        double noise_var = 1.0 / (2.0 * rate * ebn0);

        for (size_t i = 0; i < total; i++) {
            double y = (buf->code[i] ? -1.0 : 1.0) + sqrt(noise_var) * mgw_rng_normal(&rng);

            buf->llr[i] = 2.0 * y / noise_var;
        }
        return;
    }

    /* Send four bits of a block row per 16QAM symbol, mean energy 10 */
    {
        double noise_var = 10.0 / (2.0 * 4.0 * rate * ebn0);

        for (size_t i = 0; i < total; i += 2) {
            int    b0 = buf->code[i], b1 = buf->code[i + 1];
            double level = b0 ? (b1 ? -1.0 : -3.0) : (b1 ? 1.0 : 3.0);
            double y = level + sqrt(noise_var) * mgw_rng_normal(&rng);
            double d[4];

            /* Demap Gray 4-PAM by max-log: 00 +3, 01 +1, 11 -1, 10 -3 */
            for (int k = 0; k < 4; k++) {
                double point = 3.0 - 2.0 * k;

                d[k] = (y - point) * (y - point);
            }
            buf->llr[i] = (fmin(d[2], d[3]) - fmin(d[0], d[1])) / (2.0 * noise_var);
            buf->llr[i + 1] = (fmin(d[1], d[2]) - fmin(d[0], d[3])) / (2.0 * noise_var);
        }
    }
}

static int sc_edge(int block, int length)
{
    return block < SC_EDGE || block >= length - SC_EDGE;
}

/* Add a block's information-bit errors to the tally */
static void sc_count(struct sc_tally *out, int decoder, const char *info, const char *bits, int stride,
                     int edge)
{
    int errors = 0;

    for (int r = 0; r < MGW_SC_N; r++)
        for (int c = 0; c < MGW_SC_K; c++)
            errors += (bits[r * stride + c] & 1) != info[r * MGW_SC_K + c];
    if (edge) {
        out->edge_errors[decoder] += errors;
        return;
    }
    out->errors[decoder] += errors;
    out->bad_units[decoder] += errors > 0;
}

/* Decode a chain with the bit-exact model, block by block */
static void sc_run_model(const struct sc_options *opt, int length, const struct sc_buffers *buf,
                         struct sc_tally *out)
{
    static char quant[MGW_SC_BITS], info[MGW_SC_INFO_BITS];
    int         res[24];
    int         popped = 0;

    mgw_sc_reset();
    for (int j = 0; j <= length; j++) {
        if (j < length) {
            const double *llr = buf->llr + (size_t)j * MGW_SC_BITS;

            for (int i = 0; i < MGW_SC_BITS; i++)
                quant[i] = (char)mgw_quantize(llr[i]);
            if (mgw_sc_push(quant, opt->cfg, j & 0xFFFF, j == 0) < 0)
                sc_fail("model refused a block");
        } else {
            mgw_sc_end_chain();
        }

        /* Check the finished blocks in chain order */
        while (mgw_sc_pop(info, res)) {
            if (popped >= length || res[19] != popped)
                sc_fail("model finished a block out of order");
            sc_count(out, SC_MODEL, buf->info + (size_t)popped * MGW_SC_INFO_BITS, info, MGW_SC_K,
                     sc_edge(popped, length));
            popped++;
        }
    }
    if (popped != length)
        sc_fail("model lost a block of the chain");
}

static void sc_run_chains(const struct sc_options *opt, double snr, int job, struct sc_tally *out)
{
    static const int algorithm[SC_COUNT] = {-1, MGW_SC_FLOAT_SABM, MGW_SC_FLOAT_IBDD, MGW_SC_FLOAT_GENIE, -1};
    struct sc_buffers buf;
    size_t            blocks = (size_t)opt->chain;

    memset(out, 0, sizeof *out);
    buf.info = malloc(blocks * MGW_SC_INFO_BITS);
    buf.code = malloc(blocks * MGW_SC_BITS);
    buf.decided = malloc(blocks * MGW_SC_BITS);
    buf.llr = malloc(blocks * MGW_SC_BITS * sizeof *buf.llr);
    if (!buf.info || !buf.code || !buf.decided || !buf.llr)
        sc_fail("out of memory");

    for (int c = job; c < sc_chains(opt); c += opt->jobs) {
        int length = sc_chain_length(opt, c);

        sc_make_chain(opt, snr, c, length, &buf);
        if (opt->use[SC_MODEL])
            sc_run_model(opt, length, &buf, out);

        /* Run the floating-point decoders on the same schedule */
        for (int d = SC_FLOAT; d <= SC_GENIE; d++) {
            if (!opt->use[d])
                continue;
            mgw_sc_float_decode(algorithm[d], opt->cfg, length, buf.llr, buf.code, buf.decided);
            for (int j = 0; j < length; j++)
                sc_count(out, d, buf.info + (size_t)j * MGW_SC_INFO_BITS,
                         buf.decided + (size_t)j * MGW_SC_BITS, MGW_SC_N, sc_edge(j, length));
        }
    }
    free(buf.info);
    free(buf.code);
    free(buf.decided);
    free(buf.llr);

    /* Decode product frames with the same registers in the four-iteration mode */
    if (opt->use[SC_PRODUCT]) {
        struct options product;
        struct tally   part;

        memset(&product, 0, sizeof product);
        memcpy(product.cfg, opt->cfg, sizeof product.cfg);
        product.cfg[13] = 0;
        product.frames = opt->frames;
        product.jobs = opt->jobs;
        product.kind = opt->kind;
        product.seed = opt->seed;
        product.use[DEC_MODEL] = 1;
        run_frames(&product, snr, job, &part);
        out->errors[SC_PRODUCT] = part.errors[DEC_MODEL];
        out->bad_units[SC_PRODUCT] = part.bad_frames[DEC_MODEL];
    }
}

struct sc_point_context {
    const struct sc_options *opt;
    double                   snr;
};

static void sc_point_work(const void *context, int job, void *part)
{
    const struct sc_point_context *point = context;

    sc_run_chains(point->opt, point->snr, job, part);
}

static void sc_point_merge(void *total, const void *part)
{
    struct sc_tally       *sum = total;
    const struct sc_tally *add = part;

    for (int d = 0; d < SC_COUNT; d++) {
        sum->errors[d] += add->errors[d];
        sum->bad_units[d] += add->bad_units[d];
        sum->edge_errors[d] += add->edge_errors[d];
    }
}

static void sc_usage(void)
{
    fprintf(stderr,
            "usage: ber --staircase [--defs FILE] [--blocks N] [--chain N] [--frames N] [--jobs N]\n"
            "           [--snr FIRST:LAST:STEP] [--kind 0|1] [--seed N]\n"
            "           [--decoders model,float,ibdd,genie,product] [--iters N] [--window L]\n"
            "           [--scale S] [--weights W1,...,W4] [--thresh T1,...,T4]\n");
    exit(2);
}

static int staircase_main(int argc, char **argv)
{
    struct sc_options opt;
    double            snr[MAX_POINTS], ber[SC_COUNT][MAX_POINTS], cross[SC_COUNT];
    double            edge[SC_COUNT][MAX_POINTS];
    double            counted;
    int               points = 0;
    int               dropped[SC_COUNT] = {0};
    int               met;
    time_t            start = time(NULL);

    memset(&opt, 0, sizeof opt);
    opt.cfg[1] = 4;
    opt.blocks = 2000;
    opt.chain = 250;
    opt.frames = 500;
    opt.jobs = 6;
    opt.seed = 1;
    opt.snr_first = 4.3;
    opt.snr_last = 5.4;
    opt.snr_step = 0.05;
    for (int d = 0; d < SC_COUNT; d++)
        opt.use[d] = 1;

    /* Parse options, header defaults first */
    for (int i = 1; i < argc; i++)
        if (strcmp(argv[i], "--defs") == 0 && i + 1 < argc)
            read_defaults(argv[i + 1], opt.cfg);
    for (int i = 1; i < argc; i++) {
        const char *arg = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;

        if (strcmp(arg, "--staircase") == 0)
            continue;
        if (!value)
            sc_usage();
        i++;
        if (strcmp(arg, "--defs") == 0)
            continue;
        else if (strcmp(arg, "--blocks") == 0)
            opt.blocks = atoi(value);
        else if (strcmp(arg, "--chain") == 0)
            opt.chain = atoi(value);
        else if (strcmp(arg, "--frames") == 0)
            opt.frames = atoi(value);
        else if (strcmp(arg, "--jobs") == 0)
            opt.jobs = atoi(value);
        else if (strcmp(arg, "--kind") == 0)
            opt.kind = atoi(value);
        else if (strcmp(arg, "--seed") == 0)
            opt.seed = atoi(value);
        else if (strcmp(arg, "--iters") == 0)
            opt.cfg[1] = atoi(value);
        else if (strcmp(arg, "--window") == 0)
            opt.cfg[2] = atoi(value);
        else if (strcmp(arg, "--scale") == 0)
            opt.cfg[4] = (int)strtol(value, NULL, 0);
        else if (strcmp(arg, "--weights") == 0)
            parse_iter_list(value, opt.cfg, 5, 14);
        else if (strcmp(arg, "--thresh") == 0)
            parse_iter_list(value, opt.cfg, 9, 16);
        else if (strcmp(arg, "--snr") == 0) {
            if (sscanf(value, "%lf:%lf:%lf", &opt.snr_first, &opt.snr_last, &opt.snr_step) != 3)
                sc_usage();
        } else if (strcmp(arg, "--decoders") == 0) {
            opt.use[SC_MODEL] = strstr(value, "model") != NULL;
            opt.use[SC_FLOAT] = strstr(value, "float") != NULL;
            opt.use[SC_IBDD] = strstr(value, "ibdd") != NULL;
            opt.use[SC_GENIE] = strstr(value, "genie") != NULL;
            opt.use[SC_PRODUCT] = strstr(value, "product") != NULL;
        } else
            sc_usage();
    }
    if (opt.jobs < 1 || opt.jobs > 64 || opt.blocks < 1 || opt.chain <= 2 * SC_EDGE || opt.frames < 1 ||
        opt.kind < 0 || opt.kind > 1 || opt.cfg[1] < 1 || opt.cfg[1] > 4 || opt.cfg[2] < 0 ||
        opt.cfg[2] > 4 || opt.cfg[4] < 1 || opt.snr_step <= 0)
        sc_usage();

    /* Keep three leading ones of scale and weights */
    opt.cfg[0] = 0;
    opt.cfg[13] = 0;
    opt.cfg[4] = mgw_reduce_msb3(opt.cfg[4]);
    for (int i = 5; i < 9; i++)
        opt.cfg[i] = mgw_reduce_msb3(opt.cfg[i]);
    counted = sc_counted_bits(&opt);
    if (counted <= 0)
        sc_usage();

    mgw_init();
    printf("ber: staircase mode, %s channel, %d blocks a point in chains of %d, %d jobs\n",
           opt.kind ? "PM-16QAM" : "BI-AWGN", opt.blocks, opt.chain, opt.jobs);
    printf("ber: %d blocks at each end of a chain are not counted (%.0f of %d blocks counted)\n",
           SC_EDGE, counted / MGW_SC_INFO_BITS, opt.blocks);
    printf("ber: decodes %d, window %d, scale 0x%02X, weights %d %d %d %d, thresholds %d %d %d %d\n",
           opt.cfg[1], opt.cfg[2], opt.cfg[4], opt.cfg[5], opt.cfg[6], opt.cfg[7], opt.cfg[8],
           opt.cfg[9], opt.cfg[10], opt.cfg[11], opt.cfg[12]);
    if (opt.use[SC_PRODUCT])
        printf("ber: product model in the four-iteration mode, same registers, %d frames a point\n",
               opt.frames);
    printf("%8s", "Eb/N0");
    for (int d = 0; d < SC_COUNT; d++)
        if (opt.use[d])
            printf("  %19s", sc_name[d]);
    printf("  %6s\n", "time");
    fflush(stdout);

    /* Sweep the points */
    for (double value = opt.snr_first; value <= opt.snr_last + 1e-9 && points < MAX_POINTS;
         value += opt.snr_step) {
        struct sc_options       point = opt;
        struct sc_point_context context = {&point, value};
        struct sc_tally         total;
        int                     active = 0;

        for (int d = 0; d < SC_COUNT; d++) {
            point.use[d] = opt.use[d] && !dropped[d];
            active |= point.use[d];
        }
        if (!active)
            break;
        memset(&total, 0, sizeof total);
        run_pool("ber", opt.jobs, sizeof total, sc_point_work, sc_point_merge, &context, &total);

        snr[points] = value;
        printf("%8.2f", value);
        for (int d = 0; d < SC_COUNT; d++) {
            double bits = d == SC_PRODUCT ? (double)opt.frames * MGW_INFO : counted;
            double edge_bits = (double)opt.blocks * MGW_SC_INFO_BITS - counted;

            ber[d][points] = total.errors[d] / bits;
            edge[d][points] = edge_bits > 0 ? total.edge_errors[d] / edge_bits : 0.0;
            if (!opt.use[d])
                continue;
            if (dropped[d]) {
                ber[d][points] = 0.0;
                printf("  %19s", "-");
                continue;
            }
            printf("  %9.3e %4.0f %s", ber[d][points], total.bad_units[d],
                   d == SC_PRODUCT ? "fr" : "bl");
            dropped[d] = ber[d][points] < DROP_BER;
        }
        printf("  %5lds\n", (long)(time(NULL) - start));
        fflush(stdout);
        points++;
    }

    /* Report crossings, edge blocks and gap */
    printf("ber: Eb/N0 at post-FEC BER %.0e\n", TARGET_BER);
    for (int d = 0; d < SC_COUNT; d++) {
        double floor_ber = 1.0 / (d == SC_PRODUCT ? (double)opt.frames * MGW_INFO : counted);

        if (!opt.use[d])
            continue;
        cross[d] = crossing(snr, ber[d], points, floor_ber);
        if (isnan(cross[d])) {
            printf("  %-14s not reached in the sweep\n", sc_name[d]);
            continue;
        }
        printf("  %-14s %.3f dB", sc_name[d], cross[d]);
        for (int i = 0; d != SC_PRODUCT && i < points; i++) {
            if (snr[i] >= cross[d]) {
                printf(", edge blocks BER %.2e at %.2f dB", edge[d][i], snr[i]);
                break;
            }
        }
        printf("\n");
    }
    met = opt.use[SC_MODEL] && opt.use[SC_FLOAT] && !isnan(cross[SC_MODEL] - cross[SC_FLOAT]) &&
          cross[SC_MODEL] - cross[SC_FLOAT] <= TARGET_GAP;
    if (opt.use[SC_MODEL] && opt.use[SC_PRODUCT] && !isnan(cross[SC_PRODUCT] - cross[SC_MODEL]))
        printf("ber: gain of the staircase model over the product model %.3f dB\n",
               cross[SC_PRODUCT] - cross[SC_MODEL]);
    if (!opt.use[SC_MODEL] || !opt.use[SC_FLOAT])
        printf("ber: gap to floating point not measured, model and float must both run\n");
    else if (isnan(cross[SC_MODEL] - cross[SC_FLOAT]))
        printf("ber: gap to floating point unknown, widen the sweep\n");
    else
        printf("ber: gap to floating point %.3f dB (%s the %.1f dB target)\n",
               cross[SC_MODEL] - cross[SC_FLOAT], met ? "within" : "over", TARGET_GAP);
    printf("ber: wall time %ld s\n", (long)(time(NULL) - start));
    return met ? 0 : 1;
}

int main(int argc, char **argv)
{
    struct options opt;
    double         snr[MAX_POINTS], ber[DEC_COUNT][MAX_POINTS], cross[DEC_COUNT];
    int            points = 0;
    int            dropped[DEC_COUNT] = {0};
    int            iters_given = 0;
    int            decoders_given = 0;
    int            met = 1;
    time_t         start = time(NULL);

    for (int i = 1; i < argc; i++)
        if (strcmp(argv[i], "--staircase") == 0)
            return staircase_main(argc, argv);

    memset(&opt, 0, sizeof opt);
    opt.cfg[1] = 4;
    opt.frames = 500;
    opt.jobs = 6;
    opt.seed = 1;
    opt.snr_first = 4.3;
    opt.snr_last = 5.2;
    opt.snr_step = 0.05;
    for (int d = 0; d < DEC_FOUR; d++)
        opt.use[d] = 1;

    /* Parse options, header defaults first */
    for (int i = 1; i < argc; i++)
        if (strcmp(argv[i], "--defs") == 0 && i + 1 < argc)
            read_defaults(argv[i + 1], opt.cfg);
    for (int i = 1; i < argc; i++) {
        const char *arg = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;

        if (!value)
            usage();
        i++;
        if (strcmp(arg, "--defs") == 0)
            continue;
        else if (strcmp(arg, "--frames") == 0)
            opt.frames = atoi(value);
        else if (strcmp(arg, "--jobs") == 0)
            opt.jobs = atoi(value);
        else if (strcmp(arg, "--kind") == 0)
            opt.kind = atoi(value);
        else if (strcmp(arg, "--seed") == 0)
            opt.seed = atoi(value);
        else if (strcmp(arg, "--mode") == 0) {
            if (strcmp(value, "4") != 0 && strcmp(value, "6") != 0)
                usage();
            opt.cfg[13] = atoi(value) == 6;
        } else if (strcmp(arg, "--iters") == 0) {
            opt.cfg[1] = atoi(value);
            iters_given = 1;
        }
        else if (strcmp(arg, "--window") == 0)
            opt.cfg[2] = atoi(value);
        else if (strcmp(arg, "--es") == 0)
            opt.cfg[3] = atoi(value);
        else if (strcmp(arg, "--scale") == 0)
            opt.cfg[4] = (int)strtol(value, NULL, 0);
        else if (strcmp(arg, "--weights") == 0)
            parse_iter_list(value, opt.cfg, 5, 14);
        else if (strcmp(arg, "--thresh") == 0)
            parse_iter_list(value, opt.cfg, 9, 16);
        else if (strcmp(arg, "--snr") == 0) {
            if (sscanf(value, "%lf:%lf:%lf", &opt.snr_first, &opt.snr_last, &opt.snr_step) != 3)
                usage();
        } else if (strcmp(arg, "--decoders") == 0) {
            opt.use[DEC_MODEL] = strstr(value, "model") != NULL;
            opt.use[DEC_FLOAT] = strstr(value, "float") != NULL;
            opt.use[DEC_IBDD] = strstr(value, "ibdd") != NULL;
            opt.use[DEC_GENIE] = strstr(value, "genie") != NULL;
            opt.use[DEC_FOUR] = strstr(value, "four") != NULL;
            decoders_given = 1;
        } else
            usage();
    }

    /* Run every iteration of the six-iteration mode unless told otherwise */
    if (opt.cfg[13] && !iters_given)
        opt.cfg[1] = 6;
    if (!decoders_given)
        opt.use[DEC_FOUR] = opt.cfg[13];
    if (opt.jobs < 1 || opt.jobs > 64 || opt.cfg[1] < 1 || opt.cfg[1] > mgw_iter_limit(opt.cfg) ||
        opt.cfg[2] < 0 || opt.cfg[2] > mgw_iter_limit(opt.cfg) || opt.cfg[4] < 1)
        usage();

    /* Keep three leading ones of scale and weights */
    opt.cfg[4] = mgw_reduce_msb3(opt.cfg[4]);
    for (int i = 5; i < 9; i++)
        opt.cfg[i] = mgw_reduce_msb3(opt.cfg[i]);
    opt.cfg[14] = mgw_reduce_msb3(opt.cfg[14]);
    opt.cfg[15] = mgw_reduce_msb3(opt.cfg[15]);

    mgw_init();
    printf("ber: %s channel, %d frames a point, %d jobs, quantizer gain %.1f LSB per LLR unit\n",
           opt.kind ? "PM-16QAM" : "BI-AWGN", opt.frames, opt.jobs, MGW_QUANT_GAIN);
    printf("ber: %s-iteration mode, iterations %d, window %d, early stop %d, scale 0x%02X\n",
           opt.cfg[13] ? "six" : "four", opt.cfg[1], opt.cfg[2], opt.cfg[3], opt.cfg[4]);
    printf("ber: weights %d %d %d %d", opt.cfg[5], opt.cfg[6], opt.cfg[7], opt.cfg[8]);
    if (opt.cfg[13])
        printf(" %d %d", opt.cfg[14], opt.cfg[15]);
    printf(", thresholds %d %d %d %d", opt.cfg[9], opt.cfg[10], opt.cfg[11], opt.cfg[12]);
    if (opt.cfg[13])
        printf(" %d %d", opt.cfg[16], opt.cfg[17]);
    printf("\n");
    printf("%8s", "Eb/N0");
    for (int d = 0; d < DEC_COUNT; d++)
        if (opt.use[d])
            printf("  %22s", dec_name[d]);
    printf("\n");
    fflush(stdout);

    /* Sweep the points */
    for (double value = opt.snr_first; value <= opt.snr_last + 1e-9 && points < MAX_POINTS;
         value += opt.snr_step) {
        struct options point = opt;
        struct tally   total;
        int            active = 0;

        for (int d = 0; d < DEC_COUNT; d++) {
            point.use[d] = opt.use[d] && !dropped[d];
            active |= point.use[d];
        }
        if (!active)
            break;
        run_point(&point, value, &total);

        snr[points] = value;
        printf("%8.2f", value);
        for (int d = 0; d < DEC_COUNT; d++) {
            ber[d][points] = total.errors[d] / ((double)opt.frames * MGW_INFO);
            if (!opt.use[d])
                continue;
            if (dropped[d]) {
                ber[d][points] = 0.0;
                printf("  %22s", "-");
                continue;
            }
            printf("  %9.3e %4.0f fr %4.2f h", ber[d][points], total.bad_frames[d],
                   total.halves[d] / opt.frames);
            dropped[d] = ber[d][points] < DROP_BER;
        }
        printf("\n");
        fflush(stdout);
        points++;
    }

    /* Report crossings and gap */
    printf("ber: Eb/N0 at post-FEC BER %.0e\n", TARGET_BER);
    for (int d = 0; d < DEC_COUNT; d++) {
        if (!opt.use[d])
            continue;
        cross[d] = crossing(snr, ber[d], points, 1.0 / ((double)opt.frames * MGW_INFO));
        if (isnan(cross[d]))
            printf("  %-11s not reached in the sweep\n", dec_name[d]);
        else
            printf("  %-11s %.3f dB\n", dec_name[d], cross[d]);
    }
    if (opt.use[DEC_MODEL] && opt.use[DEC_FOUR]) {
        double gain = cross[DEC_FOUR] - cross[DEC_MODEL];

        if (isnan(gain))
            printf("ber: gain over four iterations unknown, widen the sweep\n");
        else
            printf("ber: gain over four iterations %.3f dB\n", gain);
    }
    if (opt.use[DEC_MODEL] && opt.use[DEC_FLOAT]) {
        double gap = cross[DEC_MODEL] - cross[DEC_FLOAT];

        met = !isnan(gap) && gap <= TARGET_GAP;
        if (isnan(gap))
            printf("ber: gap to floating point unknown, widen the sweep\n");
        else
            printf("ber: gap to floating point %.3f dB (%s the %.1f dB target)\n", gap,
                   met ? "within" : "over", TARGET_GAP);
    }
    printf("ber: wall time %ld s\n", (long)(time(NULL) - start));
    return met ? 0 : 1;
}
