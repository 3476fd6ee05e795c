/* AES-256-GCM reference of the key-exchange engine, through OpenSSL */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include <openssl/evp.h>

#define KEY_BYTES 32
#define IV_BYTES 12
#define AAD_BYTES 12
#define TAG_BYTES 16
#define MAX_BYTES 256

static void fail(const char *what)
{
    fprintf(stderr, "kd_kex_ref: %s failed\n", what);
    abort();
}

static void make_iv(uint8_t *iv, unsigned int id, unsigned long long seq)
{
    for (int i = 0; i < 4; i++)
        iv[i] = (uint8_t)(id >> (24 - 8 * i));
    for (int i = 0; i < 8; i++)
        iv[4 + i] = (uint8_t)(seq >> (56 - 8 * i));
}

/* H = E(K, 0^128) */
void kd_kex_ref_hkey(const uint8_t *key, uint8_t *hkey)
{
    static const uint8_t zero[16] = {0};
    int len = 0;
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), NULL, key, NULL))
        fail("ecb init");
    EVP_CIPHER_CTX_set_padding(ctx, 0);
    if (!EVP_EncryptUpdate(ctx, hkey, &len, zero, 16) || len != 16)
        fail("ecb");
    EVP_CIPHER_CTX_free(ctx);
}

/* data holds the plaintext and gets the ciphertext, tag gets the tag */
void kd_kex_ref_seal(const uint8_t *key, unsigned int id, unsigned long long seq,
                     const uint8_t *aad, int len, uint8_t *data, uint8_t *tag)
{
    uint8_t iv[IV_BYTES];
    int out_len = 0;
    if (len < 1 || len > MAX_BYTES)
        fail("length check");
    make_iv(iv, id, seq);
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL))
        fail("gcm init");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, IV_BYTES, NULL))
        fail("iv length");
    if (!EVP_EncryptInit_ex(ctx, NULL, NULL, key, iv))
        fail("key");
    if (!EVP_EncryptUpdate(ctx, NULL, &out_len, aad, AAD_BYTES))
        fail("aad");
    if (!EVP_EncryptUpdate(ctx, data, &out_len, data, len) || out_len != len)
        fail("encrypt");
    if (!EVP_EncryptFinal_ex(ctx, data + len, &out_len))
        fail("final");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, TAG_BYTES, tag))
        fail("tag");
    EVP_CIPHER_CTX_free(ctx);
}

/* data holds the ciphertext and gets the plaintext. Returns 1 when the tag matches. */
int kd_kex_ref_open(const uint8_t *key, unsigned int id, unsigned long long seq,
                    const uint8_t *aad, int len, uint8_t *data, uint8_t *tag)
{
    uint8_t iv[IV_BYTES];
    uint8_t tail[16];
    int out_len = 0;
    if (len < 1 || len > MAX_BYTES)
        fail("length check");
    make_iv(iv, id, seq);
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL))
        fail("gcm init");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, IV_BYTES, NULL))
        fail("iv length");
    if (!EVP_DecryptInit_ex(ctx, NULL, NULL, key, iv))
        fail("key");
    if (!EVP_DecryptUpdate(ctx, NULL, &out_len, aad, AAD_BYTES))
        fail("aad");
    if (!EVP_DecryptUpdate(ctx, data, &out_len, data, len) || out_len != len)
        fail("decrypt");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, TAG_BYTES, tag))
        fail("set tag");
    int good = EVP_DecryptFinal_ex(ctx, tail, &out_len) > 0;
    EVP_CIPHER_CTX_free(ctx);
    return good;
}
