/* Staircase reference model */
#ifndef MGW_SC_MODEL_H
#define MGW_SC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define MGW_SC_N         128
#define MGW_SC_K         111
#define MGW_SC_BITS      (MGW_SC_N * MGW_SC_N)
#define MGW_SC_INFO_BITS (MGW_SC_N * MGW_SC_K)

/* Bit-exact decoder, one chain at a time. Blocks are 128 x 128 and
   information blocks 128 x 111, row-major, one value a byte; cfg is laid out
   as for mgw_model_decode. Result res[24]: status word, seq, decodes, chain
   start, fails, uncorrectable, chain end, forced failure, corrected ones,
   corrected zeros, fails of pair j's decodes 1..4, vetoes of pair j's
   decodes 1..4, row check failed, position in the chain, fails of pair j's
   last decode, fails of pair j+1's last decode, then two zeros. Counters
   cnt[16]: fails of decodes 1..4, vetoes of decodes 1..4, corrected ones,
   corrected zeros, blocks pushed, blocks finished, uncorrectable blocks,
   chains ended, forced-failure blocks, then a zero. */
void mgw_sc_reset(void);
int  mgw_sc_push(const char *llr, const int *cfg, int seq, int chain_start);
int  mgw_sc_end_chain(void);
int  mgw_sc_pop(char *info, int *res);
void mgw_sc_decisions(char *h);
void mgw_sc_counters(int *cnt);

/* Encoder and channel */
void mgw_sc_encode_block(const char *prev, const char *info, char *code);
void mgw_sc_encode(const char *info, int blocks, char *code);
void mgw_sc_channel(const char *code, int snr_cdb, int seed, char *llr);
void mgw_sc_chain(int blocks, int snr_cdb, int seed, char *info, char *code, char *llr);

/* Floating-point decoders on the same schedule */
#define MGW_SC_FLOAT_SABM  0
#define MGW_SC_FLOAT_IBDD  1
#define MGW_SC_FLOAT_GENIE 2

void mgw_sc_channel_float(const char *code, double ebn0_db, int seed, double *llr);
int  mgw_sc_float_decode(int algorithm, const int *cfg, int blocks, const double *llr, const char *code,
                         char *out);

#ifdef __cplusplus
}
#endif

#endif
