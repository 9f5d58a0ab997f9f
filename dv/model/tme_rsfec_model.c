#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "tme_rsfec_model.h"

/* CODE */
#define RS_N 544
#define RS_T 15
#define RS_PARITY 30
#define GF_SIZE 1024
#define GF_ORDER 1023
#define GF_POLY 0x409
#define CW_BITS 5440
#define CW_WORDS 17
#define CW_UINTS 170  /* 32-bit words of a codeword */
#define WORD_UINTS 10  /* 32-bit words of a 320-bit word */

/* TIMING */
#define AT_RESULT 60  /* cycles after E */
#define AT_OUTPUT 61
#define PIPE 8  /* codewords in flight, at most four at P = 128 */

/* STREAM */
#define RING_BITS 16384
#define RING_MASK (RING_BITS / 64 - 1)

/* LOCK STATES */
#define HUNT 0
#define CONFIRM 1
#define LOCKED 2

/* REGISTER MAP */
#define REG_ID 0x000
#define REG_PARAM 0x004
#define REG_CTRL 0x008
#define REG_LOCK_CFG 0x00C
#define REG_STATUS 0x010
#define REG_LOCK_LOST 0x014
#define REG_SLIPS 0x018
#define REG_IRQ_STATUS 0x01C
#define REG_IRQ_ENABLE 0x020
#define REG_MON_CTRL 0x024
#define REG_DEGRADE_CFG 0x028
#define REG_DEGRADE_ACT 0x02C
#define REG_DEGRADE_DEACT 0x030
#define REG_DEGRADE_LAST 0x034
#define REG_COUNTERS 0x100
#define REG_COUNTERS_END 0x128
#define REG_HIST 0x140
#define REG_LAST 0x1C4
#define ID_VALUE 0x544D5201u

#define IRQ_LOCK 0x1u
#define IRQ_LOCK_LOST 0x2u
#define IRQ_DEGRADED_SET 0x4u
#define IRQ_DEGRADED_CLEARED 0x8u
#define IRQ_MASK 0xFu

/* MONITOR COUNTERS */
#define CNT_CODEWORDS 0
#define CNT_CORRECTED 1
#define CNT_UNCORRECTABLE 2
#define CNT_SYMBOLS 3
#define CNT_BITS 4
#define CNT_HIST 5
#define HIST_BINS 17
#define COUNTERS (CNT_HIST + HIST_BINS)

/* GF(2^10) TABLES */
static uint16_t gf_exp[2 * GF_ORDER];
static int gf_log[GF_SIZE];
static int gf_ready;

static void gf_init(void)
{
    unsigned value = 1;

    if (gf_ready)
        return;
    for (int i = 0; i < GF_ORDER; i++) {
        gf_exp[i] = (uint16_t)value;
        gf_exp[i + GF_ORDER] = (uint16_t)value;
        gf_log[value] = i;
        value <<= 1;
        if (value & GF_SIZE)
            value ^= GF_POLY;
    }
    gf_log[0] = -1;
    gf_ready = 1;
}

static unsigned gf_mul(unsigned a, unsigned b)
{
    if (!a || !b)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static unsigned gf_div(unsigned a, unsigned b)
{
    if (!a)
        return 0;
    return gf_exp[gf_log[a] + GF_ORDER - gf_log[b]];
}

/* alpha^exponent for any integer exponent */
static unsigned gf_pow(long exponent)
{
    long reduced = exponent % GF_ORDER;
    if (reduced < 0)
        reduced += GF_ORDER;
    return gf_exp[reduced];
}

static int degree_of(const uint16_t *poly, int length)
{
    for (int i = length - 1; i >= 0; i--)
        if (poly[i])
            return i;
    return -1;
}

static int popcount10(unsigned value)
{
    int count = 0;
    for (; value; value &= value - 1)
        count++;
    return count;
}

/* DECODER */
/* Sugiyama's Euclidean algorithm, a root search by direct evaluation over the
   544 positions and Forney's values. The error pattern is then checked against
   every syndrome, so a result is correctable exactly when a codeword lies
   within 15 symbols and never on an inconsistent locator. */
struct decode_result {
    int correctable;
    int errors;
    int bit_errors;
    int zero;
    int position[RS_T];  /* time index */
    uint16_t value[RS_T];
};

#define POLY_LEN 32

static void decode(const uint16_t *symbol, struct decode_result *res)
{
    uint16_t syndrome[RS_PARITY];
    uint16_t r_prev[POLY_LEN], r_cur[POLY_LEN], t_prev[POLY_LEN], t_cur[POLY_LEN];
    uint16_t *rp = r_prev, *rc = r_cur, *tp = t_prev, *tc = t_cur, *swap;
    int nonzero = 0, any = 0, degree, roots;
    int root_exponent[RS_T];
    int lambda_log[RS_T + 1], lambda_step[RS_T + 1];

    memset(res, 0, sizeof *res);

    /* syndromes */
    for (int k = 0; k < RS_N; k++)
        nonzero += symbol[k] != 0;
    res->zero = nonzero <= RS_T;
    for (int i = 0; i < RS_PARITY; i++) {
        unsigned acc = 0;
        for (int k = 0; k < RS_N; k++) {
            if (acc)
                acc = gf_exp[gf_log[acc] + i];
            acc ^= symbol[k];
        }
        syndrome[i] = (uint16_t)acc;
        any |= acc != 0;
    }
    if (!any) {
        res->correctable = 1;
        return;
    }

    /* key equation */
    memset(r_prev, 0, sizeof r_prev);
    memset(r_cur, 0, sizeof r_cur);
    memset(t_prev, 0, sizeof t_prev);
    memset(t_cur, 0, sizeof t_cur);
    r_prev[RS_PARITY] = 1;
    memcpy(r_cur, syndrome, sizeof syndrome);
    t_cur[0] = 1;
    while (degree_of(rc, POLY_LEN) >= RS_T) {
        int dc = degree_of(rc, POLY_LEN);
        int dp;
        while ((dp = degree_of(rp, POLY_LEN)) >= dc) {
            int shift = dp - dc;
            unsigned factor = gf_div(rp[dp], rc[dc]);
            for (int i = 0; i + shift < POLY_LEN; i++) {
                rp[i + shift] ^= (uint16_t)gf_mul(factor, rc[i]);
                tp[i + shift] ^= (uint16_t)gf_mul(factor, tc[i]);
            }
        }
        swap = rp;
        rp = rc;
        rc = swap;
        swap = tp;
        tp = tc;
        tc = swap;
    }
    degree = degree_of(tc, POLY_LEN);
    if (degree < 1 || degree > RS_T || tc[0] == 0)
        return;

    /* roots at alpha^-e, e = 543 - k */
    for (int j = 0; j <= degree; j++) {
        lambda_log[j] = tc[j] ? gf_log[tc[j]] : -1;
        lambda_step[j] = (GF_ORDER - j) % GF_ORDER;
    }
    roots = 0;
    for (int e = 0; e < RS_N; e++) {
        unsigned sum = 0;
        for (int j = 0; j <= degree; j++) {
            if (lambda_log[j] < 0)
                continue;
            sum ^= gf_exp[lambda_log[j]];
            lambda_log[j] += lambda_step[j];
            if (lambda_log[j] >= GF_ORDER)
                lambda_log[j] -= GF_ORDER;
        }
        if (sum == 0) {
            if (roots == degree)
                return;
            root_exponent[roots++] = e;
        }
    }
    if (roots != degree)
        return;

    /* values */
    for (int n = 0; n < roots; n++) {
        int e = root_exponent[n];
        unsigned omega = 0, odd = 0;
        for (int j = 0; j < RS_T; j++)
            omega ^= gf_mul(rc[j], gf_pow(-(long)e * j));
        for (int j = 1; j <= degree; j += 2)
            odd ^= gf_mul(tc[j], gf_pow(-(long)e * j));
        if (!odd)
            return;
        res->position[n] = RS_N - 1 - e;
        res->value[n] = (uint16_t)gf_div(omega, odd);
    }

    /* pattern against every syndrome */
    for (int i = 0; i < RS_PARITY; i++) {
        unsigned sum = 0;
        for (int n = 0; n < roots; n++)
            sum ^= gf_mul(res->value[n], gf_pow((long)i * root_exponent[n]));
        if (sum != syndrome[i])
            return;
    }

    for (int n = 0; n < roots; n++) {
        if (!res->value[n])
            continue;
        res->position[res->errors] = res->position[n];
        res->value[res->errors] = res->value[n];
        res->errors++;
        res->bit_errors += popcount10(res->value[n]);
    }
    res->correctable = 1;
}

/* BIT ACCESS */
static unsigned symbol_at(const uint32_t *bits, int k)
{
    int first = 10 * k;
    uint64_t pair = bits[first / 32];
    if (first / 32 + 1 < CW_UINTS)
        pair |= (uint64_t)bits[first / 32 + 1] << 32;
    return (unsigned)(pair >> (first % 32)) & 0x3FF;
}

static void xor_symbol(uint32_t *bits, int k, unsigned value)
{
    int first = 10 * k;
    uint64_t pair = (uint64_t)value << (first % 32);
    bits[first / 32] ^= (uint32_t)pair;
    if (pair >> 32)
        bits[first / 32 + 1] ^= (uint32_t)(pair >> 32);
}

static void ring_put(uint64_t *ring, long long position, uint32_t value, int count)
{
    int shift = (int)(position & 63);
    int index = (int)((position >> 6) & RING_MASK);
    uint64_t mask = count >= 32 ? 0xFFFFFFFFull : (((uint64_t)1 << count) - 1);
    uint64_t data = (uint64_t)value & mask;

    ring[index] = (ring[index] & ~(mask << shift)) | (data << shift);
    if (shift + count > 64) {
        int next = (index + 1) & RING_MASK;
        ring[next] = (ring[next] & ~(mask >> (64 - shift))) | (data >> (64 - shift));
    }
}

static uint32_t ring_get32(const uint64_t *ring, long long position)
{
    int shift = (int)(position & 63);
    int index = (int)((position >> 6) & RING_MASK);
    uint64_t value = ring[index] >> shift;
    if (shift > 32)
        value |= ring[(index + 1) & RING_MASK] << (64 - shift);
    return (uint32_t)value;
}

/* STATE */
struct codeword {
    long long e_cycle;
    int offset;
    struct decode_result result;
    int delivered;
    uint32_t bits[CW_UINTS];  /* received, then what leaves */
};

struct settings {
    int correct_en;
    int lock_good, loss_bad;
    int window;
    uint32_t act, deact;
};

struct rsfec {
    int used;
    int p, cnt_w;
    long long now;

    /* gearbox */
    uint64_t ring[RING_BITS / 64];
    long long position;  /* bits since rst_n */
    long long start;  /* first bit of the codeword being assembled */
    int assembling;  /* start is known */
    int assemble_now;  /* last bit arrived in the previous cycle */

    /* codewords from E to O + 16 */
    struct codeword pipe[PIPE];
    int head, count;

    /* lock unit */
    int state, target, good, bad, last_offset;
    int loss_shows;

    /* registers */
    struct settings set;
    int mon_clear;
    uint32_t irq_enable, irq_status;
    int irq_line;
    uint32_t lock_lost, slips;
    int restart_pending, snapshot_pending, clear_pending;
    int judged, pending_write, pending_error, pending_addr;
    uint32_t pending_value, pending_data, pending_irq_clear;

    /* monitor */
    uint64_t counter[COUNTERS], snapshot[COUNTERS];
    int window_open;
    long long window_length, window_count;
    uint32_t window_sum, degrade_last;
    int degraded_flag;

    /* ports of the previous cycle */
    int lock_before, degraded_before, rst_n_before;

    long long assembled, judged_count, delivered, slip_events, losses;
};

static struct rsfec models[TME_RSFEC_MODELS];

static struct rsfec *model_of(int handle)
{
    if (handle < 0 || handle >= TME_RSFEC_MODELS || !models[handle].used)
        abort();
    return &models[handle];
}

static void reset_settings(struct settings *s)
{
    s->correct_en = 1;
    s->lock_good = 3;
    s->loss_bad = 3;
    s->window = 10;
    s->act = 2048;
    s->deact = 1024;
}

static void reset_registers(struct rsfec *m)
{
    reset_settings(&m->set);
    m->mon_clear = 0;
    m->irq_enable = 0;
    m->irq_status = 0;
    m->irq_line = 0;
    m->lock_lost = 0;
    m->slips = 0;
    m->restart_pending = 0;
    m->snapshot_pending = 0;
    m->clear_pending = 0;
    m->judged = 0;
    memset(m->counter, 0, sizeof m->counter);
    memset(m->snapshot, 0, sizeof m->snapshot);
    m->window_open = 0;
    m->window_sum = 0;
    m->window_count = 0;
    m->degrade_last = 0;
    m->degraded_flag = 0;
}

static void reset_datapath(struct rsfec *m)
{
    m->position = 0;
    m->start = 0;
    m->assembling = 1;
    m->assemble_now = 0;
    m->head = 0;
    m->count = 0;
    m->state = HUNT;
    m->target = 0;
    m->good = 0;
    m->bad = 0;
    m->last_offset = 0;
}

int tme_rsfec_model_new(int p, int cnt_w)
{
    if (p < 8 || p > 128 || (p & 1) || cnt_w < 8 || cnt_w > 48)
        return -1;
    gf_init();
    for (int handle = 0; handle < TME_RSFEC_MODELS; handle++) {
        struct rsfec *m = &models[handle];
        if (m->used)
            continue;
        memset(m, 0, sizeof *m);
        m->used = 1;
        m->p = p;
        m->cnt_w = cnt_w;
        reset_registers(m);
        reset_datapath(m);
        m->rst_n_before = 1;
        return handle;
    }
    return -1;
}

void tme_rsfec_model_free(int handle)
{
    model_of(handle)->used = 0;
}

/* REGISTER READS */
static int lock_port(const struct rsfec *m, int rst_n)
{
    return rst_n && m->state == LOCKED;
}

static uint32_t counter_word(const struct rsfec *m, int index, int high)
{
    uint64_t value = m->snapshot[index];
    return high ? (uint32_t)(value >> 32) : (uint32_t)value;
}

/* Returns 0 and the value for a mapped, aligned address, or 1 */
static int read_register(const struct rsfec *m, int addr, int rst_n, uint32_t *value)
{
    *value = 0;
    if (addr & 3)
        return 1;
    switch (addr) {
    case REG_ID:
        *value = ID_VALUE;
        return 0;
    case REG_PARAM:
        *value = (uint32_t)m->p | (uint32_t)m->cnt_w << 8;
        return 0;
    case REG_CTRL:
        *value = (uint32_t)m->set.correct_en;
        return 0;
    case REG_LOCK_CFG:
        *value = (uint32_t)m->set.lock_good | (uint32_t)m->set.loss_bad << 8;
        return 0;
    case REG_STATUS:
        *value = (uint32_t)lock_port(m, rst_n) | (uint32_t)m->degraded_flag << 1 |
                 (uint32_t)m->state << 2 | (uint32_t)!rst_n << 4 |
                 (uint32_t)(m->state == HUNT ? m->last_offset : m->target) << 16;
        return 0;
    case REG_LOCK_LOST:
        *value = m->lock_lost;
        return 0;
    case REG_SLIPS:
        *value = m->slips;
        return 0;
    case REG_IRQ_STATUS:
        *value = m->irq_status;
        return 0;
    case REG_IRQ_ENABLE:
        *value = m->irq_enable;
        return 0;
    case REG_MON_CTRL:
        *value = (uint32_t)m->mon_clear << 1;
        return 0;
    case REG_DEGRADE_CFG:
        *value = (uint32_t)m->set.window;
        return 0;
    case REG_DEGRADE_ACT:
        *value = m->set.act;
        return 0;
    case REG_DEGRADE_DEACT:
        *value = m->set.deact;
        return 0;
    case REG_DEGRADE_LAST:
        *value = m->degrade_last;
        return 0;
    default:
        break;
    }
    if (addr >= REG_COUNTERS && addr < REG_COUNTERS_END) {
        *value = counter_word(m, (addr - REG_COUNTERS) / 8, (addr & 4) != 0);
        return 0;
    }
    if (addr >= REG_HIST && addr <= REG_LAST) {
        *value = counter_word(m, CNT_HIST + (addr - REG_HIST) / 8, (addr & 4) != 0);
        return 0;
    }
    return 1;
}

static int read_only(int addr)
{
    return addr == REG_ID || addr == REG_PARAM || addr == REG_STATUS || addr == REG_DEGRADE_LAST ||
           addr >= REG_COUNTERS;
}

static uint32_t strobe_mask(int pstrb)
{
    uint32_t mask = 0;
    for (int lane = 0; lane < 4; lane++)
        if (pstrb & (1 << lane))
            mask |= 0xFFu << (8 * lane);
    return mask;
}

/* APB JUDGEMENT */
static void judge(struct rsfec *m, int rst_n, int pwrite, int addr, uint32_t pwdata, int pstrb)
{
    uint32_t old, merged, mask = strobe_mask(pstrb);
    int error = read_register(m, addr, rst_n, &old);

    m->judged = 1;
    m->pending_write = pwrite != 0;
    m->pending_addr = addr;
    m->pending_data = 0;
    m->pending_irq_clear = 0;
    if (!pwrite) {
        m->pending_error = error;
        m->pending_data = error ? 0 : old;
        return;
    }
    if (!error && read_only(addr))
        error = 1;
    merged = (old & ~mask) | (pwdata & mask);
    if (!error) {
        switch (addr) {
        case REG_LOCK_CFG:
            error = (merged & 0xF) == 0 || ((merged >> 8) & 0xF) == 0;
            break;
        case REG_DEGRADE_CFG:
            error = (merged & 0x1F) > 20;
            break;
        case REG_DEGRADE_ACT:
            error = merged < m->set.deact;
            break;
        case REG_DEGRADE_DEACT:
            error = merged > m->set.act;
            break;
        case REG_IRQ_STATUS:
            m->pending_irq_clear = pwdata & IRQ_MASK & ((pstrb & 1) ? 0xFFu : 0);
            break;
        default:
            break;
        }
    }
    m->pending_error = error;
    m->pending_value = merged;
}

static void apply_write(struct rsfec *m, uint32_t *irq_clear, int *lost_clear, int *slips_clear)
{
    uint32_t value = m->pending_value;

    switch (m->pending_addr) {
    case REG_CTRL:
        m->set.correct_en = value & 1;
        if (value & 0x100u)
            m->restart_pending = 1;
        break;
    case REG_LOCK_CFG:
        m->set.lock_good = value & 0xF;
        m->set.loss_bad = (value >> 8) & 0xF;
        break;
    case REG_LOCK_LOST:
        *lost_clear = 1;
        break;
    case REG_SLIPS:
        *slips_clear = 1;
        break;
    case REG_IRQ_STATUS:
        *irq_clear = m->pending_irq_clear;
        break;
    case REG_IRQ_ENABLE:
        m->irq_enable = value & IRQ_MASK;
        break;
    case REG_MON_CTRL:
        m->mon_clear = (value >> 1) & 1;
        if (value & 1) {
            m->snapshot_pending = 1;
            m->clear_pending = m->mon_clear;
        }
        break;
    case REG_DEGRADE_CFG:
        m->set.window = value & 0x1F;
        break;
    case REG_DEGRADE_ACT:
        m->set.act = value;
        break;
    case REG_DEGRADE_DEACT:
        m->set.deact = value;
        break;
    default:
        break;
    }
}

/* DATAPATH */
static struct codeword *pipe_at(struct rsfec *m, int n)
{
    return &m->pipe[(m->head + n) % PIPE];
}

static void assemble(struct rsfec *m, uint32_t *slip_drop)
{
    struct codeword *c;
    uint16_t symbol[RS_N];
    int offset = (int)(m->start % CW_BITS);
    int drop;

    if (m->count == PIPE)
        abort();
    c = pipe_at(m, m->count++);
    c->e_cycle = m->now;
    c->offset = offset;
    c->delivered = 0;
    for (int i = 0; i < CW_UINTS; i++)
        c->bits[i] = ring_get32(m->ring, m->start + 32LL * i);
    for (int k = 0; k < RS_N; k++)
        symbol[k] = (uint16_t)symbol_at(c->bits, k);
    decode(symbol, &c->result);
    m->assembled++;

    /* drop before the next codeword, from the lock state of this cycle */
    if (m->state == HUNT)
        drop = 1;
    else
        drop = ((m->target - offset) % CW_BITS + CW_BITS) % CW_BITS;
    m->start += CW_BITS + drop;
    m->assembling = 1;
    *slip_drop = (uint32_t)drop;
}

static void judge_result(struct rsfec *m, struct codeword *c, const struct settings *s)
{
    const struct decode_result *r = &c->result;
    int before = m->state;

    m->judged_count++;
    m->last_offset = c->offset;
    if (m->state == HUNT) {
        if (r->correctable && !r->zero) {
            m->target = c->offset;
            m->good = 0;
            m->state = CONFIRM;
        }
    } else if (c->offset == m->target && !r->zero) {
        if (m->state == CONFIRM) {
            if (!r->correctable) {
                m->state = HUNT;
            } else if (++m->good >= s->lock_good) {
                m->state = LOCKED;
                m->bad = 0;
            }
        } else if (r->correctable) {
            m->bad = 0;
        } else if (++m->bad >= s->loss_bad) {
            m->state = HUNT;
        }
    }
    if (before == LOCKED && m->state == HUNT)
        m->loss_shows = 1;

    c->delivered = m->state == LOCKED;
    if (s->correct_en && r->correctable)
        for (int n = 0; n < r->errors; n++)
            xor_symbol(c->bits, r->position[n], r->value[n]);
}

static uint64_t saturating_add(uint64_t value, uint64_t step, uint64_t limit)
{
    return value + step > limit ? limit : value + step;
}

static void count_codeword(struct rsfec *m, const struct codeword *c, const struct settings *s, int snapshot,
                           int clear)
{
    const struct decode_result *r = c ? &c->result : NULL;
    uint64_t limit = ((uint64_t)1 << m->cnt_w) - 1;
    uint64_t step[COUNTERS];
    uint32_t weight;

    memset(step, 0, sizeof step);
    if (r) {
        step[CNT_CODEWORDS] = 1;
        step[CNT_CORRECTED] = r->correctable && r->errors > 0;
        step[CNT_UNCORRECTABLE] = !r->correctable;
        step[CNT_SYMBOLS] = r->correctable ? (uint64_t)r->errors : 0;
        step[CNT_BITS] = r->correctable ? (uint64_t)r->bit_errors : 0;
        step[CNT_HIST + (r->correctable ? r->errors : HIST_BINS - 1)] = 1;
    }

    /* snapshot of the counters as they stand at the start of the cycle */
    if (snapshot) {
        memcpy(m->snapshot, m->counter, sizeof m->counter);
        if (clear)
            memset(m->counter, 0, sizeof m->counter);
    }
    for (int i = 0; i < COUNTERS; i++)
        m->counter[i] = saturating_add(m->counter[i], step[i], limit);

    /* degraded window */
    if (!r)
        return;
    if (!m->window_open) {
        m->window_open = 1;
        m->window_length = 1LL << s->window;
        m->window_count = 0;
        m->window_sum = 0;
    }
    weight = r->correctable ? (uint32_t)r->errors : RS_T + 1;
    m->window_sum += weight;
    if (++m->window_count == m->window_length) {
        if (m->window_sum > s->act)
            m->degraded_flag = 1;
        else if (m->window_sum <= s->deact)
            m->degraded_flag = 0;
        m->degrade_last = m->window_sum;
        m->window_open = 0;
    }
}

/* CYCLE */
void tme_rsfec_model_cycle(int handle, int rst_n, int presetn, int in_valid,
                           const unsigned int *in_bits, int psel, int penable, int pwrite,
                           int paddr, unsigned int pwdata, int pstrb, int *out_valid,
                           unsigned int *out_data, int *out_first, int *out_last,
                           int *out_errors, int *out_uncorrectable, int *lock, int *degraded,
                           int *irq, int *pready, unsigned int *prdata, int *pslverr)
{
    struct rsfec *m = model_of(handle);
    struct settings s;
    struct codeword *counted = NULL;
    int lock_now, degraded_now, complete = 0, loss_now, restart_now, snapshot_now, clear_now;
    uint32_t irq_clear = 0, events = 0, slip_drop = 0;
    int lost_clear = 0, slips_clear = 0;

    rst_n = rst_n != 0;
    presetn = presetn != 0;
    paddr &= 0xFFF;
    if (presetn)
        s = m->set;
    else
        reset_settings(&s);

    /* ports of this cycle */
    *out_valid = 0;
    *out_first = 0;
    *out_last = 0;
    *out_errors = 0;
    *out_uncorrectable = 0;
    memset(out_data, 0, WORD_UINTS * sizeof *out_data);
    if (rst_n) {
        for (int n = 0; n < m->count; n++) {
            struct codeword *c = pipe_at(m, n);
            long long word = m->now - (c->e_cycle + AT_OUTPUT);
            if (c->delivered && word >= 0 && word < CW_WORDS) {
                *out_valid = 1;
                *out_first = word == 0;
                *out_last = word == CW_WORDS - 1;
                *out_errors = c->result.correctable ? c->result.errors : 0;
                *out_uncorrectable = !c->result.correctable;
                memcpy(out_data, &c->bits[WORD_UINTS * word], WORD_UINTS * sizeof *out_data);
                if (word == 0)
                    counted = c;
            }
        }
    }
    lock_now = lock_port(m, rst_n);
    degraded_now = presetn && m->degraded_flag;
    *lock = lock_now;
    *degraded = degraded_now;
    *irq = presetn && m->irq_line;
    complete = presetn && m->judged && psel && penable;
    *pready = complete;
    *pslverr = complete && m->pending_error;
    *prdata = complete && !m->pending_write && !m->pending_error ? m->pending_data : 0;

    /* interrupt events shown by the ports */
    loss_now = m->loss_shows && rst_n;  /* a fall under rst_n is the reset's */
    m->loss_shows = 0;
    if (lock_now && !m->lock_before)
        events |= IRQ_LOCK;
    if (loss_now)
        events |= IRQ_LOCK_LOST;
    if (degraded_now && !m->degraded_before)
        events |= IRQ_DEGRADED_SET;
    if (!degraded_now && m->degraded_before)
        events |= IRQ_DEGRADED_CLEARED;
    if (loss_now)
        m->losses++;

    restart_now = m->restart_pending;
    snapshot_now = presetn && m->snapshot_pending;
    clear_now = m->clear_pending;
    m->restart_pending = 0;
    m->snapshot_pending = 0;
    m->clear_pending = 0;

    /* APB */
    if (complete) {
        if (m->pending_write && !m->pending_error)
            apply_write(m, &irq_clear, &lost_clear, &slips_clear);
        m->judged = 0;
    } else if (presetn && m->judged) {
        m->judged = 0;
    } else if (presetn && psel && penable) {
        judge(m, rst_n, pwrite, paddr, pwdata, (unsigned)pstrb & 0xF);
    }

    /* datapath */
    if (rst_n) {
        struct codeword *result = NULL;

        if (m->assemble_now) {
            m->assemble_now = 0;
            assemble(m, &slip_drop);
            if (slip_drop)
                m->slip_events++;
        }

        for (int n = 0; n < m->count; n++) {
            struct codeword *c = pipe_at(m, n);
            if (c->e_cycle + AT_RESULT == m->now)
                result = c;
        }
        if (restart_now) {
            m->state = HUNT;
            m->good = 0;
            m->bad = 0;
        }
        if (result)
            judge_result(m, result, &s);

        if (in_valid && in_bits) {
            int total = 2 * m->p;
            long long end;
            for (int i = 0; i < total; i += 32)
                ring_put(m->ring, m->position + i, in_bits[i / 32], total - i < 32 ? total - i : 32);
            m->position += total;
            end = m->start + CW_BITS;
            if (m->assembling && m->position >= end) {
                m->assemble_now = 1;
                m->assembling = 0;
            }
        }

        if (counted)
            m->delivered++;
        while (m->count && m->now >= pipe_at(m, 0)->e_cycle + AT_OUTPUT + CW_WORDS - 1) {
            m->head = (m->head + 1) % PIPE;
            m->count--;
        }
    } else {
        reset_datapath(m);
        counted = NULL;
    }

    /* monitor */
    if (presetn)
        count_codeword(m, counted, &s, snapshot_now, clear_now);

    /* registers at the end of the cycle */
    if (!presetn) {
        reset_registers(m);
    } else {
        uint32_t enabled = m->irq_status & m->irq_enable;
        m->irq_status = (m->irq_status & ~irq_clear) | events;
        if (lost_clear)
            m->lock_lost = 0;
        if (loss_now && m->lock_lost < 0xFFFFu)
            m->lock_lost++;
        if (slips_clear)
            m->slips = 0;
        if (slip_drop && m->slips < 0xFFFFFFFFu)
            m->slips++;
        m->irq_line = enabled != 0;
    }

    m->lock_before = lock_now;
    m->degraded_before = degraded_now;
    m->rst_n_before = rst_n;
    m->now++;
}

/* OBSERVATION */
void tme_rsfec_model_lock_state(int handle, int *state, int *target, int *good, int *bad)
{
    struct rsfec *m = model_of(handle);
    *state = m->state;
    *target = m->target;
    *good = m->good;
    *bad = m->bad;
}

void tme_rsfec_model_events(int handle, long long *assembled, long long *judged,
                            long long *delivered, long long *slips, long long *losses)
{
    struct rsfec *m = model_of(handle);
    *assembled = m->assembled;
    *judged = m->judged_count;
    *delivered = m->delivered;
    *slips = m->slip_events;
    *losses = m->losses;
}

unsigned int tme_rsfec_model_peek_reg(int handle, int addr)
{
    struct rsfec *m = model_of(handle);
    uint32_t value;
    read_register(m, addr & 0xFFF, m->rst_n_before, &value);
    return value;
}

/* DECODE ENTRY */
int tme_rsfec_model_decode(const unsigned short *received, unsigned short *delivered, int *errors,
                           int *bit_errors, int *zero)
{
    struct decode_result r;
    uint16_t symbol[RS_N];

    gf_init();
    for (int k = 0; k < RS_N; k++)
        symbol[k] = received[k] & 0x3FF;
    decode(symbol, &r);
    for (int k = 0; k < RS_N; k++)
        delivered[k] = symbol[k];
    if (r.correctable)
        for (int n = 0; n < r.errors; n++)
            delivered[r.position[n]] ^= r.value[n];
    *errors = r.correctable ? r.errors : 0;
    *bit_errors = r.correctable ? r.bit_errors : 0;
    *zero = r.zero;
    return r.correctable;
}
