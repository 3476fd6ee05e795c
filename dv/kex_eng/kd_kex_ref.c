/* AES-256-GCM reference of the key-exchange engine, through OpenSSL */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include <openssl/evp.h>

#include "svdpi.h"

#define KEY_BYTES 32
#define IV_BYTES 12
#define AAD_BYTES 12
#define TAG_BYTES 16
#define MAX_BYTES 256

/* A short open array stops the run, because the check could otherwise pass on garbage. */
static uint8_t *bytes_of(const svOpenArrayHandle handle, int need, const char *who)
{
    int size = svSize(handle, 1);
    uint8_t *base = svGetArrayPtr(handle);
    if (size < need || !base) {
        fprintf(stderr, "kd_kex_ref: %s needs %d bytes, got %d\n", who, need, size);
        abort();
    }
    return base;
}

static void make_iv(uint8_t *iv, unsigned int id, unsigned long long seq)
{
    for (int i = 0; i < 4; i++)
        iv[i] = (uint8_t)(id >> (24 - 8 * i));
    for (int i = 0; i < 8; i++)
        iv[4 + i] = (uint8_t)(seq >> (56 - 8 * i));
}

static void fail(const char *what)
{
    fprintf(stderr, "kd_kex_ref: OpenSSL %s failed\n", what);
    abort();
}

/* H = E(K, 0^128) */
void kd_kex_ref_hkey(const svOpenArrayHandle key, const svOpenArrayHandle hkey)
{
    static const uint8_t zero[16];
    uint8_t *out = bytes_of(hkey, 16, "hkey");
    int len = 0;
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_ecb(), NULL, bytes_of(key, KEY_BYTES, "key"), NULL))
        fail("ecb init");
    EVP_CIPHER_CTX_set_padding(ctx, 0);
    if (!EVP_EncryptUpdate(ctx, out, &len, zero, 16) || len != 16)
        fail("ecb");
    EVP_CIPHER_CTX_free(ctx);
}

/* data holds the plaintext and gets the ciphertext, tag gets the tag */
void kd_kex_ref_seal(const svOpenArrayHandle key, unsigned int id, unsigned long long seq,
                     const svOpenArrayHandle aad, int len, const svOpenArrayHandle data,
                     const svOpenArrayHandle tag)
{
    uint8_t iv[IV_BYTES];
    uint8_t *buf = bytes_of(data, len, "data");
    int out_len = 0;
    if (len < 1 || len > MAX_BYTES)
        fail("length check");
    make_iv(iv, id, seq);
    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_EncryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL))
        fail("gcm init");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, IV_BYTES, NULL))
        fail("iv length");
    if (!EVP_EncryptInit_ex(ctx, NULL, NULL, bytes_of(key, KEY_BYTES, "key"), iv))
        fail("key");
    if (!EVP_EncryptUpdate(ctx, NULL, &out_len, bytes_of(aad, AAD_BYTES, "aad"), AAD_BYTES))
        fail("aad");
    if (!EVP_EncryptUpdate(ctx, buf, &out_len, buf, len) || out_len != len)
        fail("encrypt");
    if (!EVP_EncryptFinal_ex(ctx, buf + len, &out_len))
        fail("final");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, TAG_BYTES, bytes_of(tag, TAG_BYTES, "tag")))
        fail("tag");
    EVP_CIPHER_CTX_free(ctx);
}

/* data holds the ciphertext and gets the plaintext. Returns 1 when tag matches. */
int kd_kex_ref_open(const svOpenArrayHandle key, unsigned int id, unsigned long long seq,
                    const svOpenArrayHandle aad, int len, const svOpenArrayHandle data,
                    const svOpenArrayHandle tag)
{
    uint8_t iv[IV_BYTES];
    uint8_t *buf = bytes_of(data, len, "data");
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
    if (!EVP_DecryptInit_ex(ctx, NULL, NULL, bytes_of(key, KEY_BYTES, "key"), iv))
        fail("key");
    if (!EVP_DecryptUpdate(ctx, NULL, &out_len, bytes_of(aad, AAD_BYTES, "aad"), AAD_BYTES))
        fail("aad");
    if (!EVP_DecryptUpdate(ctx, buf, &out_len, buf, len) || out_len != len)
        fail("decrypt");
    if (!EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, TAG_BYTES, bytes_of(tag, TAG_BYTES, "tag")))
        fail("set tag");
    int good = EVP_DecryptFinal_ex(ctx, tail, &out_len) > 0;
    EVP_CIPHER_CTX_free(ctx);
    return good;
}
