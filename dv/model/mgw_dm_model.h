/* Demapper reference model */
#ifndef MGW_DM_MODEL_H
#define MGW_DM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MGW_DM_DIMS     4
#define MGW_DM_MAGS     8
#define MGW_DM_POINTS   64
#define MGW_DM_BITS     6
#define MGW_DM_SLOTS    8
#define MGW_DM_LLR_MAX  31
#define MGW_DM_COMP_MIN (-128)
#define MGW_DM_COMP_MAX 127

/* Low bits dropped from a product magnitude and from an energy, and the scale of D_b */
#define MGW_DM_PRODUCT_CUT 5
#define MGW_DM_ENERGY_CUT  6
#define MGW_DM_DIFF_SCALE  64

enum { MGW_DM_PM8QAM, MGW_DM_RING, MGW_DM_RANDOM, MGW_DM_FORMATS };

/* Magnitudes as kept, entries as in DM_POINT */
struct mgw_dm_table {
    int mag[MGW_DM_DIMS][MGW_DM_MAGS];
    int point[MGW_DM_POINTS];
    int shift;
};

/* Table */
int  mgw_dm_keep_ones(int value);
void mgw_dm_clear(struct mgw_dm_table *table);
void mgw_dm_load(struct mgw_dm_table *table, int format, int seed);
int  mgw_dm_coord(const struct mgw_dm_table *table, int label, int dim);
int  mgw_dm_energy(const struct mgw_dm_table *table, int label);
int  mgw_dm_cut_energy(const struct mgw_dm_table *table, int label);
int  mgw_dm_cut_product(int y, int mag);
double mgw_dm_mean_energy(const struct mgw_dm_table *table);

/* Bit-exact demapping of one symbol, components in y[0..3], on the cut products and energies */
int  mgw_dm_metric(const struct mgw_dm_table *table, const int *y, int label);
int  mgw_dm_diff(const struct mgw_dm_table *table, const int *y, int bit);
int  mgw_dm_round_llr(int diff, int shift, int *saturated);
int  mgw_dm_demap(const struct mgw_dm_table *table, const int *y, int *llr);
int  mgw_dm_label(const struct mgw_dm_table *table, const int *y);

/* Floating-point max-log demapping, LLRs in natural units */
void mgw_dm_maxlog(const struct mgw_dm_table *table, const double *y, double noise_var, double *llr);

/* Symbols and channel */
int    mgw_dm_pack(const int *y);
void   mgw_dm_unpack(int sym, int *y);
int    mgw_dm_quantize(double value);
double mgw_dm_noise_var(const struct mgw_dm_table *table, double esn0_db);
void   mgw_dm_noisy(const struct mgw_dm_table *table, int label, double noise_var, uint64_t seed,
                    uint32_t index, double *y);

/* DPI entry points, with symbols packed as XI [7:0], XQ [15:8], YI [23:16], YQ [31:24] */
void mgw_dm_dpi_clear(int slot);
void mgw_dm_dpi_set_mag(int slot, int dim, int index, int value);
void mgw_dm_dpi_set_point(int slot, int label, int entry);
void mgw_dm_dpi_set_shift(int slot, int shift);
void mgw_dm_dpi_copy(int dst_slot, int src_slot);
int  mgw_dm_dpi_get_mag(int slot, int dim, int index);
int  mgw_dm_dpi_get_point(int slot, int label);
int  mgw_dm_dpi_get_shift(int slot);
int  mgw_dm_dpi_keep_ones(int value);
int  mgw_dm_dpi_energy(int slot, int label);
int  mgw_dm_dpi_metric(int slot, int sym, int label);
int  mgw_dm_dpi_llr(int slot, int sym, int bit);
int  mgw_dm_dpi_sat(int slot, int sym);
int  mgw_dm_dpi_label(int slot, int sym);
void mgw_dm_dpi_format(int slot, int format, int seed);
int  mgw_dm_dpi_map(int slot, int label);
int  mgw_dm_dpi_channel(int slot, int label, int snr_cdb, int seed, int index);

#ifdef __cplusplus
}
#endif

#endif
