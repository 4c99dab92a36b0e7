/* Model internals shared with the BER program */
#ifndef MGW_INTERNAL_H
#define MGW_INTERNAL_H

#include <stdint.h>

#define MGW_N       256
#define MGW_K       239
#define MGW_FRAME   (MGW_N * MGW_N)
#define MGW_INFO    (MGW_K * MGW_K)
#define MGW_PARITY  255

/* Quantizer gain of the channel generator, in LSB per unit of LLR */
#define MGW_QUANT_GAIN 2.0

struct mgw_rng {
    uint64_t s[4];
};

struct mgw_lane_config {
    int hard;
    int first;
    int first_lo;
    int first_hi;
    int force;
    int weight;
    int thresh;
    int veto;
};

struct mgw_lane_result {
    int ok;
    int changed;
    int vetoed;
    int ones;
    int zeros;
    int ones_lo;
    int zeros_lo;
    int lr;
};

struct mgw_flips {
    int ok;
    int count;
    int pos[3];
};

void     mgw_init(void);
void     mgw_rng_seed(struct mgw_rng *rng, uint64_t seed);
uint64_t mgw_rng_next(struct mgw_rng *rng);
double   mgw_rng_uniform(struct mgw_rng *rng);
double   mgw_rng_normal(struct mgw_rng *rng);

void mgw_syndrome(const unsigned char *y, int *s1, int *s3, int *p);
void mgw_bdd(int s1, int s3, int p, struct mgw_flips *out);
int  mgw_lr_s1(int pos);
int  mgw_lr_s3(int pos);
int  mgw_choose(const unsigned char *y, const unsigned char *reliable, int lr, int soft, int veto,
                struct mgw_flips *chosen, int *vetoed);
int  mgw_is_codeword(const unsigned char *y);
void mgw_encode_line(unsigned char *line, int stride);
void mgw_lane_run(const struct mgw_lane_config *cfg, const unsigned char *ch, const unsigned char *st_in,
                  unsigned char *st_out, struct mgw_lane_result *res);

int mgw_iter_weight(const int *cfg, int iter);
int mgw_iter_thresh(const int *cfg, int iter);
int mgw_half_weight(const int *cfg, int half);
int mgw_iter_limit(const int *cfg);
int mgw_iterations(const int *cfg);

void mgw_random_info(struct mgw_rng *rng, char *info);
void mgw_channel_float(int kind, double ebn0_db, int seed, char *code, double *llr);
int  mgw_quantize(double llr);
int  mgw_reduce_msb3(int value);

#endif
