/* TCM levels, delay measurement and trail trace of one instance */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"

#define ROW KD_M_ROW_BYTES

/* first byte of each level's field, TCM1 first */
static const int field_pos[KD_TCM_LEVELS] = {
    2 * ROW + 6, 2 * ROW + 3, 2 * ROW + 0, ROW + 10, ROW + 7, ROW + 4,
};

/* trail trace byte of each receive layer: SM, PM, TCM1..TCM6 */
static const int tti_pos[KD_TTI_LAYERS] = {
    7, 2 * ROW + 9, 2 * ROW + 6, 2 * ROW + 3, 2 * ROW + 0, ROW + 10, ROW + 7, ROW + 4,
};

struct kd_tcm_level {
    /* configuration */
    int tx_mode;
    int rx_mode;
    int dm_mode;
    int ais_en;
    int bdi_en;

    /* source */
    int inject;
    int iae_left;
    int dm_value;

    /* delay measurement */
    int dm_running;
    int dm_done;
    int dm_failed;
    int dm_seen;
    int dm_hold;
    int dm_frames;
    int dm_result;

    /* sink and monitor */
    int stat_last;
    int stat_run;
    int stat_accepted;
    int bdi_last;
    int bdi_run;
    int bdi;
    int biae_run;
    int biae;
    int violations;
    int dm_rx;
    long near_bip;
    long far_bei;
};

struct kd_tcm {
    struct kd_tcm_level level[KD_TCM_LEVELS];
    int tim_act[KD_TTI_LAYERS];
    int tim_mode[KD_TTI_LAYERS];

    /* tables: transmit by layer (PM unused), expected SAPI and DAPI */
    uint8_t tx_table[KD_TTI_LAYERS][64];
    int tx_valid[KD_TTI_LAYERS];
    uint8_t exp_table[KD_TTI_LAYERS][32];
    int exp_valid[KD_TTI_LAYERS];

    /* received trace per layer: the multiframe being collected and the accepted one */
    uint8_t collect[KD_TTI_LAYERS][64];
    uint8_t last_mf[KD_TTI_LAYERS][64];
    int next_byte[KD_TTI_LAYERS];
    int mf_equal[KD_TTI_LAYERS];
    uint8_t accepted[KD_TTI_LAYERS][64];
    int accepted_valid[KD_TTI_LAYERS];
    int tim[KD_TTI_LAYERS];
    int last_mfas;

    /* transmit side */
    uint8_t tx_bip[2];
    int tx_frames;

    /* receive side */
    uint8_t rx_bip[2];
    int rx_bip_frames;
    int loss;
    int skip_next;
};

static struct kd_tcm *tcm_inst[KD_TCM_MAX];

static struct kd_tcm *tcm_get(int handle)
{
    if (handle < 0 || handle >= KD_TCM_MAX || !tcm_inst[handle]) {
        fprintf(stderr, "kd_model: bad TCM handle %d\n", handle);
        abort();
    }
    return tcm_inst[handle];
}

static struct kd_tcm_level *level_get(struct kd_tcm *tcm, int k)
{
    if (k < 1 || k > KD_TCM_LEVELS) {
        fprintf(stderr, "kd_model: TCM level %d outside 1..6\n", k);
        abort();
    }
    return &tcm->level[k - 1];
}

int kd_tcm_new(void)
{
    for (int h = 0; h < KD_TCM_MAX; h++) {
        if (!tcm_inst[h]) {
            tcm_inst[h] = calloc(1, sizeof(struct kd_tcm));
            kd_tcm_reset(h);
            return h;
        }
    }
    fprintf(stderr, "kd_model: too many TCM models\n");
    abort();
}

/* A datapath reset clears state and validity. The table bytes survive, as RAM does. */
void kd_tcm_reset(int handle)
{
    struct kd_tcm *tcm = tcm_get(handle);
    uint8_t tx_table[KD_TTI_LAYERS][64];
    uint8_t exp_table[KD_TTI_LAYERS][32];
    memcpy(tx_table, tcm->tx_table, sizeof tx_table);
    memcpy(exp_table, tcm->exp_table, sizeof exp_table);
    memset(tcm, 0, sizeof *tcm);
    memcpy(tcm->tx_table, tx_table, sizeof tx_table);
    memcpy(tcm->exp_table, exp_table, sizeof exp_table);
    /* the first word after reset starts a break */
    for (int k = 0; k < KD_TCM_LEVELS; k++) {
        tcm->level[k].stat_accepted = tcm->level[k].stat_last = KD_STAT_IN_USE;
        tcm->level[k].iae_left = KD_TCM_IAE_FRAMES;
    }
    tcm->last_mfas = -1;
}

/* a level that starts checking forgets what it saw before */
static void level_rx_restart(struct kd_tcm_level *lv)
{
    lv->stat_last = lv->stat_accepted = KD_STAT_IN_USE;
    lv->stat_run = 0;
    lv->bdi_last = lv->bdi_run = lv->bdi = 0;
    lv->biae_run = lv->biae = 0;
    lv->violations = 0;
}

void kd_tcm_config(int handle, int k, int tx_mode, int rx_mode, int dm_mode, int ais_en,
                   int bdi_en, int tim_act, int tim_mode)
{
    struct kd_tcm *tcm = tcm_get(handle);
    struct kd_tcm_level *lv = level_get(tcm, k);
    int checked_before = lv->rx_mode == KD_TCM_MONITOR || lv->rx_mode == KD_TCM_SINK;
    if (lv->dm_running && (dm_mode & 3) != KD_DM_ORIGINATE) {
        lv->dm_running = 0;
        lv->dm_failed = 1;
    }
    lv->tx_mode = tx_mode & 1;
    lv->rx_mode = rx_mode & 3;
    lv->dm_mode = dm_mode & 3;
    lv->ais_en = ais_en & 1;
    lv->bdi_en = bdi_en & 1;
    tcm->tim_act[k + 1] = tim_act & 1;
    tcm->tim_mode[k + 1] = tim_mode & 3;
    if (!checked_before)
        level_rx_restart(lv);
}

void kd_tcm_layer_config(int handle, int layer, int tim_act, int tim_mode)
{
    struct kd_tcm *tcm = tcm_get(handle);
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        abort();
    tcm->tim_act[layer] = tim_act & 1;
    tcm->tim_mode[layer] = tim_mode & 3;
}

void kd_tcm_tti_write(int handle, int table, int layer, int byte, int value)
{
    struct kd_tcm *tcm = tcm_get(handle);
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        abort();
    if (table == KD_TTI_TX)
        tcm->tx_table[layer][byte & 63] = (uint8_t)value;
    else if (table == KD_TTI_EXPECTED)
        tcm->exp_table[layer][byte & 31] = (uint8_t)value;
}

void kd_tcm_tti_validate(int handle, int table, int layer, int valid)
{
    struct kd_tcm *tcm = tcm_get(handle);
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        abort();
    if (table == KD_TTI_TX)
        tcm->tx_valid[layer] = valid != 0;
    else if (table == KD_TTI_EXPECTED)
        tcm->exp_valid[layer] = valid != 0;
}

int kd_tcm_tti_read(int handle, int table, int layer, int byte)
{
    struct kd_tcm *tcm = tcm_get(handle);
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        abort();
    if (table == KD_TTI_TX)
        return tcm->tx_table[layer][byte & 63];
    if (table == KD_TTI_EXPECTED)
        return tcm->exp_table[layer][byte & 31];
    return tcm->accepted_valid[layer] ? tcm->accepted[layer][byte & 63] : -1;
}

void kd_tcm_inject_bip(int handle, int k)
{
    level_get(tcm_get(handle), k)->inject = 1;
}

int kd_tcm_dm_start(int handle, int k)
{
    struct kd_tcm_level *lv = level_get(tcm_get(handle), k);
    if (lv->dm_running || lv->dm_mode != KD_DM_ORIGINATE)
        return 0;
    lv->dm_value ^= 1;
    lv->dm_running = 1;
    lv->dm_done = lv->dm_failed = 0;
    lv->dm_seen = lv->dm_hold = 0;
    lv->dm_frames = -1;
    return 1;
}

int kd_tcm_dm_result(int handle, int k)
{
    struct kd_tcm_level *lv = level_get(tcm_get(handle), k);
    return lv->dm_done ? lv->dm_result : -1;
}

void kd_tcm_rx_loss(int handle, int on)
{
    tcm_get(handle)->loss = on != 0;
}

void kd_tcm_rx_skip(int handle)
{
    tcm_get(handle)->skip_next = 1;
}

static int level_checked(const struct kd_tcm_level *lv)
{
    return lv->rx_mode == KD_TCM_MONITOR || lv->rx_mode == KD_TCM_SINK;
}

static int stat_defect(int stat)
{
    return stat == KD_STAT_LTC || stat == KD_STAT_LCK || stat == KD_STAT_OCI ||
           stat == KD_STAT_AIS;
}

/* TIM reads 0 whenever the compare is off or a table is not valid */
static int tim_declared(const struct kd_tcm *tcm, int layer)
{
    return tcm->tim[layer] && tcm->tim_mode[layer] != 0 && tcm->exp_valid[layer] &&
           tcm->accepted_valid[layer];
}

static int level_tsf(const struct kd_tcm *tcm, int k)
{
    const struct kd_tcm_level *lv = &tcm->level[k];
    if (!level_checked(lv))
        return 0;
    return stat_defect(lv->stat_accepted) || (tim_declared(tcm, k + 2) && tcm->tim_act[k + 2]) ||
           tcm->loss;
}

int kd_tcm_status(int handle, int k)
{
    struct kd_tcm *tcm = tcm_get(handle);
    struct kd_tcm_level *lv = level_get(tcm, k);
    int status = 0;
    if (level_checked(lv)) {
        status |= (lv->stat_accepted == KD_STAT_LTC) << KD_TCM_ST_LTC;
        status |= (lv->stat_accepted == KD_STAT_AIS) << KD_TCM_ST_AIS;
        status |= (lv->stat_accepted == KD_STAT_LCK) << KD_TCM_ST_LCK;
        status |= (lv->stat_accepted == KD_STAT_OCI) << KD_TCM_ST_OCI;
        status |= (lv->stat_accepted == KD_STAT_IAE) << KD_TCM_ST_IAE;
        status |= lv->biae << KD_TCM_ST_BIAE;
        status |= lv->bdi << KD_TCM_ST_BDI;
        status |= level_tsf(tcm, k - 1) << KD_TCM_ST_TSF;
    }
    status |= tim_declared(tcm, k + 1) << KD_TCM_ST_TIM;
    status |= lv->dm_running << KD_TCM_ST_DM_RUNNING;
    status |= lv->dm_done << KD_TCM_ST_DM_DONE;
    status |= lv->dm_failed << KD_TCM_ST_DM_FAILED;
    return status;
}

long kd_tcm_count(int handle, int k, int which)
{
    struct kd_tcm_level *lv = level_get(tcm_get(handle), k);
    return which == KD_TCM_COUNT_BEI ? lv->far_bei : lv->near_bip;
}

int kd_tcm_tti_status(int handle, int layer)
{
    struct kd_tcm *tcm = tcm_get(handle);
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        abort();
    return tcm->accepted_valid[layer] | tim_declared(tcm, layer) << 1;
}

int kd_tcm_ais_request(int handle)
{
    struct kd_tcm *tcm = tcm_get(handle);
    for (int k = 0; k < KD_TCM_LEVELS; k++)
        if (tcm->level[k].rx_mode == KD_TCM_SINK && tcm->level[k].ais_en && level_tsf(tcm, k))
            return 1;
    return 0;
}

/* BIP-8 violations expected at a far sink for injections at this source */
int kd_tcm_expected_violations(int injections)
{
    /* every injection inverts the whole byte once, so each costs exactly eight */
    return 8 * injections;
}

/* ---------------------------------------------------------------------------
 * Transmit: the in-line stage after the security layer and SM insertion
 * ------------------------------------------------------------------------- */
void kd_tcm_tx_frame(int handle, uint8_t frame[KD_M_FRAME_BYTES], int break_start)
{
    struct kd_tcm *tcm = tcm_get(handle);
    uint8_t mfas = frame[6];
    uint8_t bip = kd_bip8(frame);
    uint8_t prev2 = tcm->tx_frames >= 2 ? tcm->tx_bip[0] : 0;

    /* trail trace byte of SM from the transmit table */
    frame[tti_pos[0]] = tcm->tx_valid[0] ? tcm->tx_table[0][mfas & 63] : 0;

    for (int k = 0; k < KD_TCM_LEVELS; k++) {
        struct kd_tcm_level *lv = &tcm->level[k];
        uint8_t *field = frame + field_pos[k];

        /* delay measurement bit k + 1, MSB first */
        uint8_t mask = (uint8_t)(0x80 >> k);
        int dm_bit = -1;
        if (lv->dm_mode == KD_DM_LOOPBACK)
            dm_bit = lv->dm_rx;
        else if (lv->dm_mode == KD_DM_ORIGINATE)
            dm_bit = lv->dm_value;
        if (dm_bit >= 0)
            frame[ROW + 2] = (uint8_t)((frame[ROW + 2] & ~mask) | (dm_bit ? mask : 0));
        if (lv->dm_running) {
            lv->dm_frames++;
            if (lv->dm_frames > KD_TCM_DM_LIMIT) {
                lv->dm_running = 0;
                lv->dm_failed = 1;
            }
        }

        if (!lv->tx_mode) {
            if (lv->iae_left > 0)
                lv->iae_left--;
            if (break_start >= 0)
                lv->iae_left = KD_TCM_IAE_FRAMES;
            continue;
        }
        /* 16 STAT bytes of 010 from a break start, in this frame when the field follows it */
        int field_word = k >= 3 ? 102 : 204;
        if (break_start >= 0 && field_word >= break_start)
            lv->iae_left = KD_TCM_IAE_FRAMES;
        int stat = lv->iae_left > 0 ? KD_STAT_IAE : KD_STAT_IN_USE;
        if (lv->iae_left > 0)
            lv->iae_left--;
        if (break_start >= 0 && field_word < break_start)
            lv->iae_left = KD_TCM_IAE_FRAMES;
        int bei = 0;
        if (lv->rx_mode == KD_TCM_SINK)
            bei = lv->stat_accepted == KD_STAT_IAE ? KD_BIAE : lv->violations;
        int bdi = lv->rx_mode == KD_TCM_SINK && lv->bdi_en && level_tsf(tcm, k);
        field[0] = tcm->tx_valid[k + 2] ? tcm->tx_table[k + 2][mfas & 63] : 0;
        field[1] = prev2 ^ (lv->inject ? 0xFF : 0x00);
        field[2] = (uint8_t)(bei << 4 | bdi << 3 | stat);
        lv->inject = 0;
    }

    tcm->tx_bip[0] = tcm->tx_bip[1];
    tcm->tx_bip[1] = bip;
    tcm->tx_frames++;
}

/* ---------------------------------------------------------------------------
 * Receive: the in-line stage after SM, ahead of the security layer
 * ------------------------------------------------------------------------- */
static void tti_receive(struct kd_tcm *tcm, int layer, uint8_t mfas, uint8_t value)
{
    int index = mfas & 63;
    if (index != tcm->next_byte[layer]) {
        /* a gap restarts both the multiframe and the count of equal ones */
        tcm->next_byte[layer] = index == 0 ? 0 : -1;
        tcm->mf_equal[layer] = 0;
        if (index != 0)
            return;
    }
    tcm->collect[layer][index] = value;
    tcm->next_byte[layer] = (index + 1) & 63;
    if (index != 63)
        return;

    if (tcm->mf_equal[layer] > 0 && memcmp(tcm->collect[layer], tcm->last_mf[layer], 64) == 0)
        tcm->mf_equal[layer]++;
    else
        tcm->mf_equal[layer] = 1;
    memcpy(tcm->last_mf[layer], tcm->collect[layer], 64);
    if (tcm->mf_equal[layer] < KD_TTI_ACCEPT)
        return;

    memcpy(tcm->accepted[layer], tcm->collect[layer], 64);
    tcm->accepted_valid[layer] = 1;
    int mode = tcm->tim_mode[layer];
    int mismatch = 0;
    int nonzero = 0;
    for (int i = 0; i < 32; i++) {
        if (!(mode & (i < 16 ? 1 : 2)))
            continue;
        mismatch |= tcm->accepted[layer][i] != tcm->exp_table[layer][i];
        nonzero |= tcm->accepted[layer][i] != 0;
    }
    tcm->tim[layer] = tcm->exp_valid[layer] && mode != 0 && mismatch && nonzero;
}

/* an unqualified frame restarts every layer's multiframe */
static void tti_break(struct kd_tcm *tcm)
{
    for (int layer = 0; layer < KD_TTI_LAYERS; layer++) {
        tcm->next_byte[layer] = -1;
        tcm->mf_equal[layer] = 0;
    }
}

int kd_tcm_rx_frame(int handle, uint8_t frame[KD_M_FRAME_BYTES])
{
    struct kd_tcm *tcm = tcm_get(handle);
    uint8_t bip = kd_bip8(frame);
    int qualified = !tcm->skip_next && !tcm->loss;
    int bip_ok = qualified && tcm->rx_bip_frames >= 2;
    tcm->skip_next = 0;

    if (!qualified) {
        tcm->rx_bip_frames = 0;
        tti_break(tcm);
        for (int k = 0; k < KD_TCM_LEVELS; k++) {
            struct kd_tcm_level *lv = &tcm->level[k];
            if (lv->dm_running) {
                lv->dm_running = 0;
                lv->dm_failed = 1;
            }
        }
    } else {
        uint8_t mfas = frame[6];
        for (int layer = 0; layer < KD_TTI_LAYERS; layer++)
            tti_receive(tcm, layer, mfas, frame[tti_pos[layer]]);
        tcm->last_mfas = mfas;

        for (int k = 0; k < KD_TCM_LEVELS; k++) {
            struct kd_tcm_level *lv = &tcm->level[k];
            const uint8_t *field = frame + field_pos[k];
            int dm_bit = frame[ROW + 2] >> (7 - k) & 1;

            /* the looped-back bit and the measurement read the raw DMti */
            lv->dm_rx = dm_bit;
            if (lv->dm_running) {
                if (dm_bit == lv->dm_value && !lv->dm_seen) {
                    lv->dm_seen = 1;
                    lv->dm_result = lv->dm_frames;
                    lv->dm_hold = 0;
                }
                if (lv->dm_seen) {
                    lv->dm_hold = dm_bit == lv->dm_value ? lv->dm_hold + 1 : 0;
                    if (lv->dm_hold == 0)
                        lv->dm_seen = 0;
                    if (lv->dm_hold >= KD_TCM_PERSIST) {
                        lv->dm_running = 0;
                        lv->dm_done = 1;
                    }
                }
            }

            if (!level_checked(lv)) {
                lv->violations = 0;
                continue;
            }

            /* BIP-8, skipped across a break and while the connection is not in use */
            lv->violations = 0;
            if (bip_ok && !stat_defect(lv->stat_accepted)) {
                lv->violations = __builtin_popcount(tcm->rx_bip[0] ^ field[1]);
                lv->near_bip += lv->violations;
            }

            /* BEI, BIAE and BDI, counted by the state before this frame */
            int bei = field[2] >> 4;
            if (!lv->biae && !stat_defect(lv->stat_accepted) && bei <= 8)
                lv->far_bei += bei;
            lv->biae_run = (bei == KD_BIAE) == lv->biae ? 0 : lv->biae_run + 1;
            if (lv->biae_run >= KD_TCM_PERSIST) {
                lv->biae = !lv->biae;
                lv->biae_run = 0;
            }
            int bdi = field[2] >> 3 & 1;
            lv->bdi_run = bdi == lv->bdi_last ? lv->bdi_run + 1 : 1;
            lv->bdi_last = bdi;
            if (lv->bdi_run >= KD_BDI_PERSIST)
                lv->bdi = bdi;

            /* STAT after three equal frames */
            int stat = field[2] & 7;
            lv->stat_run = stat == lv->stat_last ? lv->stat_run + 1 : 1;
            lv->stat_last = stat;
            if (lv->stat_run >= KD_TCM_PERSIST)
                lv->stat_accepted = stat;
        }
    }

    if (qualified) {
        tcm->rx_bip[0] = tcm->rx_bip[1];
        tcm->rx_bip[1] = bip;
        tcm->rx_bip_frames++;
    }

    /* toward the client: a sink's field becomes zeros */
    for (int k = 0; k < KD_TCM_LEVELS; k++)
        if (tcm->level[k].rx_mode == KD_TCM_SINK)
            memset(frame + field_pos[k], 0, 3);
    return qualified;
}

int kd_tcm_field_pos(int k)
{
    if (k < 1 || k > KD_TCM_LEVELS)
        return -1;
    return field_pos[k - 1];
}

int kd_tti_pos(int layer)
{
    if (layer < 0 || layer >= KD_TTI_LAYERS)
        return -1;
    return tti_pos[layer];
}
