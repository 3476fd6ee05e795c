/* AES-256 and GCM through OpenSSL, GHASH in plain C */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "kd_model.h"

static void die(const char *what)
{
    fprintf(stderr, "kd_model: OpenSSL %s failed\n", what);
    abort();
}

void kd_aes256_block(const uint8_t key[32], const uint8_t in[16], uint8_t out[16])
{
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    int len = 0;
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), NULL, key, NULL))
        die("AES-256-ECB init");
    EVP_CIPHER_CTX_set_padding(ctx, 0);
    if (!EVP_EncryptUpdate(ctx, out, &len, in, 16) || len != 16)
        die("AES-256-ECB block");
    EVP_CIPHER_CTX_free(ctx);
}

static void make_iv(uint32_t aid, uint64_t ctr, uint8_t iv[12])
{
    for (int i = 0; i < 4; i++)
        iv[i] = (uint8_t)(aid >> (24 - 8 * i));
    for (int i = 0; i < 8; i++)
        iv[4 + i] = (uint8_t)(ctr >> (56 - 8 * i));
}

void kd_gcm_keystream(const uint8_t key[32], uint32_t aid, uint64_t ctr, uint32_t block,
                      uint8_t out[16])
{
    uint8_t counter_block[16];
    make_iv(aid, ctr, counter_block);
    for (int i = 0; i < 4; i++)
        counter_block[12 + i] = (uint8_t)(block >> (24 - 8 * i));
    kd_aes256_block(key, counter_block, out);
}

void kd_gcm_encrypt(const uint8_t key[32], const uint8_t iv[12], const uint8_t *aad,
                    int aad_len, const uint8_t *in, uint8_t *out, int len, uint8_t tag[16])
{
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    int out_len = 0;
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL))
        die("GCM init");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL))
        die("GCM IV length");
    if (!EVP_EncryptInit_ex(ctx, NULL, NULL, key, iv))
        die("GCM key");
    if (aad_len && !EVP_EncryptUpdate(ctx, NULL, &out_len, aad, aad_len))
        die("GCM AAD");
    if (len && (!EVP_EncryptUpdate(ctx, out, &out_len, in, len) || out_len != len))
        die("GCM data");
    if (!EVP_EncryptFinal_ex(ctx, out + len, &out_len))
        die("GCM final");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag))
        die("GCM tag");
    EVP_CIPHER_CTX_free(ctx);
}

static void gcm_decrypt(const uint8_t key[32], const uint8_t iv[12], const uint8_t *in,
                        uint8_t *out, int len)
{
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    int out_len = 0;
    if (!ctx || !EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL))
        die("GCM init");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL))
        die("GCM IV length");
    if (!EVP_DecryptInit_ex(ctx, NULL, NULL, key, iv))
        die("GCM key");
    if (len && (!EVP_DecryptUpdate(ctx, out, &out_len, in, len) || out_len != len))
        die("GCM data");
    EVP_CIPHER_CTX_free(ctx);
}

void kd_gcm_smf(const uint8_t key[32], uint32_t aid, uint64_t ctr,
                const uint8_t aad[KD_M_AAD_BYTES], uint8_t *data, uint8_t tag[16],
                int decrypt)
{
    uint8_t iv[12];
    make_iv(aid, ctr, iv);

    uint8_t *copy = malloc(KD_M_SMF_PAY_BYTES);
    if (!copy)
        abort();
    memcpy(copy, data, KD_M_SMF_PAY_BYTES);

    /*
     * OpenSSL only checks a tag on decrypt, it never hands one out. The
     * decrypted payload encrypts back to the same ciphertext, so we take the
     * tag from a second, encrypting pass over the plaintext.
     */
    if (decrypt) {
        gcm_decrypt(key, iv, copy, data, KD_M_SMF_PAY_BYTES);
        uint8_t *again = malloc(KD_M_SMF_PAY_BYTES);
        if (!again)
            abort();
        kd_gcm_encrypt(key, iv, aad, KD_M_AAD_BYTES, data, again, KD_M_SMF_PAY_BYTES, tag);
        if (memcmp(again, copy, KD_M_SMF_PAY_BYTES) != 0)
            die("GCM round trip");
        free(again);
    } else {
        kd_gcm_encrypt(key, iv, aad, KD_M_AAD_BYTES, copy, data, KD_M_SMF_PAY_BYTES, tag);
    }
    free(copy);
}

/* big-endian halves of a block */
static uint64_t load_be64(const uint8_t *p)
{
    uint64_t w = 0;
    for (int i = 0; i < 8; i++)
        w = (w << 8) | p[i];
    return w;
}

static void store_be64(uint64_t w, uint8_t *p)
{
    for (int i = 0; i < 8; i++)
        p[i] = (uint8_t)(w >> (56 - 8 * i));
}

/*
 * GF(2^128) product in GCM bit order, bit-serial as in the GCM specification
 * but on two 64-bit halves (hi holds bytes 0 to 7). An SMF takes over 15,000
 * products, so the byte-wise form was the hot spot of the security testbench.
 */
void kd_gf128_mul(const uint8_t x[16], const uint8_t y[16], uint8_t out[16])
{
    uint64_t x_hi = load_be64(x);
    uint64_t x_lo = load_be64(x + 8);
    uint64_t v_hi = load_be64(y);
    uint64_t v_lo = load_be64(y + 8);
    uint64_t z_hi = 0;
    uint64_t z_lo = 0;

    for (int i = 0; i < 128; i++) {
        uint64_t bit = i < 64 ? x_hi >> (63 - i) : x_lo >> (127 - i);
        uint64_t take = 0 - (bit & 1);
        z_hi ^= v_hi & take;
        z_lo ^= v_lo & take;

        uint64_t reduce = 0 - (v_lo & 1);
        v_lo = (v_lo >> 1) | (v_hi << 63);
        v_hi = (v_hi >> 1) ^ (0xE100000000000000ull & reduce);
    }

    store_be64(z_hi, out);
    store_be64(z_lo, out + 8);
}

static void ghash_blocks(const uint8_t h[16], uint8_t acc[16], const uint8_t *bytes, int len)
{
    for (int off = 0; off < len; off += 16) {
        int n = len - off < 16 ? len - off : 16;
        for (int i = 0; i < n; i++)
            acc[i] ^= bytes[off + i];
        kd_gf128_mul(acc, h, acc);
    }
}

void kd_ghash(const uint8_t h[16], const uint8_t *aad, int aad_len, const uint8_t *ct,
              int ct_len, uint8_t out[16])
{
    uint8_t acc[16] = {0};
    ghash_blocks(h, acc, aad, aad_len);
    ghash_blocks(h, acc, ct, ct_len);

    uint8_t lengths[16];
    uint64_t aad_bits = (uint64_t)aad_len * 8;
    uint64_t ct_bits = (uint64_t)ct_len * 8;
    for (int i = 0; i < 8; i++) {
        lengths[i] = (uint8_t)(aad_bits >> (56 - 8 * i));
        lengths[8 + i] = (uint8_t)(ct_bits >> (56 - 8 * i));
    }
    ghash_blocks(h, acc, lengths, 16);
    memcpy(out, acc, 16);
}
