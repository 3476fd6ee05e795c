/* DPI wrappers of the primitives */
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

#include "kd_model.h"

/* A short open array stops the run, because the model would otherwise
 * read or write past its end and the check could pass on garbage. */
void *kd_dpi_array(const svOpenArrayHandle handle, int need, const char *who)
{
    static uint8_t empty;
    if (need == 0)
        return &empty;

    int size = svSize(handle, 1);
    void *base = svGetArrayPtr(handle);
    if (size < need || !base) {
        fprintf(stderr, "kd_model: %s needs %d elements, got %d\n", who, need, size);
        abort();
    }
    return base;
}

#define BYTES(h, n, who) ((uint8_t *)kd_dpi_array((h), (n), (who)))

void kd_m_rs_encode_cw(const svOpenArrayHandle cw)
{
    kd_rs_encode_cw(BYTES(cw, 255, "kd_m_rs_encode_cw"));
}

int kd_m_rs_decode_cw(const svOpenArrayHandle cw, int correct)
{
    return kd_rs_decode_cw(BYTES(cw, 255, "kd_m_rs_decode_cw"), correct);
}

void kd_m_rs_encode_row(const svOpenArrayHandle row)
{
    kd_rs_encode_row(BYTES(row, KD_M_ROW_BYTES, "kd_m_rs_encode_row"));
}

int kd_m_rs_decode_row(const svOpenArrayHandle row, int correct,
                       const svOpenArrayHandle cw_result)
{
    return kd_rs_decode_row(BYTES(row, KD_M_ROW_BYTES, "kd_m_rs_decode_row"), correct,
                            (int *)kd_dpi_array(cw_result, 16, "kd_m_rs_decode_row result"));
}

void kd_m_aes256_block(const svOpenArrayHandle key, const svOpenArrayHandle blk_in,
                       const svOpenArrayHandle blk_out)
{
    kd_aes256_block(BYTES(key, 32, "kd_m_aes256_block key"),
                    BYTES(blk_in, 16, "kd_m_aes256_block in"),
                    BYTES(blk_out, 16, "kd_m_aes256_block out"));
}

void kd_m_gcm_smf(const svOpenArrayHandle key, unsigned int aid, unsigned long long ctr,
                  const svOpenArrayHandle aad, const svOpenArrayHandle data,
                  const svOpenArrayHandle tag, int decrypt)
{
    kd_gcm_smf(BYTES(key, 32, "kd_m_gcm_smf key"), aid, ctr,
               BYTES(aad, KD_M_AAD_BYTES, "kd_m_gcm_smf aad"),
               BYTES(data, KD_M_SMF_PAY_BYTES, "kd_m_gcm_smf data"),
               BYTES(tag, 16, "kd_m_gcm_smf tag"), decrypt);
}

void kd_m_gcm_keystream(const svOpenArrayHandle key, unsigned int aid, unsigned long long ctr,
                        unsigned int block, const svOpenArrayHandle out)
{
    kd_gcm_keystream(BYTES(key, 32, "kd_m_gcm_keystream key"), aid, ctr, block,
                     BYTES(out, 16, "kd_m_gcm_keystream out"));
}

void kd_m_ghash(const svOpenArrayHandle h, const svOpenArrayHandle aad, int aad_len,
                const svOpenArrayHandle ct, int ct_len, const svOpenArrayHandle out)
{
    kd_ghash(BYTES(h, 16, "kd_m_ghash h"), BYTES(aad, aad_len, "kd_m_ghash aad"), aad_len,
             BYTES(ct, ct_len, "kd_m_ghash ct"), ct_len, BYTES(out, 16, "kd_m_ghash out"));
}

void kd_m_scramble(const svOpenArrayHandle frame)
{
    kd_scramble(BYTES(frame, KD_M_FRAME_BYTES, "kd_m_scramble"));
}

int kd_m_bip8(const svOpenArrayHandle frame)
{
    return kd_bip8(BYTES(frame, KD_M_FRAME_BYTES, "kd_m_bip8"));
}

/* transmit model */
int kd_m_tx_new(void)
{
    return kd_tx_new();
}

void kd_m_tx_reset(int handle)
{
    kd_tx_reset(handle);
}

void kd_m_tx_config(int handle, int secure, unsigned int aid)
{
    kd_tx_config(handle, secure, aid);
}

int kd_m_tx_load_key(int handle, int slot, const svOpenArrayHandle key, unsigned long long ctr)
{
    return kd_tx_load_key(handle, slot, BYTES(key, 32, "kd_m_tx_load_key"), ctr);
}

void kd_m_tx_select_slot(int handle, int slot)
{
    kd_tx_select_slot(handle, slot);
}

void kd_m_tx_zeroize(int handle)
{
    kd_tx_zeroize(handle);
}

unsigned long long kd_m_tx_counter(int handle, int slot)
{
    return kd_tx_counter(handle, slot);
}

int kd_m_tx_slot_active(int handle)
{
    return kd_tx_slot_active(handle);
}

int kd_m_tx_frame(int handle, const svOpenArrayHandle client, int sm_bei, int sm_bdi,
                  int break_word, const svOpenArrayHandle otu, const svOpenArrayHandle line)
{
    return kd_tx_frame(handle, BYTES(client, KD_M_FRAME_BYTES, "kd_m_tx_frame client"), sm_bei,
                       sm_bdi, break_word, BYTES(otu, KD_M_FRAME_BYTES, "kd_m_tx_frame otu"),
                       BYTES(line, KD_M_FRAME_BYTES, "kd_m_tx_frame line"));
}

void kd_m_tx_last_tag(int handle, const svOpenArrayHandle tag)
{
    kd_tx_last_tag(handle, BYTES(tag, 16, "kd_m_tx_last_tag"));
}

/* receive model */
int kd_m_rx_new(void)
{
    return kd_rx_new();
}

void kd_m_rx_reset(int handle)
{
    kd_rx_reset(handle);
}

void kd_m_rx_config(int handle, int secure, unsigned int aid, int ais_on_fail,
                    int mismatch_limit, int correct)
{
    kd_rx_config(handle, secure, aid, ais_on_fail, mismatch_limit, correct);
}

void kd_m_rx_load_key(int handle, int slot, const svOpenArrayHandle key,
                      unsigned long long floor)
{
    kd_rx_load_key(handle, slot, BYTES(key, 32, "kd_m_rx_load_key"), floor);
}

void kd_m_rx_zeroize(int handle)
{
    kd_rx_zeroize(handle);
}

void kd_m_rx_loss(int handle)
{
    kd_rx_loss(handle);
}

unsigned long long kd_m_rx_floor(int handle, int slot)
{
    return kd_rx_floor(handle, slot);
}

int kd_m_rx_state(int handle)
{
    return kd_rx_state(handle);
}

int kd_m_rx_frame(int handle, const svOpenArrayHandle line, const svOpenArrayHandle client,
                  const svOpenArrayHandle info)
{
    return kd_rx_frame(handle, BYTES(line, KD_M_FRAME_BYTES, "kd_m_rx_frame line"),
                       BYTES(client, KD_M_FRAME_BYTES, "kd_m_rx_frame client"),
                       (int *)kd_dpi_array(info, KD_RX_INFO_LEN, "kd_m_rx_frame info"));
}

/* lanes */
void kd_m_lanes_from_frame(const svOpenArrayHandle frame, int n, const svOpenArrayHandle lanes)
{
    kd_lanes_from_frame(BYTES(frame, KD_M_FRAME_BYTES, "kd_m_lanes_from_frame frame"), n,
                        (uint16_t *)kd_dpi_array(lanes, KD_M_LANE_WORDS * KD_M_LANES,
                                                 "kd_m_lanes_from_frame lanes"));
}

int kd_m_frame_from_lanes(const svOpenArrayHandle lanes, const svOpenArrayHandle frame)
{
    return kd_frame_from_lanes((uint16_t *)kd_dpi_array(lanes, KD_M_LANE_WORDS * KD_M_LANES,
                                                        "kd_m_frame_from_lanes lanes"),
                               BYTES(frame, KD_M_FRAME_BYTES, "kd_m_frame_from_lanes frame"));
}

/* TCM and trail trace, scalar arguments only, so every build takes them as they are */
int kd_m_tcm_new(void)
{
    return kd_tcm_new();
}

void kd_m_tcm_reset(int handle)
{
    kd_tcm_reset(handle);
}

void kd_m_tcm_config(int handle, int k, int tx_mode, int rx_mode, int dm_mode, int ais_en,
                     int bdi_en, int tim_act, int tim_mode)
{
    kd_tcm_config(handle, k, tx_mode, rx_mode, dm_mode, ais_en, bdi_en, tim_act, tim_mode);
}

void kd_m_tcm_layer_config(int handle, int layer, int tim_act, int tim_mode)
{
    kd_tcm_layer_config(handle, layer, tim_act, tim_mode);
}

void kd_m_tcm_tti_write(int handle, int table, int layer, int byte, int value)
{
    kd_tcm_tti_write(handle, table, layer, byte, value);
}

void kd_m_tcm_tti_validate(int handle, int table, int layer, int valid)
{
    kd_tcm_tti_validate(handle, table, layer, valid);
}

int kd_m_tcm_tti_read(int handle, int table, int layer, int byte)
{
    return kd_tcm_tti_read(handle, table, layer, byte);
}

void kd_m_tcm_inject_bip(int handle, int k)
{
    kd_tcm_inject_bip(handle, k);
}

int kd_m_tcm_dm_start(int handle, int k)
{
    return kd_tcm_dm_start(handle, k);
}

int kd_m_tcm_dm_result(int handle, int k)
{
    return kd_tcm_dm_result(handle, k);
}

void kd_m_tcm_rx_loss(int handle, int on)
{
    kd_tcm_rx_loss(handle, on);
}

void kd_m_tcm_rx_skip(int handle)
{
    kd_tcm_rx_skip(handle);
}

int kd_m_tcm_status(int handle, int k)
{
    return kd_tcm_status(handle, k);
}

long long kd_m_tcm_count(int handle, int k, int which)
{
    return kd_tcm_count(handle, k, which);
}

int kd_m_tcm_tti_status(int handle, int layer)
{
    return kd_tcm_tti_status(handle, layer);
}

int kd_m_tcm_ais_request(int handle)
{
    return kd_tcm_ais_request(handle);
}

int kd_m_tcm_expected_violations(int injections)
{
    return kd_tcm_expected_violations(injections);
}

int kd_m_tcm_field_pos(int k)
{
    return kd_tcm_field_pos(k);
}

int kd_m_tti_pos(int layer)
{
    return kd_tti_pos(layer);
}

void kd_m_tx_attach_tcm(int tx_handle, int tcm_handle)
{
    kd_tx_attach_tcm(tx_handle, tcm_handle);
}

void kd_m_rx_attach_tcm(int rx_handle, int tcm_handle)
{
    kd_rx_attach_tcm(rx_handle, tcm_handle);
}
