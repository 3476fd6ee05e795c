/* Key-exchange channel: reference model of the wire format, GCM and receive rules */
#ifndef KD_MODEL_KEX_H
#define KD_MODEL_KEX_H

#include <stdint.h>

/*
 * Byte order is wire order. A channel word is the four GCC bytes of one
 * frame (word 306 bytes 0-3), byte 0 first on the wire, and is passed as a
 * 32-bit value with byte 0 in bits 31:24, as on the kd_kex ports.
 *
 * A frame before stuffing is header (type, 0x00, length 16-bit big-endian,
 * sequence number 64-bit big-endian), ciphertext, 16-byte tag and FCS-32
 * sent least significant byte first. The GCM IV is the 32-bit channel
 * identifier followed by the sequence number, and the AAD is the header.
 *
 * Every function below has a DPI wrapper with the prefix kd_m_ (see
 * kd_model_pkg.sv). The wrappers take scalars only, so both kinds of
 * simulator build import them unchanged. Arrays travel through three
 * shared buffers, filled and read one byte a call: the key
 * (kd_m_kex_put_key), the input (kd_m_kex_put) and the output
 * (kd_m_kex_get, with the tag in kd_m_kex_get_tag). A wrapper reads the key
 * and input it needs when called and writes the output before it returns.
 */

#define KD_KEX_FLAG 0x7E
#define KD_KEX_ESC 0x7D
#define KD_KEX_ESC_XOR 0x20
#define KD_KEX_HDR_BYTES 12
#define KD_KEX_TAG_BYTES 16
#define KD_KEX_FCS_BYTES 4
#define KD_KEX_MAX_LEN 256
#define KD_KEX_MIN_FRAME (KD_KEX_HDR_BYTES + 1 + KD_KEX_TAG_BYTES + KD_KEX_FCS_BYTES)
#define KD_KEX_MAX_FRAME (KD_KEX_HDR_BYTES + KD_KEX_MAX_LEN + KD_KEX_TAG_BYTES + KD_KEX_FCS_BYTES)
#define KD_KEX_MAX_WIRE (2 * KD_KEX_MAX_FRAME)
#define KD_KEX_FCS_INIT 0xFFFFFFFFu
#define KD_KEX_FCS_GOOD 0xDEBB20E3u
#define KD_KEX_IDLE_WORD 0x7E7E7E7Eu

/* ---------------------------------------------------------------------------
 * Primitives
 *
 * kd_kex_fcs_step runs the reflected FCS-32 register over one byte (start
 * from KD_KEX_FCS_INIT). kd_kex_fcs returns the value sent: the register
 * over n bytes, complemented. Its bytes go out least significant first, and
 * the register run over the frame and those four bytes ends at
 * KD_KEX_FCS_GOOD.
 *
 * kd_kex_seal encrypts len (1..256) bytes and computes the full tag,
 * kd_kex_open decrypts and returns 1 when the tag matches. Both go through
 * OpenSSL's AES-256-GCM. kd_kex_hash_key gives H = E(K, 0^128).
 *
 * kd_kex_build_frame writes the unstuffed frame (header, ciphertext, tag,
 * FCS) and returns its length. kd_kex_stuff escapes 0x7E and 0x7D and
 * returns the stuffed length, with no flag added. kd_kex_encode does both
 * from a plaintext, with inject_tag inverting bit 0 of tag byte 0 as the
 * block's tag insertion does (the FCS is over the inverted tag).
 *
 * The ciphertext of any plaintext looks random, so a plaintext dense in
 * 0x7E and 0x7D barely stuffs. kd_kex_stuffing_plain returns the plaintext
 * whose ciphertext under that key, identifier and sequence number is 0x7E
 * where bit i mod 32 of pattern is set and 0x7D elsewhere, so every
 * ciphertext byte is escaped on the wire.
 * ------------------------------------------------------------------------- */
uint32_t kd_kex_fcs_step(uint32_t fcs, uint8_t byte);
uint32_t kd_kex_fcs(const uint8_t *p, int n);
void kd_kex_header(int type, int len, uint64_t seq, uint8_t hdr[KD_KEX_HDR_BYTES]);
void kd_kex_hash_key(const uint8_t key[32], uint8_t h[16]);
void kd_kex_seal(const uint8_t key[32], uint32_t id, uint64_t seq, int type, const uint8_t *plain,
                 int len, uint8_t *cipher, uint8_t tag[KD_KEX_TAG_BYTES]);
int kd_kex_open(const uint8_t key[32], uint32_t id, uint64_t seq, int type, const uint8_t *cipher,
                int len, const uint8_t tag[KD_KEX_TAG_BYTES], uint8_t *plain);
int kd_kex_build_frame(int type, uint64_t seq, const uint8_t *cipher, int len,
                       const uint8_t tag[KD_KEX_TAG_BYTES], uint8_t *frame);
int kd_kex_stuff(const uint8_t *frame, int n, uint8_t *wire);
int kd_kex_encode(const uint8_t key[32], uint32_t id, uint64_t seq, int type,
                  const uint8_t *plain, int len, int inject_tag, uint8_t *wire);
void kd_kex_stuffing_plain(const uint8_t key[32], uint32_t id, uint64_t seq, int type, int len,
                           uint32_t pattern, uint8_t *plain);

/* ---------------------------------------------------------------------------
 * Transmitter, one handle per direction
 *
 * It holds the key, the identifier, the next sequence number and a queue of
 * sent messages, and gives the byte stream of an ideal framer: flags while
 * idle, then each message stuffed, with exactly one flag between two queued
 * messages. A message starts after at least one flag. kd_kex_tx_send takes
 * the staged plaintext (kd_kex_tx_put) and returns KD_KEX_TX_OK or the
 * reason the block refuses it. The block's own placement of the first
 * message after idle depends on its word timing, so a line check should
 * parse the line rather than compare it with kd_kex_tx_byte.
 * ------------------------------------------------------------------------- */
#define KD_KEX_TX_OK 0
#define KD_KEX_TX_NO_KEY 1
#define KD_KEX_TX_BAD_LEN 2
#define KD_KEX_TX_SEQ_END 3
#define KD_KEX_TX_QUEUE_FULL 4

#define KD_KEX_TX_QUEUE 4

int kd_kex_tx_new(void);
void kd_kex_tx_reset(int handle);
void kd_kex_tx_set_id(int handle, uint32_t id);
void kd_kex_tx_load_key(int handle, const uint8_t key[32], uint64_t seq);
void kd_kex_tx_zeroize(int handle);
uint64_t kd_kex_tx_seq(int handle);
int kd_kex_tx_send(int handle, int type, const uint8_t *plain, int len, int inject_tag);
int kd_kex_tx_queued(int handle);
uint8_t kd_kex_tx_byte(int handle);

/* ---------------------------------------------------------------------------
 * Receiver and line monitor, one handle per direction
 *
 * kd_kex_rx_word takes one frame's channel word, or a gap marker (gap set,
 * the word ignored), and kd_kex_rx_byte one byte. They apply the deframer's
 * rules in byte order and queue one event per frame that ends:
 *
 *   bytes between flags   0: nothing, 1..32: LEN
 *   length field 0 or > 256: LEN at byte 3, then discard to the next flag
 *   more than 12 + length + 20 bytes: LEN at the extra byte, then discard
 *   closing flag early: LEN; bad FCS: FCS; 0x7D 0x7E or a gap inside: ABORT
 *   a gap or an abort outside a frame: nothing
 *
 * A frame with good length and FCS is FRAME when no key is loaded (a plain
 * line monitor). With a key (kd_kex_rx_load_key) it is REPLAY at sequence
 * number <= floor, TAG on a tag mismatch, and ACCEPTED with the plaintext
 * otherwise, which moves the floor. Jobs finish at once in the model, so the
 * early filter and the floor step coincide. Once a key has been loaded, a
 * zeroize leaves none, and every good frame is then KEY until the next load.
 * A key load or zeroize ends the frame in progress as KEY (OVERRUN when it
 * had no slot), and the receiver hunts for a flag after it.
 *
 * Slots are modelled only when kd_kex_rx_set_slots has given a count: a
 * frame whose first byte finds none free ends as OVERRUN whatever else is
 * wrong with it, an ACCEPTED frame keeps its slot until kd_kex_rx_release,
 * and every other end frees it. A zeroize frees every slot.
 *
 * kd_kex_rx_in_frame tells whether a frame is open (or being discarded), and
 * kd_kex_rx_frame_bytes how many unstuffed bytes of it have arrived.
 *
 * kd_kex_rx_next pops the oldest event into the current one and returns its
 * kind, or -1 when none is queued. The kd_kex_rx_ev_* calls describe the
 * current event. data holds the ciphertext (FRAME, REPLAY, TAG) or the
 * plaintext (ACCEPTED). raw holds the frame's bytes as they came from the
 * wire, stuffed, from the first byte after the opening flag up to and with
 * the byte that ended it, so a test can send it again. at is the index of
 * the ending byte in the stream (0 = first byte given). Counts per kind run
 * from the last reset.
 * ------------------------------------------------------------------------- */
#define KD_KEX_EV_FRAME 0
#define KD_KEX_EV_ACCEPTED 1
#define KD_KEX_EV_FCS 2
#define KD_KEX_EV_LEN 3
#define KD_KEX_EV_REPLAY 4
#define KD_KEX_EV_TAG 5
#define KD_KEX_EV_OVERRUN 6
#define KD_KEX_EV_ABORT 7
#define KD_KEX_EV_KEY 8
#define KD_KEX_EV_KINDS 9

int kd_kex_rx_new(void);
void kd_kex_rx_reset(int handle);
void kd_kex_rx_set_id(int handle, uint32_t id);
void kd_kex_rx_load_key(int handle, const uint8_t key[32], uint64_t floor);
void kd_kex_rx_zeroize(int handle);
uint64_t kd_kex_rx_floor(int handle);
void kd_kex_rx_set_slots(int handle, int free_slots);
void kd_kex_rx_release(int handle);
void kd_kex_rx_byte(int handle, uint8_t byte);
void kd_kex_rx_word(int handle, uint32_t word, int gap);
int kd_kex_rx_in_frame(int handle);
int kd_kex_rx_frame_bytes(int handle);
int kd_kex_rx_next(int handle);
int kd_kex_rx_pending(int handle);
int kd_kex_rx_ev_type(int handle);
int kd_kex_rx_ev_len(int handle);
uint64_t kd_kex_rx_ev_seq(int handle);
uint8_t kd_kex_rx_ev_data(int handle, int index);
uint8_t kd_kex_rx_ev_tag(int handle, int index);
int kd_kex_rx_ev_raw_len(int handle);
uint8_t kd_kex_rx_ev_raw(int handle, int index);
long long kd_kex_rx_ev_at(int handle);
long long kd_kex_rx_count(int handle, int kind);

#endif
