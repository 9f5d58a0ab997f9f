/* This file is compiled as part of tme_model.c, which includes it after the
   model state, so that both builds share one model. */

#include <stdio.h>

#include "tme_model_mlse.h"

/* REGISTERS AND LIMITS */
#define MLSE_CFG_ADDR 0x0A0u
#define TABLE_INIT_ADDR 0x500u
#define TABLE_RB_ADDR 0x580u
#define TABLE_FIELD_MASK 0x0000FFFFu
#define BM_MAX 1023
#define PM_W 12
#define BANKS 3
#define AT_DETECTOR 11
#define AT_BANK_PUBLISH (AT_PUBLISH - AT_SLICER)  /* after the slicer cycle */
#define WORD_RING 1024
#define Y_RING 65536
#define MAX_WIN (32 + MAX_P + 32)
#define UNREACHED (INT64_MAX / 8)

enum { MLSE_NONE, MLSE_READ_ONLY, MLSE_SHADOW, MLSE_READBACK };

struct block_check {
    long long first;  /* first symbol of the block */
    int acquired;     /* window path metrics a constant apart from the untruncated ones */
    int merged;       /* survivors of every final state meet at the block's last stage */
};

/* A modulation change reloads the table, so a word's modulation counts as
   part of its table. Otherwise a window across a change to a table of equal
   entries would be compared, although the untruncated Viterbi runs other
   states there. */
struct word_table {
    int table[4][4];
    int pam4;
};

struct mlse_totals {
    long long decisions, agree;
    long long checked, violations;
    long long left_table, left_acquisition, left_traceback;
};

struct bank_publish {
    long long cycle;
    long long generation;
    int point;
    int table[4][4];
};

static struct {
    int enabled;
    int block, acq, tb, nb, win, wl, bms;

    /* words from arrival to the end of their bank hold */
    struct word_record ring[WORD_RING];
    long long first;    /* oldest word still holding a bank */
    long long next;     /* next word for the slicer */
    long long arrived;  /* words since rst_n */
    int64_t y[Y_RING];  /* FFE output by symbol since rst_n */

    /* detector banks */
    int bank[BANKS][4][4];
    int bank_point[BANKS];      /* start point of each table */
    int bank_published[BANKS];  /* written by a publish, not by a reload */
    int current;
    long long generation;
    struct vector publishes;  /* struct bank_publish, by cycle */

    /* table accumulators of adaptation */
    int64_t wt[4][4];

    /* untruncated Viterbi of the record since rst_n */
    struct vector survivors;  /* uint8_t per symbol, two bits per state */
    struct vector decided;    /* int8_t MLSE decision per symbol */
    struct vector blocks;     /* struct block_check of every MLSE block */
    struct vector tables;     /* struct word_table of every word */
    int64_t pm[4];

    /* totals of finished records */
    struct mlse_totals total;
    long long faults;
    long long flag_cycle;
} ml;

static void slicer_word(struct word_record *w);

static struct word_record *ring_word(long long n)
{
    return &ml.ring[n % WORD_RING];
}

static int state_active(int pam4, int state)
{
    return pam4 || state == 0 || state == 3;
}

/* REGISTER HOOKS */
static int mlse_register(unsigned addr)
{
    if (addr == MLSE_CFG_ADDR)
        return MLSE_READ_ONLY;
    if (!ml.enabled)
        return MLSE_NONE;
    if (addr >= TABLE_INIT_ADDR && addr < TABLE_INIT_ADDR + 64u)
        return MLSE_SHADOW;
    if (addr >= TABLE_RB_ADDR && addr < TABLE_RB_ADDR + 64u)
        return MLSE_READBACK;
    return MLSE_NONE;
}

static uint32_t mlse_cfg_value(void)
{
    if (!ml.enabled)
        return 0;
    return (uint32_t)ml.block | ((uint32_t)ml.acq << 8) | ((uint32_t)ml.tb << 16);
}

static void mlse_reset_registers(uint32_t *img)
{
    const int level[4] = {-384, -128, 128, 384};
    if (!ml.enabled)
        return;
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            img[(TABLE_INIT_ADDR + 4u * (4u * i + j)) / 4u] =
                place_signed(level[j] * (1 << m.adc_w) / 256, TABLE_FIELD_MASK, 0);
}

static void mlse_decode(const uint32_t *img, struct config *cfg)
{
    if (!ml.enabled)
        return;
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            cfg->table_init[i][j] =
                (int)field_signed(img[(TABLE_INIT_ADDR + 4u * (4u * i + j)) / 4u], TABLE_FIELD_MASK, 0);
}

static int mlse_table_rb(const struct adaptive *snap, unsigned addr)
{
    int entry = (int)((addr - TABLE_RB_ADDR) / 4u);
    return snap->table[entry / 4][entry % 4];
}

/* The level readbacks show the table diagonal in the MLSE build. */
static const int *mlse_levels(const struct adaptive *snap)
{
    static int diagonal[4];
    if (!ml.enabled)
        return snap->level;
    for (int l = 0; l < 4; l++)
        diagonal[l] = snap->table[l][l];
    return diagonal;
}

/* TABLE ADAPTATION */
static void mlse_load_table(const struct config *cfg)
{
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            ml.wt[i][j] = shift_left(cfg->table_init[i][j], AF);
}

/* Start point Q: g*L_l is row 0 of TABLE_INIT about the mean of its outer
   entries, and the tap field of the point is the post-cursor. */
static void mlse_load_point(const struct config *cfg, int point)
{
    int64_t outer = floor_shift((int64_t)cfg->table_init[0][0] + cfg->table_init[0][3], 1);
    int64_t centre[4];

    for (int l = 0; l < 4; l++)
        centre[l] = saturate(cfg->table_init[0][l] - outer, m.y_w);
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            ml.wt[i][j] = shift_left(saturate(centre[j] + floor_shift(cfg->spb[point] * centre[i], BF), m.y_w), AF);
}

static void mlse_owner_table(int table[4][4])
{
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            table[i][j] = ml.enabled ? (int)floor_shift(ml.wt[i][j], AF) : 0;
}

/* T[0][0] and T[0][3] carry the gain reference, so they take one common step. */
static void mlse_adapt_table(const struct config *cfg, const int64_t *error, const int *decision, int previous)
{
    int64_t g[4][4];
    int64_t reference;

    if (!cfg->adapt_lvl)
        return;
    memset(g, 0, sizeof g);
    for (int i = 0; i < cfg->npos; i++) {
        int p = cfg->pos[i];
        int before = p == 0 ? previous : decision[p - 1];
        g[before][decision[p]] += error[p];
    }
    reference = g[0][0] + g[0][3];
    g[0][0] = reference;
    g[0][3] = reference;
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            ml.wt[i][j] = saturate(ml.wt[i][j] - floor_shift(shift_left(g[i][j], AF), cfg->step_lvl), m.y_w + AF);
}

/* TRELLIS */
/* NRZ halves the distance, so that its saturation lies beyond the decision region. */
static int64_t branch_metric(int64_t y, int level, int pam4)
{
    int64_t diff = y - level;
    int64_t distance = diff < 0 ? -diff : diff;
    int64_t metric;

    if (!pam4)
        distance >>= 1;
    metric = (distance * distance) >> ml.bms;
    return metric > BM_MAX ? BM_MAX : metric;
}

static int64_t symbol_y(long long symbol)
{
    return symbol < 0 ? 0 : ml.y[symbol % Y_RING];
}

/* One window. Returns the block's decisions and whether the survivors of every
   final state pass through one state at the block's last stage. */
static int mlse_window(long long first, int pam4, int table[4][4], int *decision, int64_t *before_block)
{
    static uint8_t survivor[MAX_WIN][4];
    int64_t pm[4] = {0, 0, 0, 0};
    int64_t next[4];
    int64_t top = INT64_C(1) << (PM_W - 1);
    int best = -1;
    int last = ml.acq + ml.block - 1;
    int meet = -1, merged = 1;

    for (int s = 0; s < ml.win; s++) {
        int64_t y = symbol_y(first + s);
        int all = 1;

        if (s == ml.acq)
            memcpy(before_block, pm, sizeof pm);

        /* normalization */
        for (int i = 0; i < 4; i++)
            if (state_active(pam4, i) && !(pm[i] & top))
                all = 0;
        if (all)
            for (int i = 0; i < 4; i++)
                if (state_active(pam4, i))
                    pm[i] &= ~top;

        /* add, compare, select */
        for (int j = 0; j < 4; j++) {
            int chosen = -1;
            int64_t low = 0;
            if (!state_active(pam4, j))
                continue;
            for (int i = 0; i < 4; i++) {
                int64_t sum;
                if (!state_active(pam4, i))
                    continue;
                sum = pm[i] + branch_metric(y, table[i][j], pam4);
                if (chosen < 0 || sum < low) {
                    chosen = i;
                    low = sum;
                }
            }
            next[j] = low;
            survivor[s][j] = (uint8_t)chosen;
            if (low >= (INT64_C(1) << PM_W))
                ml.faults++;
        }
        for (int j = 0; j < 4; j++)
            if (state_active(pam4, j))
                pm[j] = next[j];
    }

    /* best final state and traceback */
    for (int j = 0; j < 4; j++)
        if (state_active(pam4, j) && (best < 0 || pm[j] < pm[best]))
            best = j;
    for (int j = 0; j < 4; j++) {
        int state = j;
        if (!state_active(pam4, j))
            continue;
        for (int s = ml.win - 1; s > last; s--)
            state = survivor[s][state];
        if (meet < 0)
            meet = state;
        else if (state != meet)
            merged = 0;
        if (j == best) {
            for (int s = last; s >= ml.acq; s--) {
                decision[s - ml.acq] = state;
                state = survivor[s][state];
            }
        }
    }
    return merged;
}

/* UNTRUNCATED VITERBI */
static void untruncated_symbol(int64_t y, int pam4, int table[4][4], int decision)
{
    int64_t next[4];
    uint8_t packed = 0;

    for (int j = 0; j < 4; j++) {
        int chosen = 0;
        int64_t low = UNREACHED;
        if (state_active(pam4, j)) {
            for (int i = 0; i < 4; i++) {
                int64_t sum;
                if (!state_active(pam4, i) || ml.pm[i] >= UNREACHED)
                    continue;
                sum = ml.pm[i] + branch_metric(y, table[i][j], pam4);
                if (sum < low) {
                    chosen = i;
                    low = sum;
                }
            }
        }
        next[j] = low;
        packed |= (uint8_t)(chosen << (2 * j));
    }
    memcpy(ml.pm, next, sizeof ml.pm);
    *(uint8_t *)vector_push(&ml.survivors) = packed;
    *(int8_t *)vector_push(&ml.decided) = (int8_t)decision;
}

static void report_block(const struct block_check *block, const int8_t *path, int differ)
{
    long long low = block->first - ml.acq, high = block->first + ml.block + ml.tb - 1;

    printf("model: MLSE block at symbol %lld (word %lld) differs from the untruncated Viterbi in %d symbols;"
           " window words %lld to %lld in", block->first, block->first / m.p, differ, low / m.p, high / m.p);
    for (long long word = low / m.p; word <= high / m.p; word++)
        printf(" %s", ((struct word_table *)vector_at(&ml.tables, (size_t)word))->pam4 ? "PAM4" : "NRZ");
    printf(", record of %zu symbols\n", ml.decided.count);
    for (long long k = block->first; k < block->first + ml.block; k++)
        if (path[k] != *(int8_t *)vector_at(&ml.decided, (size_t)k))
            printf("model:   symbol %lld MLSE %d untruncated %d\n", k, *(int8_t *)vector_at(&ml.decided, (size_t)k),
                   path[k]);
}

/* Traces the record back from its best final state and counts the agreement. */
/* The window's tables must be the block's own for the whole window, which
   the untruncated Viterbi holds only for symbols from 0 up to its last. */
static int same_tables(long long first)
{
    long long low = first - ml.acq, high = first + ml.block + ml.tb - 1;
    struct word_table *own = vector_at(&ml.tables, (size_t)(first / m.p));

    if (low < 0 || high >= (long long)ml.decided.count)
        return 0;
    for (long long word = low / m.p; word <= high / m.p; word++)
        if (memcmp(vector_at(&ml.tables, (size_t)word), own, sizeof *own) != 0)
            return 0;
    return 1;
}

/* Traces the record back from its best final state and counts the agreement.
   A block is checked where its tables, its acquisition and its traceback all
   leave the window equal to the untruncated Viterbi. */
static void untruncated_count(struct mlse_totals *count, int report)
{
    size_t symbols = ml.decided.count;
    int8_t *path;
    int state = 0;

    memset(count, 0, sizeof *count);
    if (symbols == 0)
        return;
    path = malloc(symbols);
    if (!path)
        abort();
    for (int j = 1; j < 4; j++)
        if (ml.pm[j] < ml.pm[state])
            state = j;
    for (size_t k = symbols; k-- > 0;) {
        path[k] = (int8_t)state;
        state = (*(uint8_t *)vector_at(&ml.survivors, k) >> (2 * state)) & 3;
    }
    for (size_t k = 0; k < symbols; k++)
        count->agree += path[k] == *(int8_t *)vector_at(&ml.decided, k);
    count->decisions = (long long)symbols;

    for (size_t b = 0; b < ml.blocks.count; b++) {
        struct block_check *block = vector_at(&ml.blocks, b);
        int tables = same_tables(block->first);
        int differ = 0;

        count->left_table += !tables;
        count->left_acquisition += !block->acquired;
        count->left_traceback += !block->merged;
        if (!tables || !block->acquired || !block->merged)
            continue;
        for (long long k = block->first; k < block->first + ml.block; k++)
            if (path[k] != *(int8_t *)vector_at(&ml.decided, (size_t)k))
                differ++;
        count->checked++;
        if (differ) {
            count->violations++;
            if (report)
                report_block(block, path, differ);
        }
    }
    free(path);
}

static void add_totals(struct mlse_totals *sum, const struct mlse_totals *part)
{
    sum->decisions += part->decisions;
    sum->agree += part->agree;
    sum->checked += part->checked;
    sum->violations += part->violations;
    sum->left_table += part->left_table;
    sum->left_acquisition += part->left_acquisition;
    sum->left_traceback += part->left_traceback;
}

static void untruncated_restart(void)
{
    struct mlse_totals count;

    untruncated_count(&count, 1);
    add_totals(&ml.total, &count);
    vector_clear(&ml.survivors);
    vector_clear(&ml.decided);
    vector_clear(&ml.blocks);
    vector_clear(&ml.tables);
    memset(ml.pm, 0, sizeof ml.pm);
}

/* DECISIONS OF A WORD */
/* The acquisition has merged when the window's path metrics before the block
   are the untruncated ones plus one constant over the active states. */
static int acquired(int pam4, const int64_t *window)
{
    int64_t offset = 0;
    int first = 1;

    for (int j = 0; j < 4; j++) {
        if (!state_active(pam4, j))
            continue;
        if (ml.pm[j] >= UNREACHED)
            return 0;
        if (first)
            offset = window[j] - ml.pm[j];
        else if (window[j] - ml.pm[j] != offset)
            return 0;
        first = 0;
    }
    return 1;
}

static void mlse_decide(struct word_record *w, int previous, int *decision, int64_t *x, int64_t *error)
{
    int pam4 = w->cfg.pam4;

    struct word_table *own = vector_push(&ml.tables);

    memcpy(own->table, w->table, sizeof w->table);
    own->pam4 = pam4;
    for (int b = 0; b < ml.nb; b++) {
        long long block_first = w->n * m.p + (long long)b * ml.block;
        int64_t before_block[4];
        struct block_check *check = vector_push(&ml.blocks);

        check->first = block_first;
        check->merged = mlse_window(block_first - ml.acq, pam4, w->table, decision + b * ml.block, before_block);
        check->acquired = acquired(pam4, before_block);
        for (int p = b * ml.block; p < (b + 1) * ml.block; p++)
            untruncated_symbol(w->y[p], pam4, w->table, decision[p]);
    }
    for (int p = 0; p < m.p; p++) {
        int d = decision[p];
        int before = p == 0 ? previous : decision[p - 1];
        x[p] = saturate(w->y[p] - w->table[before][d] + w->table[d][d], m.y_w + 1);
        error[p] = saturate(w->table[d][d] - x[p], m.y_w);
    }
}

/* BANKS */
static int bank_free(int b, long long c)
{
    if (b == ml.current)
        return 0;
    for (long long k = ml.first; k < ml.arrived; k++) {
        struct word_record *w = ring_word(k);
        if (w->taken && w->bank == b && w->slicer >= c)
            return 0;
    }
    return 1;
}

static int lowest_free(long long c, int *free_count)
{
    int lowest = -1;
    *free_count = 0;
    for (int b = 0; b < BANKS; b++) {
        if (!bank_free(b, c))
            continue;
        (*free_count)++;
        if (lowest < 0)
            lowest = b;
    }
    return lowest;
}

static void bank_take(struct word_record *w, long long c)
{
    int free_count;

    if (w->flagged) {
        ml.generation = w->generation;
        if (w->reload_lvl) {
            int b = lowest_free(c, &free_count);
            if (b < 0) {
                ml.faults++;
                b = ml.current;
            }
            memcpy(ml.bank[b], w->cfg.table_init, sizeof ml.bank[b]);
            ml.bank_point[b] = ml.bank_point[ml.current];
            ml.bank_published[b] = 0;
            ml.current = b;
        }
    }
    if (w->block_start || w->n == 0)
        w->bank = ml.current;
    else
        w->bank = ring_word(w->n - 1)->bank;
    memcpy(w->table, ml.bank[w->bank], sizeof w->table);
    w->table_point = ml.bank_point[w->bank];
    w->point_match = ml.bank_published[w->bank] && w->table_point == w->point;
    w->taken = 1;
}

static void bank_publish(long long c, struct bank_publish *entry)
{
    int free_count, b;

    if (entry->generation != ml.generation)
        return;
    b = lowest_free(c, &free_count);
    if (free_count < 2)
        return;
    memcpy(ml.bank[b], entry->table, sizeof ml.bank[b]);
    ml.bank_point[b] = entry->point;
    ml.bank_published[b] = 1;
    ml.current = b;
}

/* SEQUENCING */
/* A word is taken at the slicer once every DD_NOW write that reaches the
   slicer with it is known. Its search rules are then settled, and whether it
   may lock the checker depends on them. */
static void mlse_advance(void)
{
    while (ml.next < ml.arrived) {
        struct word_record *w = ring_word(ml.next);
        if (w->slicer == NOT_YET || !w->taken || w->slicer - AT_SLICER + DD_NOW_LAG > m.now)
            break;
        if (w->flagged) {
            m.flag_end = w->slicer + AT_BANK_PUBLISH;
            ml.flag_cycle = w->slicer - AT_SLICER;
        }
        slicer_word(w);
        ml.next++;
    }
}

/* Takes at t_n + 11, then the publishes of the cycle, whose banks are current from the next cycle. */
static void mlse_cycle(long long c)
{
    if (!ml.enabled)
        return;
    for (long long k = ml.first; k < ml.arrived; k++) {
        struct word_record *w = ring_word(k);
        if (!w->taken && w->t + AT_DETECTOR <= c)
            bank_take(w, c);
    }
    while (ml.publishes.count > 0) {
        struct bank_publish *entry = vector_at(&ml.publishes, 0);
        if (entry->cycle > c)
            break;
        bank_publish(c, entry);
        vector_pop_front(&ml.publishes);
    }
    while (ml.first < ml.next && ring_word(ml.first)->slicer < c)
        ml.first++;
    mlse_advance();
}

/* Words whose decisions are complete but that the slicer has not taken yet */
static long long mlse_waiting(void)
{
    long long waiting = 0;

    for (long long k = ml.next; k < ml.arrived; k++)
        if (ring_word(k)->slicer != NOT_YET)
            waiting++;
    return waiting;
}

static struct word_record *mlse_new_word(long long n)
{
    struct word_record *w;

    if (ml.arrived - ml.first >= WORD_RING)
        abort();
    w = ring_word(n);
    memset(w, 0, sizeof *w);
    return w;
}

/* A word after its FFE. Its arrival completes the decisions of word n - WL. */
static void mlse_word(struct word_record *w)
{
    long long earlier = w->n - ml.wl;

    for (int p = 0; p < m.p; p++)
        ml.y[(w->n * m.p + p) % Y_RING] = w->y[p];
    w->slicer = NOT_YET;
    ml.arrived = w->n + 1;
    if (earlier >= 0 && earlier >= ml.first)
        ring_word(earlier)->slicer = w->t + ml.win + AT_SLICER;
    mlse_advance();
}

static void mlse_queue_publish(long long cycle, long long generation, const struct adaptive *state)
{
    struct bank_publish *entry;

    if (!ml.enabled)
        return;
    entry = vector_push(&ml.publishes);
    entry->cycle = cycle;
    entry->generation = generation;
    entry->point = state->point;
    memcpy(entry->table, state->table, sizeof entry->table);
}

static void mlse_datapath_reset(void)
{
    if (!ml.enabled)
        return;
    untruncated_restart();
    ml.first = ml.next = ml.arrived = 0;
    memset(ml.y, 0, sizeof ml.y);
    memset(ml.bank, 0, sizeof ml.bank);
    memcpy(ml.bank[0], m.cfg.table_init, sizeof ml.bank[0]);
    memset(ml.bank_point, 0, sizeof ml.bank_point);
    memset(ml.bank_published, 0, sizeof ml.bank_published);
    ml.current = 0;
    ml.generation = m.generation;
    vector_clear(&ml.publishes);
}

/* DPI */
void tme_model_mlse_init(int block, int acquisition, int traceback)
{
    ml.enabled = 1;
    ml.block = block;
    ml.acq = acquisition;
    ml.tb = traceback;
    ml.nb = m.p / block;
    ml.win = acquisition + block + traceback;
    ml.wl = 1 + (traceback - 1) / m.p;
    ml.bms = 2 * m.adc_w - 10;
    vector_init(&ml.publishes, sizeof(struct bank_publish));
    vector_init(&ml.survivors, sizeof(uint8_t));
    vector_init(&ml.decided, sizeof(int8_t));
    vector_init(&ml.blocks, sizeof(struct block_check));
    vector_init(&ml.tables, sizeof(struct word_table));
    memset(ml.pm, 0, sizeof ml.pm);
    memset(&ml.total, 0, sizeof ml.total);
    ml.faults = 0;

    /* the reset image and the reset state with the table */
    build_reset_image();
    decode_config(m.reset_image, &m.reset_cfg);
    register_reset();
    datapath_reset();
    initial_state(&m.reset_cfg, &m.latest);
    m.view = m.cur;
}

void tme_model_mlse_stats(long long *decisions, long long *agree, long long *blocks_checked,
                          long long *violations, long long *left_out, long long *faults)
{
    struct mlse_totals count;

    untruncated_count(&count, 1);
    add_totals(&count, &ml.total);
    *decisions = count.decisions;
    *agree = count.agree;
    *blocks_checked = count.checked;
    *violations = count.violations;
    left_out[0] = count.left_table;
    left_out[1] = count.left_acquisition;
    left_out[2] = count.left_traceback;
    *faults = ml.faults;
}

void tme_model_mlse_table(int *table)
{
    int owner[4][4];
    mlse_owner_table(owner);
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            table[4 * i + j] = owner[i][j];
}

long long tme_model_mlse_flag_cycle(void)
{
    return m.last_take != NONE && m.flag_end != NOT_YET ? ml.flag_cycle : -1;
}

int tme_model_blocks_queued(void)
{
    return (int)(m.block_queue.count + mlse_waiting());
}
