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
            "           [--window L] [--es 0|1] [--scale S] [--weights W1,...,W6] [--thresh T1,...,T6]\n");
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
