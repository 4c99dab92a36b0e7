/* Open-array entry points of the reference model */
#include "svdpi.h"
#include "mgw_model.h"
#include "mgw_sc_model.h"

/* Take whole frames by handle. A fixed-size array argument of 65,536
   elements is copied element by element in the generated code of some
   simulators, which makes their builds very slow. */
#ifdef __cplusplus
extern "C" {
#endif

void mgw_model_decode_dpi(const int *cfg, const svOpenArrayHandle in, const svOpenArrayHandle info,
                          int *res)
{
    mgw_model_decode(cfg, (const char *)svGetArrayPtr(in), (char *)svGetArrayPtr(info), res);
}

void mgw_model_encode_dpi(const svOpenArrayHandle info, const svOpenArrayHandle code)
{
    mgw_model_encode((const char *)svGetArrayPtr(info), (char *)svGetArrayPtr(code));
}

void mgw_model_channel_dpi(int kind, int snr_cdb, int seed, const svOpenArrayHandle code,
                           const svOpenArrayHandle llr)
{
    mgw_model_channel(kind, snr_cdb, seed, (char *)svGetArrayPtr(code), (char *)svGetArrayPtr(llr));
}

void mgw_enc_model_frame_dpi(const svOpenArrayHandle info, const svOpenArrayHandle code)
{
    mgw_enc_model_frame((const char *)svGetArrayPtr(info), (char *)svGetArrayPtr(code));
}

void mgw_enc_model_awgn_dpi(const svOpenArrayHandle code, int snr_cdb, int seed,
                            const svOpenArrayHandle llr)
{
    mgw_enc_model_awgn((const char *)svGetArrayPtr(code), snr_cdb, seed, (char *)svGetArrayPtr(llr));
}

int mgw_sc_push_dpi(const svOpenArrayHandle llr, const int *cfg, int seq, int chain_start)
{
    return mgw_sc_push((const char *)svGetArrayPtr(llr), cfg, seq, chain_start);
}

int mgw_sc_pop_dpi(const svOpenArrayHandle info, int *res)
{
    return mgw_sc_pop((char *)svGetArrayPtr(info), res);
}

void mgw_sc_decisions_dpi(const svOpenArrayHandle h)
{
    mgw_sc_decisions((char *)svGetArrayPtr(h));
}

void mgw_sc_encode_block_dpi(const svOpenArrayHandle prev, const svOpenArrayHandle info,
                             const svOpenArrayHandle code)
{
    mgw_sc_encode_block((const char *)svGetArrayPtr(prev), (const char *)svGetArrayPtr(info),
                        (char *)svGetArrayPtr(code));
}

void mgw_sc_encode_dpi(const svOpenArrayHandle info, int blocks, const svOpenArrayHandle code)
{
    mgw_sc_encode((const char *)svGetArrayPtr(info), blocks, (char *)svGetArrayPtr(code));
}

void mgw_sc_channel_dpi(const svOpenArrayHandle code, int snr_cdb, int seed, const svOpenArrayHandle llr)
{
    mgw_sc_channel((const char *)svGetArrayPtr(code), snr_cdb, seed, (char *)svGetArrayPtr(llr));
}

void mgw_sc_chain_dpi(int blocks, int snr_cdb, int seed, const svOpenArrayHandle info,
                      const svOpenArrayHandle code, const svOpenArrayHandle llr)
{
    mgw_sc_chain(blocks, snr_cdb, seed, (char *)svGetArrayPtr(info), (char *)svGetArrayPtr(code),
                 (char *)svGetArrayPtr(llr));
}

#ifdef __cplusplus
}
#endif
