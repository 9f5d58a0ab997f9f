#include <stdio.h>
#include <string.h>

#include "tme_cdr_model.h"

#define P 8
#define SPS 1
#define ADC_W 8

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

#define GAIN_RESET 0x0013BB6Au
#define GAIN_HAND 0x00139B59u  /* KP 9, KI 5, KP_ACQ 11, KI_ACQ 9, the gains of the hand cases */
#define MAX_WORD 256
#define LOCK_CFG(win, lock, lost, run) \
    ((unsigned)(win) | (unsigned)(lock) << 8 | (unsigned)(lost) << 16 | (unsigned)(run) << 24)

static int passed, failed;

static void check(int condition, const char *name)
{
    if (condition) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s\n", name);
    }
}

static void check_value(long long got, long long expected, const char *name)
{
    if (got == expected) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: expected %lld, got %lld\n", name, expected, got);
    }
}

/* WORDS */
/* Outer PAM4 symbols +1 +1 -1 -1 ... through a pulse of 24 with a post-cursor
   of 2 and a pre-cursor of 6, so the sampling is late. */
static const int late_word[P] = {28, 20, -28, -20, 28, 20, -28, -20};
static const int late_decisions[P] = {3, 3, 0, 0, 3, 3, 0, 0};
/* Inner and outer symbols once the level is 24 */
static const int mixed_word[P] = {28, 2, -28, -2, 28, 2, -28, -2};
/* Levels 15 and 5, whose mean absolute value is 10 */
static const int level_word[P] = {15, 5, 15, 5, 15, 5, 15, 5};
/* The same level with a large error, so a window holding it is not good */
static const int rough_word[P] = {17, 3, 17, 3, 17, 3, 17, 3};
static const int zero_word[P];

/* HARNESS */
struct bench {
    int model;
    long long now;  /* the cycle about to run */
    int rst_n, presetn, los;
    const int *feed;  /* early word every cycle, or none */
    int code, lock, irq, pready, pslverr;
    unsigned int prdata;
};

static struct bench b;

static void bench_build(int p, int adc_w, int build)
{
    if (b.model >= 0)
        tme_cdr_model_free(b.model);
    memset(&b, 0, sizeof b);
    b.model = tme_cdr_model_new(p, SPS, adc_w, build);
    b.rst_n = 1;
    b.presetn = 1;
}

static void bench_new(void)
{
    bench_build(P, ADC_W, 0);
}

static void step_full(const int *early, const int *obs, const int *decisions, int obs_pam4, int psel, int penable,
                      int pwrite, int addr, unsigned int data, int strb)
{
    static const int none[MAX_WORD];
    static const int no_decisions[MAX_WORD];
    const int *word = early ? early : b.feed;
    tme_cdr_model_cycle(b.model, b.rst_n, b.presetn, word != NULL, word ? word : none, obs != NULL,
                        obs ? obs : none, decisions ? decisions : no_decisions, obs_pam4, b.los, psel, penable,
                        pwrite, addr, data, strb, &b.code, &b.lock, &b.irq, &b.pready, &b.prdata, &b.pslverr);
    b.now++;
}

static void step(const int *early)
{
    step_full(early, NULL, NULL, 1, 0, 0, 0, 0, 0, 0);
}

/* One decided word of zero samples in the given modulation, which sets MOD */
static void decided_mod(int pam4)
{
    static const int zero_decisions[P];
    step_full(NULL, zero_word, zero_decisions, pam4, 0, 0, 0, 0, 0, 0);
}

static void idle(int count)
{
    for (int i = 0; i < count; i++)
        step(NULL);
}

/* Returns the completion cycle. The setup phase is the cycle about to run. */
static long long transfer(int write, int addr, unsigned int data, int strb, unsigned int *rdata, int *err)
{
    step_full(NULL, NULL, NULL, 1, 1, 0, write, addr, data, strb);
    for (int wait = 0; wait < 8; wait++) {
        long long cycle = b.now;
        step_full(NULL, NULL, NULL, 1, 1, 1, write, addr, data, strb);
        if (b.pready) {
            if (rdata)
                *rdata = b.prdata;
            if (err)
                *err = b.pslverr;
            return cycle;
        }
    }
    printf("FAIL transfer to 0x%03x never completed\n", addr);
    failed++;
    return -1;
}

static int write_reg(int addr, unsigned int data)
{
    int err = 1;
    transfer(1, addr, data, 0xF, NULL, &err);
    return err;
}

static int write_strb(int addr, unsigned int data, int strb)
{
    int err = 1;
    transfer(1, addr, data, strb, NULL, &err);
    return err;
}

static unsigned int read_reg(int addr, int *err)
{
    unsigned int data = 0xDEADBEEFu;
    int refused = 1;
    transfer(0, addr, 0, 0, &data, &refused);
    if (err)
        *err = refused;
    return data;
}

static void reset_both(int cycles)
{
    b.rst_n = 0;
    b.presetn = 0;
    idle(cycles);
    b.rst_n = 1;
    b.presetn = 1;
}

static void loop_reset(int cycles)
{
    b.rst_n = 0;
    idle(cycles);
    b.rst_n = 1;
}

struct loop_state {
    int ph, f, track, lvi, count, words, escapes;
    long long sum;
};

static struct loop_state state_now(void)
{
    struct loop_state s;
    tme_cdr_model_state(b.model, &s.ph, &s.f, &s.track, &s.lvi, &s.count, &s.words, &s.sum, &s.escapes);
    return s;
}

struct terms {
    int z, e, pt, it, ft;
};

static struct terms terms_now(void)
{
    struct terms t;
    tme_cdr_model_terms(b.model, &t.z, &t.e, &t.pt, &t.it, &t.ft);
    return t;
}

/* CASES */
/* A late word gives a negative Z, PT and IT, the frequency aid gives FD = -1,
   and the code rises once PH passes 2^17. */
static void test_sign_chain(void)
{
    struct terms t;
    struct loop_state s;
    long long w;
    int code_before = -1;

    bench_new();
    reset_both(2);
    check_value(write_reg(REG_GAIN, GAIN_HAND), 0, "sign chain: GAIN written");
    loop_reset(1);
    w = b.now;
    step(late_word);
    idle(4);
    t = terms_now();
    check_value(t.z, -156, "sign chain: Z of a late word in ACQ");
    check_value(t.pt, -4992, "sign chain: PT = (Z * 2^11) >>> 6");
    check_value(t.it, -4992, "sign chain: IT = (Z * 2^9) >>> 4");
    check_value(t.ft, -524288, "sign chain: FT = -2^19 from FD = -1");
    check_value(t.e, 3072, "sign chain: E at LVI 0");
    s = state_now();
    check_value(s.f, 529280, "sign chain: F(c + 5)");
    check_value(s.ph, 4992, "sign chain: PH(c + 5) = PH - PT");
    check_value(s.lvi, 24, "sign chain: LVI after one word");
    while (b.now < w + 67) {
        step(NULL);
        if (b.now - 1 == w + 66)
            code_before = b.code;
    }
    check_value(code_before, 0, "sign chain: code 0 at c + 66");
    step(NULL);
    check_value(b.code, 1, "sign chain: code 1 at c + 67");
}

/* The same word in NRZ is scaled by 9/16 with floors. */
static void test_nrz_scaling(void)
{
    struct terms t;

    bench_new();
    reset_both(2);
    loop_reset(1);
    decided_mod(0);
    step(late_word);
    idle(4);
    t = terms_now();
    check_value(t.z, -88, "nrz: Z = (-156 >>> 1) + (-156 >>> 4)");
    check_value(t.pt, -2816, "nrz: PT");
    check_value(t.e, 3072, "nrz: E against targets of 2 LVI at LVI 0");
}

/* In ACQ only outer-to-outer transitions count. */
static void test_acquisition_filter(void)
{
    struct terms t;
    struct loop_state s;

    bench_new();
    reset_both(2);
    step(late_word);
    idle(5);
    s = state_now();
    check_value(s.lvi, 24, "filter: LVI before the second word");
    step(mixed_word);
    idle(4);
    t = terms_now();
    check_value(t.z, -24, "filter: Z of the mixed word counts the carry pair only");
    check_value(t.e, 1536, "filter: E of the mixed word");
    s = state_now();
    check_value(s.lvi, (384 + ((1920 - 384) >> 3)) >> 4, "filter: LVI after the mixed word");
}

/* OVERRIDE_CODE targets reached at the slew limit, the short way round. */
static void test_slew_wrap(void)
{
    long long t_w;
    int codes[8];

    bench_new();
    reset_both(2);
    idle(2);
    check_value(b.code, 0, "slew: code at CODE_INIT");
    write_reg(REG_OVERRIDE_CODE, 125);
    t_w = transfer(1, REG_CTRL, 0x25, 0xF, NULL, NULL);
    step(NULL);  /* t_w + 1, target 125 from here */
    check_value(b.now, t_w + 2, "slew: timing");
    step(NULL);
    check_value(b.code, 125, "slew: 0 to 125 is -3, one step");
    write_reg(REG_OVERRIDE_CODE, 3);
    idle(1);
    for (int i = 0; i < 2; i++) {
        step(NULL);
        codes[i] = b.code;
    }
    check_value(codes[0], 1, "slew: 125 + 4 wraps to 1");
    check_value(codes[1], 3, "slew: then 3");
    write_reg(REG_SLEW, 1);
    write_reg(REG_OVERRIDE_CODE, 126);
    idle(1);
    for (int i = 0; i < 6; i++) {
        step(NULL);
        codes[i] = b.code;
    }
    check(codes[0] == 2 && codes[1] == 1 && codes[2] == 0 && codes[3] == 127 && codes[4] == 126 &&
              codes[5] == 126,
          "slew: 3 to 126 one step a cycle down through 0");
    write_reg(REG_SLEW, 4);
    write_reg(REG_OVERRIDE_CODE, 62);
    idle(1);
    step(NULL);
    check_value(b.code, 122, "slew: a difference of -64 goes down");
}

/* F stops exactly at FMAX for every MAX_STEP, with one limit event. */
static void test_f_saturation(void)
{
    for (int step_limit = 1; step_limit <= 4; step_limit++) {
        long long fmax = (long long)step_limit * (1LL << 25) - 1;
        long long limits_before, limits_after, dummy;
        struct loop_state s;
        char name[96];
        unsigned int status;

        bench_new();
        reset_both(2);
        write_reg(REG_SLEW, (unsigned)step_limit);
        write_reg(REG_GAIN, (GAIN_RESET & ~0xF000u) | 0xF000u);
        write_reg(REG_CTRL, 0x01);  /* no frequency aid */
        write_reg(REG_IRQ_ENABLE, 0x8);
        write_reg(REG_LOCK_CFG, LOCK_CFG(5, 0, 0, 1));
        loop_reset(1);
        decided_mod(0);
        tme_cdr_model_events(b.model, &dummy, &dummy, &dummy, &limits_before, &dummy, &dummy);
        for (int i = 0; i < 1400; i++)
            step(late_word);
        idle(6);
        s = state_now();
        tme_cdr_model_events(b.model, &dummy, &dummy, &dummy, &limits_after, &dummy, &dummy);
        snprintf(name, sizeof name, "F saturation: F = FMAX at MAX_STEP %d", step_limit);
        check_value(s.f, fmax, name);
        snprintf(name, sizeof name, "F saturation: one limit event at MAX_STEP %d", step_limit);
        check_value(limits_after - limits_before, 1, name);
        status = read_reg(REG_STATUS, NULL);
        snprintf(name, sizeof name, "F saturation: STATUS bit 5 at MAX_STEP %d", step_limit);
        check(status & 0x20, name);
        snprintf(name, sizeof name, "F saturation: IRQ_STATUS bit 3 and irq at MAX_STEP %d", step_limit);
        check((read_reg(REG_IRQ_STATUS, NULL) & 0x8) && b.irq, name);
        if (step_limit > 1) {
            long long t_w = transfer(1, REG_SLEW, (unsigned)step_limit - 1, 0xF, NULL, NULL);
            (void)t_w;
            s = state_now();
            snprintf(name, sizeof name, "F saturation: F kept in the cycle after lowering from %d", step_limit);
            check_value(s.f, fmax, name);
            step(NULL);
            s = state_now();
            snprintf(name, sizeof name, "F saturation: F clamped to the new FMAX from %d", step_limit);
            check_value(s.f, fmax - (1LL << 25), name);
            tme_cdr_model_events(b.model, &dummy, &dummy, &dummy, &limits_after, &dummy, &dummy);
            check_value(limits_after - limits_before, 2, "F saturation: the clamp by a lower MAX_STEP is an event");
            write_reg(REG_IRQ_STATUS, 0x8);
            idle(2);
            check(!b.irq, "F saturation: irq cleared");
            idle(20);
            tme_cdr_model_events(b.model, &dummy, &dummy, &dummy, &limits_after, &dummy, &dummy);
            check_value(limits_after - limits_before, 2, "F saturation: F held at the new limit is no event");
        }
    }
}

/* Two windows without lock reach ACQ_WINDOWS = 2 and add half a UI. */
static void test_escape(void)
{
    long long w;
    struct loop_state s;
    long long escape_cycle = -1;

    bench_new();
    reset_both(2);
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(2, 0, 0, 1)), 0, "escape: LOCK_CFG written");
    check_value(write_reg(REG_ACQ_CFG, 2), 0, "escape: ACQ_CFG written");
    check_value(write_reg(REG_IRQ_ENABLE, 0x4), 0, "escape: IRQ_ENABLE written");
    loop_reset(1);
    idle(2);
    w = b.now;
    for (int i = 0; i < 8; i++)
        step(zero_word);
    while (b.now <= w + 11) {
        s = state_now();
        step(NULL);
        if (state_now().ph - s.ph == (1 << 23))
            escape_cycle = b.now - 1;
    }
    check_value(escape_cycle, w + 11, "escape: PH + 2^23 at the end of the second window");
    check_value(state_now().ph, 1 << 23, "escape: PH is half a UI");
    idle(2);
    check(b.irq, "escape: irq one cycle after the status bit");
    for (int i = 0; i < 16; i++)
        step(NULL);
    check_value(b.code, 64, "escape: code reaches 64 at 4 steps a cycle");
    check_value(read_reg(REG_IRQ_STATUS, NULL), 0x4, "escape: IRQ_STATUS escape bit");
    check_value(state_now().escapes, 0, "escape: count starts again");
}

/* A window of four words of E = 16 at LVI 79: 256 * 64 = 16384 against
   4 * THR * 8 * 79, so THR 6 keeps ACQ and THR 7 locks. */
static void test_lock_threshold(void)
{
    struct loop_state s;
    struct terms t;
    long long locks, losses, dummy, t_w;
    unsigned int value;
    int err;

    bench_new();
    reset_both(2);
    write_reg(REG_GAIN, GAIN_HAND);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 6, 6, 1));
    write_reg(REG_ACQ_CFG, 255);
    write_reg(REG_IRQ_ENABLE, 0x3);
    loop_reset(1);
    b.feed = level_word;
    idle(200);
    s = state_now();
    check_value(s.lvi, 79, "lock: LVI settles at 79");
    check_value(s.track, 0, "lock: THR_LOCK 6 keeps ACQ");
    check_value(read_reg(REG_WINDOW_ERROR, NULL), 64, "lock: WINDOW_ERROR is 64");
    check_value(read_reg(REG_LEVEL, NULL), 79, "lock: LEVEL reads LVI");
    t = terms_now();
    check_value(t.e, 16, "lock: E of the level word");

    check(state_now().escapes > 40, "lock: windows without lock are counted");
    t_w = transfer(1, REG_LOCK_CFG, LOCK_CFG(2, 7, 7, 1), 0xF, NULL, NULL);
    for (int i = 0; i < 12 && !b.lock; i++)
        step(NULL);
    check(b.lock && b.now - 1 <= t_w + 9, "lock: THR_LOCK 7 locks within two windows");
    check_value(state_now().escapes, 0, "lock: the state change clears the escape count");
    idle(2);
    check(b.irq, "lock: lock interrupt");
    check_value(read_reg(REG_IRQ_STATUS, NULL), 0x1, "lock: IRQ_STATUS lock bit");
    check_value(write_reg(REG_IRQ_STATUS, 0x1), 0, "lock: IRQ_STATUS cleared");
    check_value(read_reg(REG_IRQ_STATUS, NULL), 0x0, "lock: IRQ_STATUS reads 0");
    check_value(read_reg(REG_STATUS, NULL) & 0x3, 0x1, "lock: STATUS lock, aid stopped");

    /* decided port in TRACK: every term counts */
    write_reg(REG_CTRL, 0x29);
    step_full(NULL, late_word, late_decisions, 1, 0, 0, 0, 0, 0, 0);
    idle(4);
    t = terms_now();
    check_value(t.z, -252, "lock: decided word in TRACK counts every term");
    check_value(t.pt, -2016, "lock: PT = (Z * 2^9) >>> 6");
    check_value(t.it, -504, "lock: IT = (Z * 2^5) >>> 4");
    check_value(t.ft, 0, "lock: no frequency aid in TRACK");

    /* THR_LOST 6 loses lock */
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 6, 6, 1));
    for (int i = 0; i < 12 && b.lock; i++)
        step(NULL);
    check(!b.lock, "lock: THR_LOST 6 loses lock");
    idle(2);
    check_value(read_reg(REG_LOCK_LOST, NULL), 1, "lock: LOCK_LOST counts one");
    check_value(read_reg(REG_IRQ_STATUS, NULL), 0x2, "lock: IRQ_STATUS lock-lost bit");
    tme_cdr_model_events(b.model, &locks, &losses, &dummy, &dummy, &dummy, &dummy);
    check_value(losses, 1, "lock: one loss");
    value = read_reg(REG_LOCK_LOST, &err);
    check(value == 1 && !err, "lock: LOCK_LOST read");
    write_reg(REG_LOCK_LOST, 0);
    check_value(read_reg(REG_LOCK_LOST, NULL), 0, "lock: a write clears LOCK_LOST");
    b.presetn = 0;
    idle(1);
    b.presetn = 1;
    check_value(read_reg(REG_WINDOW_ERROR, NULL), 64, "lock: presetn keeps WINDOW_ERROR");
    b.feed = NULL;
    loop_reset(1);
    check_value(read_reg(REG_WINDOW_ERROR, NULL), 0, "lock: rst_n clears WINDOW_ERROR");
    check_value(read_reg(REG_LOCK_LOST, NULL), 0, "lock: rst_n keeps LOCK_LOST");
}

/* A window takes LOCK_WIN in the cycle of its first word, so a write made
   after reset and before any word sets the first window. */
static void test_window_start(void)
{
    long long w;
    long long escapes, dummy;

    bench_new();
    reset_both(2);
    idle(3);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 0, 0, 1));
    write_reg(REG_ACQ_CFG, 1);
    w = b.now;
    for (int i = 0; i < 4; i++)
        step(zero_word);
    idle(4);
    tme_cdr_model_events(b.model, &dummy, &dummy, &escapes, &dummy, &dummy, &dummy);
    check_value(escapes, 1, "window start: four words end the first window");
    check_value(state_now().ph, 1 << 23, "window start: escape at the end of the first window");
    check(b.now == w + 8, "window start: timing");
}

/* A restart returns to ACQ at t_w + 2 and drops a window that ends at t_w + 1. */
static void test_restart(void)
{
    struct loop_state s;
    long long locks_before, locks_after, dummy, t_w;
    int f_before;
    int lock_at[8];

    bench_new();
    reset_both(2);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 7, 7, 1));
    write_reg(REG_ACQ_CFG, 255);
    loop_reset(1);
    b.feed = level_word;
    idle(200);
    check(b.lock, "restart: locked");
    f_before = state_now().f;

    /* from TRACK */
    t_w = transfer(1, REG_CTRL, 0x121, 0xF, NULL, NULL);
    check(b.lock, "restart: lock in the completion cycle");
    step(NULL);
    check(b.lock, "restart: lock at t_w + 1");
    step(NULL);
    check(!b.lock, "restart: ACQ at t_w + 2");
    check_value(b.now - 1, t_w + 2, "restart: timing");
    check_value(state_now().f, f_before, "restart: F kept");
    check_value(read_reg(REG_CTRL, NULL), 0x21, "restart: RESTART reads 0");

    /* a window that would lock at t_w + 1 */
    idle(8);
    b.feed = NULL;
    reset_both(2);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 6, 6, 1));
    write_reg(REG_ACQ_CFG, 255);
    loop_reset(1);
    b.feed = level_word;
    idle(200);
    check(!b.lock, "restart: THR 6 keeps ACQ");
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 7, 7, 1));
    do {
        s = state_now();
        if (s.count == 0)
            break;
        step(NULL);
    } while (1);
    /* the window now starting takes THR 7 and ends three cycles after the setup phase */
    tme_cdr_model_events(b.model, &locks_before, &dummy, &dummy, &dummy, &dummy, &dummy);
    t_w = transfer(1, REG_CTRL, 0x121, 0xF, NULL, NULL);
    for (int i = 0; i < 6; i++) {
        step(NULL);
        lock_at[i] = b.lock;
    }
    tme_cdr_model_events(b.model, &locks_after, &dummy, &dummy, &dummy, &dummy, &dummy);
    check(!lock_at[0] && !lock_at[1] && !lock_at[2] && !lock_at[3] && !lock_at[4] && lock_at[5],
          "restart: the window at t_w + 1 is dropped, the next one locks at t_w + 6");
    check_value(locks_after - locks_before, 1, "restart: one lock");
    (void)t_w;
}

/* Settles LVI at 79 on level words with windows that are never good, then
   restarts the loop so that the next window takes the new LOCK_CFG. Returns
   the completion cycle of the restart, windows then end at t_w + 1 + 4k. */
static long long settle_and_restart(unsigned int lock_cfg, unsigned int acq_windows)
{
    long long t_w;

    bench_new();
    reset_both(2);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 6, 6, 1));
    write_reg(REG_ACQ_CFG, 255);
    loop_reset(1);
    b.feed = level_word;
    idle(200);
    check_value(state_now().lvi, 79, "run: LVI settles at 79");
    check_value(b.lock, 0, "run: THR 6 keeps ACQ");
    check_value(write_reg(REG_LOCK_CFG, lock_cfg), 0, "run: LOCK_CFG written");
    check_value(write_reg(REG_ACQ_CFG, acq_windows), 0, "run: ACQ_CFG written");
    t_w = transfer(1, REG_CTRL, 0x121, 0xF, NULL, NULL);
    step(NULL);
    check_value(tme_cdr_model_run_count(b.model), 0, "run: restart clears the run");
    return t_w;
}

/* Steps to the end of window k after the restart. Sums arrive four cycles
   after their word, so the first word of window k + 1 enters during window k
   and is a rough word when asked. */
static void run_window(long long t_w, int k, int rough_next)
{
    long long rough_at = t_w - 2 + 4 * k;

    if (rough_next && b.now > rough_at)
        check(0, "run: bench too late for the rough word");
    while (b.now <= t_w + 1 + 4 * k)
        step(rough_next && b.now == rough_at ? rough_word : NULL);
}

/* LOCK_RUN 3: two good windows do not lock, a rough window clears the run,
   three good windows lock at the end of the third. */
static void test_lock_run(void)
{
    long long t_w, locks, escapes, dummy;
    int lock_seen = 0;

    t_w = settle_and_restart(LOCK_CFG(2, 7, 7, 3), 255);
    run_window(t_w, 1, 0);
    check_value(tme_cdr_model_run_count(b.model), 1, "run: one good window");
    run_window(t_w, 2, 1);
    check_value(tme_cdr_model_run_count(b.model), 2, "run: two good windows");
    check_value(b.lock, 0, "run: two good windows of three do not lock");
    run_window(t_w, 3, 0);
    check_value(read_reg(REG_WINDOW_ERROR, NULL), 312, "run: the rough window is not good");
    lock_seen = b.lock;
    check_value(tme_cdr_model_run_count(b.model), 0, "run: a window that is not good clears the run");
    check_value(state_now().escapes, 1, "run: the window that is not good counts toward the escape");
    run_window(t_w, 4, 0);
    lock_seen |= b.lock;
    run_window(t_w, 5, 0);
    lock_seen |= b.lock;
    check_value(lock_seen, 0, "run: no lock before the third good window of the new run");
    check_value(tme_cdr_model_run_count(b.model), 2, "run: the run counts again");
    while (b.now <= t_w + 25)
        step(NULL);
    check_value(b.lock, 0, "run: ACQ at the end of the third good window");
    step(NULL);
    check_value(b.lock, 1, "run: TRACK from the next cycle");
    check_value(tme_cdr_model_run_count(b.model), 0, "run: the lock clears the run");
    check_value(state_now().escapes, 0, "run: the lock clears the escape count");
    tme_cdr_model_events(b.model, &locks, &dummy, &escapes, &dummy, &dummy, &dummy);
    check_value(locks, 1, "run: one lock");
    check_value(escapes, 0, "run: no escape");
    b.feed = NULL;
}

/* ACQ_WINDOWS 2 and LOCK_RUN 15: good windows leave the escape count alone,
   and the second window that is not good escapes. */
static void test_run_escape(void)
{
    long long t_w, escapes, dummy;

    t_w = settle_and_restart(LOCK_CFG(2, 7, 7, 15), 2);
    for (int k = 1; k <= 5; k++)
        run_window(t_w, k, k == 5);
    check_value(tme_cdr_model_run_count(b.model), 5, "run escape: five good windows");
    check_value(state_now().escapes, 0, "run escape: good windows are not counted");
    run_window(t_w, 6, 0);
    check_value(state_now().escapes, 1, "run escape: one window that is not good");
    check_value(tme_cdr_model_run_count(b.model), 0, "run escape: run cleared");
    for (int k = 7; k <= 9; k++)
        run_window(t_w, k, k == 9);
    check_value(state_now().escapes, 1, "run escape: still one after three good windows");
    tme_cdr_model_events(b.model, &dummy, &dummy, &escapes, &dummy, &dummy, &dummy);
    check_value(escapes, 0, "run escape: no escape yet");
    run_window(t_w, 10, 0);
    tme_cdr_model_events(b.model, &dummy, &dummy, &escapes, &dummy, &dummy, &dummy);
    check_value(escapes, 1, "run escape: the second window that is not good escapes");
    check_value(state_now().escapes, 0, "run escape: count starts again");
    check_value(b.lock, 0, "run escape: no lock");
    b.feed = NULL;
}

/* Words whose sums arrive while los is high leave LV alone, including one
   entered before the pulse, and the lock holds over the pulse. Without los
   the same words pull LVI down. */
static void test_level_held(void)
{
    long long t_w;
    int lvi_before;

    t_w = settle_and_restart(LOCK_CFG(2, 7, 7, 1), 255);
    while (b.now <= t_w + 10)
        step(NULL);
    check_value(b.lock, 1, "held: locked");
    lvi_before = state_now().lvi;
    check_value(lvi_before, 79, "held: LVI before the pulse");

    b.feed = zero_word;
    idle(4);
    b.los = 1;
    idle(6);
    b.feed = NULL;
    idle(4);
    check_value(state_now().lvi, lvi_before, "held: LVI kept through the los pulse");
    check_value(read_reg(REG_STATUS, NULL) & 0x5, 0x5, "held: STATUS held and locked");
    check_value(read_reg(REG_LEVEL, NULL), (unsigned)lvi_before, "held: LEVEL kept");
    b.los = 0;
    b.feed = level_word;
    idle(40);
    check_value(b.lock, 1, "held: lock kept after the pulse");
    check_value(read_reg(REG_LOCK_LOST, NULL), 0, "held: no loss");

    b.feed = NULL;
    step(zero_word);
    idle(4);
    check_value(state_now().lvi, 69, "held: one zero word without los takes LVI to 69");
}

/* The code jumps to CODE_INIT in a cycle of rst_n low. */
static void test_loop_reset(void)
{
    struct loop_state s;

    bench_new();
    reset_both(2);
    write_reg(REG_CODE_INIT, 100);
    write_reg(REG_PHASE_OFFSET, 10);
    idle(1);
    b.rst_n = 0;
    step(NULL);
    check_value(b.code, 0, "reset: code unchanged by the first low cycle, OA one step up");
    b.rst_n = 1;
    step(NULL);
    check_value(b.code, 100, "reset: CODE_INIT after one low cycle");
    s = state_now();
    check_value(s.ph, 90 << 17, "reset: PH = (CODE_INIT - PHASE_OFFSET) << 17");
    {
        int oa, mod;
        tme_cdr_model_offset(b.model, &oa, &mod);
        check_value(oa, 10, "reset: OA = PHASE_OFFSET");
        check_value(mod, 1, "reset: MOD is PAM4");
    }
    step(NULL);
    check_value(b.code, 100, "reset: target CODE_INIT again");
    check_value(read_reg(REG_STATUS, NULL) & 0x10, 0, "reset: STATUS RESET clear");
    b.rst_n = 0;
    check_value(read_reg(REG_STATUS, NULL) & 0x10, 0x10, "reset: STATUS RESET while rst_n is low");
    b.rst_n = 1;
}

/* Refusals and strobes */
static void test_registers(void)
{
    int err;
    unsigned int value;

    bench_new();
    reset_both(2);
    check_value(read_reg(REG_ID, NULL), 0x544D4303, "regs: ID");
    check_value(read_reg(REG_PARAM, NULL), 8 | 1 << 8 | 8 << 10 | 15 << 16, "regs: PARAM");
    check_value(read_reg(REG_CTRL, NULL), 0x21, "regs: CTRL reset");
    check_value(read_reg(REG_GAIN, NULL), GAIN_RESET, "regs: GAIN reset");
    check_value(read_reg(REG_SLEW, NULL), 4, "regs: SLEW reset");
    check_value(read_reg(REG_LOCK_CFG, NULL), LOCK_CFG(8, 88, 112, 1), "regs: LOCK_CFG reset");
    check_value(read_reg(REG_ACQ_CFG, NULL), 16, "regs: ACQ_CFG reset");

    check_value(write_reg(REG_GAIN, (GAIN_RESET & ~0x1F0000u) | 25u << 16), 1, "regs: FD_SHIFT 25 refused");
    check_value(write_reg(REG_GAIN, (GAIN_RESET & ~0x1F0000u) | 24u << 16), 0, "regs: FD_SHIFT 24 taken");
    check_value(write_strb(REG_GAIN, 31u << 16, 0x4), 1, "regs: FD_SHIFT 31 by strobe refused");
    check_value(read_reg(REG_GAIN, NULL), (GAIN_RESET & ~0x1F0000u) | 24u << 16, "regs: GAIN after refusals");
    check_value(write_reg(REG_SLEW, 0), 1, "regs: MAX_STEP 0 refused");
    check_value(write_reg(REG_SLEW, 5), 1, "regs: MAX_STEP 5 refused");
    check_value(write_reg(REG_SLEW, 0xFFFFFFF9u), 0, "regs: MAX_STEP 1 with reserved bits taken");
    check_value(read_reg(REG_SLEW, NULL), 1, "regs: reserved bits read 0");
    check_value(write_strb(REG_SLEW, 0, 0), 0, "regs: no strobes keeps a legal value");
    check_value(read_reg(REG_SLEW, NULL), 1, "regs: SLEW unchanged");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(1, 88, 112, 4)), 1, "regs: LOCK_WIN 1 refused");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(11, 88, 112, 4)), 1, "regs: LOCK_WIN 11 refused");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(5, 88, 87, 4)), 1, "regs: THR_LOST below THR_LOCK refused");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(10, 90, 90, 4)), 0, "regs: THR_LOST equal to THR_LOCK taken");
    check_value(write_strb(REG_LOCK_CFG, 50u << 16, 0x4), 1, "regs: THR_LOST 50 by strobe refused");
    check_value(write_strb(REG_LOCK_CFG, 0xFFFFFF03u, 0x1), 0, "regs: LOCK_WIN 3 by strobe taken");
    check_value(read_reg(REG_LOCK_CFG, NULL), LOCK_CFG(3, 90, 90, 4), "regs: LOCK_CFG merged");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(3, 90, 90, 0)), 1, "regs: LOCK_RUN 0 refused");
    check_value(write_strb(REG_LOCK_CFG, 0xF0000000u, 0x8), 1, "regs: LOCK_RUN 0 by strobe refused");
    check_value(write_reg(REG_LOCK_CFG, LOCK_CFG(3, 90, 90, 15)), 0, "regs: LOCK_RUN 15 taken");
    check_value(write_strb(REG_LOCK_CFG, 0xF1000000u, 0x8), 0, "regs: LOCK_RUN 1 by strobe taken");
    check_value(read_reg(REG_LOCK_CFG, NULL), LOCK_CFG(3, 90, 90, 1), "regs: LOCK_RUN reads 4 bits");
    check_value(write_reg(REG_ACQ_CFG, 0), 1, "regs: ACQ_WINDOWS 0 refused");
    check_value(write_reg(REG_ACQ_CFG, 0x101), 0, "regs: ACQ_WINDOWS 1 taken");
    check_value(read_reg(REG_ACQ_CFG, NULL), 1, "regs: ACQ_CFG");
    check_value(write_reg(REG_ID, 0), 1, "regs: ID write refused");
    check_value(write_strb(REG_STATUS, 0, 0), 1, "regs: STATUS write refused without strobes");
    check_value(write_reg(REG_WINDOW_ERROR, 0), 1, "regs: WINDOW_ERROR write refused");
    value = read_reg(0x048, &err);
    check(err && value == 0, "regs: unmapped read refused with zero data");
    value = read_reg(REG_CTRL + 2, &err);
    check(err && value == 0, "regs: unaligned read refused");
    check_value(write_reg(REG_PHASE_OFFSET + 1, 5), 1, "regs: unaligned write refused");
    check_value(read_reg(REG_PHASE_OFFSET, NULL), 0, "regs: refused write has no effect");
    check_value(write_reg(REG_PHASE_OFFSET, 0xFFFFFFFFu), 0, "regs: PHASE_OFFSET taken");
    check_value(read_reg(REG_PHASE_OFFSET, NULL), 127, "regs: PHASE_OFFSET reads 7 bits");
    check_value(write_reg(REG_CTRL, 0xFFFFFEFFu), 0, "regs: CTRL taken");
    check_value(read_reg(REG_CTRL, NULL), 0x2F, "regs: CTRL reads 5 bits, bit 4 reserved");
    check_value(read_reg(REG_STATUS, NULL), 0x4C, "regs: STATUS held, override and PAM4, OA at PHASE_OFFSET 127");
    check_value(write_reg(REG_IRQ_ENABLE, 0xFF), 0, "regs: IRQ_ENABLE taken");
    check_value(read_reg(REG_IRQ_ENABLE, NULL), 0xF, "regs: IRQ_ENABLE reads 4 bits");
}

/* presetn low in the completion cycle: pready low, the transfer is judged again. */
static void test_presetn_in_transfer(void)
{
    bench_new();
    reset_both(2);
    step_full(NULL, NULL, NULL, 1, 1, 0, 1, REG_PHASE_OFFSET, 9, 0xF);
    step_full(NULL, NULL, NULL, 1, 1, 1, 1, REG_PHASE_OFFSET, 9, 0xF);
    check(!b.pready, "presetn: wait state");
    b.presetn = 0;
    step_full(NULL, NULL, NULL, 1, 1, 1, 1, REG_PHASE_OFFSET, 9, 0xF);
    check(!b.pready, "presetn: pready low while presetn is low");
    b.presetn = 1;
    step_full(NULL, NULL, NULL, 1, 1, 1, 1, REG_PHASE_OFFSET, 9, 0xF);
    check(!b.pready, "presetn: judged again in the first access cycle");
    step_full(NULL, NULL, NULL, 1, 1, 1, 1, REG_PHASE_OFFSET, 9, 0xF);
    check(b.pready && !b.pslverr, "presetn: completes in the next");
    idle(1);
    check_value(read_reg(REG_PHASE_OFFSET, NULL), 9, "presetn: the write took effect once");
}

/* The override pins PH to its code, so the release moves nothing. */
static void test_override_pin(void)
{
    struct loop_state s;
    int codes[40];

    bench_new();
    reset_both(2);
    write_reg(REG_CTRL, 0x01);
    write_reg(REG_OVERRIDE_CODE, 40);
    write_reg(REG_CTRL, 0x05);
    idle(12);
    check_value(b.code, 40, "override: code at the override code");
    s = state_now();
    check_value(s.ph, 40 << 17, "override: PH pinned to (OVERRIDE_CODE - OA) << 17");
    check_value(s.f, 0, "override: F kept");
    write_reg(REG_CTRL, 0x01);
    for (int i = 0; i < 40; i++) {
        step(NULL);
        codes[i] = b.code;
    }
    check(codes[0] == 40 && codes[39] == 40, "override: the release moves nothing");
}

/* A change of PHASE_OFFSET moves OA one step a cycle, out of PH while the
   loop runs and into the target while it is held. */
static void test_offset_steps(void)
{
    int oa, mod, codes[40];
    unsigned int status;

    bench_new();
    reset_both(2);
    write_reg(REG_CTRL, 0x01);
    idle(2);
    transfer(1, REG_PHASE_OFFSET, 64, 0xF, NULL, NULL);
    status = read_reg(REG_STATUS, NULL);
    check(status & 0x80, "offset: STATUS offset moving");
    tme_cdr_model_offset(b.model, &oa, &mod);
    check_value(oa, 125, "offset: 64 steps are taken downward, one a cycle");
    for (int i = 0; i < 40; i++) {
        step(NULL);
        codes[i] = b.code;
    }
    for (int i = 1; i < 40; i++)
        check(((codes[i - 1] - codes[i]) & 127) <= 1, "offset: the code moves at most one step a cycle");
    idle(40);
    check_value(b.code, 0, "offset: a running loop keeps the code");
    check_value(state_now().ph, 64 << 17, "offset: 64 steps taken out of PH");
    tme_cdr_model_offset(b.model, &oa, &mod);
    check_value(oa, 64, "offset: OA reaches PHASE_OFFSET");
    check_value(read_reg(REG_STATUS, NULL) & 0x80, 0, "offset: STATUS offset settled");
    write_reg(REG_CTRL, 0x03);
    write_reg(REG_PHASE_OFFSET, 70);
    idle(10);
    check_value(b.code, 6, "offset: frozen, 6 steps up move the code");
    check_value(state_now().ph, 64 << 17, "offset: frozen, PH kept");
}

/* KP_LIMIT at P = 100 is 12, and the MLSE build refuses CTRL.SRC. */
static void test_build_limits(void)
{
    bench_build(100, 8, 1);
    reset_both(2);
    check_value(read_reg(REG_PARAM, NULL), 100 | 1 << 8 | 8 << 10 | 1 << 14 | 12 << 16, "limits: PARAM at P = 100, MLSE");
    check_value(write_reg(REG_GAIN, (GAIN_RESET & ~0xFu) | 13), 1, "limits: KP 13 refused");
    check_value(write_reg(REG_GAIN, (GAIN_RESET & ~0xF00u) | 13 << 8), 1, "limits: KP_ACQ 13 refused");
    check_value(write_strb(REG_GAIN, 0xC, 0x1), 0, "limits: KP 12 by strobe taken");
    check_value(write_reg(REG_CTRL, 0x29), 1, "limits: SRC refused in the MLSE build");
    check_value(write_strb(REG_CTRL, 0x08, 0x1), 1, "limits: SRC by strobe refused");
    check_value(write_strb(REG_CTRL, 0x08, 0x2), 0, "limits: SRC without its strobe taken");
    check_value(read_reg(REG_CTRL, NULL), 0x21, "limits: CTRL unchanged");
    bench_build(128, 8, 0);
    reset_both(2);
    check_value(read_reg(REG_PARAM, NULL) >> 16, 12, "limits: KP_LIMIT 12 at P = 128");
    check_value(write_reg(REG_CTRL, 0x29), 0, "limits: SRC taken in the DFE build");
    bench_build(64, 8, 0);
    reset_both(2);
    check_value(read_reg(REG_PARAM, NULL) >> 16, 13, "limits: KP_LIMIT 13 at P = 64");
    bench_build(16, 6, 0);
    reset_both(2);
    check_value(read_reg(REG_PARAM, NULL) >> 16, 15, "limits: KP_LIMIT 15 at P = 16, 6-bit samples");
}

/* MOD follows the decided words, and a change word drops the window. */
static void test_modulation(void)
{
    struct loop_state s;

    bench_new();
    reset_both(2);
    write_reg(REG_LOCK_CFG, LOCK_CFG(2, 0, 0, 1));
    write_reg(REG_ACQ_CFG, 255);
    loop_reset(1);
    for (int i = 0; i < 3; i++)
        step(level_word);
    idle(4);
    s = state_now();
    check_value(s.count, 3, "modulation: three words in the window");
    decided_mod(0);
    check_value(read_reg(REG_STATUS, NULL) & 0x40, 0, "modulation: STATUS MOD follows obs_pam4");
    step(level_word);
    idle(4);
    s = state_now();
    check_value(s.count, 1, "modulation: the change word starts a new window");
    /* LV 422 after three words, so 4 * |16 * 15 - 2 * 26| + 4 * |16 * 5 - 2 * 26| */
    check_value(s.sum, 864, "modulation: NRZ error of the change word at LVI 26");
    check_value(read_reg(REG_WINDOW_ERROR, NULL), 0, "modulation: no window ended");
    step(level_word);
    idle(4);
    check_value(state_now().count, 2, "modulation: the next word of the same modulation counts on");
    decided_mod(1);
    loop_reset(1);
    check_value(read_reg(REG_STATUS, NULL) & 0x40, 0x40, "modulation: rst_n sets MOD");
}

int main(void)
{
    b.model = -1;
    test_sign_chain();
    test_nrz_scaling();
    test_acquisition_filter();
    test_slew_wrap();
    test_f_saturation();
    test_escape();
    test_lock_threshold();
    test_window_start();
    test_restart();
    test_lock_run();
    test_run_escape();
    test_level_held();
    test_loop_reset();
    test_registers();
    test_presetn_in_transfer();
    test_override_pin();
    test_offset_steps();
    test_build_limits();
    test_modulation();
    printf("cdr model: %d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
