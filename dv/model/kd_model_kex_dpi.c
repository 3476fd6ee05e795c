/* DPI wrappers of the channel model, scalars only */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model_kex.h"

/* shared byte buffers: key, input and output with its tag */
static uint8_t kex_key[32];
static uint8_t kex_in[KD_KEX_MAX_WIRE + 2];
static uint8_t kex_out[KD_KEX_MAX_WIRE + 2];
static uint8_t kex_tag[KD_KEX_TAG_BYTES];

static int kex_index(int index, int limit, const char *who)
{
    if (index < 0 || index >= limit) {
        fprintf(stderr, "kd_model: %s index %d outside 0..%d\n", who, index, limit - 1);
        abort();
    }
    return index;
}

void kd_m_kex_put_key(int index, unsigned char value)
{
    kex_key[kex_index(index, 32, "kd_m_kex_put_key")] = value;
}

void kd_m_kex_put(int index, unsigned char value)
{
    kex_in[kex_index(index, (int)sizeof kex_in, "kd_m_kex_put")] = value;
}

unsigned char kd_m_kex_get(int index)
{
    return kex_out[kex_index(index, (int)sizeof kex_out, "kd_m_kex_get")];
}

unsigned char kd_m_kex_get_tag(int index)
{
    return kex_tag[kex_index(index, KD_KEX_TAG_BYTES, "kd_m_kex_get_tag")];
}

/* primitives on the buffers */
unsigned int kd_m_kex_fcs(int n)
{
    kex_index(n, (int)sizeof kex_in + 1, "kd_m_kex_fcs");
    return kd_kex_fcs(kex_in, n);
}

void kd_m_kex_hash_key(void)
{
    kd_kex_hash_key(kex_key, kex_out);
}

void kd_m_kex_seal(unsigned int id, unsigned long long seq, int type, int len)
{
    kd_kex_seal(kex_key, id, seq, type, kex_in, len, kex_out, kex_tag);
}

int kd_m_kex_open(unsigned int id, unsigned long long seq, int type, int len)
{
    uint8_t tag[KD_KEX_TAG_BYTES];
    memcpy(tag, kex_in + len, KD_KEX_TAG_BYTES);
    return kd_kex_open(kex_key, id, seq, type, kex_in, len, tag, kex_out);
}

int kd_m_kex_encode(unsigned int id, unsigned long long seq, int type, int len, int inject_tag)
{
    return kd_kex_encode(kex_key, id, seq, type, kex_in, len, inject_tag, kex_out);
}

void kd_m_kex_stuffing_plain(unsigned int id, unsigned long long seq, int type, int len,
                             unsigned int pattern)
{
    kd_kex_stuffing_plain(kex_key, id, seq, type, len, pattern, kex_out);
}

int kd_m_kex_stuff(int n)
{
    uint8_t frame[KD_KEX_MAX_FRAME];
    kex_index(n, KD_KEX_MAX_FRAME + 1, "kd_m_kex_stuff");
    memcpy(frame, kex_in, n);
    return kd_kex_stuff(frame, n, kex_out);
}

/* transmitter */
int kd_m_kex_tx_new(void)
{
    return kd_kex_tx_new();
}

void kd_m_kex_tx_reset(int handle)
{
    kd_kex_tx_reset(handle);
}

void kd_m_kex_tx_set_id(int handle, unsigned int id)
{
    kd_kex_tx_set_id(handle, id);
}

void kd_m_kex_tx_load_key(int handle, unsigned long long seq)
{
    kd_kex_tx_load_key(handle, kex_key, seq);
}

void kd_m_kex_tx_zeroize(int handle)
{
    kd_kex_tx_zeroize(handle);
}

unsigned long long kd_m_kex_tx_seq(int handle)
{
    return kd_kex_tx_seq(handle);
}

int kd_m_kex_tx_send(int handle, int type, int len, int inject_tag)
{
    return kd_kex_tx_send(handle, type, kex_in, len, inject_tag);
}

int kd_m_kex_tx_queued(int handle)
{
    return kd_kex_tx_queued(handle);
}

unsigned char kd_m_kex_tx_byte(int handle)
{
    return kd_kex_tx_byte(handle);
}

/* receiver */
int kd_m_kex_rx_new(void)
{
    return kd_kex_rx_new();
}

void kd_m_kex_rx_reset(int handle)
{
    kd_kex_rx_reset(handle);
}

void kd_m_kex_rx_set_id(int handle, unsigned int id)
{
    kd_kex_rx_set_id(handle, id);
}

void kd_m_kex_rx_load_key(int handle, unsigned long long floor)
{
    kd_kex_rx_load_key(handle, kex_key, floor);
}

void kd_m_kex_rx_zeroize(int handle)
{
    kd_kex_rx_zeroize(handle);
}

unsigned long long kd_m_kex_rx_floor(int handle)
{
    return kd_kex_rx_floor(handle);
}

void kd_m_kex_rx_set_slots(int handle, int free_slots)
{
    kd_kex_rx_set_slots(handle, free_slots);
}

void kd_m_kex_rx_release(int handle)
{
    kd_kex_rx_release(handle);
}

void kd_m_kex_rx_byte(int handle, unsigned char value)
{
    kd_kex_rx_byte(handle, value);
}

void kd_m_kex_rx_word(int handle, unsigned int word, int gap)
{
    kd_kex_rx_word(handle, word, gap);
}

int kd_m_kex_rx_in_frame(int handle)
{
    return kd_kex_rx_in_frame(handle);
}

int kd_m_kex_rx_frame_bytes(int handle)
{
    return kd_kex_rx_frame_bytes(handle);
}

int kd_m_kex_rx_next(int handle)
{
    return kd_kex_rx_next(handle);
}

int kd_m_kex_rx_pending(int handle)
{
    return kd_kex_rx_pending(handle);
}

int kd_m_kex_rx_ev_type(int handle)
{
    return kd_kex_rx_ev_type(handle);
}

int kd_m_kex_rx_ev_len(int handle)
{
    return kd_kex_rx_ev_len(handle);
}

unsigned long long kd_m_kex_rx_ev_seq(int handle)
{
    return kd_kex_rx_ev_seq(handle);
}

unsigned char kd_m_kex_rx_ev_data(int handle, int index)
{
    return kd_kex_rx_ev_data(handle, index);
}

unsigned char kd_m_kex_rx_ev_tag(int handle, int index)
{
    return kd_kex_rx_ev_tag(handle, index);
}

int kd_m_kex_rx_ev_raw_len(int handle)
{
    return kd_kex_rx_ev_raw_len(handle);
}

unsigned char kd_m_kex_rx_ev_raw(int handle, int index)
{
    return kd_kex_rx_ev_raw(handle, index);
}

long long kd_m_kex_rx_ev_at(int handle)
{
    return kd_kex_rx_ev_at(handle);
}

long long kd_m_kex_rx_count(int handle, int kind)
{
    return kd_kex_rx_count(handle, kind);
}
