#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "tme_cdr_model.h"

/* FORMATS */
#define MAX_P 128
#define PH_W 24
#define PH_MASK ((INT64_C(1) << PH_W) - 1)
#define CODE_SHIFT 17
#define F_TO_PH 8
#define KP_FRAC 6
#define KI_FRAC 4
#define LV_FRAC 4
#define LV_SHIFT 3
#define AT_SUMS 4
#define PIPE 8  /* ring of words in flight, longer than AT_SUMS */
#define E_HISTORY 4
#define ESCAPE_STEP (INT64_C(1) << 23)

/* REGISTER MAP */
#define REG_ID 0x000
#define REG_PARAM 0x004
#define REG_CTRL 0x008
#define REG_GAIN 0x00C
#define REG_SLEW 0x010
#define REG_PHASE_OFFSET 0x014
#define REG_OVERRIDE_CODE 0x018
#define REG_CODE_INIT 0x01C
#define REG_LOCK_CFG 0x020
#define REG_ACQ_CFG 0x024
#define REG_STATUS 0x028
#define REG_FREQ 0x02C
#define REG_PHASE 0x030
#define REG_LEVEL 0x034
#define REG_WINDOW_ERROR 0x038
#define REG_LOCK_LOST 0x03C
#define REG_IRQ_STATUS 0x040
#define REG_IRQ_ENABLE 0x044
#define ID_VALUE 0x544D4303u

#define CTRL_ENABLE 0x01u
#define CTRL_FREEZE 0x02u
#define CTRL_OVERRIDE 0x04u
#define CTRL_SRC 0x08u
#define CTRL_FD_EN 0x20u
#define CTRL_RESTART 0x100u
#define CTRL_STORED 0x2Fu

#define IRQ_LOCK 0x1u
#define IRQ_LOCK_LOST 0x2u
#define IRQ_ESCAPE 0x4u
#define IRQ_F_LIMIT 0x8u

/* ARITHMETIC */
static int64_t floor_shift(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value + ((INT64_C(1) << shift) - 1)) >> shift);
}

static int64_t saturate(int64_t value, int64_t limit)
{
    if (value > limit)
        return limit;
    if (value < -limit)
        return -limit;
    return value;
}

static int sign_of(int64_t value)
{
    return (value > 0) - (value < 0);
}

static int wrap7(int value)
{
    return ((value + 64) & 127) - 64;
}

static int level_of(int decision)
{
    return 2 * decision - 3;
}

static int outer(int decision)
{
    return decision == 0 || decision == 3;
}

/* STATE */
struct word_sums {
    long long arrive;  /* cycle c + 4 */
    int early;
    int64_t a;
    int64_t e;
    int active;
    int acq;  /* entered in ACQ */
    int change;  /* early word of another modulation than the early word before it */
    int64_t z;
};

struct carry {
    int x;
    int d;
};

struct regs {
    uint32_t ctrl;
    uint32_t kp, ki, kp_acq, ki_acq, fd_shift;
    uint32_t max_step;
    uint32_t phase_offset, override_code, code_init;
    uint32_t lock_win, thr_lock, thr_lost, lock_run;
    uint32_t acq_windows;
    uint32_t lock_lost;
    uint32_t irq_status, irq_enable;
};

struct cdr {
    int used;
    int p, sps, adc_w, build;
    uint32_t kp_limit;
    long long cycle;
    int known;

    /* registers and APB slave */
    struct regs r;
    int restart;  /* CTRL.RESTART completed in the cycle before */
    int irq_line;
    int judged;
    int pending_write;
    int pending_addr;
    uint32_t pending_data;
    int pending_strb;
    int resp_err;
    uint32_t resp_data;

    /* loop */
    int64_t ph;
    int64_t f;
    int code;
    int oa;  /* applied phase offset */
    int mod;  /* modulation of early words, 1 PAM4 */
    int last_early_mod;
    int track;
    int64_t lv;
    int64_t lvi_before;  /* LVI of the cycle before */
    struct carry early_carry, decided_carry;
    int64_t e_history[E_HISTORY];
    struct word_sums pipe[PIPE];

    /* lock window */
    int window_fresh;
    int window_words;
    int window_count;
    int64_t window_sum;
    int window_thr_lock, window_thr_lost, window_lock_run;
    int run_count;  /* good windows in a row */
    int escape_count;
    uint32_t window_error;  /* loop state: cleared by rst_n, kept by presetn */

    /* debug */
    int64_t last_z, last_e, last_pt, last_it, last_ft;
    long long locks, losses, escapes, limits, windows, active_words;
    long long change_words, change_restart, change_held;
};

static struct cdr models[TME_CDR_MODELS];

static struct cdr *model_of(int handle)
{
    if (handle < 0 || handle >= TME_CDR_MODELS || !models[handle].used)
        abort();
    return &models[handle];
}

static void reset_registers(struct cdr *m)
{
    memset(&m->r, 0, sizeof m->r);
    m->r.ctrl = CTRL_ENABLE | CTRL_FD_EN;
    m->r.kp = 10;
    m->r.ki = 6;
    m->r.kp_acq = 11;
    m->r.ki_acq = 11;
    m->r.fd_shift = 19;
    m->r.max_step = 4;
    m->r.lock_win = 8;
    m->r.thr_lock = 88;
    m->r.thr_lost = 112;
    m->r.lock_run = 1;
    m->r.acq_windows = 16;
    m->restart = 0;
    m->irq_line = 0;
    m->judged = 0;
}

static int64_t fmax_of(uint32_t max_step)
{
    return (int64_t)max_step * (INT64_C(1) << 25) - 1;
}

static int held_of(const struct cdr *m, int los)
{
    return (m->r.ctrl & CTRL_FREEZE) || (m->r.ctrl & CTRL_OVERRIDE) || los || !(m->r.ctrl & CTRL_ENABLE);
}

/* Largest KP for which 3 * P * 2^(ADC_W + KP) stays below 2^29 */
static uint32_t kp_limit_of(int p, int adc_w)
{
    uint32_t k = 15;
    while (k > 0 && (int64_t)3 * p * (INT64_C(1) << (adc_w + k)) >= (INT64_C(1) << 29))
        k--;
    return k;
}

int tme_cdr_model_new(int p, int sps, int adc_w, int build)
{
    for (int handle = 0; handle < TME_CDR_MODELS; handle++) {
        struct cdr *m = &models[handle];
        if (m->used)
            continue;
        memset(m, 0, sizeof *m);
        m->used = 1;
        m->p = p;
        m->sps = sps;
        m->adc_w = adc_w;
        m->build = build != 0;
        m->kp_limit = kp_limit_of(p, adc_w);
        m->mod = 1;
        m->last_early_mod = 1;
        reset_registers(m);
        m->window_fresh = 1;
        for (int i = 0; i < PIPE; i++)
            m->pipe[i].arrive = -1;
        return handle;
    }
    return -1;
}

void tme_cdr_model_free(int handle)
{
    model_of(handle)->used = 0;
}

/* REGISTER READS */
static uint32_t status_of(const struct cdr *m, int rst_n, int los)
{
    int held = held_of(m, los);
    int64_t fmax = fmax_of(m->r.max_step);
    uint32_t value = 0;

    value |= (uint32_t)m->track;
    value |= (uint32_t)(!m->track && (m->r.ctrl & CTRL_FD_EN) && !held) << 1;
    value |= (uint32_t)held << 2;
    value |= (uint32_t)((m->r.ctrl & CTRL_OVERRIDE) != 0) << 3;
    value |= (uint32_t)(!rst_n) << 4;
    value |= (uint32_t)(m->f >= fmax || m->f <= -fmax) << 5;
    value |= (uint32_t)m->mod << 6;
    value |= (uint32_t)((uint32_t)m->oa != m->r.phase_offset) << 7;
    return value;
}

/* Returns 0 for a mapped address and the value read in the cycle */
static int read_register(const struct cdr *m, int addr, int rst_n, int los, uint32_t *value)
{
    const struct regs *r = &m->r;
    uint32_t lvi = (uint32_t)(m->lv >> LV_FRAC);

    switch (addr) {
    case REG_ID: *value = ID_VALUE; break;
    case REG_PARAM:
        *value = (uint32_t)m->p | (uint32_t)m->sps << 8 | (uint32_t)m->adc_w << 10 | (uint32_t)m->build << 14 |
                 m->kp_limit << 16;
        break;
    case REG_CTRL: *value = r->ctrl & CTRL_STORED; break;
    case REG_GAIN: *value = r->kp | r->ki << 4 | r->kp_acq << 8 | r->ki_acq << 12 | r->fd_shift << 16; break;
    case REG_SLEW: *value = r->max_step; break;
    case REG_PHASE_OFFSET: *value = r->phase_offset; break;
    case REG_OVERRIDE_CODE: *value = r->override_code; break;
    case REG_CODE_INIT: *value = r->code_init; break;
    case REG_LOCK_CFG: *value = r->lock_win | r->thr_lock << 8 | r->thr_lost << 16 | r->lock_run << 24; break;
    case REG_ACQ_CFG: *value = r->acq_windows; break;
    case REG_STATUS: *value = status_of(m, rst_n, los); break;
    case REG_FREQ: *value = (uint32_t)(int32_t)m->f; break;
    case REG_PHASE: *value = (uint32_t)m->ph | (uint32_t)m->code << 24; break;
    case REG_LEVEL: *value = lvi & 0xFFFFu; break;
    case REG_WINDOW_ERROR: *value = m->window_error; break;
    case REG_LOCK_LOST: *value = r->lock_lost; break;
    case REG_IRQ_STATUS: *value = r->irq_status; break;
    case REG_IRQ_ENABLE: *value = r->irq_enable; break;
    default: *value = 0; return 1;
    }
    return 0;
}

static int read_only(int addr)
{
    switch (addr) {
    case REG_ID:
    case REG_PARAM:
    case REG_STATUS:
    case REG_FREQ:
    case REG_PHASE:
    case REG_LEVEL:
    case REG_WINDOW_ERROR:
        return 1;
    default:
        return 0;
    }
}

static uint32_t strobe_mask(int strb)
{
    uint32_t mask = 0;
    for (int lane = 0; lane < 4; lane++)
        if (strb & (1 << lane))
            mask |= 0xFFu << (8 * lane);
    return mask;
}

/* A refused write is decided on the merged value in the judging cycle. */
static int write_refused(const struct cdr *m, int addr, uint32_t data, int strb, int rst_n, int los)
{
    uint32_t old, merged;

    if (addr & 3)
        return 1;
    if (read_register(m, addr, rst_n, los, &old))
        return 1;
    if (read_only(addr))
        return 1;
    merged = (old & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    switch (addr) {
    case REG_CTRL:
        return m->build && (merged & CTRL_SRC);
    case REG_GAIN:
        return ((merged >> 16) & 0x1F) > 24 || (merged & 0xF) > m->kp_limit || ((merged >> 8) & 0xF) > m->kp_limit;
    case REG_SLEW:
        return (merged & 7) < 1 || (merged & 7) > 4;
    case REG_LOCK_CFG:
        return (merged & 0xF) < 2 || (merged & 0xF) > 10 || ((merged >> 16) & 0xFF) < ((merged >> 8) & 0xFF) ||
               ((merged >> 24) & 0xF) == 0;
    case REG_ACQ_CFG:
        return (merged & 0xFF) == 0;
    default:
        return 0;
    }
}

/* Takes effect at the end of the completion cycle. Returns the IRQ_STATUS bits
   cleared and whether LOCK_LOST is cleared. */
static void apply_write(struct cdr *m, int addr, uint32_t data, int strb, uint32_t *irq_clear, int *lost_clear)
{
    struct regs *r = &m->r;
    uint32_t mask = strobe_mask(strb);
    uint32_t old = 0;
    uint32_t merged;

    *irq_clear = 0;
    *lost_clear = 0;
    (void)read_register(m, addr, 1, 0, &old);
    merged = (old & ~mask) | (data & mask);
    switch (addr) {
    case REG_CTRL:
        r->ctrl = merged & CTRL_STORED;
        m->restart = (merged & CTRL_RESTART) != 0;
        break;
    case REG_GAIN:
        r->kp = merged & 0xF;
        r->ki = (merged >> 4) & 0xF;
        r->kp_acq = (merged >> 8) & 0xF;
        r->ki_acq = (merged >> 12) & 0xF;
        r->fd_shift = (merged >> 16) & 0x1F;
        break;
    case REG_SLEW: r->max_step = merged & 7; break;
    case REG_PHASE_OFFSET: r->phase_offset = merged & 127; break;
    case REG_OVERRIDE_CODE: r->override_code = merged & 127; break;
    case REG_CODE_INIT: r->code_init = merged & 127; break;
    case REG_LOCK_CFG:
        r->lock_win = merged & 0xF;
        r->thr_lock = (merged >> 8) & 0xFF;
        r->thr_lost = (merged >> 16) & 0xFF;
        r->lock_run = (merged >> 24) & 0xF;
        break;
    case REG_ACQ_CFG: r->acq_windows = merged & 0xFF; break;
    case REG_LOCK_LOST: *lost_clear = 1; break;
    case REG_IRQ_STATUS: *irq_clear = data & mask & 0xFu; break;
    case REG_IRQ_ENABLE: r->irq_enable = merged & 0xFu; break;
    default: break;
    }
}

/* DETECTOR */
/* Timing error of one word against a port's carry, before the NRZ scaling */
static int64_t detector(const struct cdr *m, const int *x, const int *d, struct carry *carry, int acq)
{
    int64_t z0 = 0;
    int x_prev = carry->x;
    int d_prev = carry->d;

    for (int k = 0; k < m->p; k++) {
        int counted = !acq || (outer(d_prev) && outer(d[k]) && d_prev != d[k]);
        if (counted)
            z0 += (int64_t)x[k] * level_of(d_prev) - (int64_t)x_prev * level_of(d[k]);
        x_prev = x[k];
        d_prev = d[k];
    }
    carry->x = x_prev;
    carry->d = d_prev;
    return z0;
}

static int64_t scale_nrz(int64_t z0, int pam4)
{
    return pam4 ? z0 : floor_shift(z0, 1) + floor_shift(z0, 4);
}

static void on_time_samples(const struct cdr *m, const int *samples, int *x)
{
    for (int k = 0; k < m->p; k++)
        x[k] = samples[k * m->sps];
}

/* Own slicer, error and level sums of an early word */
static void early_word(struct cdr *m, const int *samples, int acq, int pam4, struct word_sums *sums)
{
    int x[MAX_P];
    int d[MAX_P];
    int64_t lvi = m->lv >> LV_FRAC;
    int64_t a = 0, e = 0;

    on_time_samples(m, samples, x);
    for (int k = 0; k < m->p; k++) {
        int64_t magnitude = x[k] < 0 ? -(int64_t)x[k] : x[k];
        int is_outer = !pam4 || (int64_t)m->p * magnitude >= lvi;
        int target;
        if (x[k] >= 0)
            d[k] = is_outer ? 3 : 2;
        else
            d[k] = is_outer ? 0 : 1;
        target = pam4 ? level_of(d[k]) : (d[k] == 3 ? 2 : -2);
        a += magnitude;
        e += llabs(2 * (int64_t)m->p * x[k] - (int64_t)target * lvi);
    }
    sums->early = 1;
    sums->a = a;
    sums->e = e;
    sums->z = scale_nrz(detector(m, x, d, &m->early_carry, acq), pam4);
}

/* ONE CYCLE */
static void loop_cycle(struct cdr *m, int rst_n, int presetn, int restart, int early_valid, const int *early_samples, int obs_valid,
                       const int *obs_samples, const int *obs_decisions, int obs_pam4, int los, uint32_t *events,
                       int *lost_count, int *window_end, int64_t *window_sum)
{
    struct regs *r = &m->r;
    int64_t fmax = fmax_of(r->max_step);
    int held = held_of(m, los);
    /* with presetn low the loop sees both settings at their reset value */
    uint32_t phase_offset = presetn ? r->phase_offset : 0;
    uint32_t code_init = presetn ? r->code_init : 0;
    int64_t lvi = m->lv >> LV_FRAC;
    int64_t pt = 0, it = 0, ft = 0, esc = 0;
    int64_t f_next, ph_next, lv_next;
    int oa_next;
    int offset_step = 0;
    int override = (r->ctrl & CTRL_OVERRIDE) != 0;
    int pending;
    int track_next = m->track;
    int window_next_fresh = 0;
    int target, code_next;
    struct word_sums *arriving;
    int have_early = 0, have_active = 0;
    struct word_sums sums;

    *events = 0;
    *lost_count = 0;
    *window_end = 0;

    if (!rst_n) {
        m->ph = (int64_t)(((code_init - phase_offset) & 127u) << CODE_SHIFT);
        m->f = 0;
        m->code = (int)code_init;
        m->oa = (int)phase_offset;
        m->mod = 1;
        m->last_early_mod = 1;
        m->track = 0;
        m->early_carry.x = m->early_carry.d = 0;
        m->decided_carry.x = m->decided_carry.d = 0;
        m->lvi_before = lvi;
        m->lv = 0;
        memset(m->e_history, 0, sizeof m->e_history);
        for (int i = 0; i < PIPE; i++)
            m->pipe[i].arrive = -1;
        m->window_fresh = 1;
        m->window_count = 0;
        m->window_sum = 0;
        m->run_count = 0;
        m->escape_count = 0;
        return;
    }

    /* sums of the word that entered at c - 4 */
    arriving = &m->pipe[m->cycle % PIPE];
    if (arriving->arrive == m->cycle) {
        have_early = arriving->early;
        have_active = arriving->active;
    }

    /* loop terms */
    if (have_active && !held) {
        int kp = (int)(arriving->acq ? r->kp_acq : r->kp);
        int ki = (int)(arriving->acq ? r->ki_acq : r->ki);
        pt = floor_shift(arriving->z * (INT64_C(1) << kp), KP_FRAC);
        it = floor_shift(arriving->z * (INT64_C(1) << ki), KI_FRAC);
        if (arriving->acq && (r->ctrl & CTRL_FD_EN) && have_early) {
            int fd = sign_of(arriving->z) * sign_of(arriving->e - m->e_history[E_HISTORY - 1]);
            ft = fd * (INT64_C(1) << r->fd_shift);
        }
    }
    if (have_active) {
        m->last_z = arriving->z;
        m->last_pt = pt;
        m->last_it = it;
        m->last_ft = ft;
        m->active_words++;
    }

    /* level, error history */
    lv_next = m->lv;
    if (have_early) {
        if (!held)
            lv_next = m->lv + floor_shift((arriving->a << LV_FRAC) - m->lv, LV_SHIFT);
        m->last_e = arriving->e;
    }

    /* A change word drops the window in progress and may start the next one. */
    if (have_early && arriving->change) {
        m->window_fresh = 1;
        m->change_words++;
        m->change_restart += restart != 0;
        m->change_held += held;
    }

    /* lock window, started and configured by its first word */
    if (have_early && !held) {
        if (m->window_fresh) {
            m->window_words = 1 << r->lock_win;
            m->window_thr_lock = (int)r->thr_lock;
            m->window_thr_lost = (int)r->thr_lost;
            m->window_lock_run = (int)r->lock_run;
            m->window_count = 0;
            m->window_sum = 0;
            m->window_fresh = 0;
        }
        m->window_count++;
        m->window_sum += arriving->e;
        if (m->window_count >= m->window_words && !restart) {
            int64_t k = (int64_t)(m->track ? m->window_thr_lost : m->window_thr_lock) * m->p * m->lvi_before;
            int below = 256 * m->window_sum < (int64_t)m->window_words * k;
            *window_end = 1;
            *window_sum = m->window_sum;
            m->windows++;
            if (!m->track) {
                if (below && m->run_count + 1 >= m->window_lock_run) {
                    track_next = 1;
                    m->run_count = 0;
                    m->escape_count = 0;
                    *events |= IRQ_LOCK;
                    m->locks++;
                } else if (below) {
                    m->run_count++;
                } else if (m->escape_count + 1 >= (int)r->acq_windows) {
                    m->run_count = 0;
                    esc = ESCAPE_STEP;
                    m->escape_count = 0;
                    *events |= IRQ_ESCAPE;
                    m->escapes++;
                } else {
                    m->run_count = 0;
                    m->escape_count++;
                }
            } else if (!below) {
                track_next = 0;
                m->run_count = 0;
                m->escape_count = 0;
                *lost_count = 1;
                *events |= IRQ_LOCK_LOST;
                m->losses++;
            }
            window_next_fresh = 1;
        }
    }
    if (restart) {
        track_next = 0;
        window_next_fresh = 1;
        m->run_count = 0;
        m->escape_count = 0;
    }

    /* frequency, phase and code */
    f_next = saturate(m->f - it - ft, fmax);
    if (llabs(f_next) == fmax && llabs(m->f) != fmax) {
        *events |= IRQ_F_LIMIT;
        m->limits++;
    }
    target = override ? (int)r->override_code : (int)(((m->ph >> CODE_SHIFT) + m->oa) & 127);
    pending = wrap7(target - m->code);
    code_next = (m->code + (int)saturate(pending, r->max_step)) & 127;

    /* applied offset, one step once the code has caught up */
    if ((uint32_t)m->oa != phase_offset && abs(pending) <= (int)r->max_step)
        offset_step = wrap7((int)phase_offset - m->oa) > 0 ? 1 : -1;
    oa_next = (m->oa + offset_step) & 127;

    /* A running loop takes the offset step out of PH, so the target stays. */
    if (override)
        ph_next = (int64_t)((r->override_code - (uint32_t)oa_next) & 127u) << CODE_SHIFT;
    else
        ph_next = (m->ph + floor_shift(m->f, F_TO_PH) - pt + esc - (held ? 0 : (int64_t)offset_step << CODE_SHIFT)) &
                  PH_MASK;

    if (have_early) {
        for (int i = E_HISTORY - 1; i > 0; i--)
            m->e_history[i] = m->e_history[i - 1];
        m->e_history[0] = arriving->e;
    }

    /* words entering now */
    memset(&sums, 0, sizeof sums);
    sums.acq = !m->track;
    if (early_valid) {
        early_word(m, early_samples, !m->track, m->mod, &sums);
        sums.change = m->mod != m->last_early_mod;
        m->last_early_mod = m->mod;
        sums.active = !m->track || !(r->ctrl & CTRL_SRC);
        if (!sums.active)
            sums.z = 0;
    }
    if (obs_valid) {
        int x[MAX_P];
        int d[MAX_P];
        int64_t z0;
        on_time_samples(m, obs_samples, x);
        for (int k = 0; k < m->p; k++)
            d[k] = obs_decisions[k] & 3;
        z0 = detector(m, x, d, &m->decided_carry, 0);
        if (m->track && (r->ctrl & CTRL_SRC)) {
            sums.active = 1;
            sums.z = scale_nrz(z0, obs_pam4);
        }
    }
    sums.arrive = (early_valid || obs_valid) ? m->cycle + AT_SUMS : -1;
    m->pipe[(m->cycle + AT_SUMS) % PIPE] = sums;

    m->lvi_before = lvi;
    m->lv = lv_next;
    m->f = f_next;
    m->ph = ph_next;
    m->code = code_next;
    m->oa = oa_next;
    if (obs_valid)
        m->mod = obs_pam4 != 0;
    m->track = track_next;
    if (window_next_fresh)
        m->window_fresh = 1;
}

static void outputs_of(const struct cdr *m, int presetn, int *pi_code, int *lock, int *irq, int *pready,
                       unsigned int *prdata, int *pslverr)
{
    *pi_code = m->code;
    *lock = m->track;
    *irq = m->irq_line;
    *pready = m->judged && presetn;
    *prdata = m->resp_data;
    *pslverr = m->resp_err;
}

void tme_cdr_model_peek(int handle, int presetn, int *pi_code, int *lock, int *irq, int *pready,
                        unsigned int *prdata, int *pslverr)
{
    outputs_of(model_of(handle), presetn, pi_code, lock, irq, pready, prdata, pslverr);
}

void tme_cdr_model_cycle(int handle, int rst_n, int presetn, int early_valid, const int *early_samples,
                         int obs_valid, const int *obs_samples, const int *obs_decisions, int obs_pam4,
                         int los, int psel, int penable, int pwrite, int paddr, unsigned int pwdata,
                         int pstrb, int *pi_code, int *lock, int *irq, int *pready, unsigned int *prdata,
                         int *pslverr)
{
    struct cdr *m = model_of(handle);
    uint32_t events, irq_clear = 0;
    int lost_count, lost_clear = 0, window_end;
    int64_t window_sum = 0;
    int complete_write = 0, judge = 0;
    uint32_t read_value = 0;
    int refused = 0;
    int restart_now;
    int los_now = los != 0;
    int known_regs = !presetn;
    int known_loop = !rst_n && (m->known & 2);

    outputs_of(m, presetn, pi_code, lock, irq, pready, prdata, pslverr);

    /* APB, judged on the state of this cycle */
    if (presetn) {
        if (m->judged) {
            complete_write = m->pending_write && !m->resp_err;
        } else if (psel && penable) {
            judge = 1;
            paddr &= 0xFFF;
            if (pwrite) {
                refused = write_refused(m, paddr, pwdata, pstrb, rst_n, los_now);
            } else {
                refused = (paddr & 3) || read_register(m, paddr, rst_n, los_now, &read_value);
                if (refused)
                    read_value = 0;
            }
        }
    }

    /* loop */
    restart_now = m->restart;
    m->restart = 0;
    loop_cycle(m, rst_n, presetn, restart_now, early_valid, early_samples, obs_valid, obs_samples, obs_decisions, obs_pam4, los_now,
               &events, &lost_count, &window_end, &window_sum);

    if (!rst_n)
        m->window_error = 0;
    else if (window_end)
        m->window_error = window_sum > 0xFFFFFFFFLL ? 0xFFFFFFFFu : (uint32_t)window_sum;

    /* register updates at the end of the cycle */
    if (!presetn) {
        reset_registers(m);
    } else {
        uint32_t enabled = m->r.irq_status & m->r.irq_enable;
        if (complete_write)
            apply_write(m, m->pending_addr, m->pending_data, m->pending_strb, &irq_clear, &lost_clear);
        m->r.irq_status = (m->r.irq_status & ~irq_clear) | events;
        if (lost_clear)
            m->r.lock_lost = 0;
        if (lost_count && m->r.lock_lost < 0xFFFFu)
            m->r.lock_lost++;
        m->irq_line = enabled != 0;
        if (m->judged) {
            m->judged = 0;
        } else if (judge) {
            m->judged = 1;
            m->pending_write = pwrite != 0;
            m->pending_addr = paddr;
            m->pending_data = pwdata;
            m->pending_strb = pstrb & 0xF;
            m->resp_err = refused;
            m->resp_data = pwrite ? 0 : read_value;
        }
    }

    if (known_regs)
        m->known |= 2;
    if (known_loop)
        m->known |= 1;
    m->cycle++;
}

int tme_cdr_model_known(int handle)
{
    return model_of(handle)->known;
}

void tme_cdr_model_state(int handle, int *ph, int *f, int *track, int *lvi, int *window_count, int *window_words,
                         long long *window_sum, int *escape_count)
{
    struct cdr *m = model_of(handle);
    *ph = (int)m->ph;
    *f = (int)m->f;
    *track = m->track;
    *lvi = (int)(m->lv >> LV_FRAC);
    *window_count = m->window_fresh ? 0 : m->window_count;
    *window_words = m->window_fresh ? 1 << m->r.lock_win : m->window_words;
    *window_sum = m->window_fresh ? 0 : m->window_sum;
    *escape_count = m->escape_count;
}

void tme_cdr_model_terms(int handle, int *z, int *e, int *pt, int *it, int *ft)
{
    struct cdr *m = model_of(handle);
    *z = (int)m->last_z;
    *e = (int)m->last_e;
    *pt = (int)m->last_pt;
    *it = (int)m->last_it;
    *ft = (int)m->last_ft;
}

void tme_cdr_model_events(int handle, long long *locks, long long *losses, long long *escapes, long long *limits,
                          long long *windows, long long *active_words)
{
    struct cdr *m = model_of(handle);
    *locks = m->locks;
    *losses = m->losses;
    *escapes = m->escapes;
    *limits = m->limits;
    *windows = m->windows;
    *active_words = m->active_words;
}

unsigned int tme_cdr_model_peek_reg(int handle, int addr)
{
    uint32_t value = 0;
    (void)read_register(model_of(handle), addr & 0xFFC, 1, 0, &value);
    return value;
}

int tme_cdr_model_run_count(int handle)
{
    return model_of(handle)->run_count;
}

void tme_cdr_model_offset(int handle, int *oa, int *mod)
{
    struct cdr *m = model_of(handle);
    *oa = m->oa;
    *mod = m->mod;
}

void tme_cdr_model_change_words(int handle, long long *words, long long *with_restart, long long *held)
{
    struct cdr *m = model_of(handle);
    *words = m->change_words;
    *with_restart = m->change_restart;
    *held = m->change_held;
}
