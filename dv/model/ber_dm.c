/* Post-FEC BER behind the demapper */

/* Take the float and iBDD decoders, defaults reader, worker pool and crossing from the AWGN program */
#define main ber_awgn_main
#include "ber.c"
#undef main

#include "mgw_dm_model.h"

#define GROUP_FRAMES 3
#define GROUP_SYMS   (GROUP_FRAMES * MGW_FRAME / MGW_DM_BITS)
#define TARGET_LOSS  0.2

enum { PATH_EXACT, PATH_FLOAT, PATH_IBDD, PATH_MODEL, PATH_COUNT };

static const char *path_name[PATH_COUNT] = {"bit-exact", "float", "iBDD", "model"};

struct dm_options {
    int    cfg[24];
    int    frames;
    int    jobs;
    int    format;
    int    shift;
    int    seed;
    int    use[PATH_COUNT];
    double snr_first[2];
    double snr_last[2];
    double snr_step;
};

struct dm_tally {
    double errors[PATH_COUNT];
    double bad_frames[PATH_COUNT];
    double halves[PATH_COUNT];
    double saturated;
};

static const char *format_name[2] = {"PM-8QAM", "ring-switched 4D-64"};

/* Demap one group both ways */
static void demap_group(const struct mgw_dm_table *table, double noise_var, uint64_t seed,
                        const char *bits, char *exact, double *soft, double *saturated)
{
    for (int s = 0; s < GROUP_SYMS; s++) {
        double value[MGW_DM_DIMS];
        int    y[MGW_DM_DIMS];
        int    llr[MGW_DM_BITS];
        int    label = 0;
        int    mask;

        for (int b = 0; b < MGW_DM_BITS; b++)
            label |= (bits[MGW_DM_BITS * s + b] & 1) << b;
        mgw_dm_noisy(table, label, noise_var, seed, (uint32_t)s, value);

        for (int d = 0; d < MGW_DM_DIMS; d++)
            y[d] = mgw_dm_quantize(value[d]);
        mask = mgw_dm_demap(table, y, llr);
        for (int b = 0; b < MGW_DM_BITS; b++) {
            exact[MGW_DM_BITS * s + b] = (char)llr[b];
            *saturated += (mask >> b) & 1;
        }
        mgw_dm_maxlog(table, value, noise_var, soft + MGW_DM_BITS * s);
    }
}

static void run_groups(const struct dm_options *opt, const struct mgw_dm_table *table, double snr, int job,
                       struct dm_tally *out)
{
    static char          bits[GROUP_FRAMES * MGW_FRAME], exact[GROUP_FRAMES * MGW_FRAME];
    static char          info[MGW_INFO], decoded[MGW_INFO], quant[MGW_FRAME];
    static double        soft[GROUP_FRAMES * MGW_FRAME];
    static unsigned char h[MGW_FRAME];
    double               noise_var = mgw_dm_noise_var(table, snr);
    int                  groups = (opt->frames + GROUP_FRAMES - 1) / GROUP_FRAMES;

    memset(out, 0, sizeof *out);
    for (int group = job; group < groups; group += opt->jobs) {
        uint64_t       seed = (uint64_t)(uint32_t)(opt->seed + group);
        struct mgw_rng rng;

        /* Encode three random frames */
        mgw_rng_seed(&rng, seed);
        for (int f = 0; f < GROUP_FRAMES; f++) {
            mgw_random_info(&rng, info);
            mgw_model_encode(info, bits + f * MGW_FRAME);
        }

        /* Send the group and demap it */
        demap_group(table, noise_var, seed, bits, exact, soft, &out->saturated);

        /* Decode each frame of the group */
        for (int f = 0; f < GROUP_FRAMES && group * GROUP_FRAMES + f < opt->frames; f++) {
            const char   *code = bits + f * MGW_FRAME;
            const double *llr = soft + f * MGW_FRAME;
            int           count[PATH_COUNT] = {0};
            int           halves[PATH_COUNT] = {0};
            int           res[24];

            if (opt->use[PATH_EXACT]) {
                mgw_model_decode(opt->cfg, exact + f * MGW_FRAME, decoded, res);
                for (int r = 0; r < MGW_K; r++)
                    for (int c = 0; c < MGW_K; c++)
                        count[PATH_EXACT] += decoded[r * MGW_K + c] != code[r * MGW_N + c];
                halves[PATH_EXACT] = res[0];
            }
            if (opt->use[PATH_FLOAT]) {
                halves[PATH_FLOAT] = decode_float(opt->cfg, llr, h);
                count[PATH_FLOAT] = info_errors(code, h);
            }
            if (opt->use[PATH_IBDD]) {
                halves[PATH_IBDD] = decode_ibdd(opt->cfg, llr, code, 0, h);
                count[PATH_IBDD] = info_errors(code, h);
            }
            if (opt->use[PATH_MODEL]) {
                for (int i = 0; i < MGW_FRAME; i++)
                    quant[i] = (char)mgw_quantize(llr[i]);
                mgw_model_decode(opt->cfg, quant, decoded, res);
                for (int r = 0; r < MGW_K; r++)
                    for (int c = 0; c < MGW_K; c++)
                        count[PATH_MODEL] += decoded[r * MGW_K + c] != code[r * MGW_N + c];
                halves[PATH_MODEL] = res[0];
            }

            for (int p = 0; p < PATH_COUNT; p++) {
                out->errors[p] += count[p];
                out->bad_frames[p] += count[p] > 0;
                out->halves[p] += halves[p];
            }
        }
    }
}

struct dm_point_context {
    const struct dm_options    *opt;
    const struct mgw_dm_table *table;
    double                      snr;
};

static void dm_point_work(const void *context, int job, void *part)
{
    const struct dm_point_context *point = context;

    run_groups(point->opt, point->table, point->snr, job, part);
}

static void dm_point_merge(void *total, const void *part)
{
    struct dm_tally       *sum = total;
    const struct dm_tally *add = part;

    for (int p = 0; p < PATH_COUNT; p++) {
        sum->errors[p] += add->errors[p];
        sum->bad_frames[p] += add->bad_frames[p];
        sum->halves[p] += add->halves[p];
    }
    sum->saturated += add->saturated;
}

/* Split one point over forked workers */
static void run_dm_point(const struct dm_options *opt, const struct mgw_dm_table *table, double snr,
                         struct dm_tally *total)
{
    struct dm_point_context point = {opt, table, snr};

    memset(total, 0, sizeof *total);
    run_pool("ber_dm", opt->jobs, sizeof *total, dm_point_work, dm_point_merge, &point, total);
}

/* Sweep one format and return 1 when its loss is measured and within the target */
static int sweep_format(const struct dm_options *opt, int format, time_t start)
{
    struct mgw_dm_table table;
    double              snr[MAX_POINTS], ber[PATH_COUNT][MAX_POINTS], cross[PATH_COUNT];
    int                 dropped[PATH_COUNT] = {0};
    int                 points = 0;
    double              loss;
    double              llrs = (double)GROUP_FRAMES * MGW_FRAME *
                  ((opt->frames + GROUP_FRAMES - 1) / GROUP_FRAMES);

    mgw_dm_load(&table, format, 0);
    if (opt->shift >= 0)
        table.shift = opt->shift;
    printf("ber_dm: %s, mean 4D energy %.0f, output shift %d, Es/N0 %.2f to %.2f dB in steps of %.2f\n",
           format_name[format], mgw_dm_mean_energy(&table), table.shift, opt->snr_first[format],
           opt->snr_last[format], opt->snr_step);
    printf("%8s", "Es/N0");
    for (int p = 0; p < PATH_COUNT; p++)
        if (opt->use[p])
            printf("  %22s", path_name[p]);
    printf("  %9s %6s\n", "saturated", "time");
    fflush(stdout);

    /* Sweep the points */
    for (double value = opt->snr_first[format]; value <= opt->snr_last[format] + 1e-9 && points < MAX_POINTS;
         value += opt->snr_step) {
        struct dm_options point = *opt;
        struct dm_tally   total;
        int               active = 0;

        for (int p = 0; p < PATH_COUNT; p++) {
            point.use[p] = opt->use[p] && !dropped[p];
            active |= point.use[p];
        }
        if (!active)
            break;
        run_dm_point(&point, &table, value, &total);

        snr[points] = value;
        printf("%8.2f", value);
        for (int p = 0; p < PATH_COUNT; p++) {
            ber[p][points] = total.errors[p] / ((double)opt->frames * MGW_INFO);
            if (!opt->use[p])
                continue;
            if (dropped[p]) {
                ber[p][points] = 0.0;
                printf("  %22s", "-");
                continue;
            }
            printf("  %9.3e %4.0f fr %4.2f h", ber[p][points], total.bad_frames[p],
                   total.halves[p] / opt->frames);
            dropped[p] = ber[p][points] < DROP_BER;
        }
        printf("  %9.2e %5lds\n", total.saturated / llrs, (long)(time(NULL) - start));
        fflush(stdout);
        points++;
    }

    /* Report crossings and loss */
    printf("ber_dm: %s, Es/N0 at post-FEC BER %.0e\n", format_name[format], TARGET_BER);
    for (int p = 0; p < PATH_COUNT; p++) {
        if (!opt->use[p])
            continue;
        cross[p] = crossing(snr, ber[p], points, 1.0 / ((double)opt->frames * MGW_INFO));
        if (isnan(cross[p]))
            printf("  %-10s not reached in the sweep\n", path_name[p]);
        else
            printf("  %-10s %.3f dB\n", path_name[p], cross[p]);
    }
    if (!opt->use[PATH_EXACT] || !opt->use[PATH_FLOAT])
        return 1;
    loss = cross[PATH_EXACT] - cross[PATH_FLOAT];
    if (isnan(loss)) {
        printf("ber_dm: %s, loss unknown, widen the sweep\n", format_name[format]);
        return 0;
    }
    printf("ber_dm: %s, loss of the bit-exact path %.3f dB (%s the %.1f dB target)\n", format_name[format],
           loss, loss <= TARGET_LOSS ? "within" : "over", TARGET_LOSS);

    /* Split the loss between the decoder and the demapper */
    if (opt->use[PATH_MODEL] && !isnan(cross[PATH_MODEL]))
        printf("ber_dm: %s, decoder alone %.3f dB, demapper %.3f dB\n", format_name[format],
               cross[PATH_MODEL] - cross[PATH_FLOAT], cross[PATH_EXACT] - cross[PATH_MODEL]);
    return loss <= TARGET_LOSS;
}

static void dm_usage(void)
{
    fprintf(stderr,
            "usage: ber_dm [--defs FILE] [--format 0|1|both] [--frames N] [--jobs N] [--seed N]\n"
            "              [--snr8 FIRST:LAST] [--snr64 FIRST:LAST] [--step S] [--shift SH]\n"
            "              [--decoders exact,float,ibdd,model]\n");
    exit(2);
}

static void parse_range(const char *text, double *first, double *last)
{
    if (sscanf(text, "%lf:%lf", first, last) != 2)
        dm_usage();
}

int main(int argc, char **argv)
{
    struct dm_options opt;
    time_t            start = time(NULL);
    int               met = 1;

    memset(&opt, 0, sizeof opt);
    opt.cfg[1] = 4;
    opt.frames = 500;
    opt.jobs = 3;
    opt.format = -1;
    opt.shift = -1;
    opt.seed = 1;
    opt.snr_first[MGW_DM_PM8QAM] = 14.0;
    opt.snr_last[MGW_DM_PM8QAM] = 15.1;
    opt.snr_first[MGW_DM_RING] = 13.1;
    opt.snr_last[MGW_DM_RING] = 14.3;
    opt.snr_step = 0.05;
    for (int p = 0; p < PATH_MODEL; p++)
        opt.use[p] = 1;

    /* Parse options, header defaults first */
    for (int i = 1; i < argc; i++)
        if (strcmp(argv[i], "--defs") == 0 && i + 1 < argc)
            read_defaults(argv[i + 1], opt.cfg);
    for (int i = 1; i < argc; i++) {
        const char *arg = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;

        if (!value)
            dm_usage();
        i++;
        if (strcmp(arg, "--defs") == 0)
            continue;
        else if (strcmp(arg, "--format") == 0)
            opt.format = strcmp(value, "both") == 0 ? -1 : atoi(value);
        else if (strcmp(arg, "--frames") == 0)
            opt.frames = atoi(value);
        else if (strcmp(arg, "--jobs") == 0)
            opt.jobs = atoi(value);
        else if (strcmp(arg, "--seed") == 0)
            opt.seed = atoi(value);
        else if (strcmp(arg, "--snr8") == 0)
            parse_range(value, &opt.snr_first[MGW_DM_PM8QAM], &opt.snr_last[MGW_DM_PM8QAM]);
        else if (strcmp(arg, "--snr64") == 0)
            parse_range(value, &opt.snr_first[MGW_DM_RING], &opt.snr_last[MGW_DM_RING]);
        else if (strcmp(arg, "--step") == 0)
            opt.snr_step = atof(value);
        else if (strcmp(arg, "--shift") == 0)
            opt.shift = atoi(value);
        else if (strcmp(arg, "--decoders") == 0) {
            opt.use[PATH_EXACT] = strstr(value, "exact") != NULL;
            opt.use[PATH_FLOAT] = strstr(value, "float") != NULL;
            opt.use[PATH_IBDD] = strstr(value, "ibdd") != NULL;
            opt.use[PATH_MODEL] = strstr(value, "model") != NULL;
        } else
            dm_usage();
    }
    if (opt.jobs < 1 || opt.jobs > 64 || opt.frames < 1 || opt.format < -1 || opt.format > 1 ||
        opt.shift > 15 || opt.snr_step <= 0.0 || opt.cfg[4] < 1)
        dm_usage();

    mgw_init();
    printf("ber_dm: 4D AWGN, %d frames a point in groups of %d, %d jobs\n", opt.frames, GROUP_FRAMES, opt.jobs);
    printf("ber_dm: iterations %d, window %d, early stop %d, scale 0x%02X, weights %d %d %d %d, "
           "thresholds %d %d %d %d\n",
           opt.cfg[1], opt.cfg[2], opt.cfg[3], opt.cfg[4], opt.cfg[5], opt.cfg[6], opt.cfg[7],
           opt.cfg[8], opt.cfg[9], opt.cfg[10], opt.cfg[11], opt.cfg[12]);
    fflush(stdout);

    for (int format = 0; format < 2; format++)
        if (opt.format < 0 || opt.format == format)
            met &= sweep_format(&opt, format, start);

    printf("ber_dm: wall time %ld s\n", (long)(time(NULL) - start));
    return met ? 0 : 1;
}
