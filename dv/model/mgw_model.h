/* Decoder reference model */
#ifndef MGW_MODEL_H
#define MGW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Configuration cfg[24]: hard, iterations, window, early-stop enable, scale,
   w1..w4, T1..T4, six-iteration mode, w5, w6, T5, T6, then six zeros.
   Result res[24]: halves run, early, fails, uncorrectable, corrected ones,
   corrected zeros, fails of iterations 1..4, vetoes of iterations 1..4,
   fails of iterations 5..6, vetoes of iterations 5..6, then six zeros.
   Lane lcfg[8]: hard, first, weight, threshold, veto, first of positions
   0..127, first of positions 128..255, forced failure. Lane flags[8]: ok,
   changed, vetoed, ones, zeros, least reliable position, ones and zeros
   among positions 0..127. */
int  mgw_model_store_llr(int x, int scale);
void mgw_model_lane(const int *lcfg, const char *ch, const char *st_in, char *st_out, int *flags);
void mgw_model_decode(const int *cfg, const char *in, char *info, int *res);
int  mgw_model_status(const int *res, int seq);
void mgw_model_encode(const char *info, char *code);
void mgw_model_channel(int kind, int snr_cdb, int seed, char *code, char *llr);

/* Encoder: information is 239 x 239 and code 256 x 256, row-major, one bit a byte */
unsigned mgw_enc_model_generator(void);
void mgw_enc_model_line(const char *info, char *word);
void mgw_enc_model_frame(const char *info, char *code);
void mgw_enc_model_awgn(const char *code, int snr_cdb, int seed, char *llr);

/* Staircase encoder: blocks of 128 x 128 code bits and 128 x 111 information bits, one bit a
   byte; previous is NULL for the zero block that starts a chain */
void mgw_enc_sc_block(const char *previous, const char *info, char *code);
void mgw_enc_sc_chain(int blocks, const char *info, char *code);
void mgw_enc_sc_block_packed(const uint32_t *previous, const uint32_t *info, uint32_t *code);
void mgw_enc_sc_awgn(const char *code, int snr_cdb, int seed, char *llr);

#ifdef __cplusplus
}
#endif

#endif
