/* Decoder reference model */
#ifndef MGW_MODEL_H
#define MGW_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Configuration cfg[16]: hard, iterations, window, early-stop enable, scale,
   w1..w4, T1..T4, then three zeros */
int  mgw_model_store_llr(int x, int scale);
void mgw_model_lane(const int *lcfg, const char *ch, const char *st_in, char *st_out, int *flags);
void mgw_model_decode(const int *cfg, const char *in, char *info, int *res);
int  mgw_model_status(const int *res, int seq);
void mgw_model_encode(const char *info, char *code);
void mgw_model_channel(int kind, int snr_cdb, int seed, char *code, char *llr);

#ifdef __cplusplus
}
#endif

#endif
