#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "tme_model.h"
#include "../../include/tme_edc_regs.h"

/* LIMITS AND FORMATS */
#define MAX_TAPS 31
#define MAX_P 128
#define MAX_NS 256
#define MAX_POS 8
#define REG_WORDS (0x1000 / 4)
#define HISTORY 1024  /* ingress samples kept for the FFE, power of two */
#define AF 20
#define B_W 10
#define BF 9
#define BIN_COUNT 64
#define HIST_W 21
#define NONE (-(1LL << 62))

#define AT_LOS_PORT 3
#define AT_RECEIVE 20
#define AT_OBS_EARLY 4
#define AT_OBS 19           /* from the cycle that the slicer cycle is counted from */
#define AT_THR_RELOAD 18
#define AT_PUBLISH 26
#define AT_THR_PUBLISH 40
#define AT_SLICER 17
#define THR_DROP_LAG 22
#define PUBLISH_LAG 24
#define THR_LAG 30
#define COMMIT_GAP 27
#define IN_FLIGHT_END 26
#define AT_TRAIN_STATUS 19
#define AT_DD_NOW 2         /* slicer cycle of a DD_NOW write after its completion */
#define DD_NOW_LAG (AT_SLICER - AT_DD_NOW + 1)
#define REGRESSOR_BACK 64   /* samples before a word that its gradient may read */
#define PRECOND_WINDOW 256  /* valid words per estimation window */
#define PRECOND_SAMPLES 8   /* estimation samples per word */
#define PRECOND_MAX 8191
#define PRECOND_UNITY 256
#define DEFERRED_MAX 512  /* the MLSE build defers a word from t_n + 11 to its slicer cycle */
#define RUN_CAP 0xFFFFu

/* START-POINT SEARCH REGISTERS */
#ifndef TME_EDC_SEARCH_OFFSET
#define TME_EDC_SEARCH_OFFSET            0x078u
#define TME_EDC_SEARCH_EN_MASK           0x00000001u
#define TME_EDC_SEARCH_EN_SHIFT          0
#define TME_EDC_SEARCH_POINTS_MASK       0x00000F00u
#define TME_EDC_SEARCH_POINTS_SHIFT      8
#define TME_EDC_SEARCH_HOLD_MASK         0xFFFF0000u
#define TME_EDC_SEARCH_HOLD_SHIFT        16
#define TME_EDC_SEARCH_STATUS_OFFSET     0x308u
#define TME_EDC_SP_OFFSET(q, k)          (0x400u + 16u * (unsigned)(q) + 4u * (unsigned)(k))
#endif
#ifndef TME_EDC_HIST_CTRL_OFFSET
#define TME_EDC_HIST_CTRL_OFFSET         0x218u
#define TME_EDC_HIST_CTRL_HOLD_MASK      0x00000001u
#define TME_EDC_HIST_CTRL_HELD_MASK      0x00000002u
#define TME_EDC_HIST_OFFSET(i)           (0x800u + 4u * (unsigned)(i))
#endif
#ifndef TME_EDC_STATUS_HIST_HELD_MASK
#define TME_EDC_STATUS_HIST_HELD_MASK    0x00000400u
#endif
#define HIST_INDEXES 512
#define ATC_MEAN_LAG 5      /* words from t_j + 22 at the slicer take the new level means */
#define AT_HIST_LAND 4      /* readback change after the word reaches the slicer */
#define ATC_QUEUE 512  /* the MLSE build keeps a word from its decision to its slicer cycle */
#define SEARCH_ENTRIES 8
#define SEARCH_SPAN 5       /* taps c-2 to c+2 */
#define SEARCH_HOLD_LOOP 26 /* loop delay of a point in words, plus one */
#define AT_SEARCH_STATUS 19
#define ATC_LEVEL_LAG 21    /* latest word whose levels a window clamp uses, after the closing word */
#define ATC_CLAMP_READY 22  /* cycles after the closing word when those words have all arrived */
#define LEVEL_HISTORY 256  /* the MLSE build marks words up to a window plus 17 cycles ahead */

#define FIELD(value, NAME) (((uint32_t)(value) & NAME##_MASK) >> NAME##_SHIFT)
#define PLACE(value, NAME) (((uint32_t)(value) << NAME##_SHIFT) & NAME##_MASK)

/* ARITHMETIC */
static int64_t floor_shift(int64_t value, int shift)
{
    if (shift <= 0)
        return value;
    if (shift >= 63)
        return value < 0 ? -1 : 0;
    if (value >= 0)
        return value >> shift;
    return -((-value + ((INT64_C(1) << shift) - 1)) >> shift);
}

static int64_t shift_left(int64_t value, int shift)
{
    return value * (INT64_C(1) << shift);
}

static int64_t saturate(int64_t value, int width)
{
    int64_t high = (INT64_C(1) << (width - 1)) - 1;
    int64_t low = -(INT64_C(1) << (width - 1));
    if (value > high)
        return high;
    if (value < low)
        return low;
    return value;
}

static int sign_of(int64_t value)
{
    return (value > 0) - (value < 0);
}

static int parity(uint32_t value)
{
    int bit = 0;
    while (value) {
        bit ^= 1;
        value &= value - 1;
    }
    return bit;
}

static int mask_width(uint32_t mask, int shift)
{
    uint32_t bits = mask >> shift;
    int width = 0;
    while (bits) {
        width++;
        bits >>= 1;
    }
    return width;
}

static int64_t sign_extend(uint32_t value, int width)
{
    uint32_t sign = 1u << (width - 1);
    uint32_t field = width >= 32 ? value : value & ((1u << width) - 1u);
    return (int64_t)(int32_t)(field ^ sign) - (int64_t)sign;
}

/* Signed value into a register field, sign-extended to the field width. */
static uint32_t place_signed(int64_t value, uint32_t mask, int shift)
{
    return ((uint32_t)value << shift) & mask;
}

static int64_t field_signed(uint32_t reg, uint32_t mask, int shift)
{
    return sign_extend((reg & mask) >> shift, mask_width(mask, shift));
}

/* A signed field is legal when it is the sign extension of a width-bit value. */
static int signed_field_legal(uint32_t reg, uint32_t mask, int shift, int width)
{
    int64_t value = field_signed(reg, mask, shift);
    return value >= -(INT64_C(1) << (width - 1)) && value < (INT64_C(1) << (width - 1));
}

/* GROWING ARRAYS */
struct vector {
    void *data;
    size_t size;  /* bytes per element */
    size_t head;
    size_t count;
    size_t capacity;
};

static void vector_init(struct vector *vec, size_t size)
{
    free(vec->data);
    memset(vec, 0, sizeof *vec);
    vec->size = size;
}

static void *vector_at(struct vector *vec, size_t index)
{
    return (char *)vec->data + (vec->head + index) * vec->size;
}

static void *vector_push(struct vector *vec)
{
    if (vec->head + vec->count == vec->capacity) {
        if (vec->head > vec->capacity / 2) {
            memmove(vec->data, vector_at(vec, 0), vec->count * vec->size);
            vec->head = 0;
        } else {
            size_t capacity = vec->capacity ? 2 * vec->capacity : 64;
            void *data = realloc(vec->data, capacity * vec->size);
            if (!data)
                abort();
            vec->data = data;
            vec->capacity = capacity;
        }
    }
    vec->count++;
    return vector_at(vec, vec->count - 1);
}

static void vector_pop_front(struct vector *vec)
{
    vec->head++;
    vec->count--;
    if (vec->count == 0)
        vec->head = 0;
}

static void vector_clear(struct vector *vec)
{
    vec->head = 0;
    vec->count = 0;
}

/* MODEL STATE */
struct config {
    int pam4, alg, adapt_ffe, adapt_tap, adapt_lvl, atc_en;
    int step_ffe, step_tap, step_lvl, leak;
    int gear_en, gear_start, gear_words;
    int nact, cursor, npos;
    int pos[MAX_POS];
    int eth;
    int level[4];
    int thr[3];
    int tap_init;
    int dc_en, dc_shift, gain;
    int los_mag, los_win;
    int64_t los_assert, los_deassert;
    int atc_win, atc_bin, atc_smooth, atc_step;
    int atc_label, atc_dd, atc_margin;
    int coef_init[MAX_TAPS];
    int train_en, hold, lock_run, train_words;
    uint32_t poly;
    int relock_win, relock_limit;
    int search_en, search_points, search_hold;
    int sp[SEARCH_ENTRIES][SEARCH_SPAN];
    int spb[SEARCH_ENTRIES];
    int snr_en, snr_win, pe_margin;
    int table_init[4][4];
};

struct adaptive {
    int coef[MAX_TAPS];
    int tap;
    int level[4];
    int point;  /* start point of the latest load */
    int table[4][4];
};

struct publish {
    long long cycle;  /* word cycle in the consumer queue, publish cycle in the snapshot queue */
    long long generation;
    struct adaptive state;
    long long word;   /* index of the publishing word since rst_n */
};

struct thr_change {
    long long cycle;
    int thr[3];
    int window;  /* a threshold-control publish, raises the window interrupt */
};

struct los_change {
    long long cycle;
    int value;
};

/* Training view of one word of a block */
struct block_word {
    int uses_ref;       /* compared against the generator */
    int lock;           /* seeds the generator */
    int restart;        /* clears the checker before its bits */
    int offset, count;  /* its bits in rx_bits */
    uint32_t poly;
    long long add_cycle;  /* counters take its bits at the end of this cycle */
};

struct block {
    long long cycle;
    uint32_t bits[8];
    int epoch;
    long long set_word;  /* word whose publish the block uses, -1 for the state held at the epoch start */
    int words;
    struct block_word word[2];
};

#define BLOCK_LOG 64

/* A word on the early or the decided observation port */
struct obs_word {
    long long cycle;
    int pam4;
    int16_t samples[MAX_NS];
    int8_t decisions[MAX_P];
};

/* Changes of STATUS[7:6], the PRBS counters and their interrupts; -1 keeps a bit */
struct train_change {
    long long cycle;
    int locked;
    int training;
    uint32_t irq;
    uint32_t errors;
    uint32_t bits;
};

/* A word whose error word to adaptation waits for DD_NOW writes that reach the
   slicer with it. Adaptation order is word order, so an epoch start waits too. */
struct pending_word {
    long long cycle;
    long long n;
    long long generation;
    struct config cfg;
    int flagged, reload_ffe, reload_lvl, restart, restart_seen;
    int gear_arm;
    int freeze;
    int uses_ref;
    int point, point_match, locked_before, locked_after, lock_event, loss_event;
    int atc_slot;
    int previous, ref_previous;
    int decision[MAX_P];
    int ref_symbol[MAX_P];
    int64_t error[MAX_P];
    int64_t ref_error[MAX_P];
    int regressor[REGRESSOR_BACK + MAX_NS];
    int filtered[REGRESSOR_BACK + MAX_NS];
};

struct visible {
    uint32_t reg[REG_WORDS];  /* CTRL, interrupts, shadow registers */
    int pending;
    int in_flight;
    int los;
    int rst_low;
    int epoch;
    int snap_done;
    struct adaptive snap;
    int snap_thr[3];
    int locked;
    int training;
    uint32_t prbs_errors;
    uint32_t prbs_bits;
    uint32_t search_status;
    uint32_t gear_status;
    int hist_held;
};

/* Start-point search state, in word order at the slicer */
struct search_state {
    int cur, count, tried, last, fresh, pending;
    int prev_lock, prev_loss, prev_search, prev_point;
    int lock_load_cur;  /* current point just before the latest lock load */
};

struct search_change {
    long long cycle;
    uint32_t value;
};

struct level_mark {
    long long cycle;
    int level[4];
};

/* A word on its way to threshold control at the slicer */
struct atc_word {
    long long cycle;
    long long generation;
    struct config cfg;
    int flagged, reload_thr, freeze;
    int held, resolved;
    int labelled;
    int level[4];
    int64_t x[MAX_P];
    int8_t d[MAX_P];
    int8_t label[MAX_P];
    int8_t adapt_symbol[MAX_P];  /* as sent to adaptation, filled when resolved */
    int32_t adapt_error[MAX_P];
};

struct hist_image {
    long long cycle;
    uint32_t word[HIST_INDEXES];
};

struct staged_write {
    int index;
    uint32_t value;
};

static struct {
    int ready;

    /* parameters */
    int p, ntaps, adc_w, coef_w, sps, max_pos;
    int ns, y_w, cf, ds, dsym;

    /* cycle and resets */
    int started;
    long long now;
    int rst_n, presetn;
    int presetn_before;  /* presetn of the previous cycle */

    /* register side */
    struct visible cur;   /* during the current cycle */
    struct visible view;  /* during the previous cycle, returned by reads */
    uint32_t reset_image[REG_WORDS];
    int reload_ffe, reload_lvl;
    int irq_line;
    long long take_cycle;
    long long flag_end;  /* last cycle of the flag in flight */
    long long snap_at;
    struct staged_write staged[4];
    int staged_count;
    uint32_t staged_clear;
    int staged_go, staged_go_ffe, staged_go_lvl, staged_snap;
    int took;
    uint32_t events;
    struct adaptive latest;  /* latest publish since rst_n */
    int slicer_thr[3];

    /* datapath */
    struct config reset_cfg;
    struct config cfg;
    long long generation;
    long long words;
    long long last_take;
    int nrz_second;
    int64_t dc;
    int los_state;
    int64_t los_count;
    int los_words;
    int carry;
    int u[HISTORY];
    int64_t w[MAX_TAPS];
    int64_t wb;
    int64_t wl[4];
    struct adaptive consumer;
    long long consumer_word;
    int block_epoch;
    long long block_set_word;
    struct block block_log[BLOCK_LOG];  /* recent blocks by output cycle */
    int block_log_next;
    int block_thr[3];
    int decision_thr[3];  /* held by the blocks until a result of their own epoch */
    uint32_t block_bits[8];
    int block_words;
    struct block_word block_word[2];
    struct block popped;  /* latest block taken by tme_model_pop_block */
    int block_open;       /* an NRZ word at the slicer waits for the second word of its block */

    /* preconditioner */
    int f[HISTORY];               /* filtered stream by sample index */
    int precond_h[3];             /* in effect for the latest word */
    int precond_closed[2][3];     /* from the last two windows, by window parity */
    int64_t precond_sum[3];
    long long precond_count;      /* valid words since the estimation restarted, less one */
    int64_t last_error[MAX_P];    /* error word of the previous word at adaptation */

    /* threshold control */
    int atc_open, atc_open_before, atc_kind, atc_opened_labelled;
    int64_t atc_symbols;
    uint32_t below[3][BIN_COUNT], above[3][BIN_COUNT];
    int occupied[3];
    long long atc_last_close, atc_busy_from, atc_busy_until, atc_last_counted;
    long long atc_closes, atc_labelled_closes, atc_switches, atc_counted_words;
    long long last_flag_arrival;
    int atc_close_valid, atc_close_thr[3], atc_close_level[4];
    int64_t level_error_sum[4];   /* S_l of the open window */
    int level_mean[4];            /* D_l in use */
    int level_mean_next[4];
    long long level_mean_from;    /* arrival cycle of the first word that uses level_mean_next */
    struct atc_word atc_queue[ATC_QUEUE];
    int atc_queue_head, atc_queue_count;
    uint32_t hist_live[HIST_INDEXES];
    struct hist_image hist_version[4];    /* latest contents by first cycle, for reads two cycles back */
    int hist_versions;
    int held_next;
    long long held_cycle[4];
    int held_value[4];
    int atc_result;        /* not yet taken by a block */
    int atc_result_slicer; /* not yet taken by the slicer */
    long long atc_result_cycle;
    long long atc_result_generation;
    int atc_result_thr[3];

    /* PRBS checker and generator, at word arrival */
    uint32_t check_history;  /* bit k-1 is the decided bit k places back */
    uint32_t check_run;
    int check_locked;
    int gen_active;
    uint32_t gen_state;
    int gen_last_symbol;
    long long ref_first, ref_last;
    int window_words;
    int64_t window_errors;
    long long restart_cycle;
    long long locks, losses;
    long long total_errors, total_bits;

    /* training end, in word order at the slicer */
    long long trained_words;
    int count_ended;
    long long restart_slicer;
    long long restart_ahead;  /* slicer cycle of the latest restart, at arrival */
    long long dd_now_cycle;
    struct pending_word deferred[DEFERRED_MAX];
    int deferred_head, deferred_count;

    /* start-point search, in word order at the slicer */
    struct search_state search;
    int gear_armed, gear_offset, gear_count;
    struct vector gear_queue;      /* struct search_change, GEAR_STATUS values */
    int owner_point;
    long long search_loads;
    int lock_event, loss_event;

    /* levels at the slicer for the threshold clamp */
    struct level_mark level_marks[LEVEL_HISTORY];
    int level_mark_count;
    int atc_result_clamp;
    int atc_result_pam4;

    /* queues */
    struct vector consumer_queue;  /* struct publish, by word cycle */
    struct vector publish_queue;   /* struct publish, by publish cycle */
    struct vector thr_queue;       /* struct thr_change */
    struct vector los_queue;       /* struct los_change */
    struct vector block_queue;     /* struct block */
    struct vector train_queue;     /* struct train_change */
    struct vector search_queue;    /* struct search_change */
    struct vector hist_queue;      /* struct hist_image */
    struct vector obs_early_queue; /* struct obs_word, samples only */
    struct vector obs_queue;       /* struct obs_word */

    /* measurements */
    struct vector errors;      /* int16_t per decided symbol */
    struct vector decisions;   /* int8_t per decided symbol */
    struct vector true_errors; /* int32_t per decided symbol against the transmitted symbol */
    struct vector gain_scale;  /* float per decided symbol, nominal over used outer level swing */
    struct vector inputs;      /* int16_t slicer input per decided symbol */
    struct vector transmitted; /* int8_t per transmitted symbol */
} m;

#include "tme_model_monitor.inc"

/* A word between its arrival and the slicer */
#define NOT_YET (INT64_MAX / 4)

struct word_record {
    long long n;
    long long t;
    long long slicer;  /* slicer cycle, NOT_YET until the decisions are complete */
    long long generation;
    struct config cfg;
    int block_start, flagged, reload_ffe, reload_lvl, mod_change, train_restart, gear_arm, freeze;
    int point;           /* start point of its FFE coefficients */
    int table_point;     /* MLSE build: start point of its table */
    int point_match;     /* MLSE build: table from a publish, and of the same point */
    int block_epoch;     /* epoch and publishing word of the block it starts */
    long long set_word;
    int taken, bank;
    int table[4][4];
    int64_t y[MAX_P];
    int has_symbols;
    int symbols[MAX_P];
    int regressor[REGRESSOR_BACK + MAX_NS];
    int filtered[REGRESSOR_BACK + MAX_NS];
};

static void build_reset_image(void);
static void decode_config(const uint32_t *img, struct config *cfg);
static void register_reset(void);
static void datapath_reset(void);
static void initial_state(const struct config *cfg, struct adaptive *state);

/* MLSE BUILD */
#include "tme_model_mlse.c"

/* REGISTER IMAGES */
static int reg_index(unsigned addr)
{
    return (int)(addr / 4u);
}

static int scaled(int value)
{
    return value * (1 << m.adc_w) / 256;
}

static int default_pos(int i)
{
    return i < m.max_pos ? i * m.p / m.max_pos : 0;
}

static void build_reset_image(void)
{
    uint32_t *img = m.reset_image;
    int cursor = (m.ntaps - 1) / 2;
    memset(img, 0, sizeof m.reset_image);
    img[reg_index(TME_EDC_MODE_OFFSET)] = PLACE(1, TME_EDC_MODE_PAM4) | PLACE(TME_EDC_ALG_LMS, TME_EDC_MODE_ALG) |
        PLACE(1, TME_EDC_MODE_ADAPT_FFE) | PLACE(1, TME_EDC_MODE_ADAPT_TAP) | PLACE(1, TME_EDC_MODE_ADAPT_LVL);
    img[reg_index(TME_EDC_STEP_OFFSET)] = PLACE(10, TME_EDC_STEP_FFE) | PLACE(10, TME_EDC_STEP_TAP) |
        PLACE(10, TME_EDC_STEP_LVL);
    img[reg_index(TME_EDC_GEAR_OFFSET)] = PLACE(256, TME_EDC_GEAR_WORDS);
    img[reg_index(TME_EDC_FFE_OFFSET)] = PLACE(m.ntaps, TME_EDC_FFE_NACT) | PLACE(cursor, TME_EDC_FFE_CURSOR);
    img[reg_index(TME_EDC_NPOS_OFFSET)] = PLACE(m.max_pos, TME_EDC_NPOS_NPOS);
    for (int i = 0; i < MAX_POS; i++)
        img[reg_index(TME_EDC_POS_OFFSET(i))] |= ((uint32_t)default_pos(i) << TME_EDC_POS_SHIFT(i)) &
            TME_EDC_POS_MASK(i);
    img[reg_index(TME_EDC_ETH_OFFSET)] = PLACE(64, TME_EDC_ETH_E_TH);
    const int level[4] = {-384, -128, 128, 384};
    const int thr[3] = {-256, 0, 256};
    for (int i = 0; i < 4; i++)
        img[reg_index(TME_EDC_LEVEL_OFFSET(i))] |= place_signed(scaled(level[i]), TME_EDC_HALF_MASK(i),
            TME_EDC_HALF_SHIFT(i));
    for (int i = 0; i < 3; i++)
        img[reg_index(TME_EDC_THR_OFFSET(i))] |= place_signed(scaled(thr[i]), TME_EDC_HALF_MASK(i),
            TME_EDC_HALF_SHIFT(i));
    img[reg_index(TME_EDC_DC_OFFSET)] = PLACE(1, TME_EDC_DC_EN) | PLACE(12, TME_EDC_DC_SHIFT);
    img[reg_index(TME_EDC_GAIN_OFFSET)] = PLACE(64, TME_EDC_GAIN_GAIN);
    img[reg_index(TME_EDC_LOS_CFG_OFFSET)] = PLACE(16, TME_EDC_LOS_CFG_MAG) | PLACE(16, TME_EDC_LOS_CFG_WIN);
    img[reg_index(TME_EDC_LOS_ASSERT_OFFSET)] = PLACE(16, TME_EDC_LOS_ASSERT_COUNT);
    img[reg_index(TME_EDC_LOS_DEASSERT_OFFSET)] = PLACE(64, TME_EDC_LOS_DEASSERT_COUNT);
    img[reg_index(TME_EDC_ATC_OFFSET)] = PLACE(16, TME_EDC_ATC_WIN) | PLACE(2, TME_EDC_ATC_BIN) |
        PLACE(1, TME_EDC_ATC_SMOOTH) | PLACE(8, TME_EDC_ATC_STEP);
    img[reg_index(TME_EDC_COEF_INIT_OFFSET(cursor))] = place_signed(1 << m.cf, TME_EDC_COEF_INIT_VALUE_MASK,
        TME_EDC_COEF_INIT_VALUE_SHIFT);
    img[reg_index(TME_EDC_TRAIN_OFFSET)] = PLACE(1, TME_EDC_TRAIN_HOLD) | PLACE(64, TME_EDC_TRAIN_LOCK_RUN) |
        PLACE(4096, TME_EDC_TRAIN_WORDS);
    img[reg_index(TME_EDC_PRBS_POLY_OFFSET)] = TME_EDC_PRBS_POLY_PRBS31;
    img[reg_index(TME_EDC_RELOCK_OFFSET)] = PLACE(16, TME_EDC_RELOCK_WIN) | PLACE(400, TME_EDC_RELOCK_LIMIT);

    /* start points */
    img[reg_index(TME_EDC_SEARCH_OFFSET)] = PLACE(6, TME_EDC_SEARCH_POINTS) | PLACE(64, TME_EDC_SEARCH_HOLD);
    for (int q = 0; q < SEARCH_ENTRIES; q++) {
        static const int table[6][SEARCH_SPAN + 1] = {
            {0, 0, 1024, 0, 0, 0},
            {312, -802, 1355, 1624, -575, 464},
            {19, -146, 1083, 149, -22, 144},
            {46, -250, 1210, 242, -52, 212},
            {105, -431, 1397, 390, -118, 300},
            {-57, -166, 1719, 71, -30, 432},
        };
        const int *entry = table[q < 6 ? q : 0];
        int value[SEARCH_SPAN];
        for (int d = 0; d < SEARCH_SPAN; d++)
            value[d] = (int)floor_shift(entry[d], 12 - m.coef_w);
        img[reg_index(TME_EDC_SP_OFFSET(q, 0))] = place_signed(value[0], TME_EDC_HALF_MASK(0), 0) |
            place_signed(value[1], TME_EDC_HALF_MASK(1), 16);
        img[reg_index(TME_EDC_SP_OFFSET(q, 1))] = place_signed(value[2], TME_EDC_HALF_MASK(0), 0) |
            place_signed(value[3], TME_EDC_HALF_MASK(1), 16);
        img[reg_index(TME_EDC_SP_OFFSET(q, 2))] = place_signed(value[4], TME_EDC_HALF_MASK(0), 0) |
            place_signed(entry[SEARCH_SPAN], TME_EDC_HALF_MASK(1), 16);
    }
    img[reg_index(TME_EDC_SNR_CFG_OFFSET)] = PLACE(10, TME_EDC_SNR_CFG_WIN);
    img[reg_index(TME_EDC_PE_MARGIN_OFFSET)] = PLACE(scaled(32), TME_EDC_PE_MARGIN_M);
    img[reg_index(TME_EDC_LEVEL_MON_CFG_OFFSET)] = PLACE(1, TME_EDC_LEVEL_MON_CFG_EN) | PLACE(6, TME_EDC_LEVEL_MON_CFG_WIN);
    mlse_reset_registers(img);
}

static void decode_config(const uint32_t *img, struct config *cfg)
{
    uint32_t mode = img[reg_index(TME_EDC_MODE_OFFSET)];
    uint32_t step = img[reg_index(TME_EDC_STEP_OFFSET)];
    uint32_t ffe = img[reg_index(TME_EDC_FFE_OFFSET)];
    uint32_t dc = img[reg_index(TME_EDC_DC_OFFSET)];
    uint32_t los = img[reg_index(TME_EDC_LOS_CFG_OFFSET)];
    uint32_t atc = img[reg_index(TME_EDC_ATC_OFFSET)];
    uint32_t train = img[reg_index(TME_EDC_TRAIN_OFFSET)];
    uint32_t relock = img[reg_index(TME_EDC_RELOCK_OFFSET)];

    memset(cfg, 0, sizeof *cfg);
    cfg->pam4 = FIELD(mode, TME_EDC_MODE_PAM4);
    cfg->alg = FIELD(mode, TME_EDC_MODE_ALG);
    cfg->adapt_ffe = FIELD(mode, TME_EDC_MODE_ADAPT_FFE);
    cfg->adapt_tap = FIELD(mode, TME_EDC_MODE_ADAPT_TAP);
    cfg->adapt_lvl = FIELD(mode, TME_EDC_MODE_ADAPT_LVL);
    cfg->atc_en = FIELD(mode, TME_EDC_MODE_ATC_EN);
    cfg->step_ffe = FIELD(step, TME_EDC_STEP_FFE);
    cfg->step_tap = FIELD(step, TME_EDC_STEP_TAP);
    cfg->step_lvl = FIELD(step, TME_EDC_STEP_LVL);
    cfg->leak = FIELD(step, TME_EDC_STEP_LEAK);
    cfg->gear_en = FIELD(img[reg_index(TME_EDC_GEAR_OFFSET)], TME_EDC_GEAR_EN);
    cfg->gear_start = FIELD(img[reg_index(TME_EDC_GEAR_OFFSET)], TME_EDC_GEAR_START);
    cfg->gear_words = FIELD(img[reg_index(TME_EDC_GEAR_OFFSET)], TME_EDC_GEAR_WORDS);
    cfg->nact = FIELD(ffe, TME_EDC_FFE_NACT);
    cfg->cursor = FIELD(ffe, TME_EDC_FFE_CURSOR);
    cfg->npos = FIELD(img[reg_index(TME_EDC_NPOS_OFFSET)], TME_EDC_NPOS_NPOS);
    for (int i = 0; i < MAX_POS; i++)
        cfg->pos[i] = (img[reg_index(TME_EDC_POS_OFFSET(i))] & TME_EDC_POS_MASK(i)) >> TME_EDC_POS_SHIFT(i);
    cfg->eth = FIELD(img[reg_index(TME_EDC_ETH_OFFSET)], TME_EDC_ETH_E_TH);
    for (int i = 0; i < 4; i++)
        cfg->level[i] = (int)field_signed(img[reg_index(TME_EDC_LEVEL_OFFSET(i))], TME_EDC_HALF_MASK(i),
            TME_EDC_HALF_SHIFT(i));
    for (int i = 0; i < 3; i++)
        cfg->thr[i] = (int)field_signed(img[reg_index(TME_EDC_THR_OFFSET(i))], TME_EDC_HALF_MASK(i),
            TME_EDC_HALF_SHIFT(i));
    cfg->tap_init = (int)field_signed(img[reg_index(TME_EDC_TAP_INIT_OFFSET)], TME_EDC_TAP_INIT_VALUE_MASK,
        TME_EDC_TAP_INIT_VALUE_SHIFT);
    cfg->dc_en = FIELD(dc, TME_EDC_DC_EN);
    cfg->dc_shift = FIELD(dc, TME_EDC_DC_SHIFT);
    cfg->gain = FIELD(img[reg_index(TME_EDC_GAIN_OFFSET)], TME_EDC_GAIN_GAIN);
    cfg->los_mag = FIELD(los, TME_EDC_LOS_CFG_MAG);
    cfg->los_win = FIELD(los, TME_EDC_LOS_CFG_WIN);
    cfg->los_assert = FIELD(img[reg_index(TME_EDC_LOS_ASSERT_OFFSET)], TME_EDC_LOS_ASSERT_COUNT);
    cfg->los_deassert = FIELD(img[reg_index(TME_EDC_LOS_DEASSERT_OFFSET)], TME_EDC_LOS_DEASSERT_COUNT);
    cfg->atc_win = FIELD(atc, TME_EDC_ATC_WIN);
    cfg->atc_bin = FIELD(atc, TME_EDC_ATC_BIN);
    cfg->atc_smooth = FIELD(atc, TME_EDC_ATC_SMOOTH);
    cfg->atc_step = FIELD(atc, TME_EDC_ATC_STEP);
    cfg->atc_label = !FIELD(atc, TME_EDC_ATC_NO_LABEL);
    cfg->atc_dd = !FIELD(atc, TME_EDC_ATC_LABEL_ONLY);
    cfg->atc_margin = FIELD(img[reg_index(TME_EDC_ATC_MARGIN_OFFSET)], TME_EDC_ATC_MARGIN);
    for (int j = 0; j < m.ntaps; j++)
        cfg->coef_init[j] = (int)field_signed(img[reg_index(TME_EDC_COEF_INIT_OFFSET(j))],
            TME_EDC_COEF_INIT_VALUE_MASK, TME_EDC_COEF_INIT_VALUE_SHIFT);
    cfg->train_en = FIELD(train, TME_EDC_TRAIN_EN);
    cfg->hold = FIELD(train, TME_EDC_TRAIN_HOLD);
    cfg->lock_run = FIELD(train, TME_EDC_TRAIN_LOCK_RUN);
    cfg->train_words = FIELD(train, TME_EDC_TRAIN_WORDS);
    cfg->poly = FIELD(img[reg_index(TME_EDC_PRBS_POLY_OFFSET)], TME_EDC_PRBS_POLY_TAPS);
    cfg->relock_win = FIELD(relock, TME_EDC_RELOCK_WIN);
    cfg->relock_limit = FIELD(relock, TME_EDC_RELOCK_LIMIT);

    cfg->search_en = FIELD(img[reg_index(TME_EDC_SEARCH_OFFSET)], TME_EDC_SEARCH_EN);
    cfg->search_points = FIELD(img[reg_index(TME_EDC_SEARCH_OFFSET)], TME_EDC_SEARCH_POINTS);
    cfg->search_hold = FIELD(img[reg_index(TME_EDC_SEARCH_OFFSET)], TME_EDC_SEARCH_HOLD);
    for (int q = 0; q < SEARCH_ENTRIES; q++) {
        for (int d = 0; d < SEARCH_SPAN; d++)
            cfg->sp[q][d] = (int)field_signed(img[reg_index(TME_EDC_SP_OFFSET(q, d / 2))], TME_EDC_HALF_MASK(d),
                TME_EDC_HALF_SHIFT(d));
        cfg->spb[q] = (int)field_signed(img[reg_index(TME_EDC_SP_OFFSET(q, 2))], TME_EDC_HALF_MASK(1), 16);
    }
    cfg->snr_en = FIELD(img[reg_index(TME_EDC_SNR_CFG_OFFSET)], TME_EDC_SNR_CFG_EN);
    cfg->snr_win = FIELD(img[reg_index(TME_EDC_SNR_CFG_OFFSET)], TME_EDC_SNR_CFG_WIN);
    cfg->pe_margin = FIELD(img[reg_index(TME_EDC_PE_MARGIN_OFFSET)], TME_EDC_PE_MARGIN_M);
    mlse_decode(img, cfg);
}

/* ADDRESS MAP */
enum kind { UNMAPPED, READ_ONLY, CTRL, COMMIT, IRQ_STATUS, IRQ_ENABLE, SHADOW, SNAP, READBACK, COUNTER, HIST_CTRL,
            MONITOR, LEVEL_CFG };

static enum kind classify(unsigned addr)
{
    if (addr & 3u)
        return UNMAPPED;
    switch (addr) {
    case TME_EDC_ID_OFFSET:
    case TME_EDC_BUILD_OFFSET:
    case TME_EDC_STATUS_OFFSET:
    case TME_EDC_GEAR_STATUS_OFFSET:
        return READ_ONLY;
    case TME_EDC_CTRL_OFFSET:
        return CTRL;
    case TME_EDC_COMMIT_OFFSET:
        return COMMIT;
    case TME_EDC_IRQ_STATUS_OFFSET:
        return IRQ_STATUS;
    case TME_EDC_IRQ_ENABLE_OFFSET:
        return IRQ_ENABLE;
    case TME_EDC_MODE_OFFSET:
    case TME_EDC_STEP_OFFSET:
    case TME_EDC_GEAR_OFFSET:
    case TME_EDC_FFE_OFFSET:
    case TME_EDC_NPOS_OFFSET:
    case TME_EDC_POS0_OFFSET:
    case TME_EDC_POS1_OFFSET:
    case TME_EDC_ETH_OFFSET:
    case TME_EDC_LEVEL01_OFFSET:
    case TME_EDC_LEVEL23_OFFSET:
    case TME_EDC_THR01_OFFSET:
    case TME_EDC_THR2_OFFSET:
    case TME_EDC_TAP_INIT_OFFSET:
    case TME_EDC_DC_OFFSET:
    case TME_EDC_GAIN_OFFSET:
    case TME_EDC_LOS_CFG_OFFSET:
    case TME_EDC_LOS_ASSERT_OFFSET:
    case TME_EDC_LOS_DEASSERT_OFFSET:
    case TME_EDC_ATC_OFFSET:
    case TME_EDC_TRAIN_OFFSET:
    case TME_EDC_PRBS_POLY_OFFSET:
    case TME_EDC_RELOCK_OFFSET:
    case TME_EDC_SEARCH_OFFSET:
    case TME_EDC_ATC_MARGIN_OFFSET:
    case TME_EDC_SNR_CFG_OFFSET:
    case TME_EDC_PE_MARGIN_OFFSET:
        return SHADOW;
    case TME_EDC_HIST_CTRL_OFFSET:
        return HIST_CTRL;
    case TME_EDC_PRBS_ERRORS_OFFSET:
    case TME_EDC_PRBS_BITS_OFFSET:
    case TME_EDC_SEARCH_STATUS_OFFSET:
    case TME_EDC_PE_ERRORS_OFFSET:
    case TME_EDC_PE_BITS_OFFSET:
        return COUNTER;
    case TME_EDC_SNR_DB_OFFSET:
    case TME_EDC_SNR_SIGNAL_OFFSET:
    case TME_EDC_SNR_ERROR_OFFSET:
    case TME_EDC_LEVEL_MON_OFFSET:
        return MONITOR;
    case TME_EDC_LEVEL_MON_CFG_OFFSET:
        return LEVEL_CFG;
    case TME_EDC_SNAP_OFFSET:
        return SNAP;
    case TME_EDC_TAP_RB_OFFSET:
    case TME_EDC_LEVEL01_RB_OFFSET:
    case TME_EDC_LEVEL23_RB_OFFSET:
    case TME_EDC_THR01_RB_OFFSET:
    case TME_EDC_THR2_RB_OFFSET:
        return READBACK;
    default:
        break;
    }
    if (addr >= TME_EDC_COEF_INIT_OFFSET(0) && addr < TME_EDC_COEF_INIT_OFFSET(m.ntaps))
        return SHADOW;
    if (addr >= TME_EDC_COEF_RB_OFFSET(0) && addr < TME_EDC_COEF_RB_OFFSET(m.ntaps))
        return READBACK;
    if (addr >= TME_EDC_SP_OFFSET(0, 0) && addr < TME_EDC_SP_OFFSET(SEARCH_ENTRIES, 0) && (addr & 0xFu) != 0xCu)
        return SHADOW;
    if (addr >= TME_EDC_HIST_OFFSET(0) && addr <= TME_EDC_HIST_OFFSET(HIST_INDEXES - 1))
        return MONITOR;
    switch (mlse_register(addr)) {
    case MLSE_READ_ONLY:
        return READ_ONLY;
    case MLSE_SHADOW:
        return SHADOW;
    case MLSE_READBACK:
        return READBACK;
    default:
        return UNMAPPED;
    }
}

/* Bits of a shadow register that hold fields. Others are dropped and read as zero. */
static uint32_t defined_bits(unsigned addr)
{
    uint32_t bits = 0;
    switch (addr) {
    case TME_EDC_MODE_OFFSET:
        return TME_EDC_MODE_PAM4_MASK | TME_EDC_MODE_ALG_MASK | TME_EDC_MODE_ADAPT_FFE_MASK |
            TME_EDC_MODE_ADAPT_TAP_MASK | TME_EDC_MODE_ADAPT_LVL_MASK | TME_EDC_MODE_ATC_EN_MASK;
    case TME_EDC_STEP_OFFSET:
        return TME_EDC_STEP_FFE_MASK | TME_EDC_STEP_TAP_MASK | TME_EDC_STEP_LVL_MASK | TME_EDC_STEP_LEAK_MASK;
    case TME_EDC_GEAR_OFFSET:
        return TME_EDC_GEAR_START_MASK | TME_EDC_GEAR_WORDS_MASK | TME_EDC_GEAR_EN_MASK;
    case TME_EDC_FFE_OFFSET:
        return TME_EDC_FFE_NACT_MASK | TME_EDC_FFE_CURSOR_MASK;
    case TME_EDC_NPOS_OFFSET:
        return TME_EDC_NPOS_NPOS_MASK;
    case TME_EDC_POS0_OFFSET:
    case TME_EDC_POS1_OFFSET:
        for (int i = 0; i < m.max_pos; i++)
            if (TME_EDC_POS_OFFSET(i) == addr)
                bits |= TME_EDC_POS_MASK(i);
        return bits;
    case TME_EDC_ETH_OFFSET:
        return TME_EDC_ETH_E_TH_MASK;
    case TME_EDC_LEVEL01_OFFSET:
    case TME_EDC_LEVEL23_OFFSET:
    case TME_EDC_THR01_OFFSET:
        return TME_EDC_HALF_MASK(0) | TME_EDC_HALF_MASK(1);
    case TME_EDC_THR2_OFFSET:
        return TME_EDC_HALF_MASK(0);
    case TME_EDC_TAP_INIT_OFFSET:
        return TME_EDC_TAP_INIT_VALUE_MASK;
    case TME_EDC_DC_OFFSET:
        return TME_EDC_DC_EN_MASK | TME_EDC_DC_SHIFT_MASK;
    case TME_EDC_GAIN_OFFSET:
        return TME_EDC_GAIN_GAIN_MASK;
    case TME_EDC_LOS_CFG_OFFSET:
        return TME_EDC_LOS_CFG_MAG_MASK | TME_EDC_LOS_CFG_WIN_MASK;
    case TME_EDC_LOS_ASSERT_OFFSET:
        return TME_EDC_LOS_ASSERT_COUNT_MASK;
    case TME_EDC_LOS_DEASSERT_OFFSET:
        return TME_EDC_LOS_DEASSERT_COUNT_MASK;
    case TME_EDC_ATC_OFFSET:
        return TME_EDC_ATC_WIN_MASK | TME_EDC_ATC_BIN_MASK | TME_EDC_ATC_SMOOTH_MASK | TME_EDC_ATC_STEP_MASK |
            TME_EDC_ATC_NO_LABEL_MASK | TME_EDC_ATC_LABEL_ONLY_MASK;
    case TME_EDC_ATC_MARGIN_OFFSET:
        return TME_EDC_ATC_MARGIN_MASK;
    case TME_EDC_TRAIN_OFFSET:
        return TME_EDC_TRAIN_EN_MASK | TME_EDC_TRAIN_HOLD_MASK | TME_EDC_TRAIN_LOCK_RUN_MASK |
            TME_EDC_TRAIN_WORDS_MASK;
    case TME_EDC_PRBS_POLY_OFFSET:
        return TME_EDC_PRBS_POLY_TAPS_MASK;
    case TME_EDC_RELOCK_OFFSET:
        return TME_EDC_RELOCK_WIN_MASK | TME_EDC_RELOCK_LIMIT_MASK;
    case TME_EDC_SEARCH_OFFSET:
        return TME_EDC_SEARCH_EN_MASK | TME_EDC_SEARCH_POINTS_MASK | TME_EDC_SEARCH_HOLD_MASK;
    case TME_EDC_SNR_CFG_OFFSET:
        return TME_EDC_SNR_CFG_EN_MASK | TME_EDC_SNR_CFG_WIN_MASK;
    case TME_EDC_PE_MARGIN_OFFSET:
        return TME_EDC_PE_MARGIN_M_MASK;
    default:
        if (addr >= TME_EDC_SP_OFFSET(0, 0))
            return TME_EDC_HALF_MASK(0) | TME_EDC_HALF_MASK(1);
        return TME_EDC_COEF_INIT_VALUE_MASK;
    }
}

static int step_legal(uint32_t value)
{
    return value >= TME_EDC_STEP_MIN && value <= TME_EDC_STEP_MAX;
}

static int hold_min(uint32_t lock_run)
{
    return SEARCH_HOLD_LOOP + (int)((lock_run + (uint32_t)m.p - 1u) / (uint32_t)m.p);
}

static int shadow_legal(unsigned addr, uint32_t value)
{
    const uint32_t *reg = m.cur.reg;
    uint32_t leak, nact, cursor;

    switch (addr) {
    case TME_EDC_MODE_OFFSET:
    case TME_EDC_GAIN_OFFSET:
    case TME_EDC_LOS_DEASSERT_OFFSET:
    case TME_EDC_ATC_MARGIN_OFFSET:
        return 1;
    case TME_EDC_STEP_OFFSET:
        leak = FIELD(value, TME_EDC_STEP_LEAK);
        return step_legal(FIELD(value, TME_EDC_STEP_FFE)) && step_legal(FIELD(value, TME_EDC_STEP_TAP)) &&
            step_legal(FIELD(value, TME_EDC_STEP_LVL)) && (leak == 0 || leak >= TME_EDC_LEAK_MIN);
    case TME_EDC_GEAR_OFFSET:
        return FIELD(value, TME_EDC_GEAR_START) <= TME_EDC_GEAR_START_MAX &&
            FIELD(value, TME_EDC_GEAR_WORDS) >= TME_EDC_GEAR_WORDS_MIN;
    case TME_EDC_FFE_OFFSET:
        nact = FIELD(value, TME_EDC_FFE_NACT);
        cursor = FIELD(value, TME_EDC_FFE_CURSOR);
        return nact >= TME_EDC_NACT_MIN && nact <= (uint32_t)m.ntaps && cursor <= nact - 1 &&
            cursor <= (uint32_t)m.ds;
    case TME_EDC_NPOS_OFFSET:
        return FIELD(value, TME_EDC_NPOS_NPOS) >= 1 && FIELD(value, TME_EDC_NPOS_NPOS) <= (uint32_t)m.max_pos;
    case TME_EDC_POS0_OFFSET:
    case TME_EDC_POS1_OFFSET:
        for (int i = 0; i < m.max_pos; i++)
            if (TME_EDC_POS_OFFSET(i) == addr &&
                ((value & TME_EDC_POS_MASK(i)) >> TME_EDC_POS_SHIFT(i)) >= (uint32_t)m.p)
                return 0;
        return 1;
    case TME_EDC_ETH_OFFSET:
        return FIELD(value, TME_EDC_ETH_E_TH) <= (1u << (m.y_w - 1)) - 1u;
    case TME_EDC_LEVEL01_OFFSET:
    case TME_EDC_LEVEL23_OFFSET:
    case TME_EDC_THR01_OFFSET:
        return signed_field_legal(value, TME_EDC_HALF_MASK(0), TME_EDC_HALF_SHIFT(0), m.y_w) &&
            signed_field_legal(value, TME_EDC_HALF_MASK(1), TME_EDC_HALF_SHIFT(1), m.y_w);
    case TME_EDC_THR2_OFFSET:
        return signed_field_legal(value, TME_EDC_HALF_MASK(0), TME_EDC_HALF_SHIFT(0), m.y_w);
    case TME_EDC_TAP_INIT_OFFSET:
        return signed_field_legal(value, TME_EDC_TAP_INIT_VALUE_MASK, TME_EDC_TAP_INIT_VALUE_SHIFT, B_W);
    case TME_EDC_DC_OFFSET:
        return FIELD(value, TME_EDC_DC_SHIFT) >= TME_EDC_DC_SHIFT_MIN &&
            FIELD(value, TME_EDC_DC_SHIFT) <= TME_EDC_DC_SHIFT_MAX;
    case TME_EDC_LOS_CFG_OFFSET:
        return FIELD(value, TME_EDC_LOS_CFG_WIN) >= 1;
    case TME_EDC_LOS_ASSERT_OFFSET:
        return FIELD(value, TME_EDC_LOS_ASSERT_COUNT) <=
            FIELD(reg[reg_index(TME_EDC_LOS_DEASSERT_OFFSET)], TME_EDC_LOS_DEASSERT_COUNT);
    case TME_EDC_ATC_OFFSET:
        return FIELD(value, TME_EDC_ATC_WIN) >= TME_EDC_ATC_WIN_MIN &&
            FIELD(value, TME_EDC_ATC_WIN) <= TME_EDC_ATC_WIN_MAX &&
            FIELD(value, TME_EDC_ATC_BIN) <= TME_EDC_ATC_BIN_MAX &&
            FIELD(value, TME_EDC_ATC_STEP) >= TME_EDC_ATC_STEP_MIN;
    case TME_EDC_TRAIN_OFFSET:
        return FIELD(value, TME_EDC_TRAIN_LOCK_RUN) >= TME_EDC_LOCK_RUN_MIN &&
            FIELD(value, TME_EDC_TRAIN_LOCK_RUN) <= TME_EDC_LOCK_RUN_MAX &&
            (int)FIELD(reg[reg_index(TME_EDC_SEARCH_OFFSET)], TME_EDC_SEARCH_HOLD) >=
                hold_min(FIELD(value, TME_EDC_TRAIN_LOCK_RUN));
    case TME_EDC_SEARCH_OFFSET:
        return FIELD(value, TME_EDC_SEARCH_POINTS) >= 1 && FIELD(value, TME_EDC_SEARCH_POINTS) <= SEARCH_ENTRIES &&
            (int)FIELD(value, TME_EDC_SEARCH_HOLD) >= hold_min(FIELD(reg[reg_index(TME_EDC_TRAIN_OFFSET)],
                TME_EDC_TRAIN_LOCK_RUN));
    case TME_EDC_PRBS_POLY_OFFSET:
        return FIELD(value, TME_EDC_PRBS_POLY_TAPS) != 0;
    case TME_EDC_RELOCK_OFFSET:
        return FIELD(value, TME_EDC_RELOCK_WIN) >= TME_EDC_RELOCK_WIN_MIN;
    case TME_EDC_SNR_CFG_OFFSET:
        return FIELD(value, TME_EDC_SNR_CFG_WIN) <= TME_EDC_SNR_WIN_MAX;
    case TME_EDC_PE_MARGIN_OFFSET:
        return FIELD(value, TME_EDC_PE_MARGIN_M) <= (1u << (m.y_w - 1)) - 1u;
    default:
        if (addr >= TME_EDC_SP_OFFSET(0, 0)) {
            int tap_half = (addr & 0xFu) == 0x8u;
            return signed_field_legal(value, TME_EDC_HALF_MASK(0), 0, m.coef_w) &&
                signed_field_legal(value, TME_EDC_HALF_MASK(1), 16, tap_half ? B_W : m.coef_w);
        }
        if (mlse_register(addr) == MLSE_SHADOW)
            return signed_field_legal(value, TABLE_FIELD_MASK, 0, m.y_w);
        return signed_field_legal(value, TME_EDC_COEF_INIT_VALUE_MASK, TME_EDC_COEF_INIT_VALUE_SHIFT, m.coef_w);
    }
}

/* ADAPTIVE STATE */
static void state_from_owner(struct adaptive *state)
{
    for (int j = 0; j < MAX_TAPS; j++)
        state->coef[j] = j < m.ntaps ? (int)floor_shift(m.w[j], AF) : 0;
    state->tap = (int)floor_shift(m.wb, AF);
    for (int l = 0; l < 4; l++)
        state->level[l] = (int)floor_shift(m.wl[l], AF);
    state->point = m.owner_point;
    mlse_owner_table(state->table);
}

static void load_ffe(const struct config *cfg)
{
    for (int j = 0; j < MAX_TAPS; j++)
        m.w[j] = j < cfg->nact ? shift_left(cfg->coef_init[j], AF) : 0;
}

static void load_levels(const struct config *cfg)
{
    m.wb = shift_left(cfg->tap_init, AF);
    for (int l = 0; l < 4; l++)
        m.wl[l] = shift_left(cfg->level[l], AF);
    mlse_load_table(cfg);
}

static void initial_state(const struct config *cfg, struct adaptive *state)
{
    memset(state, 0, sizeof *state);
    for (int j = 0; j < m.ntaps; j++)
        state->coef[j] = j < cfg->nact ? cfg->coef_init[j] : 0;
    state->tap = cfg->tap_init;
    for (int l = 0; l < 4; l++)
        state->level[l] = cfg->level[l];
    memcpy(state->table, cfg->table_init, sizeof state->table);
}

/* PRBS CHECKER RESTART */
static void checker_restart(long long t)
{
    m.check_history = 0;
    m.check_run = 0;
    m.check_locked = 0;
    m.gen_active = 0;
    m.gen_state = 0;
    m.gen_last_symbol = 0;
    m.ref_first = NONE;
    m.ref_last = NONE;
    m.window_words = 0;
    m.window_errors = 0;
    m.restart_cycle = t;
}

/* START-POINT SEARCH RESTART */
static void search_reset(void)
{
    memset(&m.search, 0, sizeof m.search);
    m.search.fresh = 1;
    m.search.lock_load_cur = -1;
}

/* PRECONDITIONER */
static __int128 floor_shift_wide(__int128 value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value + (((__int128)1 << shift) - 1)) >> shift);
}

static int msb_index(int64_t value)
{
    int index = -1;
    while (value) {
        index++;
        value >>= 1;
    }
    return index;
}

static int clamp_int(__int128 value, int width)
{
    __int128 high = ((__int128)1 << (width - 1)) - 1;
    if (value > high)
        return (int)high;
    if (value < -high - 1)
        return (int)(-high - 1);
    return (int)value;
}

void tme_model_precond_coefficients(long long s0, long long s1, long long s2, int adc_w, int *h)
{
    int shift, x;
    __int128 r0, r1, r2, d, a1, a2, e, g[3], q[3];

    h[0] = PRECOND_UNITY;
    h[1] = 0;
    h[2] = 0;
    if (s0 <= 0)
        return;

    /* normalize */
    shift = msb_index(s0) - 14;
    if (shift < 0)
        shift = 0;
    r0 = saturate(floor_shift(s0, shift), 18);
    r1 = saturate(floor_shift(s1, shift), 18);
    r2 = saturate(floor_shift(s2, shift), 18);

    /* predictor */
    d = r0 * r0 - r1 * r1;
    if (d <= 0)
        return;
    a1 = clamp_int(-4096 * r1 * (r0 - r2) / d, 16);
    a2 = clamp_int(4096 * (r1 * r1 - r0 * r2) / d, 16);

    /* prediction error */
    e = r0 + floor_shift_wide(a1 * r1 + a2 * r2, 12);
    if (e < 1 || e < (r0 >> 10))
        e = (r0 >> 10) > 1 ? (r0 >> 10) : 1;

    /* A'A over the error power */
    g[0] = ((__int128)1 << 24) + a1 * a1 + a2 * a2;
    g[1] = a1 * (4096 + a2);
    g[2] = a2 * 4096;
    x = 2 * adc_w - 11 - shift;
    for (int k = 0; k < 3; k++) {
        if (x >= 0)
            q[k] = 3 * g[k] * ((__int128)1 << x) / e;
        else
            q[k] = 3 * g[k] / (e * ((__int128)1 << -x));
    }
    if (q[0] <= PRECOND_MAX) {
        for (int k = 0; k < 3; k++)
            h[k] = clamp_int(q[k], 14);
    } else {
        /* scaled together, so the filter keeps its shape */
        h[0] = PRECOND_MAX;
        h[1] = (int)(PRECOND_MAX * g[1] / g[0]);
        h[2] = (int)(PRECOND_MAX * g[2] / g[0]);
    }
}

void tme_model_precond_state(int *h_active)
{
    memcpy(h_active, m.precond_h, sizeof m.precond_h);
}

static void precond_reset(void)
{
    static const int unity[3] = {PRECOND_UNITY, 0, 0};

    memset(m.f, 0, sizeof m.f);
    memcpy(m.precond_h, unity, sizeof unity);
    memcpy(m.precond_closed[0], unity, sizeof unity);
    memcpy(m.precond_closed[1], unity, sizeof unity);
    memset(m.precond_sum, 0, sizeof m.precond_sum);
    m.precond_count = -1;
    memset(m.last_error, 0, sizeof m.last_error);
}

/* DATAPATH RESET */
static void datapath_reset(void)
{
    m.cfg = m.reset_cfg;
    m.gear_armed = 0;
    m.gear_offset = 0;
    m.gear_count = 0;
    m.generation++;
    m.words = 0;
    m.last_take = NONE;
    m.nrz_second = 0;
    m.dc = 0;
    m.los_state = 0;
    m.los_count = 0;
    m.los_words = 0;
    m.carry = 0;
    memset(m.u, 0, sizeof m.u);
    precond_reset();
    load_ffe(&m.cfg);
    load_levels(&m.cfg);
    initial_state(&m.cfg, &m.consumer);
    m.consumer_word = -1;
    m.block_set_word = -1;
    memcpy(m.block_thr, m.cfg.thr, sizeof m.block_thr);
    memset(m.block_bits, 0, sizeof m.block_bits);
    m.block_words = 0;
    m.block_open = 0;
    memcpy(m.decision_thr, m.cfg.thr, sizeof m.decision_thr);
    m.atc_open = 0;
    m.atc_open_before = 0;
    m.atc_kind = 0;
    m.atc_opened_labelled = 0;
    m.atc_symbols = 0;
    memset(m.below, 0, sizeof m.below);
    memset(m.above, 0, sizeof m.above);
    memset(m.occupied, 0, sizeof m.occupied);
    m.atc_last_close = NONE;
    m.atc_busy_from = NONE;
    m.atc_busy_until = NONE;
    m.atc_last_counted = NONE;
    m.last_flag_arrival = NONE;
    m.atc_close_valid = 0;
    memset(m.level_error_sum, 0, sizeof m.level_error_sum);
    memset(m.level_mean, 0, sizeof m.level_mean);
    m.level_mean_from = NONE;
    m.atc_queue_head = 0;
    m.atc_queue_count = 0;
    memset(m.hist_live, 0, sizeof m.hist_live);
    vector_clear(&m.hist_queue);
    m.hist_versions = 0;
    memset(m.held_cycle, 0xFF, sizeof m.held_cycle);
    m.held_next = 0;
    m.atc_result = 0;
    m.atc_result_slicer = 0;
    m.atc_result_cycle = NONE;
    vector_clear(&m.consumer_queue);
    vector_clear(&m.errors);
    vector_clear(&m.decisions);
    vector_clear(&m.transmitted);
    vector_clear(&m.true_errors);
    vector_clear(&m.inputs);
    tme_wiener_reset();
    checker_restart(m.now + 1);
    m.trained_words = 0;
    m.count_ended = 0;
    m.restart_slicer = m.now + 1;
    m.restart_ahead = NONE;
    m.deferred_head = 0;
    m.deferred_count = 0;
    search_reset();
    m.owner_point = 0;
    m.level_mark_count = 0;
    m.atc_result_clamp = 0;
    vector_clear(&m.gain_scale);
    mlse_datapath_reset();
}

/* Registers at their presetn values. */
static void register_reset(void)
{
    memcpy(m.cur.reg, m.reset_image, sizeof m.reset_image);
    m.cur.pending = 0;
    m.reload_ffe = 0;
    m.reload_lvl = 0;
    m.irq_line = 0;
}

/* INITIALIZATION */
void tme_model_init(int p, int ntaps, int adc_w, int coef_w, int sps, int max_pos)
{
    struct vector *queues[] = {&m.consumer_queue, &m.publish_queue, &m.thr_queue, &m.los_queue,
                               &m.block_queue, &m.errors, &m.decisions, &m.transmitted,
                               &m.true_errors, &m.inputs, &m.train_queue, &m.search_queue, &m.gain_scale, &m.hist_queue,
                               &m.obs_early_queue, &m.obs_queue, &m.gear_queue};
    size_t sizes[] = {sizeof(struct publish), sizeof(struct publish), sizeof(struct thr_change),
                      sizeof(struct los_change), sizeof(struct block), sizeof(int16_t), sizeof(int8_t),
                      sizeof(int8_t), sizeof(int32_t), sizeof(int16_t), sizeof(struct train_change),
                      sizeof(struct search_change), sizeof(float), sizeof(struct hist_image),
                      sizeof(struct obs_word), sizeof(struct obs_word), sizeof(struct search_change)};

    for (size_t i = 0; i < sizeof queues / sizeof queues[0]; i++)
        vector_init(queues[i], sizes[i]);

    m.p = p;
    m.ntaps = ntaps;
    m.adc_w = adc_w;
    m.coef_w = coef_w;
    m.sps = sps;
    m.max_pos = max_pos;
    m.ns = p * sps;
    m.y_w = adc_w + 4;
    m.cf = coef_w - 2;
    m.ds = sps * ((ntaps - 1) / sps);
    m.dsym = m.ds / sps;

    build_reset_image();
    decode_config(m.reset_image, &m.reset_cfg);
    monitor_init();
    tme_wiener_setup(p, ntaps, sps, coef_w);

    m.started = 0;
    m.now = 0;
    m.rst_n = 0;
    m.presetn = 0;
    m.presetn_before = 0;
    memset(&m.cur, 0, sizeof m.cur);
    register_reset();
    memset(m.block_log, 0, sizeof m.block_log);
    memset(&m.popped, 0, sizeof m.popped);
    m.block_log_next = 0;
    m.take_cycle = NONE;
    m.snap_at = NONE;
    m.staged_count = 0;
    m.staged_clear = 0;
    m.staged_go = m.staged_snap = 0;
    m.took = 0;
    m.events = 0;
    m.generation = 0;
    m.dd_now_cycle = NONE;
    m.locks = m.losses = 0;
    m.total_errors = m.total_bits = 0;
    m.search_loads = 0;
    m.atc_closes = m.atc_labelled_closes = m.atc_switches = m.atc_counted_words = 0;
    datapath_reset();
    initial_state(&m.reset_cfg, &m.latest);
    memset(&m.cur.snap, 0, sizeof m.cur.snap);
    memset(m.cur.snap_thr, 0, sizeof m.cur.snap_thr);
    memcpy(m.slicer_thr, m.reset_cfg.thr, sizeof m.slicer_thr);
    m.view = m.cur;
    m.ready = 1;
}

static void resolve_words(long long now);
static void atc_finalize(long long now);
static void atc_slicer(long long c);
static void held_record(long long c, int value);

/* CYCLE SEQUENCING */
static void thr_queue_push(long long cycle, const int *thr, int window)
{
    struct thr_change *change;
    size_t at;

    change = vector_push(&m.thr_queue);
    at = m.thr_queue.count - 1;
    while (at > 0 && ((struct thr_change *)vector_at(&m.thr_queue, at - 1))->cycle > cycle) {
        *(struct thr_change *)vector_at(&m.thr_queue, at) = *(struct thr_change *)vector_at(&m.thr_queue, at - 1);
        at--;
    }
    change = vector_at(&m.thr_queue, at);
    change->cycle = cycle;
    memcpy(change->thr, thr, sizeof change->thr);
    change->window = window;
}

static void thr_queue_remove_window(long long cycle)
{
    size_t out = 0;
    for (size_t i = 0; i < m.thr_queue.count; i++) {
        struct thr_change *change = vector_at(&m.thr_queue, i);
        if (change->window && change->cycle == cycle)
            continue;
        *(struct thr_change *)vector_at(&m.thr_queue, out++) = *change;
    }
    m.thr_queue.count = out;
}

/* Drops queued entries at or after a cycle. Every queue is in cycle order. */
static void drop_from(struct vector *vec, long long cycle)
{
    while (vec->count > 0 && *(long long *)vector_at(vec, vec->count - 1) >= cycle)
        vec->count--;
}

static void finish_cycle(void)
{
    long long t = m.now;
    int irq_next = (m.cur.reg[reg_index(TME_EDC_IRQ_STATUS_OFFSET)] &
                    m.cur.reg[reg_index(TME_EDC_IRQ_ENABLE_OFFSET)] & TME_EDC_IRQ_ALL_MASK) != 0;
    uint32_t *status = &m.cur.reg[reg_index(TME_EDC_IRQ_STATUS_OFFSET)];
    int level_restart;

    m.view = m.cur;

    /* register writes */
    for (int i = 0; i < m.staged_count; i++)
        m.cur.reg[m.staged[i].index] = m.staged[i].value;
    *status &= ~m.staged_clear;
    if (m.staged_go) {
        m.cur.pending = 1;
        m.reload_ffe = m.staged_go_ffe;
        m.reload_lvl = m.staged_go_lvl;
    }
    if (m.staged_snap) {
        m.cur.snap_done = 1;
        m.snap_at = t + 1;
    }

    /* datapath events */
    if (m.took) {
        m.cur.pending = 0;
        *status |= TME_EDC_IRQ_COMMIT_MASK;
        m.cur.epoch = (m.cur.epoch + 1) & 3;
        m.take_cycle = t;
    }
    *status |= m.events;
    level_restart = !m.presetn;
    for (int i = 0; i < m.staged_count; i++)
        if (m.staged[i].index == reg_index(TME_EDC_LEVEL_MON_CFG_OFFSET))
            level_restart = 1;
    monitor_finish_cycle(t, status, level_restart);
    if (m.snap_at == t) {
        m.cur.snap = m.latest;
        memcpy(m.cur.snap_thr, m.slicer_thr, sizeof m.cur.snap_thr);
    }

    /* resets */
    if (!m.presetn) {
        register_reset();
        irq_next = 0;
    }
    if (!m.rst_n) {
        m.cur.pending = 0;
        m.cur.epoch = 0;
        m.take_cycle = NONE;
        m.snap_at = NONE;
        m.cur.snap_done = 0;
        initial_state(&m.reset_cfg, &m.latest);
        memset(&m.cur.snap, 0, sizeof m.cur.snap);
        memset(m.cur.snap_thr, 0, sizeof m.cur.snap_thr);
        memcpy(m.slicer_thr, m.reset_cfg.thr, sizeof m.slicer_thr);
        m.cur.locked = 0;
        m.cur.training = 0;
        m.cur.prbs_errors = 0;
        m.cur.prbs_bits = 0;
        m.cur.search_status = 0;
        m.cur.gear_status = 0;
    }
    m.irq_line = irq_next;

    m.staged_count = 0;
    m.staged_clear = 0;
    m.staged_go = m.staged_snap = 0;
    m.took = 0;
    m.events = 0;
}

static void begin_cycle(long long c, int rst_n, int presetn)
{
    m.now = c;
    m.rst_n = rst_n;
    m.presetn_before = m.presetn;
    m.presetn = presetn;
    m.cur.rst_low = !rst_n;

    /* A datapath reset cancels every output still in the pipeline. */
    if (!rst_n) {
        struct los_change *change;
        drop_from(&m.block_queue, c);
        drop_from(&m.publish_queue, c);
        drop_from(&m.thr_queue, c);
        drop_from(&m.train_queue, c);
        drop_from(&m.search_queue, c);
        drop_from(&m.obs_early_queue, c);
        drop_from(&m.obs_queue, c);
        drop_from(&m.gear_queue, c);
        drop_from(&m.los_queue, c + 1);
        change = vector_push(&m.los_queue);
        change->cycle = c + 1;
        change->value = 0;
        datapath_reset();
    }
    mlse_cycle(c);
    resolve_words(c);

    while (m.los_queue.count > 0) {
        struct los_change *change = vector_at(&m.los_queue, 0);
        if (change->cycle > c)
            break;
        /* an edge counts only between two cycles with presetn high */
        if (change->value != m.cur.los && m.presetn_before)
            m.events |= change->value ? TME_EDC_IRQ_LOS_SET_MASK : TME_EDC_IRQ_LOS_CLEAR_MASK;
        m.cur.los = change->value;
        vector_pop_front(&m.los_queue);
    }
    while (m.publish_queue.count > 0) {
        struct publish *entry = vector_at(&m.publish_queue, 0);
        if (entry->cycle > c)
            break;
        m.latest = entry->state;
        vector_pop_front(&m.publish_queue);
    }
    while (m.thr_queue.count > 0) {
        struct thr_change *change = vector_at(&m.thr_queue, 0);
        if (change->cycle > c)
            break;
        memcpy(m.slicer_thr, change->thr, sizeof m.slicer_thr);
        if (change->window)
            m.events |= TME_EDC_IRQ_WINDOW_MASK;
        vector_pop_front(&m.thr_queue);
    }
    while (m.train_queue.count > 0) {
        struct train_change *change = vector_at(&m.train_queue, 0);
        if (change->cycle > c)
            break;
        if (change->locked >= 0)
            m.cur.locked = change->locked;
        if (change->training >= 0)
            m.cur.training = change->training;
        monitor_prbs_increment(change->errors, change->bits);
        m.events |= change->irq;
        vector_pop_front(&m.train_queue);
    }
    while (m.search_queue.count > 0) {
        struct search_change *change = vector_at(&m.search_queue, 0);
        if (change->cycle > c)
            break;
        m.cur.search_status = change->value;
        vector_pop_front(&m.search_queue);
    }
    while (m.gear_queue.count > 0) {
        struct search_change *change = vector_at(&m.gear_queue, 0);
        if (change->cycle > c)
            break;
        m.cur.gear_status = change->value;
        vector_pop_front(&m.gear_queue);
    }
    held_record(c, m.rst_n && m.held_next);
    atc_slicer(c);
    atc_finalize(c);

    m.cur.in_flight = m.take_cycle != NONE && c >= m.take_cycle + 1 && c <= m.flag_end;
    monitor_begin_cycle(c);
}

void tme_model_cycle(long long cycle, int rst_n, int presetn)
{
    if (!m.ready)
        return;
    if (!m.started) {
        m.started = 1;
        begin_cycle(cycle, rst_n, presetn);
        return;
    }
    if (cycle <= m.now)
        return;
    while (m.now < cycle - 1) {
        finish_cycle();
        begin_cycle(m.now + 1, m.rst_n, m.presetn);
    }
    finish_cycle();
    begin_cycle(cycle, rst_n, presetn);
}

/* THRESHOLD CONTROL */
static int active_threshold(int i)
{
    return m.cfg.pam4 || i == 1;
}

static int word_active(const struct config *cfg, int i)
{
    return cfg->pam4 || i == 1;
}

static int hist_hold(void)
{
    return (m.cur.reg[reg_index(TME_EDC_HIST_CTRL_OFFSET)] & TME_EDC_HIST_CTRL_HOLD_MASK) != 0;
}

/* Bins, flags and the last close, as the readback shows them once the words counted so far have landed. */
static void hist_content(uint32_t *word)
{
    memset(word, 0, sizeof(uint32_t) * HIST_INDEXES);
    for (int i = 0; i < 3; i++) {
        for (int b = 0; b < BIN_COUNT; b++) {
            word[TME_EDC_HIST_BELOW_INDEX(i, b)] = m.below[i][b];
            word[TME_EDC_HIST_ABOVE_INDEX(i, b)] = m.above[i][b];
        }
        if (m.occupied[i])
            word[TME_EDC_HIST_STATUS_INDEX] |= 1u << (TME_EDC_HIST_OCCUPIED_SHIFT + i);
    }
    if (m.atc_opened_labelled)
        word[TME_EDC_HIST_STATUS_INDEX] |= TME_EDC_HIST_LABELLED_MASK;
    if (m.atc_close_valid) {
        for (int i = 0; i < 3; i++)
            word[TME_EDC_HIST_THR_INDEX(i)] = (uint32_t)m.atc_close_thr[i];
        for (int l = 0; l < 4; l++)
            word[TME_EDC_HIST_LEVEL_INDEX(l)] = (uint32_t)m.atc_close_level[l];
    }
}

static void hist_publish(long long cycle)
{
    struct hist_image *image = vector_push(&m.hist_queue);
    image->cycle = cycle;
    hist_content(image->word);
}

/* Error-count search of one threshold over the edges strictly between its levels. */
static int edge_search(const struct config *cfg, int i, const int *thr, const int *level)
{
    int lo = cfg->pam4 ? i : 0;
    int hi = cfg->pam4 ? i + 1 : 3;
    int width = 1 << cfg->atc_bin;
    int64_t estimate = 0, best_value = 0;
    int first = -1, last = -1, best;
    int first_allowed = -1, last_allowed = -1;
    int64_t centre_value = INT64_MAX;
    int64_t move;

    if (!m.occupied[i])
        return thr[i];
    for (int e = 0; e < BIN_COUNT; e++) {
        int64_t value = estimate;
        int64_t edge = (int64_t)thr[i] + (int64_t)(e - BIN_COUNT / 2) * width;
        if (e == BIN_COUNT / 2)
            value -= cfg->atc_margin;
        if (edge > level[lo] && edge < level[hi]) {
            if (first_allowed < 0)
                first_allowed = e;
            last_allowed = e;
            if (e == BIN_COUNT / 2)
                centre_value = value;
            if (first < 0 || value < best_value) {
                first = e;
                last = e;
                best_value = value;
            } else if (value == best_value) {
                last = e;
            }
        }
        estimate += (int64_t)m.above[i][e] - (int64_t)m.below[i][e];
    }
    if (first < 0)
        return thr[i];

    /* middle of the first and last lowest edge, an odd sum rounded toward 32,
       except that a flat minimum over every allowed edge keeps the threshold */
    best = (first + last) / 2;
    if ((first + last) % 2 != 0 && abs(best + 1 - BIN_COUNT / 2) < abs(best - BIN_COUNT / 2))
        best++;
    if (first == first_allowed && last == last_allowed && centre_value == best_value)
        best = BIN_COUNT / 2;
    move = (int64_t)(best - BIN_COUNT / 2) * width;
    if (move > cfg->atc_step)
        move = cfg->atc_step;
    if (move < -cfg->atc_step)
        move = -cfg->atc_step;
    return (int)saturate(thr[i] + move, m.y_w);
}

static void atc_close(const struct atc_word *w, const int *thr, long long c)
{
    const struct config *cfg = &w->cfg;
    int result[3];

    memcpy(m.atc_close_thr, thr, sizeof m.atc_close_thr);
    memcpy(m.atc_close_level, w->level, sizeof m.atc_close_level);
    m.atc_close_valid = 1;

    /* level means for the words from t_j + 22 at the slicer */
    for (int l = 0; l < 4; l++)
        m.level_mean_next[l] = (int)saturate(floor_shift(m.level_error_sum[l], cfg->atc_win - (cfg->pam4 ? 2 : 1)),
            m.y_w);
    m.level_mean_from = w->cycle + ATC_MEAN_LAG;
    for (int i = 0; i < 3; i++)
        result[i] = word_active(cfg, i) ? edge_search(cfg, i, thr, w->level) : thr[i];
    if (cfg->pam4 && (result[1] - result[0] < (1 << cfg->atc_bin) || result[2] - result[1] < (1 << cfg->atc_bin)))
        memcpy(result, thr, sizeof result);

    m.atc_open = 0;
    m.atc_last_close = w->cycle;
    m.atc_busy_from = c + 1;
    m.atc_busy_until = w->cycle + AT_THR_PUBLISH;
    m.atc_result_cycle = w->cycle;
    m.atc_result_generation = w->generation;
    m.atc_result_pam4 = cfg->pam4;
    memcpy(m.atc_result_thr, result, sizeof result);
    m.atc_closes++;
    m.atc_labelled_closes += w->labelled;

    /* A flagged word that arrived since the close drops the search. The MLSE
       build knows of a flagged word well before its slicer cycle, so only one
       within the drop distance counts. */
    if (m.last_flag_arrival != NONE && m.last_flag_arrival > w->cycle &&
        m.last_flag_arrival - w->cycle <= THR_DROP_LAG) {
        m.atc_result = 0;
        m.atc_result_slicer = 0;
        m.atc_result_clamp = 0;
        return;
    }
    m.atc_result = 1;
    m.atc_result_slicer = 1;
    if (cfg->search_en)
        m.atc_result_clamp = 1;
    else
        thr_queue_push(w->cycle + AT_THR_PUBLISH, result, 1);
}

/* One word at the slicer, in cycle c = t_n + 17. */
static void atc_slicer_word(struct atc_word *w, long long c)
{
    const struct config *cfg = &w->cfg;
    const int *thr = w->flagged && w->reload_thr ? cfg->thr : m.slicer_thr;
    int bin = cfg->atc_bin;
    int eligible, counted = 0;
    int centre[4];

    if (!w->resolved)
        abort();
    monitor_slicer_word(w->cycle, cfg, w->x, thr);
    if (m.level_mean_from != NONE && w->cycle >= m.level_mean_from) {
        memcpy(m.level_mean, m.level_mean_next, sizeof m.level_mean);
        m.level_mean_from = NONE;
    }
    for (int l = 0; l < 4; l++)
        centre[l] = (int)saturate((int64_t)w->level[l] - m.level_mean[l], m.y_w);
    m.atc_open_before = m.atc_open;
    if (w->flagged) {
        m.atc_open = 0;
        m.atc_last_close = NONE;
    }
    eligible = cfg->atc_en && !w->freeze && !w->held && (w->labelled || cfg->atc_dd) &&
        (w->flagged || m.atc_last_close == NONE || w->cycle >= m.atc_last_close + THR_LAG);
    if (eligible) {
        if (!hist_hold() && (!m.atc_open || w->flagged || w->labelled != m.atc_kind)) {
            if (m.atc_open && !w->flagged)
                m.atc_switches++;
            for (int i = 0; i < 3; i++) {
                if (!word_active(cfg, i))
                    continue;
                memset(m.below[i], 0, sizeof m.below[i]);
                memset(m.above[i], 0, sizeof m.above[i]);
                m.occupied[i] = 0;
            }
            m.atc_symbols = 0;
            memset(m.level_error_sum, 0, sizeof m.level_error_sum);
            m.atc_open = 1;
            m.atc_kind = w->labelled;
            m.atc_opened_labelled = w->labelled;
            counted = 1;
        } else if (m.atc_open && w->labelled == m.atc_kind) {
            counted = 1;
        }
    }
    if (!counted)
        return;

    for (int i = 0; i < 3; i++) {
        int lo = cfg->pam4 ? i : 0;
        int hi = cfg->pam4 ? i + 1 : 3;
        if (!word_active(cfg, i))
            continue;
        for (int k = 0; k < m.p; k++) {
            int64_t x = w->x[k];
            int64_t offset;
            uint32_t *array;
            int64_t b = floor_shift(x - thr[i], bin) + BIN_COUNT / 2;
            if (b >= 0 && b < BIN_COUNT)
                m.occupied[i] = 1;
            if (w->labelled) {
                offset = x - thr[i];
                array = w->label[k] > i ? m.above[i] : m.below[i];
            } else if (w->d[k] == lo) {
                offset = 2 * (int64_t)centre[lo] - thr[i] - x;
                array = m.below[i];
            } else if (w->d[k] == hi) {
                offset = 2 * (int64_t)centre[hi] - thr[i] - x;
                array = m.above[i];
            } else {
                continue;
            }
            b = floor_shift(offset, bin) + BIN_COUNT / 2;
            if (b >= 0 && b < BIN_COUNT && array[b] < (1u << HIST_W) - 1u)
                array[b]++;
        }
    }
    for (int k = 0; k < m.p; k++)
        m.level_error_sum[w->adapt_symbol[k]] += w->adapt_error[k];
    m.atc_symbols += m.p;
    m.atc_counted_words++;
    m.atc_last_counted = c;
    if (m.atc_symbols >= (INT64_C(1) << cfg->atc_win))
        atc_close(w, thr, c);
    hist_publish(c + AT_HIST_LAND);
}

static void atc_slicer(long long c)
{
    int open_at_c;

    m.atc_open_before = m.atc_open;
    while (m.atc_queue_count > 0) {
        struct atc_word *w = &m.atc_queue[m.atc_queue_head];
        if (w->cycle + AT_SLICER > c)
            break;
        atc_slicer_word(w, c);
        m.atc_queue_head = (m.atc_queue_head + 1) % ATC_QUEUE;
        m.atc_queue_count--;
    }
    open_at_c = m.atc_open_before;

    /* a hold abandons an open window in a cycle that counts no word into it */
    if (hist_hold() && m.atc_open && m.atc_last_counted != c)
        m.atc_open = 0;

    /* held in the next cycle */
    m.held_next = hist_hold() && !open_at_c && !(c >= m.atc_busy_from && c <= m.atc_busy_until) &&
        !(m.atc_last_counted != NONE && m.atc_last_counted >= c - 2);

    while (m.hist_queue.count > 0) {
        struct hist_image *image = vector_at(&m.hist_queue, 0);
        if (image->cycle > c)
            break;
        memcpy(m.hist_live, image->word, sizeof m.hist_live);
        m.hist_version[m.hist_versions % 4] = *image;
        m.hist_versions++;
        vector_pop_front(&m.hist_queue);
    }
}

static void held_record(long long c, int value)
{
    m.cur.hist_held = value;
    m.held_cycle[c & 3] = c;
    m.held_value[c & 3] = value;
}

/* Readback index as it stood in cycle c. */
static uint32_t hist_word(long long c, unsigned index)
{
    uint32_t value = 0;
    for (int k = m.hist_versions - 1; k >= 0 && k >= m.hist_versions - 4; k--) {
        if (m.hist_version[k % 4].cycle <= c) {
            value = m.hist_version[k % 4].word[index];
            break;
        }
    }
    if (index == TME_EDC_HIST_STATUS_INDEX) {
        value &= ~TME_EDC_HIST_HELD_MASK;
        if (m.held_cycle[c & 3] == c && m.held_value[c & 3])
            value |= TME_EDC_HIST_HELD_MASK;
    }
    return value;
}

static struct atc_word *atc_enqueue(void)
{
    if (m.atc_queue_count == ATC_QUEUE)
        abort();
    m.atc_queue_count++;
    return &m.atc_queue[(m.atc_queue_head + m.atc_queue_count - 1) % ATC_QUEUE];
}

/* A window closed with SEARCH.EN set keeps every active threshold between its
   two levels, as the slicer held them some cycles after the close. */
static void atc_finalize(long long now)
{
    const int *level = m.reset_cfg.level;
    int first = m.level_mark_count > LEVEL_HISTORY ? m.level_mark_count - LEVEL_HISTORY : 0;

    /* The MLSE build has those words at the slicer 17 cycles after their cycle. */
    int ready = ml.enabled ? ATC_LEVEL_LAG + AT_SLICER : ATC_CLAMP_READY;

    if (!m.atc_result_clamp || now < m.atc_result_cycle + ready)
        return;
    /* A drop clears the clamp request itself, so the slicer flag is not
       checked here. In the MLSE build a word is modelled a window plus 17
       cycles ahead of its slicer cycle and can clear that flag before the
       result is due. */
    m.atc_result_clamp = 0;
    for (int k = m.level_mark_count - 1; k >= first; k--) {
        const struct level_mark *mark = &m.level_marks[k % LEVEL_HISTORY];
        if (mark->cycle <= m.atc_result_cycle + ATC_LEVEL_LAG) {
            level = mark->level;
            break;
        }
        if (k == first && first > 0)
            abort();
    }
    for (int i = 0; i < 3; i++) {
        int low = m.atc_result_pam4 ? level[i] + 1 : level[0] + 1;
        int high = m.atc_result_pam4 ? level[i + 1] - 1 : level[3] - 1;
        int value = m.atc_result_thr[i];
        if (!(m.atc_result_pam4 || i == 1))
            continue;
        if (value < low)
            value = low;
        if (value > high)
            value = high;
        m.atc_result_thr[i] = value;
    }
    thr_queue_push(m.atc_result_cycle + AT_THR_PUBLISH, m.atc_result_thr, 1);
}

/* WORD PROCESSING */
static int sample_at(long long index)
{
    if (index < 0)
        return 0;
    return m.u[index & (HISTORY - 1)];
}

static int filtered_at(long long index)
{
    if (index < 0)
        return 0;
    return m.f[index & (HISTORY - 1)];
}

/* Coefficients in effect, filtered samples that word n completes and the
   estimation sums, once the word's ingress output is in the history. A frozen
   or flagged word restarts the estimation and the next word starts window 0. */
static void precond_word(long long n, int restart)
{
    static const int unity[3] = {PRECOND_UNITY, 0, 0};
    long long first = n * m.ns - 2 * m.sps;
    long long count = 0;
    long long window = 0;
    int sps = m.sps;

    if (restart) {
        memcpy(m.precond_h, unity, sizeof unity);
        memcpy(m.precond_closed[0], unity, sizeof unity);
        memcpy(m.precond_closed[1], unity, sizeof unity);
        memset(m.precond_sum, 0, sizeof m.precond_sum);
        m.precond_count = -1;
    } else {
        count = ++m.precond_count;
        window = count / PRECOND_WINDOW;
        if (count % PRECOND_WINDOW == 0 && window >= 2)
            memcpy(m.precond_h, m.precond_closed[window & 1], sizeof m.precond_h);
    }

    /* filter */
    for (long long i = first; i < first + m.ns; i++) {
        int64_t acc = (int64_t)m.precond_h[0] * sample_at(i) +
            (int64_t)m.precond_h[1] * (sample_at(i - sps) + sample_at(i + sps)) +
            (int64_t)m.precond_h[2] * (sample_at(i - 2 * sps) + sample_at(i + 2 * sps));
        if (i >= 0)
            m.f[i & (HISTORY - 1)] = (int)saturate(floor_shift(acc + (1 << 7), 8), m.adc_w + 4);
    }
    if (restart)
        return;

    /* estimation over the first eight samples */
    for (int t = 0; t < PRECOND_SAMPLES; t++) {
        long long i = n * m.ns + t;
        int64_t q0 = sample_at(i);
        for (int l = 0; l < 3; l++)
            m.precond_sum[l] += q0 * sample_at(i - sps * l);
    }
    if (count % PRECOND_WINDOW == PRECOND_WINDOW - 1) {
        tme_model_precond_coefficients(m.precond_sum[0], m.precond_sum[1], m.precond_sum[2], m.adc_w,
            m.precond_closed[window & 1]);
        memset(m.precond_sum, 0, sizeof m.precond_sum);
    }
}

static void take_commit(long long t, int *reload_ffe, int *reload_lvl, int *mod_change, int *train_restart,
                        int *gear_arm)
{
    struct config old = m.cfg;
    const struct config *cfg = &m.cfg;

    decode_config(m.cur.reg, &m.cfg);
    m.generation++;
    m.last_take = t;
    m.flag_end = ml.enabled ? NOT_YET : t + IN_FLIGHT_END;
    m.took = 1;
    *reload_ffe = m.reload_ffe || m.cfg.cursor != old.cursor;
    *mod_change = m.cfg.pam4 != old.pam4;
    *reload_lvl = m.reload_lvl || *mod_change;
    *train_restart = *mod_change || cfg->train_en != old.train_en || cfg->hold != old.hold ||
        cfg->lock_run != old.lock_run || cfg->train_words != old.train_words || cfg->poly != old.poly ||
        cfg->relock_win != old.relock_win || cfg->relock_limit != old.relock_limit ||
        cfg->search_en != old.search_en || cfg->search_points != old.search_points ||
        cfg->search_hold != old.search_hold;
    *gear_arm = *train_restart || cfg->gear_en != old.gear_en || cfg->gear_start != old.gear_start ||
        cfg->gear_words != old.gear_words;
}

/* Reload, tap mask and epoch start of the units before the slicer at a flagged word. */
static void start_epoch(int reload_ffe)
{
    struct adaptive initial;

    initial_state(&m.cfg, &initial);
    initial.point = m.consumer.point;
    if (reload_ffe)
        memcpy(m.consumer.coef, initial.coef, sizeof initial.coef);
    for (int j = m.cfg.nact; j < MAX_TAPS; j++)
        m.consumer.coef[j] = 0;
    vector_clear(&m.consumer_queue);
    m.los_count = 0;
    m.los_words = 0;
}

/* The same at the slicer, at the flagged word's slicer cycle t + 17. */
static void start_slicer_epoch(long long t, int reload_lvl, int mod_change)
{
    if (reload_lvl) {
        m.consumer.tap = m.cfg.tap_init;
        memcpy(m.consumer.level, m.cfg.level, sizeof m.consumer.level);
        memcpy(m.decision_thr, m.cfg.thr, sizeof m.decision_thr);
        thr_queue_push(t + AT_THR_RELOAD, m.cfg.thr, 0);
    }
    m.last_flag_arrival = t;
    if (mod_change)
        m.carry = 0;
}

/* The accumulators take the epoch start in word order, just before the flagged word's own update. */
static void owner_epoch_start(const struct config *cfg, int reload_ffe, int reload_lvl)
{
    if (reload_ffe)
        load_ffe(cfg);
    for (int j = cfg->nact; j < MAX_TAPS; j++)
        m.w[j] = 0;
    if (reload_lvl)
        load_levels(cfg);
    m.wl[0] = shift_left(cfg->level[0], AF);
    m.wl[3] = shift_left(cfg->level[3], AF);
}

/* regressor[REGRESSOR_BACK] and filtered[REGRESSOR_BACK] are the first sample of the word. */
static void adapt(const struct config *cfg, const int *regressor, const int *filtered, const int64_t *error,
                  const int *decision, int previous)
{
    int gsh = m.coef_w + 18 - 2 * m.adc_w;
    int bsh = BF + AF - 2 * m.adc_w - 3;
    int align = m.ds - cfg->cursor;
    int64_t level[4];
    int64_t gradient[MAX_TAPS];
    int64_t tap_sum = 0;
    int64_t level_sum[4] = {0, 0, 0, 0};

    for (int l = 0; l < 4; l++)
        level[l] = floor_shift(m.wl[l], AF);
    memset(gradient, 0, sizeof gradient);

    for (int i = 0; i < cfg->npos; i++) {
        int p = cfg->pos[i];
        int64_t e = error[p];
        int before = p == 0 ? previous : decision[p - 1];
        int base = REGRESSOR_BACK + m.sps * p - align;
        int64_t cube = saturate(floor_shift(e * e * e, 2 * m.adc_w + 2), m.y_w);
        int64_t delayed = p >= 2 ? error[p - 2] : m.last_error[m.p + p - 2];

        for (int j = 0; j < cfg->nact; j++) {
            int64_t r = regressor[base - j];
            switch (cfg->alg) {
            case TME_EDC_ALG_LMS:
                gradient[j] += delayed * filtered[base - 2 * m.sps - j];
                break;
            case TME_EDC_ALG_LMF:
                gradient[j] += cube * r;
                break;
            case TME_EDC_ALG_SIGN_SIGN:
                gradient[j] += sign_of(e) * sign_of(r);
                break;
            default:
                if (llabs(e) >= cfg->eth)
                    gradient[j] += sign_of(e) * r;
                break;
            }
        }
        tap_sum += e * level[before];
        level_sum[decision[p]] += e;
    }

    if (cfg->adapt_ffe) {
        int width = m.coef_w + AF;
        for (int j = 0; j < MAX_TAPS; j++) {
            int64_t g = gradient[j];
            int64_t step;
            if (j >= cfg->nact) {
                m.w[j] = 0;
                continue;
            }
            switch (cfg->alg) {
            case TME_EDC_ALG_LMS:
                step = floor_shift(shift_left(g, gsh), cfg->step_ffe);
                break;
            case TME_EDC_ALG_LMF:
                step = floor_shift(shift_left(2 * g, gsh), cfg->step_ffe);
                break;
            case TME_EDC_ALG_SIGN_SIGN:
                step = floor_shift(shift_left(g, m.cf + AF), cfg->step_ffe);
                break;
            default:
                step = floor_shift(shift_left(g, m.cf + AF - m.adc_w + 1), cfg->step_ffe);
                break;
            }
            int64_t leak = cfg->leak ? floor_shift(m.w[j], cfg->leak) : 0;
            m.w[j] = saturate(m.w[j] - leak + step, width);
        }
    }
    if (ml.enabled) {
        mlse_adapt_table(cfg, error, decision, previous);
        return;
    }
    if (cfg->adapt_tap)
        m.wb = saturate(m.wb - floor_shift(shift_left(tap_sum, bsh), cfg->step_tap), B_W + AF);
    if (cfg->adapt_lvl && cfg->pam4) {
        for (int l = 1; l <= 2; l++)
            m.wl[l] = saturate(m.wl[l] - floor_shift(shift_left(level_sum[l], AF), cfg->step_lvl), m.y_w + AF);
    }
}

/* PRBS TRAINING */
static void train_push(const struct train_change *change)
{
    size_t at;

    vector_push(&m.train_queue);
    at = m.train_queue.count - 1;
    while (at > 0 && ((struct train_change *)vector_at(&m.train_queue, at - 1))->cycle > change->cycle) {
        *(struct train_change *)vector_at(&m.train_queue, at) =
            *(struct train_change *)vector_at(&m.train_queue, at - 1);
        at--;
    }
    *(struct train_change *)vector_at(&m.train_queue, at) = *change;
}

static struct train_change no_change(long long cycle)
{
    struct train_change change = {cycle, -1, -1, 0, 0, 0};
    return change;
}

static int gray_symbol(int first, int second)
{
    return first ? (second ? 2 : 3) : (second ? 1 : 0);
}

/* Checker, generator and counts of one word at its arrival. Returns whether the
   word uses the reference, with the reference symbols and the one before them.
   A word that ends a long enough run locks only where lock_allowed is set. */
static int prbs_word(long long t, long long n, const int *decision, int lock_allowed, int *ref_symbol,
                     int *ref_previous)
{
    const struct config *cfg = &m.cfg;
    const uint32_t state_mask = 0x7FFFFFFFu;
    int count = cfg->pam4 ? 2 * m.p : m.p;
    int was_locked = m.check_locked;
    int uses, lost = 0;
    uint8_t bits[2 * MAX_P], ref[2 * MAX_P];
    struct train_change change = no_change(t + AT_TRAIN_STATUS);

    m.lock_event = 0;
    m.loss_event = 0;

    /* decided bits in rx_bits order */
    for (int p = 0; p < m.p; p++) {
        if (cfg->pam4) {
            bits[2 * p] = decision[p] >= 2;
            bits[2 * p + 1] = decision[p] == 1 || decision[p] == 2;
        } else {
            bits[p] = decision[p] == 3;
        }
    }

    /* reference */
    uses = m.gen_active && n >= m.ref_first && n <= m.ref_last;
    *ref_previous = m.gen_last_symbol;
    if (m.gen_active) {
        for (int i = 0; i < count; i++) {
            ref[i] = (uint8_t)parity(m.gen_state & cfg->poly);
            m.gen_state = ((m.gen_state << 1) | ref[i]) & state_mask;
        }
        for (int p = 0; p < m.p; p++)
            ref_symbol[p] = cfg->pam4 ? gray_symbol(ref[2 * p], ref[2 * p + 1]) : 3 * ref[p];
        m.gen_last_symbol = ref_symbol[m.p - 1];
        if (n >= m.ref_last)
            m.gen_active = 0;
    }

    /* checker */
    for (int i = 0; i < count; i++) {
        int predicted = parity(m.check_history & cfg->poly);
        if (predicted == bits[i])
            m.check_run = m.check_run < RUN_CAP ? m.check_run + 1 : RUN_CAP;
        else
            m.check_run = 0;
        m.check_history = ((m.check_history << 1) | bits[i]) & state_mask;
    }

    /* counts and the relock window */
    if (uses) {
        uint32_t wrong = 0;
        for (int i = 0; i < count; i++)
            wrong += bits[i] != ref[i];
        change.errors = wrong;
        change.bits = (uint32_t)count;
        m.total_errors += wrong;
        m.total_bits += count;
        if (was_locked) {
            m.window_words++;
            m.window_errors += wrong;
            if (m.window_words >= cfg->relock_win) {
                lost = m.window_errors > cfg->relock_limit;
                m.window_words = 0;
                m.window_errors = 0;
            }
        }
    }
    if (lost) {
        m.check_locked = 0;
        m.ref_last = n + 1;
        m.check_run = 0;
        m.losses++;
        m.loss_event = 1;
        change.locked = 0;
        change.irq = TME_EDC_IRQ_LOCK_LOST_MASK;
    }

    /* lock */
    if (!was_locked && lock_allowed && m.check_run >= (uint32_t)cfg->lock_run &&
        t >= m.restart_cycle + TME_EDC_LOCK_GAP) {
        m.check_locked = 1;
        m.gen_active = 1;
        m.gen_state = m.check_history;
        m.gen_last_symbol = decision[m.p - 1];
        m.ref_first = n + 2;
        m.ref_last = INT64_MAX;
        m.window_words = 0;
        m.window_errors = 0;
        m.locks++;
        m.lock_event = 1;
        change.locked = 1;
        change.irq = TME_EDC_IRQ_LOCK_MASK;
    }

    /* The interrupt bit reads set in the cycle that STATUS first shows the change. */
    if (change.irq) {
        struct train_change event = no_change(t + AT_TRAIN_STATUS - 1);
        event.irq = change.irq;
        change.irq = 0;
        train_push(&event);
    }
    if (change.bits || change.locked >= 0)
        train_push(&change);
    return uses;
}

/* A DD_NOW write completing at cycle c ends training for words at the slicer
   from c + 2. STATUS shows the end one cycle after the slicer holds it, as it
   shows a lock one cycle after the word that locks has left the slicer. */
static void dd_now_write(long long c)
{
    struct train_change change = no_change(c + AT_DD_NOW + 1);

    m.dd_now_cycle = c;
    change.training = 0;
    train_push(&change);

    /* A restart word that reaches the slicer with the DD_NOW sets STATUS one
       cycle after the end shows, so the end is pushed again behind it. */
    if (m.restart_ahead != NONE && c + AT_DD_NOW >= m.restart_ahead &&
        change.cycle < m.restart_ahead + AT_TRAIN_STATUS - AT_SLICER) {
        change.cycle = m.restart_ahead + AT_TRAIN_STATUS - AT_SLICER;
        train_push(&change);
    }
}

/* Step schedule of one word at adaptation. Returns the settings with the steps in use. */
static const struct config *geared(const struct config *cfg, int arm, int load, int freeze)
{
    static struct config in_use;
    int offset;

    if (arm || load) {
        m.gear_armed = cfg->gear_en;
        m.gear_offset = 0;
        m.gear_count = 0;
    }
    if (!freeze && m.gear_armed) {
        m.gear_armed = 0;
        m.gear_offset = cfg->gear_start;
        m.gear_count = 0;
    }
    offset = m.gear_offset;
    if (!freeze && m.gear_offset != 0 && ++m.gear_count == cfg->gear_words) {
        m.gear_offset--;
        m.gear_count = 0;
    }
    in_use = *cfg;
    in_use.step_ffe = cfg->step_ffe - offset < 4 ? 4 : cfg->step_ffe - offset;
    in_use.step_tap = cfg->step_tap - offset < 4 ? 4 : cfg->step_tap - offset;
    in_use.step_lvl = cfg->step_lvl - offset < 4 ? 4 : cfg->step_lvl - offset;
    return &in_use;
}

/* Rules 1 to 6 of the start-point search for word m, with the lock and loss of
   word m-1 in the state. Returns whether m is a search word and sets *load to
   the point that m loads, or -1. In the MLSE build only words decided with the
   current point's own taps and table count toward its hold. */
static int search_rules(struct search_state *s, const struct config *cfg, int restart_word, int flagged,
                        int training, int uses_ref, int locked_before, int point, int point_match, int *load)
{
    int search, counted;

    *load = -1;
    if (restart_word) {
        s->cur = 0;
        s->count = 0;
        s->tried = 0;
        s->last = 0;
        s->pending = 0;
        s->fresh = 1;
    } else if (flagged) {
        s->fresh = 1;
    }
    if (!restart_word) {
        if (s->prev_lock && s->prev_search) {
            s->pending = 1;
            s->last = s->prev_point;
        }
        if (s->prev_loss) {
            s->cur = s->last;
            s->fresh = 1;
        }
    }
    search = cfg->search_en && training && cfg->hold && !uses_ref && !locked_before;
    counted = search && (!ml.enabled || (point_match && point == s->cur));
    if (s->pending) {
        s->lock_load_cur = s->cur;
        *load = s->last;
        s->cur = s->last;
        s->pending = 0;
        search = 0;
    } else if (search && s->fresh) {
        *load = s->cur;
        s->fresh = 0;
        s->count = 0;
    } else if (counted && s->count + 1 >= cfg->search_hold) {
        s->cur = (s->cur + 1) % cfg->search_points;
        *load = s->cur;
        s->count = 0;
    } else if (counted) {
        s->count++;
    }
    if (search && *load >= 0 && s->tried < 255)
        s->tried++;
    return search;
}

/* MLSE build: whether a word may lock the checker. A search word locks only
   with the taps and table of the point that is current after its own rules,
   so that no later point is on its way through the table banks. The word is
   taken at the slicer once the words before it have gone to adaptation, and
   the rules are run here on a copy of the state. */
static int search_lock_allowed(const struct word_record *w, long long t)
{
    struct search_state copy = m.search;
    const struct config *cfg = &m.cfg;
    int restart_word = w->train_restart;
    long long restart_slicer = restart_word ? t + AT_SLICER : m.restart_slicer;
    int ended = (!restart_word && m.count_ended) ||
        (m.dd_now_cycle != NONE && m.dd_now_cycle + AT_DD_NOW >= restart_slicer);
    int uses = m.gen_active && w->n >= m.ref_first && w->n <= m.ref_last;
    int search, load;

    if (m.deferred_count != 1)
        abort();
    search = search_rules(&copy, cfg, restart_word, w->flagged, cfg->train_en && !ended, uses, m.check_locked,
                          w->table_point, w->point_match, &load);
    return !search || (w->point_match && w->table_point == copy.cur);
}

/* Error words go to adaptation in word order. A word that may still be trained
   waits until every DD_NOW write that reaches the slicer with it is known. */
static void resolve_words(long long now)
{
    while (m.deferred_count > 0) {
        struct pending_word *w = &m.deferred[m.deferred_head];
        const struct config *cfg = &w->cfg;
        const int64_t *error = w->error;
        const int *decision = w->decision;
        int previous = w->previous;
        int freeze = w->freeze;
        int ended, training, restart_word;
        int search, load = -1;

        restart_word = w->restart || w->restart_seen;
        if (w->restart) {
            m.trained_words = 0;
            m.count_ended = 0;
            m.restart_slicer = w->cycle + AT_SLICER;
            w->restart = 0;
            w->restart_seen = 1;
        }
        ended = m.count_ended || (m.dd_now_cycle != NONE && m.dd_now_cycle + AT_DD_NOW >= m.restart_slicer);
        training = cfg->train_en && !ended;
        if (training && now < w->cycle + DD_NOW_LAG)
            break;

        /* start-point search */
        search = search_rules(&m.search, cfg, restart_word, w->flagged, training, w->uses_ref, w->locked_before,
                              w->point, w->point_match, &load);
        m.search.prev_lock = w->lock_event;
        m.search.prev_loss = w->loss_event;
        m.search.prev_search = search;
        m.search.prev_point = w->point;
        {
            struct search_change *change = vector_push(&m.search_queue);
            change->cycle = w->cycle + AT_SEARCH_STATUS;
            change->value = (uint32_t)(w->point & 7) | (uint32_t)(m.search.last & 7) << 4 |
                (uint32_t)m.search.tried << 8 | (uint32_t)search << 16 | (uint32_t)w->locked_after << 17;
        }
        {
            struct atc_word *slot = &m.atc_queue[w->atc_slot];
            int trained = training && w->uses_ref;
            slot->held = training && cfg->hold && !w->uses_ref;
            for (int p = 0; p < m.p; p++) {
                slot->adapt_symbol[p] = (int8_t)(trained ? w->ref_symbol[p] : w->decision[p]);
                slot->adapt_error[p] = (int32_t)(trained ? w->ref_error[p] : w->error[p]);
            }
            slot->resolved = 1;
        }

        if (w->flagged)
            owner_epoch_start(cfg, w->reload_ffe, w->reload_lvl);
        if (training && w->uses_ref) {
            error = w->ref_error;
            decision = w->ref_symbol;
            previous = w->ref_previous;
            m.trained_words++;
            if (cfg->train_words != 0 && m.trained_words >= cfg->train_words) {
                struct train_change change = no_change(w->cycle + AT_TRAIN_STATUS);
                m.count_ended = 1;
                change.training = 0;
                train_push(&change);
            }
        } else if (training && cfg->hold) {
            freeze = 1;
        }
        if (load >= 0)
            freeze = 1;
        {
            struct obs_word *out = vector_push(&m.obs_queue);
            out->cycle = w->cycle + AT_OBS;
            out->pam4 = cfg->pam4;
            for (int i = 0; i < m.ns; i++)
                out->samples[i] = (int16_t)w->regressor[REGRESSOR_BACK + i];
            for (int p = 0; p < m.p; p++)
                out->decisions[p] = (int8_t)decision[p];
        }
        monitor_error_word(w->cycle, w->flagged, cfg, error, decision);
        /* a flagged word pairs no error of the previous configuration */
        if (w->flagged)
            memset(m.last_error, 0, sizeof m.last_error);
        if (!freeze)
            adapt(geared(cfg, w->flagged && w->gear_arm, load >= 0, freeze), w->regressor, w->filtered, error,
                decision, previous);
        else
            geared(cfg, w->flagged && w->gear_arm, load >= 0, freeze);
        memcpy(m.last_error, error, sizeof error[0] * m.p);
        {
            struct search_change *change = vector_push(&m.gear_queue);
            change->cycle = w->cycle + AT_PUBLISH;
            change->value = PLACE(m.gear_offset, TME_EDC_GEAR_STATUS_EXP) |
                PLACE(m.gear_armed, TME_EDC_GEAR_STATUS_ARMED) | PLACE(m.gear_count, TME_EDC_GEAR_STATUS_COUNT);
        }
        if (load >= 0) {
            for (int j = 0; j < MAX_TAPS; j++) {
                int d = j - cfg->cursor;
                m.w[j] = d >= -2 && d <= 2 && j < cfg->nact ? shift_left(cfg->sp[load][d + 2], AF) : 0;
            }
            m.wb = shift_left(cfg->spb[load], AF);
            if (ml.enabled)
                mlse_load_point(cfg, load);
            m.owner_point = load;
            m.search_loads++;
        }

        /* publish */
        {
            struct publish *entry = vector_push(&m.consumer_queue);
            entry->cycle = w->cycle;
            entry->generation = w->generation;
            entry->word = w->n;
            state_from_owner(&entry->state);
            struct publish *snap = vector_push(&m.publish_queue);
            snap->cycle = w->cycle + AT_PUBLISH;
            snap->generation = w->generation;
            snap->state = entry->state;
            mlse_queue_publish(w->cycle + AT_PUBLISH, w->generation, &entry->state);
        }

        m.deferred_head = (m.deferred_head + 1) % DEFERRED_MAX;
        m.deferred_count--;
    }
}

static struct pending_word *defer_word(void)
{
    if (m.deferred_count == DEFERRED_MAX)
        abort();
    m.deferred_count++;
    return &m.deferred[(m.deferred_head + m.deferred_count - 1) % DEFERRED_MAX];
}

static void record_symbols(const int *symbols)
{
    for (int k = 0; k < m.p; k++) {
        int8_t *slot = vector_push(&m.transmitted);
        *slot = (int8_t)(symbols ? (symbols[k] < 0 ? -1 : symbols[k]) : -1);
    }
}

/* Slicer side of a word: decisions, slicer, training, output bits, threshold
   control and the error word to adaptation. t is the cycle that the slicer
   cycle is counted from, so the word is at the slicer in cycle t + 17. */
static void slicer_word_at(struct word_record *w, long long t)
{
    long long n = w->n;
    int block_start = w->block_start;
    int flagged = w->flagged;
    int freeze = w->freeze;
    struct pending_word *pending;
    int64_t x[MAX_P], error[MAX_P], level_tap[4] = {0, 0, 0, 0}, level[4];
    int decision[MAX_P];
    int previous, d;
    struct config *cfg = &m.cfg;

    /* threshold result reaching this word */
    if (m.atc_result_slicer && flagged && t - m.atc_result_cycle <= THR_DROP_LAG) {
        thr_queue_remove_window(m.atc_result_cycle + AT_THR_PUBLISH);
        m.atc_result_slicer = 0;
        m.atc_result = 0;
        m.atc_result_clamp = 0;
    }
    if (m.atc_result_slicer && t + AT_SLICER >= m.atc_result_cycle + AT_THR_PUBLISH)
        m.atc_result_slicer = 0;
    if (m.atc_result && block_start && t >= m.atc_result_cycle + THR_LAG) {
        if (m.atc_result_generation == m.generation)
            memcpy(m.decision_thr, m.atc_result_thr, sizeof m.decision_thr);
        m.atc_result = 0;
    }
    if (flagged)
        start_slicer_epoch(t, w->reload_lvl, w->mod_change);
    if (block_start) {
        m.block_epoch = w->block_epoch;
        m.block_set_word = w->set_word;
        memcpy(m.block_thr, m.decision_thr, sizeof m.block_thr);
        memset(m.block_bits, 0, sizeof m.block_bits);
        m.block_words = 0;
    }

    /* decisions and slicer */
    previous = m.carry;
    if (ml.enabled) {
        mlse_decide(w, previous, decision, x, error);
        for (int l = 0; l < 4; l++)
            level[l] = w->table[l][l];
        d = decision[m.p - 1];
    } else {
        for (int l = 0; l < 4; l++)
            level[l] = m.consumer.level[l];
        for (int h = 0; h < 4; h++)
            level_tap[h] = floor_shift((int64_t)m.consumer.tap * m.consumer.level[h] + (1 << (BF - 1)), BF);
        d = previous;
        for (int p = 0; p < m.p; p++) {
            x[p] = w->y[p] - level_tap[d];
            if (cfg->pam4)
                d = (x[p] >= m.block_thr[0]) + (x[p] >= m.block_thr[1]) + (x[p] >= m.block_thr[2]);
            else
                d = x[p] >= m.block_thr[1] ? 3 : 0;
            decision[p] = d;
            error[p] = saturate(m.consumer.level[d] - x[p], m.y_w);
        }
    }
    m.carry = d;

    /* training */
    pending = defer_word();
    if (w->train_restart) {
        struct train_change change = no_change(t + AT_TRAIN_STATUS);
        checker_restart(t);
        change.locked = 0;
        change.training = cfg->train_en;
        train_push(&change);
        m.restart_ahead = t + AT_SLICER;

        /* The MLSE build takes a word at the slicer as late as the cycle before,
           so a DD_NOW that reaches the slicer with it can be known already. */
        if (m.dd_now_cycle != NONE && m.dd_now_cycle + AT_DD_NOW >= m.restart_ahead &&
            m.dd_now_cycle + AT_DD_NOW + 1 < change.cycle) {
            struct train_change end = no_change(change.cycle);
            end.training = 0;
            train_push(&end);
        }
    }
    pending->point = ml.enabled ? w->table_point : w->point;
    pending->point_match = ml.enabled ? w->point_match : 1;
    pending->locked_before = m.check_locked;
    pending->uses_ref = prbs_word(t, n, decision, ml.enabled ? search_lock_allowed(w, t) : 1, pending->ref_symbol,
                                  &pending->ref_previous);
    pending->locked_after = m.check_locked;
    pending->lock_event = m.lock_event;
    pending->loss_event = m.loss_event;
    pending->restart_seen = 0;
    if (m.block_words < 2) {
        struct block_word *entry = &m.block_word[m.block_words++];
        entry->uses_ref = pending->uses_ref;
        entry->lock = m.lock_event;
        entry->restart = w->train_restart;
        entry->count = cfg->pam4 ? 2 * m.p : m.p;
        entry->offset = cfg->pam4 || block_start ? 0 : m.p;
        entry->poly = cfg->poly;
        entry->add_cycle = t + AT_TRAIN_STATUS - 1;
    }

    /* levels at the slicer */
    {
        struct level_mark *mark = &m.level_marks[m.level_mark_count % LEVEL_HISTORY];
        mark->cycle = t;
        for (int l = 0; l < 4; l++)
            mark->level[l] = (int)level[l];
        m.level_mark_count++;
    }
    /* A trained DFE word feeds back the reference symbol before each symbol in
       place of the decision, so a decision error does not enter the next error. */
    for (int p = 0; p < m.p; p++) {
        int64_t feedback = 0;
        if (pending->uses_ref && !ml.enabled) {
            int decided = p == 0 ? previous : decision[p - 1];
            int sent = p == 0 ? pending->ref_previous : pending->ref_symbol[p - 1];
            feedback = level_tap[decided] - level_tap[sent];
        }
        pending->ref_error[p] = pending->uses_ref ? saturate(level[pending->ref_symbol[p]] - x[p] - feedback, m.y_w) : 0;
    }

    /* bits */
    for (int p = 0; p < m.p; p++) {
        if (cfg->pam4) {
            int first = decision[p] >= 2;
            int second = decision[p] == 1 || decision[p] == 2;
            m.block_bits[(2 * p) / 32] |= (uint32_t)first << ((2 * p) % 32);
            m.block_bits[(2 * p + 1) / 32] |= (uint32_t)second << ((2 * p + 1) % 32);
        } else {
            int bit = (block_start ? 0 : m.p) + p;
            m.block_bits[bit / 32] |= (uint32_t)(decision[p] == 3) << (bit % 32);
        }
    }
    m.block_open = !cfg->pam4 && block_start;
    if (cfg->pam4 || !block_start) {
        struct block *out = vector_push(&m.block_queue);
        out->cycle = t + AT_RECEIVE;
        memcpy(out->bits, m.block_bits, sizeof out->bits);
        out->epoch = m.block_epoch;
        out->set_word = m.block_set_word;
        out->words = m.block_words;
        memcpy(out->word, m.block_word, sizeof out->word);
        m.block_log[m.block_log_next] = *out;
        m.block_log_next = (m.block_log_next + 1) % BLOCK_LOG;
    }

    /* measurements */
    record_symbols(w->has_symbols ? w->symbols : NULL);
    for (int p = 0; p < m.p; p++) {
        int16_t *e = vector_push(&m.errors);
        int8_t *dec = vector_push(&m.decisions);
        int32_t *true_error = vector_push(&m.true_errors);
        int16_t *input = vector_push(&m.inputs);
        long long q = (long long)m.errors.count - 1 - m.dsym;
        int8_t sent = q >= 0 ? *(int8_t *)vector_at(&m.transmitted, (size_t)q) : -1;
        *e = (int16_t)error[p];
        *dec = (int8_t)decision[p];
        *input = (int16_t)x[p];
        *true_error = sent >= 0 ? (int32_t)(level[sent] - x[p]) : INT32_MIN;
        {
            float *scale = vector_push(&m.gain_scale);
            int swing = (int)(level[3] - level[0]);
            *scale = swing != 0 ? (float)(cfg->level[3] - cfg->level[0]) / (float)swing : 1.0f;
        }
    }

    /* threshold control */
    {
        struct atc_word *slot = atc_enqueue();
        slot->cycle = t;
        slot->generation = m.generation;
        slot->cfg = *cfg;
        slot->flagged = flagged;
        slot->reload_thr = w->reload_lvl;
        slot->freeze = freeze;
        slot->held = 0;
        slot->resolved = 0;
        /* the MLSE build labels every word with its decisions, after the reference */
        slot->labelled = cfg->atc_label && (pending->uses_ref || ml.enabled);
        for (int l = 0; l < 4; l++)
            slot->level[l] = (int)level[l];
        for (int p = 0; p < m.p; p++) {
            int label = pending->uses_ref ? pending->ref_symbol[p] : decision[p];
            slot->x[p] = x[p];
            slot->d[p] = (int8_t)decision[p];
            slot->label[p] = (int8_t)(slot->labelled ? label : 0);
        }
        pending->atc_slot = (int)(slot - m.atc_queue);
    }

    /* adaptation and publish */
    pending->cycle = t;
    pending->n = n;
    pending->generation = m.generation;
    pending->cfg = *cfg;
    pending->flagged = flagged;
    pending->reload_ffe = w->reload_ffe;
    pending->reload_lvl = w->reload_lvl;
    pending->restart = w->train_restart;
    pending->gear_arm = w->gear_arm;
    pending->freeze = freeze;
    pending->previous = previous;
    memcpy(pending->decision, decision, sizeof decision[0] * m.p);
    memcpy(pending->error, error, sizeof error[0] * m.p);
    memcpy(pending->regressor, w->regressor, sizeof pending->regressor);
    memcpy(pending->filtered, w->filtered, sizeof pending->filtered);
    resolve_words(ml.enabled ? m.now : t);
}

/* In the MLSE build a word reaches the slicer after later words have arrived,
   so it runs with its own configuration and epoch in place of the active ones. */
static void slicer_word(struct word_record *w)
{
    struct config active = m.cfg;
    long long generation = m.generation;

    m.cfg = w->cfg;
    m.generation = w->generation;
    slicer_word_at(w, w->slicer - AT_SLICER);
    m.cfg = active;
    m.generation = generation;
}

void tme_model_word(long long cycle, const int *samples, const int *symbols)
{
    static struct word_record local;
    long long t = cycle;
    long long n = m.words;
    int block_start = !m.nrz_second;
    int flagged = 0, reload_ffe = 0, reload_lvl = 0, mod_change = 0, train_restart = 0, gear_arm = 0;
    int freeze;
    int align;
    int64_t sum = 0, dc_int, count = 0;
    int u_word[MAX_NS];
    struct config *cfg = &m.cfg;
    struct word_record *w;

    if (!m.ready || !m.rst_n)
        return;

    /* commit */
    if (block_start && m.cur.pending && m.presetn && (m.last_take == NONE || t > m.flag_end)) {
        take_commit(t, &reload_ffe, &reload_lvl, &mod_change, &train_restart, &gear_arm);
        flagged = 1;
    }
    if (flagged)
        start_epoch(reload_ffe);

    /* ingress */
    dc_int = cfg->dc_en ? floor_shift(m.dc + (1 << 15), 16) : 0;
    for (int i = 0; i < m.ns; i++) {
        int64_t a = samples[i];
        int64_t u = saturate(floor_shift((a - dc_int) * cfg->gain + 32, 6), m.adc_w);
        u_word[i] = (int)u;
        m.u[(n * m.ns + i) & (HISTORY - 1)] = (int)u;
        sum += a;
        if (llabs(a) >= cfg->los_mag)
            count++;
    }
    if (cfg->dc_en)
        m.dc = saturate(m.dc + floor_shift(shift_left(sum, 16) - (int64_t)m.ns * m.dc, cfg->dc_shift),
            m.adc_w + 17);
    else
        m.dc = 0;

    {
        struct obs_word *out = vector_push(&m.obs_early_queue);
        out->cycle = t + AT_OBS_EARLY;
        out->pam4 = 0;
        for (int i = 0; i < m.ns; i++)
            out->samples[i] = (int16_t)u_word[i];
    }

    /* loss of signal */
    m.los_count += count;
    m.los_words++;
    if (m.los_words >= cfg->los_win) {
        int state = m.los_state;
        if (m.los_count < cfg->los_assert)
            state = 1;
        else if (m.los_count >= cfg->los_deassert)
            state = 0;
        if (state != m.los_state) {
            struct los_change *change = vector_push(&m.los_queue);
            change->cycle = t + AT_LOS_PORT;
            change->value = state;
        }
        m.los_state = state;
        m.los_count = 0;
        m.los_words = 0;
    }
    freeze = m.los_state || FIELD(m.cur.reg[reg_index(TME_EDC_CTRL_OFFSET)], TME_EDC_CTRL_FREEZE);

    /* adaptive state for the block */
    if (block_start && !flagged) {
        while (m.consumer_queue.count > 0) {
            struct publish *entry = vector_at(&m.consumer_queue, 0);
            if (entry->cycle > t - PUBLISH_LAG)
                break;
            if (entry->generation == m.generation) {
                m.consumer = entry->state;
                m.consumer_word = entry->word;
            }
            vector_pop_front(&m.consumer_queue);
        }
    } else if (block_start) {
        m.consumer_word = -1;
    }

    /* word record */
    w = ml.enabled ? mlse_new_word(n) : &local;
    if (!ml.enabled)
        memset(w, 0, sizeof *w);
    w->n = n;
    w->t = t;
    w->slicer = t + AT_SLICER;
    w->generation = m.generation;
    w->cfg = *cfg;
    w->block_start = block_start;
    w->flagged = flagged;
    w->reload_ffe = reload_ffe;
    w->reload_lvl = reload_lvl;
    w->mod_change = mod_change;
    w->train_restart = train_restart;
    w->gear_arm = gear_arm;
    w->freeze = freeze;
    w->point = m.consumer.point;
    w->block_epoch = (m.cur.epoch + flagged) & 3;
    w->set_word = m.consumer_word;
    w->has_symbols = symbols != NULL;
    if (symbols)
        memcpy(w->symbols, symbols, sizeof w->symbols[0] * m.p);
    precond_word(n, freeze || flagged);
    for (int i = 0; i < REGRESSOR_BACK + m.ns; i++)
        w->regressor[i] = sample_at(n * m.ns - REGRESSOR_BACK + i);

    /* The last 2*SPS filtered samples wait for the next word and are never read. */
    for (int i = 0; i < REGRESSOR_BACK + m.ns - 2 * m.sps; i++)
        w->filtered[i] = filtered_at(n * m.ns - REGRESSOR_BACK + i);

    /* FFE */
    align = m.ds - cfg->cursor;
    for (int p = 0; p < m.p; p++) {
        long long base = n * m.ns + (long long)m.sps * p - align;
        int64_t acc = 0;
        for (int j = 0; j < cfg->nact; j++)
            acc += (int64_t)m.consumer.coef[j] * sample_at(base - j);
        w->y[p] = saturate(floor_shift(acc + (1 << (m.cf - 3)), m.cf - 2), m.y_w);
    }
    monitor_ingress_word(t, u_word);
    tme_wiener_word(u_word, symbols);
    m.nrz_second = !cfg->pam4 && block_start;
    m.words++;

    if (ml.enabled)
        mlse_word(w);
    else
        slicer_word_at(w, t);
}

/* APB */
static uint32_t byte_mask(int strb)
{
    uint32_t mask = 0;
    for (int b = 0; b < 4; b++)
        if (strb & (1 << b))
            mask |= 0xFFu << (8 * b);
    return mask;
}

static void stage_write(unsigned addr, uint32_t value)
{
    if (m.staged_count < 4) {
        m.staged[m.staged_count].index = reg_index(addr);
        m.staged[m.staged_count].value = value;
        m.staged_count++;
    }
}

static int apb_write(unsigned addr, uint32_t wdata, int strb)
{
    enum kind kind = classify(addr);
    uint32_t mask = byte_mask(strb);
    uint32_t old, merged;

    switch (kind) {
    case UNMAPPED:
    case READ_ONLY:
    case READBACK:
    case MONITOR:
        return 1;
    case COUNTER:
        if (m.view.rst_low)
            return 1;
        {
            uint32_t value[COUNTERS] = {0};
            int index = monitor_counter_index(addr);
            if (index < 0)
                return 1;
            value[index] = (mon.view.counter[index] & ~mask) | (wdata & mask);
            monitor_load(1u << index, value);
        }
        return 0;
    case CTRL:
    case IRQ_ENABLE:
        old = m.cur.reg[reg_index(addr)];
        merged = (old & ~mask) | (wdata & mask);
        if (kind == CTRL && FIELD(merged, TME_EDC_CTRL_DD_NOW))
            dd_now_write(m.now);
        if (kind == CTRL && FIELD(merged, TME_EDC_CTRL_CNT_CLEAR)) {
            uint32_t zero[COUNTERS] = {0};
            monitor_load((1u << COUNTERS) - 1u, zero);
        }
        stage_write(addr, merged & (kind == CTRL ? TME_EDC_CTRL_FREEZE_MASK : TME_EDC_IRQ_ALL_MASK));
        return 0;
    case IRQ_STATUS:
        m.staged_clear |= wdata & mask & TME_EDC_IRQ_ALL_MASK;
        return 0;
    case LEVEL_CFG:
        old = m.cur.reg[reg_index(addr)];
        merged = ((old & ~mask) | (wdata & mask)) & (TME_EDC_LEVEL_MON_CFG_EN_MASK | TME_EDC_LEVEL_MON_CFG_WIN_MASK);
        if (FIELD(merged, TME_EDC_LEVEL_MON_CFG_WIN) > TME_EDC_LEVEL_WIN_MAX)
            return 1;
        stage_write(addr, merged);
        return 0;
    case COMMIT:
        if (m.view.rst_low)
            return 1;
        merged = wdata & mask;
        if (FIELD(merged, TME_EDC_COMMIT_GO)) {
            if (m.view.pending)
                return 1;
            m.staged_go = m.rst_n;
            m.staged_go_ffe = FIELD(merged, TME_EDC_COMMIT_RELOAD_FFE);
            m.staged_go_lvl = FIELD(merged, TME_EDC_COMMIT_RELOAD_LVL);
        }
        return 0;
    case HIST_CTRL:
        if (m.view.rst_low)
            return 1;
        old = m.cur.reg[reg_index(addr)];
        stage_write(addr, ((old & ~mask) | (wdata & mask)) & TME_EDC_HIST_CTRL_HOLD_MASK);
        return 0;
    case SNAP:
        if (m.view.rst_low)
            return 1;
        if (FIELD(wdata & mask, TME_EDC_SNAP_TAKE))
            m.staged_snap = m.rst_n;
        return 0;
    case SHADOW:
        if (m.view.pending)
            return 1;
        old = m.cur.reg[reg_index(addr)];
        merged = (old & ~mask) | (wdata & mask);
        merged &= defined_bits(addr);
        if (!shadow_legal(addr, merged))
            return 1;
        stage_write(addr, merged);
        return 0;
    }
    return 1;
}

static uint32_t build_value(void)
{
    return PLACE(m.p, TME_EDC_BUILD_P) | PLACE(m.ntaps, TME_EDC_BUILD_NTAPS) | PLACE(m.adc_w, TME_EDC_BUILD_ADC_W) |
        PLACE(m.coef_w, TME_EDC_BUILD_COEF_W) | PLACE(m.sps, TME_EDC_BUILD_SPS) |
        PLACE(m.max_pos, TME_EDC_BUILD_MAX_POS) | PLACE(ml.enabled, TME_EDC_BUILD_MLSE);
}

static uint32_t pair_value(const int *values, int first, int count)
{
    uint32_t value = 0;
    for (int i = 0; i < count; i++)
        value |= place_signed(values[first + i], TME_EDC_HALF_MASK(i), TME_EDC_HALF_SHIFT(i));
    return value;
}

static int apb_read(unsigned addr, uint32_t *rdata)
{
    const struct visible *v = &m.view;
    enum kind kind = classify(addr);

    *rdata = 0;
    if (kind == UNMAPPED)
        return 1;
    if ((kind == SNAP || kind == READBACK || kind == COUNTER || kind == HIST_CTRL || kind == MONITOR) &&
        v->rst_low)
        return 1;
    if (addr >= TME_EDC_HIST_OFFSET(0)) {
        *rdata = hist_word(m.now - 2, (addr - TME_EDC_HIST_OFFSET(0)) / 4u);
        return 0;
    }
    if (kind == HIST_CTRL) {
        *rdata = (v->reg[reg_index(addr)] & TME_EDC_HIST_CTRL_HOLD_MASK) |
            (v->hist_held ? TME_EDC_HIST_CTRL_HELD_MASK : 0u);
        return 0;
    }

    switch (addr) {
    case TME_EDC_ID_OFFSET:
        *rdata = TME_EDC_ID_VALUE;
        return 0;
    case TME_EDC_BUILD_OFFSET:
        *rdata = build_value();
        return 0;
    case TME_EDC_COMMIT_OFFSET:
        *rdata = PLACE(v->pending, TME_EDC_COMMIT_PENDING) | PLACE(v->in_flight, TME_EDC_COMMIT_IN_FLIGHT);
        return 0;
    case TME_EDC_STATUS_OFFSET:
        *rdata = PLACE(v->pending, TME_EDC_STATUS_PENDING) | PLACE(v->in_flight, TME_EDC_STATUS_IN_FLIGHT) |
            PLACE(v->los, TME_EDC_STATUS_LOS) | PLACE(v->rst_low, TME_EDC_STATUS_RESET) |
            PLACE(v->epoch, TME_EDC_STATUS_EPOCH) | PLACE(v->locked, TME_EDC_STATUS_LOCKED) |
            PLACE(v->training, TME_EDC_STATUS_TRAINING) | (v->hist_held ? TME_EDC_STATUS_HIST_HELD_MASK : 0u) |
            monitor_status_bits();
        return 0;
    case TME_EDC_PRBS_ERRORS_OFFSET:
    case TME_EDC_PRBS_BITS_OFFSET:
    case TME_EDC_PE_ERRORS_OFFSET:
    case TME_EDC_PE_BITS_OFFSET:
        *rdata = mon.view.counter[monitor_counter_index(addr)];
        return 0;
    case TME_EDC_SEARCH_STATUS_OFFSET:
        *rdata = v->search_status;
        return 0;
    case TME_EDC_GEAR_STATUS_OFFSET:
        *rdata = v->gear_status;
        return 0;
    case TME_EDC_SNR_DB_OFFSET:
        *rdata = place_signed(mon.view.snr_db, TME_EDC_SNR_DB_VALUE_MASK, TME_EDC_SNR_DB_VALUE_SHIFT);
        return 0;
    case TME_EDC_SNR_SIGNAL_OFFSET:
        *rdata = mon.view.snr_signal;
        return 0;
    case TME_EDC_SNR_ERROR_OFFSET:
        *rdata = mon.view.snr_error;
        return 0;
    case TME_EDC_LEVEL_MON_OFFSET:
        *rdata = PLACE(mon.view.level_mean, TME_EDC_LEVEL_MON_MEAN) | PLACE(mon.view.level_valid, TME_EDC_LEVEL_MON_VALID);
        return 0;

    case TME_EDC_SNAP_OFFSET:
        *rdata = PLACE(v->snap_done, TME_EDC_SNAP_DONE);
        return 0;
    case TME_EDC_TAP_RB_OFFSET:
        *rdata = ml.enabled ? 0 : place_signed(v->snap.tap, TME_EDC_TAP_RB_VALUE_MASK, TME_EDC_TAP_RB_VALUE_SHIFT);
        return 0;
    case TME_EDC_LEVEL01_RB_OFFSET:
        *rdata = pair_value(mlse_levels(&v->snap), 0, 2);
        return 0;
    case TME_EDC_LEVEL23_RB_OFFSET:
        *rdata = pair_value(mlse_levels(&v->snap), 2, 2);
        return 0;
    case TME_EDC_THR01_RB_OFFSET:
        *rdata = pair_value(v->snap_thr, 0, 2);
        return 0;
    case TME_EDC_THR2_RB_OFFSET:
        *rdata = pair_value(v->snap_thr, 2, 1);
        return 0;
    default:
        break;
    }
    switch (mlse_register(addr)) {
    case MLSE_READ_ONLY:
        *rdata = mlse_cfg_value();
        return 0;
    case MLSE_READBACK:
        *rdata = place_signed(mlse_table_rb(&v->snap, addr), TABLE_FIELD_MASK, 0);
        return 0;
    default:
        break;
    }
    if (kind == READBACK) {
        int j = (int)((addr - TME_EDC_COEF_RB_OFFSET(0)) / 4u);
        *rdata = place_signed(v->snap.coef[j], TME_EDC_COEF_RB_VALUE_MASK, TME_EDC_COEF_RB_VALUE_SHIFT);
        return 0;
    }
    *rdata = v->reg[reg_index(addr)];
    return 0;
}

int tme_model_apb(long long cycle, int write, int addr, unsigned int wdata, int strb, unsigned int *rdata)
{
    uint32_t value = 0;
    int error;

    (void)cycle;
    if (!m.ready)
        return 1;
    if (write) {
        error = apb_write((unsigned)addr & 0xFFFu, wdata, strb);
    } else {
        error = apb_read((unsigned)addr & 0xFFFu, &value);
    }
    if (rdata)
        *rdata = value;
    return error;
}

/* OUTPUTS */
int tme_model_pop_block(long long *cycle, unsigned int *bits)
{
    struct block *out;

    if (!m.ready || m.block_queue.count == 0)
        return 0;
    out = vector_at(&m.block_queue, 0);
    if (out->cycle > m.now)
        return 0;
    *cycle = out->cycle;
    for (int i = 0; i < 8; i++)
        bits[i] = out->bits[i];
    m.popped = *out;
    vector_pop_front(&m.block_queue);
    return 1;
}

int tme_model_pop_obs_early(long long *cycle, int *samples)
{
    const struct obs_word *out;

    if (!m.ready || m.obs_early_queue.count == 0)
        return 0;
    out = vector_at(&m.obs_early_queue, 0);
    if (out->cycle > m.now)
        return 0;
    *cycle = out->cycle;
    for (int i = 0; i < m.ns; i++)
        samples[i] = out->samples[i];
    vector_pop_front(&m.obs_early_queue);
    return 1;
}

int tme_model_pop_obs(long long *cycle, int *samples, int *decisions, int *pam4)
{
    const struct obs_word *out;

    if (!m.ready || m.obs_queue.count == 0)
        return 0;
    out = vector_at(&m.obs_queue, 0);
    if (out->cycle > m.now)
        return 0;
    *cycle = out->cycle;
    *pam4 = out->pam4;
    for (int i = 0; i < m.ns; i++)
        samples[i] = out->samples[i];
    for (int p = 0; p < m.p; p++)
        decisions[p] = out->decisions[p];
    vector_pop_front(&m.obs_queue);
    return 1;
}

int tme_model_obs_queued(void)
{
    return (int)(m.obs_early_queue.count + m.obs_queue.count + mlse_waiting());
}

int tme_model_block_info(long long cycle, int *epoch, long long *set_word)
{
    for (int i = 0; i < BLOCK_LOG; i++) {
        const struct block *entry = &m.block_log[i];
        if (entry->cycle == cycle && entry->cycle > 0) {
            *epoch = entry->epoch;
            *set_word = entry->set_word;
            return 1;
        }
    }
    *epoch = -1;
    *set_word = -2;
    return 0;
}

int tme_model_block_training(long long cycle, int *uses_ref, int *lock, int *restart, int *offset, int *count,
                             unsigned int *poly, long long *add_cycle)
{
    const struct block *entry = &m.popped;

    if (entry->cycle == cycle && entry->cycle > 0) {
        for (int k = 0; k < entry->words; k++) {
            uses_ref[k] = entry->word[k].uses_ref;
            lock[k] = entry->word[k].lock;
            restart[k] = entry->word[k].restart;
            offset[k] = entry->word[k].offset;
            count[k] = entry->word[k].count;
            poly[k] = entry->word[k].poly;
            add_cycle[k] = entry->word[k].add_cycle;
        }
        return entry->words;
    }
    return 0;
}

int tme_model_block_open(void)
{
    return m.block_open;
}

int tme_model_los(long long cycle)
{
    int value = m.cur.los;
    for (size_t i = 0; i < m.los_queue.count; i++) {
        struct los_change *change = vector_at(&m.los_queue, i);
        if (change->cycle > cycle)
            break;
        value = change->value;
    }
    return value;
}

int tme_model_irq(long long cycle)
{
    (void)cycle;
    return m.irq_line;
}

void tme_model_stats(long long from_symbol, double *mse, long long *symbol_errors, long long *count)
{
    double square = 0.0;
    long long wrong = 0, counted = 0;

    if (from_symbol < 0)
        from_symbol = 0;
    for (long long k = from_symbol; k < (long long)m.errors.count; k++) {
        int32_t e = *(int32_t *)vector_at(&m.true_errors, (size_t)k);
        int8_t d = *(int8_t *)vector_at(&m.decisions, (size_t)k);
        double scale = *(float *)vector_at(&m.gain_scale, (size_t)k);
        long long q = k - m.dsym;
        if (e == INT32_MIN)
            continue;
        square += (double)e * (double)e * scale * scale;
        counted++;
        if (q >= 0 && q < (long long)m.transmitted.count) {
            int8_t s = *(int8_t *)vector_at(&m.transmitted, (size_t)q);
            if (s >= 0 && s != d)
                wrong++;
        }
    }
    *mse = counted ? square / (double)counted : 0.0;
    *symbol_errors = wrong;
    *count = counted;
}

/* Exhaustive error-count search over the decided record. A symbol is on the
   wrong side of a threshold at value v when it was sent as the lower level and
   x >= v, or as the upper level and x < v. */
void tme_model_ideal_thresholds(long long from_symbol, int *thresholds)
{
    int x_low = -(1 << m.y_w);
    int range = 1 << (m.y_w + 1);
    int y_low = -(1 << (m.y_w - 1));
    int y_high = (1 << (m.y_w - 1)) - 1;
    long long *below = calloc((size_t)3 * range, sizeof *below);
    long long *above = calloc((size_t)3 * range, sizeof *above);

    if (!below || !above)
        abort();
    if (from_symbol < 0)
        from_symbol = 0;

    /* class histograms */
    for (long long k = from_symbol; k < (long long)m.inputs.count; k++) {
        long long q = k - m.dsym;
        int8_t sent;
        int x;
        if (q < 0 || q >= (long long)m.transmitted.count)
            continue;
        sent = *(int8_t *)vector_at(&m.transmitted, (size_t)q);
        if (sent < 0)
            continue;
        x = *(int16_t *)vector_at(&m.inputs, (size_t)k) - x_low;
        for (int i = 0; i < 3; i++) {
            int lower = m.cfg.pam4 ? i : 0;
            int upper = m.cfg.pam4 ? i + 1 : 3;
            if (!active_threshold(i))
                continue;
            if (sent == lower)
                below[i * range + x]++;
            else if (sent == upper)
                above[i * range + x]++;
        }
    }

    /* sweep */
    for (int i = 0; i < 3; i++) {
        int current = m.slicer_thr[i];
        long long lower_wrong = 0, upper_wrong = 0;
        long long best_count = -1;
        int best = current;

        thresholds[i] = current;
        if (!active_threshold(i))
            continue;
        for (int v = 0; v < range; v++)
            lower_wrong += below[i * range + v];
        for (int v = x_low; v <= y_high; v++) {
            long long wrong = lower_wrong + upper_wrong;
            if (v >= y_low && (best_count < 0 || wrong < best_count ||
                               (wrong == best_count && abs(v - current) < abs(best - current)))) {
                best_count = wrong;
                best = v;
            }
            lower_wrong -= below[i * range + v - x_low];
            upper_wrong += above[i * range + v - x_low];
        }
        thresholds[i] = best;
    }
    free(below);
    free(above);
}

/* Symbols of the decided record that threshold i at value v decides against
   their sent level, with the classes of the exhaustive search. */
long long tme_model_threshold_errors(long long from_symbol, int i, int value)
{
    int lower = m.cfg.pam4 ? i : 0;
    int upper = m.cfg.pam4 ? i + 1 : 3;
    long long wrong = 0;

    if (from_symbol < 0)
        from_symbol = 0;
    for (long long k = from_symbol; k < (long long)m.inputs.count; k++) {
        long long q = k - m.dsym;
        int8_t sent;
        int x;
        if (q < 0 || q >= (long long)m.transmitted.count)
            continue;
        sent = *(int8_t *)vector_at(&m.transmitted, (size_t)q);
        x = *(int16_t *)vector_at(&m.inputs, (size_t)k);
        if ((sent == lower && x >= value) || (sent == upper && x < value))
            wrong++;
    }
    return wrong;
}

void tme_model_atc_times(long long *closed, long long *taken, int *open)
{
    *closed = m.atc_result_cycle == NONE ? -1 : m.atc_result_cycle;
    *taken = m.last_take == NONE ? -1 : m.last_take;
    *open = m.cfg.atc_en && m.atc_open;
}

void tme_model_wiener_config(int *nact, int *cursor, int *levels)
{
    *nact = m.cfg.nact;
    *cursor = m.cfg.cursor;
    for (int l = 0; l < 4; l++)
        levels[l] = m.cfg.level[l];
}

void tme_model_state(int *coef, int *tap, int *levels, int *thresholds)
{
    struct adaptive state;
    state_from_owner(&state);
    for (int j = 0; j < m.ntaps; j++)
        coef[j] = state.coef[j];
    *tap = state.tap;
    for (int l = 0; l < 4; l++)
        levels[l] = state.level[l];
    for (int i = 0; i < 3; i++)
        thresholds[i] = m.slicer_thr[i];
}

void tme_model_train_state(int *locked, int *training, long long *locks, long long *losses, long long *trained_words,
                           long long *errors, long long *bits)
{
    *locked = m.check_locked;
    *training = m.cfg.train_en && !m.count_ended &&
        !(m.dd_now_cycle != NONE && m.dd_now_cycle + AT_DD_NOW >= m.restart_slicer);
    *locks = m.locks;
    *losses = m.losses;
    *trained_words = m.trained_words;
    *errors = m.total_errors;
    *bits = m.total_bits;
}

void tme_model_search_state(int *point, int *cur, int *last, int *tried, int *cur_at_lock, long long *loads)
{
    *point = m.consumer.point;
    *cur = m.search.cur;
    *cur_at_lock = m.search.lock_load_cur;
    *last = m.search.last;
    *tried = m.search.tried;
    *loads = m.search_loads;
}

void tme_model_atc_stats(long long *closes, long long *labelled_closes, long long *switches, long long *counted_words,
                         int *kind)
{
    *closes = m.atc_closes;
    *labelled_closes = m.atc_labelled_closes;
    *switches = m.atc_switches;
    *counted_words = m.atc_counted_words;
    *kind = m.atc_open ? 1 + m.atc_kind : 0;
}
