/* Product encoder model */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "mgw_internal.h"
#include "mgw_model.h"

#define ENC_POLY    0x11D
#define ENC_ORDER   255
#define ENC_PARITY  16

static int      enc_ready;
static uint32_t enc_generator;

/* Multiply in GF(2^8) bit by bit */
static int enc_gf_mul(int a, int b)
{
    int product = 0;

    while (b) {
        if (b & 1)
            product ^= a;
        b >>= 1;
        a <<= 1;
        if (a & 0x100)
            a ^= ENC_POLY;
    }
    return product;
}

static int enc_gf_power(int exponent)
{
    int value = 1;

    for (int i = 0; i < exponent % ENC_ORDER; i++)
        value = enc_gf_mul(value, 2);
    return value;
}

/* Multiply two GF(2) polynomials held as bit masks */
static uint32_t enc_poly_mul(uint32_t a, uint32_t b)
{
    uint32_t product = 0;

    for (int i = 0; i < 32; i++)
        if ((b >> i) & 1)
            product ^= a << i;
    return product;
}

/* Minimal polynomial of alpha^e as a bit mask */
static uint32_t enc_minimal_poly(int e)
{
    int coeff[9];
    int degree = 0;
    int power = e % ENC_ORDER;
    uint32_t mask = 0;

    memset(coeff, 0, sizeof coeff);
    coeff[0] = 1;

    /* Multiply (x + beta) over the conjugates beta = alpha^(e 2^i) */
    do {
        int beta = enc_gf_power(power);

        for (int i = degree + 1; i > 0; i--)
            coeff[i] = coeff[i - 1] ^ enc_gf_mul(coeff[i], beta);
        coeff[0] = enc_gf_mul(coeff[0], beta);
        degree++;
        power = (2 * power) % ENC_ORDER;
    } while (power != e % ENC_ORDER);

    for (int i = 0; i <= degree; i++)
        if (coeff[i])
            mask |= 1u << i;
    return mask;
}

static void enc_init(void)
{
    if (enc_ready)
        return;
    enc_generator = enc_poly_mul(enc_minimal_poly(1), enc_minimal_poly(3));
    enc_ready = 1;
}

unsigned mgw_enc_model_generator(void)
{
    enc_init();
    return (unsigned)enc_generator;
}

/* Encode 239 bits at a stride into a 256-bit word at a stride */
static void enc_word(const unsigned char *info, int in_stride, unsigned char *word, int out_stride)
{
    uint32_t remainder = 0;
    int parity = 0;

    /* Divide m(x) x^16 by g(x), position 0 first */
    for (int j = 0; j < MGW_K; j++) {
        int bit = info[j * in_stride] & 1;
        int feedback = bit ^ (int)((remainder >> (ENC_PARITY - 1)) & 1);

        word[j * out_stride] = (unsigned char)bit;
        remainder = (remainder << 1) & 0xFFFFu;
        if (feedback)
            remainder ^= enc_generator & 0xFFFFu;
    }

    /* Place x^15 at position 239 down to x^0 at 254 */
    for (int i = 0; i < ENC_PARITY; i++)
        word[(MGW_K + i) * out_stride] = (unsigned char)((remainder >> (ENC_PARITY - 1 - i)) & 1);

    for (int j = 0; j < MGW_PARITY; j++)
        parity ^= word[j * out_stride];
    word[MGW_PARITY * out_stride] = (unsigned char)parity;
}

void mgw_enc_model_line(const char *info, char *word)
{
    enc_init();
    enc_word((const unsigned char *)info, 1, (unsigned char *)word, 1);
}

void mgw_enc_model_frame(const char *info, char *code)
{
    static unsigned char column[MGW_K];
    unsigned char *frame = (unsigned char *)code;

    enc_init();

    /* Encode information rows 0 to 238 */
    for (int r = 0; r < MGW_K; r++)
        enc_word((const unsigned char *)info + r * MGW_K, 1, frame + r * MGW_N, 1);

    /* Encode every column from its rows 0 to 238 */
    for (int c = 0; c < MGW_N; c++) {
        for (int r = 0; r < MGW_K; r++)
            column[r] = frame[r * MGW_N + c];
        enc_word(column, 1, frame + c, MGW_N);
    }
}

/* Send a coded frame over BI-AWGN and quantize as the channel generator does */
void mgw_enc_model_awgn(const char *code, int snr_cdb, int seed, char *llr)
{
    struct mgw_rng rng;
    double rate = (double)MGW_INFO / (double)MGW_FRAME;
    double ebn0 = pow(10.0, snr_cdb / 1000.0);
    double noise_var = 1.0 / (2.0 * rate * ebn0);

    /* Offset the seed so that the noise differs from the channel generator's for the same seed */
    mgw_rng_seed(&rng, (uint64_t)(uint32_t)seed ^ 0x656E63ull);
    for (int i = 0; i < MGW_FRAME; i++) {
        double y = (code[i] & 1 ? -1.0 : 1.0) + sqrt(noise_var) * mgw_rng_normal(&rng);

        llr[i] = (char)mgw_quantize(2.0 * y / noise_var);
    }
}

/* Staircase encoder */
#define SC_ROWS 128
#define SC_INFO 111
#define SC_BLOCK (SC_ROWS * SC_ROWS)

/* Encode row r of B_j from column r of B_{j-1} (zero when previous is NULL) */
static void enc_sc_row(const char *previous, int row, const char *info_row, char *code_row)
{
    unsigned char message[MGW_K];
    unsigned char word[MGW_N];

    for (int q = 0; q < SC_ROWS; q++)
        message[q] = previous ? (unsigned char)(previous[q * SC_ROWS + row] & 1) : 0;
    for (int c = 0; c < SC_INFO; c++)
        message[SC_ROWS + c] = (unsigned char)(info_row[c] & 1);
    enc_word(message, 1, word, 1);
    for (int c = 0; c < SC_ROWS; c++)
        code_row[c] = (char)word[SC_ROWS + c];
}

/* Take row-major blocks of one bit a byte, 128 x 128 for previous and code, 128 x 111 for info */
void mgw_enc_sc_block(const char *previous, const char *info, char *code)
{
    enc_init();
    for (int r = 0; r < SC_ROWS; r++)
        enc_sc_row(previous, r, info + r * SC_INFO, code + r * SC_ROWS);
}

/* Encode a chain of blocks that starts from a zero block */
void mgw_enc_sc_chain(int blocks, const char *info, char *code)
{
    for (int j = 0; j < blocks; j++)
        mgw_enc_sc_block(j ? code + (j - 1) * SC_BLOCK : NULL, info + j * SC_ROWS * SC_INFO,
                         code + j * SC_BLOCK);
}

/* Take rows as packed bit vectors, column c at bit c, four 32-bit words a row */
void mgw_enc_sc_block_packed(const uint32_t *previous, const uint32_t *info, uint32_t *code)
{
    static char previous_bits[SC_BLOCK];
    static char info_bits[SC_ROWS * SC_INFO];
    static char code_bits[SC_BLOCK];

    for (int r = 0; r < SC_ROWS; r++) {
        for (int c = 0; c < SC_ROWS; c++)
            previous_bits[r * SC_ROWS + c] = (char)((previous[4 * r + c / 32] >> (c % 32)) & 1);
        for (int c = 0; c < SC_INFO; c++)
            info_bits[r * SC_INFO + c] = (char)((info[4 * r + c / 32] >> (c % 32)) & 1);
    }

    mgw_enc_sc_block(previous_bits, info_bits, code_bits);

    memset(code, 0, 4 * SC_ROWS * sizeof *code);
    for (int r = 0; r < SC_ROWS; r++)
        for (int c = 0; c < SC_ROWS; c++)
            code[4 * r + c / 32] |= (uint32_t)(code_bits[r * SC_ROWS + c] & 1) << (c % 32);
}

/* Send a code block over BI-AWGN at the mode's rate, Eb/N0 in units of 0.01 dB */
void mgw_enc_sc_awgn(const char *code, int snr_cdb, int seed, char *llr)
{
    struct mgw_rng rng;
    double rate = (double)SC_INFO / (double)SC_ROWS;
    double ebn0 = pow(10.0, snr_cdb / 1000.0);
    double noise_var = 1.0 / (2.0 * rate * ebn0);

    mgw_rng_seed(&rng, (uint64_t)(uint32_t)seed ^ 0x656E6353ull);
    for (int i = 0; i < SC_BLOCK; i++) {
        double y = (code[i] & 1 ? -1.0 : 1.0) + sqrt(noise_var) * mgw_rng_normal(&rng);

        llr[i] = (char)mgw_quantize(2.0 * y / noise_var);
    }
}
