/* RS(255,239) encoder and decoder of G.709 */
#include <string.h>

#include "kd_model.h"

#define RS_N 255
#define RS_K 239
#define RS_NSYM 16
#define RS_T 8

static uint8_t gf_exp[512];
static uint8_t gf_log[256];
static uint8_t rs_gen[RS_NSYM + 1];
static int gf_ready;

/* tables and generator */
static void gf_init(void)
{
    if (gf_ready)
        return;

    unsigned x = 1;
    for (int i = 0; i < 255; i++) {
        gf_exp[i] = (uint8_t)x;
        gf_log[x] = (uint8_t)i;
        x <<= 1;
        if (x & 0x100)
            x ^= 0x11D;
    }
    for (int i = 255; i < 512; i++)
        gf_exp[i] = gf_exp[i - 255];

    /* g(x) coefficients, rs_gen[0] is the x^16 term */
    uint8_t poly[RS_NSYM + 1] = {1};
    int degree = 0;
    for (int i = 0; i < RS_NSYM; i++) {
        uint8_t root = gf_exp[i];
        uint8_t next[RS_NSYM + 1] = {0};
        for (int j = 0; j <= degree; j++) {
            next[j] ^= poly[j];
            next[j + 1] ^= (uint8_t)(poly[j] ? gf_exp[gf_log[poly[j]] + gf_log[root]] : 0);
        }
        degree++;
        memcpy(poly, next, sizeof poly);
    }
    memcpy(rs_gen, poly, sizeof rs_gen);
    gf_ready = 1;
}

/*
 * Callers in this file run gf_init first and take the inline form, because
 * the exported one is called through the DPI library's PLT.
 */
static inline uint8_t gf_mul(uint8_t a, uint8_t b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

uint8_t kd_gf_mul(uint8_t a, uint8_t b)
{
    gf_init();
    return gf_mul(a, b);
}

static uint8_t gf_inv(uint8_t a)
{
    return gf_exp[255 - gf_log[a]];
}

uint8_t kd_gf_pow2(int e)
{
    gf_init();
    e %= 255;
    if (e < 0)
        e += 255;
    return gf_exp[e];
}

void kd_rs_encode_cw(uint8_t cw[255])
{
    gf_init();

    /* long division by g(x) */
    uint8_t remainder[RS_NSYM] = {0};
    for (int i = 0; i < RS_K; i++) {
        uint8_t feedback = cw[i] ^ remainder[0];
        memmove(remainder, remainder + 1, RS_NSYM - 1);
        remainder[RS_NSYM - 1] = 0;
        if (feedback) {
            for (int j = 0; j < RS_NSYM; j++)
                remainder[j] ^= gf_mul(feedback, rs_gen[j + 1]);
        }
    }
    memcpy(cw + RS_K, remainder, RS_NSYM);
}

/* polynomial value, lowest degree first */
static uint8_t poly_eval_low(const uint8_t *poly, int degree, uint8_t x)
{
    uint8_t sum = 0;
    for (int i = degree; i >= 0; i--)
        sum = gf_mul(sum, x) ^ poly[i];
    return sum;
}

int kd_rs_decode_cw(uint8_t cw[255], int correct)
{
    gf_init();

    /* syndromes S_j = r(alpha^j) */
    uint8_t syndrome[RS_NSYM];
    int any = 0;
    for (int j = 0; j < RS_NSYM; j++) {
        uint8_t sum = 0;
        uint8_t x = gf_exp[j];
        for (int i = 0; i < RS_N; i++)
            sum = gf_mul(sum, x) ^ cw[i];
        syndrome[j] = sum;
        any |= sum;
    }
    if (!any)
        return 0;

    /* Berlekamp-Massey */
    uint8_t locator[RS_NSYM + 1] = {1};
    uint8_t previous[RS_NSYM + 1] = {1};
    int length = 0;
    int shift = 1;
    uint8_t previous_discrepancy = 1;
    for (int n = 0; n < RS_NSYM; n++) {
        uint8_t discrepancy = syndrome[n];
        for (int i = 1; i <= length; i++)
            discrepancy ^= gf_mul(locator[i], syndrome[n - i]);
        if (discrepancy == 0) {
            shift++;
            continue;
        }
        uint8_t scale = gf_mul(discrepancy, gf_inv(previous_discrepancy));
        uint8_t saved[RS_NSYM + 1];
        memcpy(saved, locator, sizeof saved);
        for (int i = 0; i + shift <= RS_NSYM; i++)
            locator[i + shift] ^= gf_mul(scale, previous[i]);
        if (2 * length <= n) {
            length = n + 1 - length;
            memcpy(previous, saved, sizeof previous);
            previous_discrepancy = discrepancy;
            shift = 1;
        } else {
            shift++;
        }
    }

    /* degree equals register length, at most t */
    int degree = 0;
    for (int i = RS_NSYM; i > 0; i--) {
        if (locator[i]) {
            degree = i;
            break;
        }
    }
    if (length > RS_T || degree != length)
        return -1;

    /* Chien search, position p is the power of x */
    int positions[RS_T];
    int found = 0;
    for (int p = 0; p < RS_N; p++) {
        if (poly_eval_low(locator, degree, gf_exp[(255 - p) % 255]) == 0) {
            if (found == RS_T)
                return -1;
            positions[found++] = p;
        }
    }
    if (found != length)
        return -1;
    if (!correct)
        return found;

    /* Forney with first root alpha^0, e = X omega(1/X) / locator'(1/X) */
    uint8_t omega[RS_NSYM] = {0};
    for (int i = 0; i < RS_NSYM; i++)
        for (int j = 0; j <= degree && i + j < RS_NSYM; j++)
            omega[i + j] ^= gf_mul(syndrome[i], locator[j]);
    for (int e = 0; e < found; e++) {
        int p = positions[e];
        uint8_t x = gf_exp[p];
        uint8_t x_inv = gf_exp[(255 - p) % 255];
        uint8_t numerator = poly_eval_low(omega, RS_NSYM - 1, x_inv);
        uint8_t denominator = 0;
        for (int i = 1; i <= degree; i += 2)
            denominator ^= gf_mul(locator[i], gf_exp[(gf_log[x_inv] * (i - 1)) % 255]);
        if (denominator == 0)
            return -1;
        uint8_t magnitude = gf_mul(x, gf_mul(numerator, gf_inv(denominator)));
        cw[RS_N - 1 - p] ^= magnitude;
    }
    return found;
}

void kd_rs_encode_row(uint8_t row[KD_M_ROW_BYTES])
{
    uint8_t cw[RS_N];
    for (int k = 0; k < 16; k++) {
        for (int s = 0; s < RS_N; s++)
            cw[s] = row[16 * s + k];
        kd_rs_encode_cw(cw);
        for (int s = RS_K; s < RS_N; s++)
            row[16 * s + k] = cw[s];
    }
}

int kd_rs_decode_row(uint8_t row[KD_M_ROW_BYTES], int correct, int cw_result[16])
{
    uint8_t cw[RS_N];
    int total = 0;
    for (int k = 0; k < 16; k++) {
        for (int s = 0; s < RS_N; s++)
            cw[s] = row[16 * s + k];
        int result = kd_rs_decode_cw(cw, correct);
        cw_result[k] = result;
        if (result > 0) {
            total += result;
            if (correct)
                for (int s = 0; s < RS_N; s++)
                    row[16 * s + k] = cw[s];
        }
    }
    return total;
}
