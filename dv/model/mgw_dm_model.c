/* Demapper reference model */
#include <limits.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mgw_dm_model.h"
#include "mgw_internal.h"

/* Rectangular 8QAM levels and shift */
#define QAM_INNER   16
#define QAM_OUTER   48
#define QAM_SHIFT   6

/* Ring-switched levels and shift */
#define RING_SMALL  17
#define RING_LARGE  41
#define RING_SHIFT  6

static struct mgw_dm_table slots[MGW_DM_SLOTS];
static struct mgw_dm_table spare;

static int label_bit(int label, int bit)
{
    return (label >> bit) & 1;
}

static int entry_index(int entry, int dim)
{
    return (entry >> (4 * dim)) & 7;
}

static int entry_sign(int entry, int dim)
{
    return (entry >> (4 * dim + 3)) & 1;
}

static int make_field(int index, int sign, int dim)
{
    return ((sign << 3) | index) << (4 * dim);
}

int mgw_dm_keep_ones(int value)
{
    int kept = 0;
    int ones = 0;

    for (int bit = 5; bit >= 0 && ones < 3; bit--) {
        if (value & (1 << bit)) {
            kept |= 1 << bit;
            ones++;
        }
    }
    return kept;
}

void mgw_dm_clear(struct mgw_dm_table *table)
{
    memset(table, 0, sizeof *table);
}

/* Gray-labelled rectangular 8QAM in each polarization */
static void load_pm8qam(struct mgw_dm_table *table)
{
    for (int dim = 0; dim < MGW_DM_DIMS; dim += 2) {
        table->mag[dim][0] = QAM_INNER;
        table->mag[dim][1] = QAM_OUTER;
        table->mag[dim + 1][0] = QAM_INNER;
    }
    for (int label = 0; label < MGW_DM_POINTS; label++) {
        int entry = 0;

        for (int pol = 0; pol < 2; pol++) {
            int base = 3 * pol;

            entry |= make_field(!label_bit(label, base + 1), label_bit(label, base), 2 * pol);
            entry |= make_field(0, label_bit(label, base + 2), 2 * pol + 1);
        }
        table->point[label] = entry;
    }
    table->shift = QAM_SHIFT;
}

/* Take the signs from bits 0 to 3 and the large dimension from bits 4 and 5 */
static void load_ring(struct mgw_dm_table *table)
{
    for (int dim = 0; dim < MGW_DM_DIMS; dim++) {
        table->mag[dim][0] = RING_SMALL;
        table->mag[dim][1] = RING_LARGE;
    }
    for (int label = 0; label < MGW_DM_POINTS; label++) {
        int large = label_bit(label, 4) + 2 * label_bit(label, 5);
        int entry = 0;

        for (int dim = 0; dim < MGW_DM_DIMS; dim++)
            entry |= make_field(dim == large, label_bit(label, dim), dim);
        table->point[label] = entry;
    }
    table->shift = RING_SHIFT;
}

static void load_random(struct mgw_dm_table *table, int seed)
{
    struct mgw_rng rng;

    mgw_rng_seed(&rng, (uint32_t)seed);
    for (int dim = 0; dim < MGW_DM_DIMS; dim++)
        for (int index = 0; index < MGW_DM_MAGS; index++)
            table->mag[dim][index] = mgw_dm_keep_ones((int)(mgw_rng_next(&rng) & 0x3F));
    for (int label = 0; label < MGW_DM_POINTS; label++)
        table->point[label] = (int)(mgw_rng_next(&rng) & 0xFFFF);
    table->shift = (int)(mgw_rng_next(&rng) & 15);
}

void mgw_dm_load(struct mgw_dm_table *table, int format, int seed)
{
    mgw_dm_clear(table);
    if (format == MGW_DM_PM8QAM)
        load_pm8qam(table);
    else if (format == MGW_DM_RING)
        load_ring(table);
    else if (format == MGW_DM_RANDOM)
        load_random(table, seed);
    else
        fprintf(stderr, "mgw_dm_model: unknown format %d, table cleared\n", format);
}

int mgw_dm_coord(const struct mgw_dm_table *table, int label, int dim)
{
    int entry = table->point[label & 63];
    int mag = table->mag[dim][entry_index(entry, dim)];

    return entry_sign(entry, dim) ? -mag : mag;
}

int mgw_dm_energy(const struct mgw_dm_table *table, int label)
{
    int entry = table->point[label & 63];
    int energy = 0;

    for (int dim = 0; dim < MGW_DM_DIMS; dim++) {
        int mag = table->mag[dim][entry_index(entry, dim)];

        energy += mag * mag;
    }
    return energy;
}

int mgw_dm_cut_energy(const struct mgw_dm_table *table, int label)
{
    return mgw_dm_energy(table, label) >> MGW_DM_ENERGY_CUT;
}

/* Drop the low bits of the product's magnitude, so the cut truncates towards zero */
int mgw_dm_cut_product(int y, int mag)
{
    int cut = (abs(y) * mag) >> MGW_DM_PRODUCT_CUT;

    return y < 0 ? -cut : cut;
}

double mgw_dm_mean_energy(const struct mgw_dm_table *table)
{
    double sum = 0.0;

    for (int label = 0; label < MGW_DM_POINTS; label++)
        sum += mgw_dm_energy(table, label);
    return sum / MGW_DM_POINTS;
}

/* Form the metric from the cut products and energy */
int mgw_dm_metric(const struct mgw_dm_table *table, const int *y, int label)
{
    int entry = table->point[label & 63];
    int sum = 0;

    for (int dim = 0; dim < MGW_DM_DIMS; dim++) {
        int product = mgw_dm_cut_product(y[dim], table->mag[dim][entry_index(entry, dim)]);

        sum += entry_sign(entry, dim) ? -product : product;
    }
    return mgw_dm_cut_energy(table, label) - sum;
}

int mgw_dm_diff(const struct mgw_dm_table *table, const int *y, int bit)
{
    int best[2] = {INT_MAX, INT_MAX};

    for (int label = 0; label < MGW_DM_POINTS; label++) {
        int metric = mgw_dm_metric(table, y, label);
        int side = label_bit(label, bit);

        if (metric < best[side])
            best[side] = metric;
    }
    return MGW_DM_DIFF_SCALE * (best[1] - best[0]);
}

int mgw_dm_round_llr(int diff, int shift, int *saturated)
{
    int half = shift > 0 ? 1 << (shift - 1) : 0;
    int rounded = (abs(diff) + half) >> shift;

    *saturated = rounded > MGW_DM_LLR_MAX;
    if (*saturated)
        rounded = MGW_DM_LLR_MAX;
    return diff >= 0 ? rounded : -rounded;
}

/* Demap one symbol and return its saturation mask */
int mgw_dm_demap(const struct mgw_dm_table *table, const int *y, int *llr)
{
    int metric[MGW_DM_POINTS];
    int mask = 0;

    for (int label = 0; label < MGW_DM_POINTS; label++)
        metric[label] = mgw_dm_metric(table, y, label);

    for (int bit = 0; bit < MGW_DM_BITS; bit++) {
        int best[2] = {INT_MAX, INT_MAX};
        int saturated;

        for (int label = 0; label < MGW_DM_POINTS; label++) {
            int side = label_bit(label, bit);

            if (metric[label] < best[side])
                best[side] = metric[label];
        }
        llr[bit] = mgw_dm_round_llr(MGW_DM_DIFF_SCALE * (best[1] - best[0]), table->shift, &saturated);
        mask |= saturated << bit;
    }
    return mask;
}

/* Keep the lowest label on a tie */
int mgw_dm_label(const struct mgw_dm_table *table, const int *y)
{
    int best = 0;
    int best_metric = mgw_dm_metric(table, y, 0);

    for (int label = 1; label < MGW_DM_POINTS; label++) {
        int metric = mgw_dm_metric(table, y, label);

        if (metric < best_metric) {
            best_metric = metric;
            best = label;
        }
    }
    return best;
}

void mgw_dm_maxlog(const struct mgw_dm_table *table, const double *y, double noise_var, double *llr)
{
    double dist[MGW_DM_POINTS];

    for (int label = 0; label < MGW_DM_POINTS; label++) {
        dist[label] = 0.0;
        for (int dim = 0; dim < MGW_DM_DIMS; dim++) {
            double delta = y[dim] - mgw_dm_coord(table, label, dim);

            dist[label] += delta * delta;
        }
    }

    for (int bit = 0; bit < MGW_DM_BITS; bit++) {
        double best[2] = {INFINITY, INFINITY};

        for (int label = 0; label < MGW_DM_POINTS; label++) {
            int side = label_bit(label, bit);

            if (dist[label] < best[side])
                best[side] = dist[label];
        }
        llr[bit] = (best[1] - best[0]) / (2.0 * noise_var);
    }
}

int mgw_dm_pack(const int *y)
{
    uint32_t sym = 0;

    for (int dim = 0; dim < MGW_DM_DIMS; dim++)
        sym |= (uint32_t)(y[dim] & 0xFF) << (8 * dim);
    return (int)sym;
}

void mgw_dm_unpack(int sym, int *y)
{
    for (int dim = 0; dim < MGW_DM_DIMS; dim++) {
        int byte = (int)(((uint32_t)sym >> (8 * dim)) & 0xFF);

        y[dim] = byte >= 128 ? byte - 256 : byte;
    }
}

int mgw_dm_quantize(double value)
{
    double level = floor(value + 0.5);

    if (level < MGW_DM_COMP_MIN)
        level = MGW_DM_COMP_MIN;
    if (level > MGW_DM_COMP_MAX)
        level = MGW_DM_COMP_MAX;
    return (int)level;
}

/* Noise variance per real component at Es/N0 per 4D symbol */
double mgw_dm_noise_var(const struct mgw_dm_table *table, double esn0_db)
{
    return mgw_dm_mean_energy(table) / (2.0 * pow(10.0, esn0_db / 10.0));
}

/* Draw the four noise samples from their own stream, so a symbol depends only on seed and index */
void mgw_dm_noisy(const struct mgw_dm_table *table, int label, double noise_var, uint64_t seed,
                  uint32_t index, double *y)
{
    struct mgw_rng rng;
    double         sigma = sqrt(noise_var);

    mgw_rng_seed(&rng, (seed << 32) ^ index);
    for (int dim = 0; dim < MGW_DM_DIMS; dim++)
        y[dim] = mgw_dm_coord(table, label, dim) + sigma * mgw_rng_normal(&rng);
}

/* DPI slots */
static struct mgw_dm_table *slot_at(int slot)
{
    if (slot >= 0 && slot < MGW_DM_SLOTS)
        return &slots[slot];
    fprintf(stderr, "mgw_dm_model: slot %d out of range, using an empty table\n", slot);
    mgw_dm_clear(&spare);
    return &spare;
}

static int in_range(int value, int limit, const char *what)
{
    if (value >= 0 && value < limit)
        return 1;
    fprintf(stderr, "mgw_dm_model: %s %d out of range\n", what, value);
    return 0;
}

void mgw_dm_dpi_clear(int slot)
{
    mgw_dm_clear(slot_at(slot));
}

void mgw_dm_dpi_set_mag(int slot, int dim, int index, int value)
{
    if (in_range(dim, MGW_DM_DIMS, "dimension") && in_range(index, MGW_DM_MAGS, "magnitude index"))
        slot_at(slot)->mag[dim][index] = mgw_dm_keep_ones(value & 0x3F);
}

void mgw_dm_dpi_set_point(int slot, int label, int entry)
{
    if (in_range(label, MGW_DM_POINTS, "label"))
        slot_at(slot)->point[label] = entry & 0xFFFF;
}

void mgw_dm_dpi_set_shift(int slot, int shift)
{
    slot_at(slot)->shift = shift & 15;
}

void mgw_dm_dpi_copy(int dst_slot, int src_slot)
{
    struct mgw_dm_table copy = *slot_at(src_slot);

    *slot_at(dst_slot) = copy;
}

int mgw_dm_dpi_get_mag(int slot, int dim, int index)
{
    if (!in_range(dim, MGW_DM_DIMS, "dimension") || !in_range(index, MGW_DM_MAGS, "magnitude index"))
        return 0;
    return slot_at(slot)->mag[dim][index];
}

int mgw_dm_dpi_get_point(int slot, int label)
{
    return in_range(label, MGW_DM_POINTS, "label") ? slot_at(slot)->point[label] : 0;
}

int mgw_dm_dpi_get_shift(int slot)
{
    return slot_at(slot)->shift;
}

int mgw_dm_dpi_keep_ones(int value)
{
    return mgw_dm_keep_ones(value & 0x3F);
}

int mgw_dm_dpi_energy(int slot, int label)
{
    return in_range(label, MGW_DM_POINTS, "label") ? mgw_dm_energy(slot_at(slot), label) : 0;
}

int mgw_dm_dpi_metric(int slot, int sym, int label)
{
    int y[MGW_DM_DIMS];

    if (!in_range(label, MGW_DM_POINTS, "label"))
        return 0;
    mgw_dm_unpack(sym, y);
    return mgw_dm_metric(slot_at(slot), y, label);
}

int mgw_dm_dpi_llr(int slot, int sym, int bit)
{
    struct mgw_dm_table *table = slot_at(slot);
    int                  y[MGW_DM_DIMS];
    int                  saturated;

    if (!in_range(bit, MGW_DM_BITS, "label bit"))
        return 0;
    mgw_dm_unpack(sym, y);
    return mgw_dm_round_llr(mgw_dm_diff(table, y, bit), table->shift, &saturated);
}

int mgw_dm_dpi_sat(int slot, int sym)
{
    int y[MGW_DM_DIMS];
    int llr[MGW_DM_BITS];

    mgw_dm_unpack(sym, y);
    return mgw_dm_demap(slot_at(slot), y, llr);
}

int mgw_dm_dpi_label(int slot, int sym)
{
    int y[MGW_DM_DIMS];

    mgw_dm_unpack(sym, y);
    return mgw_dm_label(slot_at(slot), y);
}

void mgw_dm_dpi_format(int slot, int format, int seed)
{
    mgw_dm_load(slot_at(slot), format, seed);
}

int mgw_dm_dpi_map(int slot, int label)
{
    struct mgw_dm_table *table = slot_at(slot);
    int                  y[MGW_DM_DIMS];

    for (int dim = 0; dim < MGW_DM_DIMS; dim++)
        y[dim] = mgw_dm_quantize(mgw_dm_coord(table, label, dim));
    return mgw_dm_pack(y);
}

int mgw_dm_dpi_channel(int slot, int label, int snr_cdb, int seed, int index)
{
    struct mgw_dm_table *table = slot_at(slot);
    double               value[MGW_DM_DIMS];
    int                  y[MGW_DM_DIMS];

    mgw_dm_noisy(table, label, mgw_dm_noise_var(table, snr_cdb / 100.0), (uint32_t)seed,
                 (uint32_t)index, value);
    for (int dim = 0; dim < MGW_DM_DIMS; dim++)
        y[dim] = mgw_dm_quantize(value[dim]);
    return mgw_dm_pack(y);
}
