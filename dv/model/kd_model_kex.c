/* Key-exchange channel: framing, FCS-32, GCM and the receive rules */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "kd_model.h"
#include "kd_model_kex.h"

#define KD_KEX_HANDLES 16
#define KD_KEX_EVENTS 64

/* primitives */
uint32_t kd_kex_fcs_step(uint32_t fcs, uint8_t byte)
{
    fcs ^= byte;
    for (int i = 0; i < 8; i++)
        fcs = (fcs >> 1) ^ (0xEDB88320u & (0u - (fcs & 1)));
    return fcs;
}

uint32_t kd_kex_fcs(const uint8_t *p, int n)
{
    uint32_t fcs = KD_KEX_FCS_INIT;
    for (int i = 0; i < n; i++)
        fcs = kd_kex_fcs_step(fcs, p[i]);
    return ~fcs;
}

void kd_kex_header(int type, int len, uint64_t seq, uint8_t hdr[KD_KEX_HDR_BYTES])
{
    hdr[0] = (uint8_t)type;
    hdr[1] = 0;
    hdr[2] = (uint8_t)(len >> 8);
    hdr[3] = (uint8_t)len;
    for (int i = 0; i < 8; i++)
        hdr[4 + i] = (uint8_t)(seq >> (56 - 8 * i));
}

static void make_iv(uint32_t id, uint64_t seq, uint8_t iv[12])
{
    for (int i = 0; i < 4; i++)
        iv[i] = (uint8_t)(id >> (24 - 8 * i));
    for (int i = 0; i < 8; i++)
        iv[4 + i] = (uint8_t)(seq >> (56 - 8 * i));
}

static void check_len(int len, const char *who)
{
    if (len < 1 || len > KD_KEX_MAX_LEN) {
        fprintf(stderr, "kd_model: %s length %d outside 1..256\n", who, len);
        abort();
    }
}

void kd_kex_hash_key(const uint8_t key[32], uint8_t h[16])
{
    static const uint8_t zero[16];
    kd_aes256_block(key, zero, h);
}

void kd_kex_seal(const uint8_t key[32], uint32_t id, uint64_t seq, int type, const uint8_t *plain,
                 int len, uint8_t *cipher, uint8_t tag[KD_KEX_TAG_BYTES])
{
    uint8_t iv[12], hdr[KD_KEX_HDR_BYTES];
    check_len(len, "kd_kex_seal");
    make_iv(id, seq, iv);
    kd_kex_header(type, len, seq, hdr);
    kd_gcm_encrypt(key, iv, hdr, KD_KEX_HDR_BYTES, plain, cipher, len, tag);
}

int kd_kex_open(const uint8_t key[32], uint32_t id, uint64_t seq, int type, const uint8_t *cipher,
                int len, const uint8_t tag[KD_KEX_TAG_BYTES], uint8_t *plain)
{
    uint8_t iv[12], hdr[KD_KEX_HDR_BYTES];
    int out_len = 0;
    int ok;
    check_len(len, "kd_kex_open");
    make_iv(id, seq, iv);
    kd_kex_header(type, len, seq, hdr);

    EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();
    if (!ctx || !EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), NULL, NULL, NULL) ||
        !EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL) ||
        !EVP_DecryptInit_ex(ctx, NULL, NULL, key, iv) ||
        !EVP_DecryptUpdate(ctx, NULL, &out_len, hdr, KD_KEX_HDR_BYTES) ||
        !EVP_DecryptUpdate(ctx, plain, &out_len, cipher, len) || out_len != len ||
        !EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, 16, (void *)tag)) {
        fprintf(stderr, "kd_model: OpenSSL channel decrypt failed\n");
        abort();
    }
    ok = EVP_DecryptFinal_ex(ctx, plain + len, &out_len) > 0;
    EVP_CIPHER_CTX_free(ctx);
    return ok;
}

int kd_kex_build_frame(int type, uint64_t seq, const uint8_t *cipher, int len,
                       const uint8_t tag[KD_KEX_TAG_BYTES], uint8_t *frame)
{
    int n = KD_KEX_HDR_BYTES;
    check_len(len, "kd_kex_build_frame");
    kd_kex_header(type, len, seq, frame);
    memcpy(frame + n, cipher, len);
    n += len;
    memcpy(frame + n, tag, KD_KEX_TAG_BYTES);
    n += KD_KEX_TAG_BYTES;
    uint32_t fcs = kd_kex_fcs(frame, n);
    for (int i = 0; i < 4; i++)
        frame[n++] = (uint8_t)(fcs >> (8 * i));
    return n;
}

int kd_kex_stuff(const uint8_t *frame, int n, uint8_t *wire)
{
    int w = 0;
    for (int i = 0; i < n; i++) {
        if (frame[i] == KD_KEX_FLAG || frame[i] == KD_KEX_ESC) {
            wire[w++] = KD_KEX_ESC;
            wire[w++] = frame[i] ^ KD_KEX_ESC_XOR;
        } else {
            wire[w++] = frame[i];
        }
    }
    return w;
}

int kd_kex_encode(const uint8_t key[32], uint32_t id, uint64_t seq, int type,
                  const uint8_t *plain, int len, int inject_tag, uint8_t *wire)
{
    uint8_t cipher[KD_KEX_MAX_LEN], tag[KD_KEX_TAG_BYTES], frame[KD_KEX_MAX_FRAME];
    kd_kex_seal(key, id, seq, type, plain, len, cipher, tag);
    if (inject_tag)
        tag[0] ^= 1;
    int n = kd_kex_build_frame(type, seq, cipher, len, tag, frame);
    return kd_kex_stuff(frame, n, wire);
}

void kd_kex_stuffing_plain(const uint8_t key[32], uint32_t id, uint64_t seq, int type, int len,
                           uint32_t pattern, uint8_t *plain)
{
    uint8_t zero[KD_KEX_MAX_LEN] = {0}, tag[KD_KEX_TAG_BYTES];
    kd_kex_seal(key, id, seq, type, zero, len, plain, tag);
    for (int i = 0; i < len; i++)
        plain[i] ^= (pattern >> (i % 32)) & 1 ? KD_KEX_FLAG : KD_KEX_ESC;
}

/* transmitter */
struct kex_tx {
    int used;
    uint8_t key[32];
    int key_valid;
    uint32_t id;
    uint64_t seq;
    uint8_t wire[KD_KEX_TX_QUEUE][KD_KEX_MAX_WIRE];
    int wire_len[KD_KEX_TX_QUEUE];
    int head;
    int count;
    int pos;       /* next byte of the head message, -1 outside one */
    int last_flag; /* the last byte sent was a flag, which can open a message */
};

static struct kex_tx tx_models[KD_KEX_HANDLES];

static struct kex_tx *tx_get(int handle)
{
    if (handle < 0 || handle >= KD_KEX_HANDLES || !tx_models[handle].used) {
        fprintf(stderr, "kd_model: bad channel transmit handle %d\n", handle);
        abort();
    }
    return &tx_models[handle];
}

int kd_kex_tx_new(void)
{
    for (int h = 0; h < KD_KEX_HANDLES; h++) {
        if (!tx_models[h].used) {
            memset(&tx_models[h], 0, sizeof tx_models[h]);
            tx_models[h].used = 1;
            tx_models[h].pos = -1;
            return h;
        }
    }
    fprintf(stderr, "kd_model: out of channel transmit handles\n");
    abort();
}

void kd_kex_tx_reset(int handle)
{
    struct kex_tx *t = tx_get(handle);
    memset(t, 0, sizeof *t);
    t->used = 1;
    t->pos = -1;
}

void kd_kex_tx_set_id(int handle, uint32_t id)
{
    tx_get(handle)->id = id;
}

void kd_kex_tx_load_key(int handle, const uint8_t key[32], uint64_t seq)
{
    struct kex_tx *t = tx_get(handle);
    memcpy(t->key, key, 32);
    t->key_valid = 1;
    t->seq = seq;
}

void kd_kex_tx_zeroize(int handle)
{
    struct kex_tx *t = tx_get(handle);
    memset(t->key, 0, 32);
    t->key_valid = 0;
    t->seq = 0;
    t->count = 0;
    t->pos = -1;
    t->last_flag = 0;
}

uint64_t kd_kex_tx_seq(int handle)
{
    return tx_get(handle)->seq;
}

int kd_kex_tx_send(int handle, int type, const uint8_t *plain, int len, int inject_tag)
{
    struct kex_tx *t = tx_get(handle);
    if (len < 1 || len > KD_KEX_MAX_LEN)
        return KD_KEX_TX_BAD_LEN;
    if (!t->key_valid)
        return KD_KEX_TX_NO_KEY;
    if (t->seq == UINT64_MAX)
        return KD_KEX_TX_SEQ_END;
    if (t->count == KD_KEX_TX_QUEUE)
        return KD_KEX_TX_QUEUE_FULL;
    int slot = (t->head + t->count) % KD_KEX_TX_QUEUE;
    t->wire_len[slot] = kd_kex_encode(t->key, t->id, t->seq, type, plain, len, inject_tag,
                                      t->wire[slot]);
    t->seq++;
    t->count++;
    return KD_KEX_TX_OK;
}

int kd_kex_tx_queued(int handle)
{
    return tx_get(handle)->count;
}

uint8_t kd_kex_tx_byte(int handle)
{
    struct kex_tx *t = tx_get(handle);
    if (t->pos < 0 && t->count && t->last_flag)
        t->pos = 0;
    if (t->pos < 0) {
        t->last_flag = 1;
        return KD_KEX_FLAG;
    }
    if (t->pos < t->wire_len[t->head]) {
        t->last_flag = 0;
        return t->wire[t->head][t->pos++];
    }

    /* closing flag, which opens the next queued message */
    t->head = (t->head + 1) % KD_KEX_TX_QUEUE;
    t->count--;
    t->pos = -1;
    t->last_flag = 1;
    return KD_KEX_FLAG;
}

/* receiver */
struct kex_event {
    int kind;
    int type;
    int len;
    uint64_t seq;
    uint8_t data[KD_KEX_MAX_LEN];
    uint8_t tag[KD_KEX_TAG_BYTES];
    int raw_len;
    uint8_t raw[KD_KEX_MAX_WIRE + 2];
    long long at;
};

/* hunting for a flag, after a flag, inside a frame, discarding to the next flag */
enum { RX_HUNT, RX_OPEN, RX_FRAME, RX_DISCARD };

struct kex_rx {
    int used;
    uint8_t key[32];
    int key_valid;
    int keyed;
    uint32_t id;
    uint64_t floor;
    int slots_on;
    int free_slots;
    int total_slots;
    int overrun;
    int state;
    int escape;
    int length;
    int count;
    uint8_t frame[KD_KEX_MAX_FRAME];
    int raw_len;
    uint8_t raw[KD_KEX_MAX_WIRE + 2];
    long long stream_at;
    struct kex_event events[KD_KEX_EVENTS];
    int ev_head;
    int ev_count;
    struct kex_event current;
    long long counts[KD_KEX_EV_KINDS];
};

static struct kex_rx rx_models[KD_KEX_HANDLES];

static struct kex_rx *rx_get(int handle)
{
    if (handle < 0 || handle >= KD_KEX_HANDLES || !rx_models[handle].used) {
        fprintf(stderr, "kd_model: bad channel receive handle %d\n", handle);
        abort();
    }
    return &rx_models[handle];
}

static void rx_clear(struct kex_rx *r)
{
    memset(r, 0, sizeof *r);
    r->used = 1;
    r->state = RX_HUNT;
}

int kd_kex_rx_new(void)
{
    for (int h = 0; h < KD_KEX_HANDLES; h++) {
        if (!rx_models[h].used) {
            rx_clear(&rx_models[h]);
            return h;
        }
    }
    fprintf(stderr, "kd_model: out of channel receive handles\n");
    abort();
}

void kd_kex_rx_reset(int handle)
{
    rx_clear(rx_get(handle));
}

void kd_kex_rx_set_id(int handle, uint32_t id)
{
    rx_get(handle)->id = id;
}

static void rx_key_drop(struct kex_rx *r);

void kd_kex_rx_load_key(int handle, const uint8_t key[32], uint64_t floor)
{
    struct kex_rx *r = rx_get(handle);
    rx_key_drop(r);
    memcpy(r->key, key, 32);
    r->key_valid = 1;
    r->keyed = 1;
    r->floor = floor;
}

void kd_kex_rx_zeroize(int handle)
{
    struct kex_rx *r = rx_get(handle);
    rx_key_drop(r);
    memset(r->key, 0, 32);
    r->key_valid = 0;
    r->floor = 0;
    r->free_slots = r->total_slots;
}

uint64_t kd_kex_rx_floor(int handle)
{
    return rx_get(handle)->floor;
}

void kd_kex_rx_set_slots(int handle, int free_slots)
{
    struct kex_rx *r = rx_get(handle);
    r->slots_on = 1;
    r->free_slots = free_slots;
    r->total_slots = free_slots;
}

void kd_kex_rx_release(int handle)
{
    struct kex_rx *r = rx_get(handle);
    if (r->slots_on)
        r->free_slots++;
}

static struct kex_event *rx_push(struct kex_rx *r, int kind)
{
    if (r->ev_count == KD_KEX_EVENTS) {
        fprintf(stderr, "kd_model: channel receive event queue full, events not read\n");
        abort();
    }
    struct kex_event *e = &r->events[(r->ev_head + r->ev_count) % KD_KEX_EVENTS];
    r->ev_count++;
    memset(e, 0, sizeof *e);
    e->kind = kind;
    e->at = r->stream_at;
    e->raw_len = r->raw_len;
    memcpy(e->raw, r->raw, r->raw_len);
    if (r->count >= 4) {
        e->type = r->frame[0];
        e->len = r->frame[2] << 8 | r->frame[3];
    }
    if (r->count >= KD_KEX_HDR_BYTES)
        for (int i = 0; i < 8; i++)
            e->seq = e->seq << 8 | r->frame[4 + i];
    r->counts[kind]++;
    return e;
}

/*
 * The frame in progress ends. An overrun frame is counted as such only at
 * its real end (flag, abort or gap), whatever else went wrong before, so a
 * rule that ends a frame early sends an overrun frame to discard instead.
 */
static void rx_end(struct kex_rx *r, int kind, int real_end)
{
    if (r->overrun && !real_end) {
        r->state = RX_DISCARD;
        return;
    }
    if (r->overrun)
        kind = KD_KEX_EV_OVERRUN;
    else if (r->slots_on && kind != KD_KEX_EV_ACCEPTED)
        r->free_slots++;
    rx_push(r, kind);
    r->overrun = 0;
}

/* closing flag of a frame whose length and FCS are good */
static void rx_complete(struct kex_rx *r)
{
    int len = r->length;
    const uint8_t *cipher = r->frame + KD_KEX_HDR_BYTES;
    const uint8_t *tag = cipher + len;
    uint64_t seq = 0;
    for (int i = 0; i < 8; i++)
        seq = seq << 8 | r->frame[4 + i];

    int kind = KD_KEX_EV_FRAME;
    uint8_t plain[KD_KEX_MAX_LEN];
    if (r->keyed && !r->key_valid) {
        kind = KD_KEX_EV_KEY;
    } else if (r->key_valid) {
        if (seq <= r->floor)
            kind = KD_KEX_EV_REPLAY;
        else if (!kd_kex_open(r->key, r->id, seq, r->frame[0], cipher, len, tag, plain))
            kind = KD_KEX_EV_TAG;
        else
            kind = KD_KEX_EV_ACCEPTED;
    }
    if (kind == KD_KEX_EV_ACCEPTED)
        r->floor = seq;
    if (r->slots_on && kind != KD_KEX_EV_ACCEPTED)
        r->free_slots++;
    struct kex_event *e = rx_push(r, kind);
    memcpy(e->data, kind == KD_KEX_EV_ACCEPTED ? plain : cipher, len);
    memcpy(e->tag, tag, KD_KEX_TAG_BYTES);
}

static void rx_closing_flag(struct kex_rx *r)
{
    if (r->overrun) {
        rx_end(r, KD_KEX_EV_OVERRUN, 1);
        return;
    }
    if (r->count < KD_KEX_MIN_FRAME || r->count < KD_KEX_HDR_BYTES + r->length + 20) {
        rx_end(r, KD_KEX_EV_LEN, 1);
        return;
    }
    uint32_t fcs = KD_KEX_FCS_INIT;
    for (int i = 0; i < r->count; i++)
        fcs = kd_kex_fcs_step(fcs, r->frame[i]);
    if (fcs != KD_KEX_FCS_GOOD) {
        rx_end(r, KD_KEX_EV_FCS, 1);
        return;
    }
    rx_complete(r);
}

/* one unstuffed byte of a frame, its first one included */
static void rx_data(struct kex_rx *r, uint8_t byte)
{
    if (r->count == 0) {
        r->overrun = 0;
        r->length = -1;
        if (r->slots_on) {
            if (r->free_slots > 0)
                r->free_slots--;
            else
                r->overrun = 1;
        }
    }
    if (r->length >= 0 && r->count == KD_KEX_HDR_BYTES + r->length + 20) {
        rx_end(r, KD_KEX_EV_LEN, 0);
        r->state = RX_DISCARD;
        return;
    }
    r->frame[r->count++] = byte;
    if (r->count == 4) {
        int length = r->frame[2] << 8 | r->frame[3];
        if (length == 0 || length > KD_KEX_MAX_LEN) {
            rx_end(r, KD_KEX_EV_LEN, 0);
            r->state = RX_DISCARD;
            return;
        }
        r->length = length;
    }
}

static void rx_open(struct kex_rx *r)
{
    r->state = RX_OPEN;
    r->escape = 0;
    r->count = 0;
    r->length = -1;
    r->raw_len = 0;
}

void kd_kex_rx_byte(int handle, uint8_t byte)
{
    struct kex_rx *r = rx_get(handle);

    if (r->state == RX_OPEN || r->state == RX_FRAME)
        if (r->raw_len < (int)sizeof r->raw)
            r->raw[r->raw_len++] = byte;

    switch (r->state) {
    case RX_HUNT:
        if (byte == KD_KEX_FLAG)
            rx_open(r);
        break;

    case RX_DISCARD:
        if (byte == KD_KEX_FLAG) {
            if (r->overrun)
                rx_end(r, KD_KEX_EV_OVERRUN, 1);
            rx_open(r);
        }
        break;

    case RX_OPEN:
    case RX_FRAME:
        if (r->escape && byte == KD_KEX_FLAG) {
            /* abort; its flag opens the next frame */
            if (r->count > 0)
                rx_end(r, KD_KEX_EV_ABORT, 1);
            rx_open(r);
        } else if (r->escape) {
            r->escape = 0;
            r->state = RX_FRAME;
            rx_data(r, byte ^ KD_KEX_ESC_XOR);
        } else if (byte == KD_KEX_FLAG) {
            if (r->count > 0)
                rx_closing_flag(r);
            rx_open(r);
        } else if (r->length >= 0 && r->count == KD_KEX_HDR_BYTES + r->length + 20) {
            /* a full frame takes nothing but its closing flag */
            rx_end(r, KD_KEX_EV_LEN, 0);
            r->state = RX_DISCARD;
        } else if (byte == KD_KEX_ESC) {
            r->escape = 1;
            r->state = RX_FRAME;
        } else {
            r->state = RX_FRAME;
            rx_data(r, byte);
        }
        break;
    }
    r->stream_at++;
}

/* a key load or zeroize meets the frame in progress */
static void rx_key_drop(struct kex_rx *r)
{
    if ((r->state == RX_FRAME && r->count > 0) || (r->state == RX_DISCARD && r->overrun))
        rx_end(r, KD_KEX_EV_KEY, 1);
    if (r->state == RX_FRAME || r->state == RX_DISCARD) {
        r->state = RX_HUNT;
        r->escape = 0;
        r->count = 0;
        r->raw_len = 0;
    }
}

void kd_kex_rx_word(int handle, uint32_t word, int gap)
{
    struct kex_rx *r = rx_get(handle);
    if (!gap) {
        for (int i = 0; i < 4; i++)
            kd_kex_rx_byte(handle, (uint8_t)(word >> (24 - 8 * i)));
        return;
    }

    /* a gap aborts a frame in progress and waits for a flag */
    if (r->state == RX_FRAME && r->count > 0)
        rx_end(r, KD_KEX_EV_ABORT, 1);
    else if (r->state == RX_DISCARD && r->overrun)
        rx_end(r, KD_KEX_EV_OVERRUN, 1);
    r->state = RX_HUNT;
    r->escape = 0;
    r->count = 0;
    r->raw_len = 0;
    r->stream_at += 4;
}

int kd_kex_rx_in_frame(int handle)
{
    struct kex_rx *r = rx_get(handle);
    return r->state == RX_FRAME || r->state == RX_DISCARD;
}

int kd_kex_rx_frame_bytes(int handle)
{
    struct kex_rx *r = rx_get(handle);
    return r->state == RX_FRAME ? r->count : 0;
}

int kd_kex_rx_next(int handle)
{
    struct kex_rx *r = rx_get(handle);
    if (!r->ev_count)
        return -1;
    r->current = r->events[r->ev_head];
    r->ev_head = (r->ev_head + 1) % KD_KEX_EVENTS;
    r->ev_count--;
    return r->current.kind;
}

int kd_kex_rx_pending(int handle)
{
    return rx_get(handle)->ev_count;
}

int kd_kex_rx_ev_type(int handle)
{
    return rx_get(handle)->current.type;
}

int kd_kex_rx_ev_len(int handle)
{
    return rx_get(handle)->current.len;
}

uint64_t kd_kex_rx_ev_seq(int handle)
{
    return rx_get(handle)->current.seq;
}

static int ev_index(int index, int limit, const char *who)
{
    if (index < 0 || index >= limit) {
        fprintf(stderr, "kd_model: %s index %d outside 0..%d\n", who, index, limit - 1);
        abort();
    }
    return index;
}

uint8_t kd_kex_rx_ev_data(int handle, int index)
{
    return rx_get(handle)->current.data[ev_index(index, KD_KEX_MAX_LEN, "kd_kex_rx_ev_data")];
}

uint8_t kd_kex_rx_ev_tag(int handle, int index)
{
    return rx_get(handle)->current.tag[ev_index(index, KD_KEX_TAG_BYTES, "kd_kex_rx_ev_tag")];
}

int kd_kex_rx_ev_raw_len(int handle)
{
    return rx_get(handle)->current.raw_len;
}

uint8_t kd_kex_rx_ev_raw(int handle, int index)
{
    struct kex_rx *r = rx_get(handle);
    return r->current.raw[ev_index(index, r->current.raw_len, "kd_kex_rx_ev_raw")];
}

long long kd_kex_rx_ev_at(int handle)
{
    return rx_get(handle)->current.at;
}

long long kd_kex_rx_count(int handle, int kind)
{
    return rx_get(handle)->counts[ev_index(kind, KD_KEX_EV_KINDS, "kd_kex_rx_count")];
}
