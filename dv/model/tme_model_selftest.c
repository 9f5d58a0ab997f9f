#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_model.h"
#include "tme_model_mlse.h"
#include "../../include/tme_edc_regs.h"

#define P 16
#define NTAPS 5
#define ADC_W 8
#define COEF_W 12
#define DSYM (NTAPS - 1)
#define WORDS_MAX 4096
#define PLACE(value, NAME) (((uint32_t)(value) << NAME##_SHIFT) & NAME##_MASK)

static int passed, failed;
static long long now;
static int rst_n = 1, presetn = 1;
static long long released;  /* first cycle with rst_n high */

static void check(int condition, const char *name)
{
    if (condition) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s\n", name);
    }
}

/* STIMULUS */
static uint32_t random_state = 12345u;

static uint32_t next_random(void)
{
    random_state = random_state * 1664525u + 1013904223u;
    return random_state >> 8;
}

static double gaussian(void)
{
    double a = (next_random() + 1.0) / 16777217.0;
    double b = next_random() / 16777216.0;
    return sqrt(-2.0 * log(a)) * cos(6.283185307179586 * b);
}

/* Default levels in ADC codes at ADC_W = 8 */
static const int code_level[4] = {-96, -32, 32, 96};

/* First and second bit of each symbol's Gray pair */
static const int gray[4][2] = {{0, 0}, {0, 1}, {1, 1}, {1, 0}};

struct record {
    int count;
    long long cycle[WORDS_MAX];
    int symbol[WORDS_MAX * P];
};

struct received {
    int count;
    long long cycle[WORDS_MAX];
    unsigned int bits[WORDS_MAX][8];
};

static struct record sent;
static struct received got;

static void collect(void)
{
    long long cycle;
    unsigned int bits[8];
    while (tme_model_pop_block(&cycle, bits)) {
        if (got.count < WORDS_MAX) {
            got.cycle[got.count] = cycle;
            memcpy(got.bits[got.count], bits, sizeof bits);
            got.count++;
        }
    }
}

static void tick(void)
{
    now++;
    tme_model_cycle(now, rst_n, presetn);
    collect();
}

static void idle(int cycles)
{
    for (int i = 0; i < cycles; i++)
        tick();
}

static void start(void)
{
    tme_model_init(P, NTAPS, ADC_W, COEF_W, 1, 8);
    now = 0;
    memset(&sent, 0, sizeof sent);
    memset(&got, 0, sizeof got);
    rst_n = 0;
    presetn = 0;
    tme_model_cycle(now, rst_n, presetn);
    idle(3);
    rst_n = 1;
    presetn = 1;
    released = now + 1;
    idle(2);
}

static int write_reg(unsigned addr, uint32_t data, int strb)
{
    unsigned int unused;
    tick();
    tick();
    return tme_model_apb(now, 1, (int)addr, data, strb, &unused);
}

static int read_reg(unsigned addr, uint32_t *data)
{
    unsigned int value = 0;
    int error;
    tick();
    tick();
    tick();
    error = tme_model_apb(now, 0, (int)addr, 0, 0, &value);
    *data = value;
    return error;
}

/* One word per cycle. samples come from the symbols through a short channel. */
static void send_word(const int *samples, const int *symbols)
{
    tick();
    if (sent.count < WORDS_MAX) {
        sent.cycle[sent.count] = now;
        memcpy(&sent.symbol[sent.count * P], symbols, P * sizeof(int));
        sent.count++;
    }
    tme_model_word(now, samples, symbols);
}

static int bit_of(const unsigned int *bits, int k)
{
    return (bits[k / 32] >> (k % 32)) & 1;
}

static void random_pam4_word(int *symbols, int *samples)
{
    for (int k = 0; k < P; k++) {
        symbols[k] = (int)(next_random() & 3u);
        samples[k] = code_level[symbols[k]];
    }
}

/* TESTS */
static void test_pam4_decode(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    int wrong_bits = 0, wrong_cycles = 0;
    double mse;
    long long errors, count;

    start();
    for (int n = 0; n < 200; n++) {
        random_pam4_word(symbols, samples);
        send_word(samples, symbols);
        if (n % 7 == 3)
            idle(1);
    }
    idle(30);

    check(got.count == sent.count, "pam4: one block per word");
    for (int b = 0; b < got.count && b < sent.count; b++) {
        if (got.cycle[b] != sent.cycle[b] + 20)
            wrong_cycles++;
        for (int k = 0; k < P; k++) {
            int m = b * P + k;
            int s;
            if (m < DSYM)
                continue;
            s = sent.symbol[m - DSYM];
            if (bit_of(got.bits[b], 2 * k) != gray[s][0] || bit_of(got.bits[b], 2 * k + 1) != gray[s][1])
                wrong_bits++;
        }
    }
    check(wrong_cycles == 0, "pam4: rx_valid 20 cycles after the word");
    check(wrong_bits == 0, "pam4: Gray bits of the transmitted symbols at decision delay NTAPS-1");
    tme_model_stats(DSYM, &mse, &errors, &count);
    check(errors == 0 && count == 200 * P - DSYM, "pam4: no symbol errors in stats");
}

static void test_nrz_packing(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    int wrong_bits = 0, wrong_cycles = 0;
    uint32_t mode = TME_EDC_MODE_ADAPT_FFE_MASK | TME_EDC_MODE_ADAPT_TAP_MASK;

    start();
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "nrz: MODE write accepted");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "nrz: commit accepted");
    for (int n = 0; n < 101; n++) {
        for (int k = 0; k < P; k++) {
            symbols[k] = (next_random() & 1u) ? 3 : 0;
            samples[k] = code_level[symbols[k]];
        }
        send_word(samples, symbols);
        if (n % 5 == 2)
            idle(2);
    }
    idle(30);

    check(got.count == 50, "nrz: one block per two words");
    for (int b = 0; b < got.count; b++) {
        if (got.cycle[b] != sent.cycle[2 * b + 1] + 20)
            wrong_cycles++;
        for (int k = 0; k < 2 * P; k++) {
            int m = 2 * b * P + k;
            if (m < DSYM)
                continue;
            if (bit_of(got.bits[b], k) != (sent.symbol[m - DSYM] == 3))
                wrong_bits++;
        }
    }
    check(wrong_cycles == 0, "nrz: rx_valid 20 cycles after the second word");
    check(wrong_bits == 0, "nrz: first word in bits 0 to P-1, bit set for symbol 3");
}

static void state_snapshot(int *state)
{
    tme_model_state(state, state + NTAPS, state + NTAPS + 1, state + NTAPS + 5);
}

static void test_zero_input(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    int before[NTAPS + 8], after[NTAPS + 8], earlier[NTAPS + 8];
    long long closing = 0;
    int los_early, los_on_time, irq_early, irq_on_time;
    uint32_t status = 0;

    start();
    check(write_reg(TME_EDC_IRQ_ENABLE_OFFSET, TME_EDC_IRQ_LOS_SET_MASK, 0xF) == 0, "zero: enable written");
    for (int n = 0; n < 48; n++) {
        random_pam4_word(symbols, samples);
        send_word(samples, symbols);
    }
    check(tme_model_los(now) == 0, "zero: no los on a live signal");

    memset(samples, 0, sizeof samples);
    for (int n = 48; n < 64; n++) {
        if (n == 61)
            state_snapshot(earlier);
        if (n == 63)
            state_snapshot(before);
        send_word(samples, symbols);
    }
    closing = now;

    tick();
    tick();
    los_early = tme_model_los(now);
    tick();
    los_on_time = tme_model_los(now);
    tick();
    irq_early = tme_model_irq(now);
    tick();
    irq_on_time = tme_model_irq(now);
    check(los_early == 0 && now - 2 == closing + 3 && los_on_time == 1, "zero: los at t+3 of the closing word");
    check(irq_early == 0 && irq_on_time == 1, "zero: irq two cycles after los shows");

    for (int n = 0; n < 40; n++)
        send_word(samples, symbols);
    state_snapshot(after);
    check(memcmp(earlier, before, sizeof before) != 0, "zero: adaptation runs before los");
    check(memcmp(before, after, sizeof before) == 0, "zero: los freezes adaptation from the closing word");
    check(read_reg(TME_EDC_STATUS_OFFSET, &status) == 0 && (status & TME_EDC_STATUS_LOS_MASK),
          "zero: STATUS shows los");
}

static void test_full_scale(void)
{
    int samples[256], symbols[128] = {0};
    int state[NTAPS + 8], previous[NTAPS + 8];
    int decreased = 0, wrong = 0, first_block;
    const int coef_max = (1 << (COEF_W - 1)) - 1;
    uint32_t mode = TME_EDC_MODE_PAM4_MASK | (TME_EDC_ALG_SIGN_SIGN << TME_EDC_MODE_ALG_SHIFT) |
        TME_EDC_MODE_ADAPT_FFE_MASK;
    uint32_t step = (4u << TME_EDC_STEP_FFE_SHIFT) | (10u << TME_EDC_STEP_TAP_SHIFT) |
        (10u << TME_EDC_STEP_LVL_SHIFT);

    start();
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "full scale: MODE");
    check(write_reg(TME_EDC_STEP_OFFSET, step, 0xF) == 0, "full scale: STEP");
    check(write_reg(TME_EDC_DC_OFFSET, 12u << TME_EDC_DC_SHIFT_SHIFT, 0xF) == 0, "full scale: DC off");
    check(write_reg(TME_EDC_GAIN_OFFSET, 8, 0xF) == 0, "full scale: GAIN");
    check(write_reg(TME_EDC_LEVEL23_OFFSET, 2047u | (2047u << 16), 0xF) == 0, "full scale: LEVEL23");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK | TME_EDC_COMMIT_RELOAD_LVL_MASK, 0xF) == 0,
          "full scale: commit");

    for (int i = 0; i < 256; i++)
        samples[i] = 127;
    state_snapshot(previous);
    for (int n = 0; n < 40; n++) {
        send_word(samples, symbols);
        state_snapshot(state);
        for (int j = 0; j < NTAPS; j++)
            if (state[j] < previous[j])
                decreased++;
        memcpy(previous, state, sizeof state);
    }
    check(decreased == 0, "full scale: coefficients never step back under a constant error sign");
    for (int j = 0; j < NTAPS; j++)
        if (state[j] != coef_max)
            wrong++;
    check(wrong == 0, "full scale: every coefficient held at the top of its range");

    /* Gain 64 drives the FFE sum to about 5000 y units. Saturation keeps it above THR_2. */
    check(write_reg(TME_EDC_GAIN_OFFSET, 64, 0xF) == 0, "full scale: GAIN 64");
    check(write_reg(TME_EDC_THR2_OFFSET, 2000, 0xF) == 0, "full scale: THR2");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK | TME_EDC_COMMIT_RELOAD_LVL_MASK, 0xF) == 0,
          "full scale: second commit");
    idle(30);
    first_block = got.count;
    for (int n = 0; n < 10; n++)
        send_word(samples, symbols);
    idle(30);
    check(got.count == first_block + 10, "full scale: blocks out");
    wrong = 0;
    for (int b = first_block + 1; b < got.count; b++)
        for (int k = 0; k < P; k++)
            if (bit_of(got.bits[b], 2 * k) != 1 || bit_of(got.bits[b], 2 * k + 1) != 0)
                wrong++;
    check(wrong == 0, "full scale: saturated FFE output decides symbol 3");
}

static void test_lms_against_wiener(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    int previous_symbols[P];
    int state[NTAPS + 8];
    double wiener[NTAPS], tap, mmse, mse;
    double initial_mse;
    long long errors, count;
    const double unity = 1 << (COEF_W - 2);
    const int cursor = (NTAPS - 1) / 2;
    uint32_t mode = TME_EDC_MODE_PAM4_MASK | TME_EDC_MODE_ADAPT_FFE_MASK | TME_EDC_MODE_ADAPT_TAP_MASK;
    int words = 3000;

    start();
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "lms: MODE");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "lms: commit");

    /* The sample of symbol k also carries a quarter of symbol k+1, a pre-cursor only the FFE can cancel. */
    for (int k = 0; k < P; k++)
        previous_symbols[k] = (int)(next_random() & 3u);
    for (int n = 0; n < words; n++) {
        int following[P];
        for (int k = 0; k < P; k++)
            following[k] = (int)(next_random() & 3u);
        for (int k = 0; k < P; k++) {
            int next = k + 1 < P ? previous_symbols[k + 1] : following[0];
            double value = code_level[previous_symbols[k]] + 0.25 * code_level[next] + 2.0 * gaussian();
            symbols[k] = previous_symbols[k];
            samples[k] = (int)lround(value);
        }
        send_word(samples, symbols);
        memcpy(previous_symbols, following, sizeof following);
    }
    idle(30);

    mmse = tme_model_wiener(wiener, &tap);
    state_snapshot(state);
    tme_model_stats(DSYM, &initial_mse, &errors, &count);
    initial_mse = initial_mse * count;
    tme_model_stats(20 * P, &mse, &errors, &count);
    initial_mse = (initial_mse - mse * count) / (20 * P - DSYM);
    tme_model_stats((long long)(words - 500) * P, &mse, &errors, &count);
    printf("lms: pre-cursor tap Wiener %.1f model %d, DFE tap Wiener %.1f model %d, "
           "mse %.1f from %.1f, mmse %.1f\n", wiener[cursor - 1], state[cursor - 1], tap, state[NTAPS],
           mse, initial_mse, mmse);

    check(wiener[cursor - 1] < -0.15 * unity, "lms: Wiener cancels the pre-cursor with a negative tap");
    check(fabs(state[cursor - 1] - wiener[cursor - 1]) < 0.05 * unity, "lms: model pre-cursor tap near Wiener");
    check(mse - mmse < 0.02 * (initial_mse - mmse), "lms: excess mse down by more than 98 percent");
    check(mse < mmse * 1.2589, "lms: mse within 1 dB of the Wiener MMSE");
}

/* Levels in white noise without ISI: the Wiener equalizer is a scaled unity tap, so its
   PAM4 bit error ratio is 3/4 Q(d / sigma) for a half spacing d. */
static void test_wiener_ber(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    double coef[NTAPS], tap, thresholds[3];
    long long bit_errors, bits;
    const double sigma = 12.8;
    const int words = 3000;
    const int skip = 64;
    double expected = 0.75 * 0.5 * erfc(32.0 / sigma / sqrt(2.0));
    double ber;

    start();
    for (int n = 0; n < words; n++) {
        for (int k = 0; k < P; k++) {
            symbols[k] = (int)(next_random() & 3u);
            samples[k] = (int)lround(code_level[symbols[k]] + sigma * gaussian());
        }
        send_word(samples, symbols);
    }
    idle(30);

    (void)tme_model_wiener(coef, &tap);
    ber = tme_model_wiener_ber(skip, thresholds, &bit_errors, &bits);
    printf("wiener ber: %lld of %lld bits (%.3e, expected %.3e), thresholds %.1f %.1f %.1f\n", bit_errors, bits,
           ber, expected, thresholds[0], thresholds[1], thresholds[2]);
    check(bits == 2LL * ((long long)words * P - skip - (NTAPS - 1)), "wiener ber: two bits per counted symbol");
    check(fabs(ber / expected - 1.0) < 0.15, "wiener ber: within 15 percent of 3/4 Q(d / sigma)");
    check(fabs(thresholds[0] + 256.0) < 24.0 && fabs(thresholds[1]) < 24.0 && fabs(thresholds[2] - 256.0) < 24.0,
          "wiener ber: thresholds near the midpoints of the levels");
}

/* The same in NRZ, where symbols 0 and 3 give one bit each at a ratio of Q(d / sigma). */
static void test_wiener_ber_nrz(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    double coef[NTAPS], tap, thresholds[3];
    long long bit_errors, bits;
    const double sigma = 40.0;
    const int words = 3000;
    const int skip = 64;
    double expected = 0.5 * erfc(96.0 / sigma / sqrt(2.0));
    double ber;

    start();
    for (int n = 0; n < words; n++) {
        for (int k = 0; k < P; k++) {
            symbols[k] = 3 * (int)(next_random() & 1u);
            samples[k] = (int)lround(code_level[symbols[k]] + sigma * gaussian());
        }
        send_word(samples, symbols);
    }
    idle(30);

    (void)tme_model_wiener(coef, &tap);
    ber = tme_model_wiener_ber(skip, thresholds, &bit_errors, &bits);
    printf("wiener ber nrz: %lld of %lld bits (%.3e, expected %.3e), threshold %.1f\n", bit_errors, bits, ber,
           expected, thresholds[1]);
    check(bits == (long long)words * P - skip - (NTAPS - 1), "wiener ber nrz: one bit per counted symbol");
    check(fabs(ber / expected - 1.0) < 0.15, "wiener ber nrz: within 15 percent of Q(d / sigma)");
    check(fabs(thresholds[1]) < 24.0, "wiener ber nrz: threshold near zero");
}

static void test_registers(void)
{
    uint32_t value = 0;
    uint32_t step_reset = (10u << TME_EDC_STEP_FFE_SHIFT) | (10u << TME_EDC_STEP_TAP_SHIFT) |
        (10u << TME_EDC_STEP_LVL_SHIFT);
    int samples[256] = {0}, symbols[128] = {0};

    start();
    check(read_reg(TME_EDC_ID_OFFSET, &value) == 0 && value == 0x544D4501u, "regs: ID");
    check(read_reg(TME_EDC_BUILD_OFFSET, &value) == 0 && value == (16u | (5u << 8) | (8u << 13) | (12u << 17) |
          (1u << 21) | (8u << 23)), "regs: BUILD");
    check(read_reg(TME_EDC_STEP_OFFSET, &value) == 0 && value == step_reset, "regs: STEP reset value");

    check(write_reg(TME_EDC_STEP_OFFSET, step_reset - 7u, 0xF) == 1, "regs: FFE step 3 refused");
    check(read_reg(TME_EDC_STEP_OFFSET, &value) == 0 && value == step_reset, "regs: refused write keeps STEP");
    check(write_reg(TME_EDC_STEP_OFFSET, 0xFFFFFF04u, 0x1) == 0, "regs: byte write accepted");
    check(read_reg(TME_EDC_STEP_OFFSET, &value) == 0 && value == (step_reset & ~0xFFu) + 4u,
          "regs: pstrb merges one byte");
    check(write_reg(TME_EDC_STEP_OFFSET, 7u << 24, 0x8) == 1, "regs: leakage 7 refused after merge");
    check(write_reg(TME_EDC_FFE_OFFSET, 5u | (5u << 8), 0xF) == 1, "regs: cursor beyond active taps refused");
    check(write_reg(TME_EDC_LEVEL01_OFFSET, 0x0800u, 0xF) == 1, "regs: level outside Y_W bits refused");
    check(write_reg(TME_EDC_LOS_ASSERT_OFFSET, 65, 0xF) == 1, "regs: LOS_ASSERT above LOS_DEASSERT refused");
    check(write_reg(0x03Cu, 1, 0xF) == 1, "regs: unmapped write refused");
    check(read_reg(0x03Cu, &value) == 1 && value == 0, "regs: unmapped read refused with zero");
    check(write_reg(TME_EDC_ID_OFFSET, 0, 0xF) == 1, "regs: read-only write refused");
    check(write_reg(TME_EDC_COEF_INIT_OFFSET(NTAPS), 0, 0xF) == 1, "regs: COEF_INIT beyond NTAPS unmapped");

    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "regs: first commit");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 1, "regs: second GO refused");
    check(write_reg(TME_EDC_GAIN_OFFSET, 32, 0xF) == 1, "regs: shadow write refused while pending");
    check(read_reg(TME_EDC_STATUS_OFFSET, &value) == 0 && (value & TME_EDC_STATUS_PENDING_MASK),
          "regs: STATUS shows pending");
    send_word(samples, symbols);
    check(read_reg(TME_EDC_STATUS_OFFSET, &value) == 0 && !(value & TME_EDC_STATUS_PENDING_MASK) &&
          (value & TME_EDC_STATUS_IN_FLIGHT_MASK) && ((value & TME_EDC_STATUS_EPOCH_MASK) >>
          TME_EDC_STATUS_EPOCH_SHIFT) == 1, "regs: commit taken by the next word");
    check(write_reg(TME_EDC_GAIN_OFFSET, 32, 0xF) == 0, "regs: shadow write accepted after the take");
    check(read_reg(TME_EDC_GAIN_OFFSET, &value) == 0 && value == 32, "regs: GAIN reads back");
    check(read_reg(TME_EDC_IRQ_STATUS_OFFSET, &value) == 0 && (value & TME_EDC_IRQ_COMMIT_MASK),
          "regs: commit-taken interrupt status");
    check(write_reg(TME_EDC_IRQ_STATUS_OFFSET, TME_EDC_IRQ_COMMIT_MASK, 0xF) == 0 &&
          read_reg(TME_EDC_IRQ_STATUS_OFFSET, &value) == 0 && !(value & TME_EDC_IRQ_COMMIT_MASK),
          "regs: write one clears");

    rst_n = 0;
    check(write_reg(TME_EDC_SNAP_OFFSET, 1, 0xF) == 1, "regs: SNAP refused during rst_n");
    check(read_reg(TME_EDC_TAP_RB_OFFSET, &value) == 1 && value == 0, "regs: readback refused during rst_n");
    check(write_reg(TME_EDC_GAIN_OFFSET, 48, 0xF) == 0, "regs: shadow writable during rst_n");
    rst_n = 1;
    check(read_reg(TME_EDC_GAIN_OFFSET, &value) == 0 && value == 48, "regs: shadow kept through rst_n");
    presetn = 0;
    idle(2);
    presetn = 1;
    check(read_reg(TME_EDC_GAIN_OFFSET, &value) == 0 && value == 64, "regs: presetn restores GAIN");
}

/* Each group below is one symbol over a run of ADC codes, sent `weight` times
   per pass. With unity gain and the unity cursor tap, x = 4 * code. The t_0
   classes leave no symbol on the wrong side from x = -319 to -160, so the
   search keeps the current -256. The t_2 classes are clean from 81 to 200,
   and 200 is nearest the current 256. Around t_1 the lower class is twice as
   dense, so the count falls as the value rises through the overlap and is
   lowest (nine codes of symbol 2 per pass) from one above symbol 1's top
   input, 4 * 4 + 1 = 17, to 20. */
static void test_ideal_thresholds(void)
{
    static const struct {
        int symbol, first, last, weight;
    } groups[] = {{0, -100, -80, 1}, {1, -40, -20, 1}, {1, -20, 4, 2}, {2, -4, 20, 1}, {3, 50, 60, 1}};
    int samples[256] = {0}, symbols[128] = {0};
    int pass_symbol[256], pass_code[256];
    int count = 0, thresholds[3], fewer = 0;
    long long lowest;
    uint32_t mode = TME_EDC_MODE_PAM4_MASK;

    start();
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "ideal: MODE without adaptation");
    check(write_reg(TME_EDC_DC_OFFSET, 12u << TME_EDC_DC_SHIFT_SHIFT, 0xF) == 0, "ideal: DC estimate off");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "ideal: commit");

    for (size_t g = 0; g < sizeof groups / sizeof groups[0]; g++)
        for (int code = groups[g].first; code <= groups[g].last; code++)
            for (int w = 0; w < groups[g].weight; w++) {
                pass_symbol[count] = groups[g].symbol;
                pass_code[count] = code;
                count++;
            }
    check(count % P == 0, "ideal: a pass fills whole words");

    for (int pass = 0; pass < 10; pass++) {
        for (int k = count - 1; k > 0; k--) {
            int other = (int)(next_random() % (uint32_t)(k + 1));
            int symbol = pass_symbol[k], code = pass_code[k];
            pass_symbol[k] = pass_symbol[other];
            pass_code[k] = pass_code[other];
            pass_symbol[other] = symbol;
            pass_code[other] = code;
        }
        for (int n = 0; n < count / P; n++) {
            for (int k = 0; k < P; k++) {
                symbols[k] = pass_symbol[n * P + k];
                samples[k] = pass_code[n * P + k];
            }
            send_word(samples, symbols);
        }
    }
    idle(30);

    tme_model_ideal_thresholds(0, thresholds);
    check(thresholds[0] == -256, "ideal: t_0 kept inside an error-free span");
    check(thresholds[1] == 17, "ideal: t_1 at the low end of the minimum count");
    check(thresholds[2] == 200, "ideal: t_2 at the error-free value nearest the current one");
    if (thresholds[0] != -256 || thresholds[1] != 17 || thresholds[2] != 200)
        printf("ideal thresholds %d %d %d, expected -256 17 200\n", thresholds[0], thresholds[1], thresholds[2]);

    /* error counts at a value, as the exhaustive search counts them */
    lowest = tme_model_threshold_errors(0, 1, 17);
    for (int value = -64; value <= 64; value++)
        fewer += tme_model_threshold_errors(0, 1, value) < lowest;
    check(fewer == 0, "ideal: no value decides fewer t_1 symbols wrongly than the ideal");
    check(tme_model_threshold_errors(0, 1, 16) - lowest == 10,
          "ideal: from 17 to 16 the count gains symbol 1 at x = 16 (20) and loses symbol 2 there (10)");
    check(tme_model_threshold_errors(0, 0, -256) == 0, "ideal: no t_0 symbol wrong inside the error-free span");
}


/* PRBS TRAINING */
/* History of a bit-serial LFSR: bit k-1 holds the bit k places back. */
struct prbs {
    uint32_t history;
    uint32_t poly;
};

static int parity_of(uint32_t value)
{
    int bit = 0;
    for (; value; value >>= 1)
        bit ^= (int)(value & 1u);
    return bit;
}

static int prbs_next(struct prbs *gen)
{
    int bit = parity_of(gen->history & gen->poly);
    gen->history = ((gen->history << 1) | (uint32_t)bit) & 0x7FFFFFFFu;
    return bit;
}

static int symbol_of_bits(int first, int second)
{
    for (int s = 0; s < 4; s++)
        if (gray[s][0] == first && gray[s][1] == second)
            return s;
    return 0;
}

/* Symbols of the next word of the stream, and the transmitted bits of each symbol. */
static void prbs_word(struct prbs *gen, int pam4, int *symbols, int *samples)
{
    for (int k = 0; k < P; k++) {
        if (pam4) {
            int first = prbs_next(gen);
            symbols[k] = symbol_of_bits(first, prbs_next(gen));
        } else {
            symbols[k] = 3 * prbs_next(gen);
        }
        samples[k] = code_level[symbols[k]];
    }
}

static int rail_symbol(int symbol)
{
    return symbol >= 2 ? 0 : 3;
}

/* Bit errors when a symbol is decided as another */
static int bit_errors(int pam4, int sent_symbol, int decided)
{
    if (!pam4)
        return sent_symbol != decided;
    return (gray[sent_symbol][0] != gray[decided][0]) + (gray[sent_symbol][1] != gray[decided][1]);
}

static int apb_now(int write, unsigned addr, uint32_t data, uint32_t *value)
{
    unsigned int rdata = 0;
    int error = tme_model_apb(now, write, (int)addr, data, 0xF, &rdata);
    if (value)
        *value = rdata;
    return error;
}

static uint32_t read_now(unsigned addr)
{
    uint32_t value = 0;
    apb_now(0, addr, 0, &value);
    return value;
}

/* Adaptation off, so every decision is the symbol of its sample and x = 4 * code. */
static void fixed_equalizer(int pam4, uint32_t train, uint32_t poly, uint32_t relock)
{
    uint32_t mode = pam4 ? TME_EDC_MODE_PAM4_MASK : 0;
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "prbs: MODE");
    check(write_reg(TME_EDC_DC_OFFSET, 12u << TME_EDC_DC_SHIFT_SHIFT, 0xF) == 0, "prbs: DC off");
    check(write_reg(TME_EDC_TRAIN_OFFSET, train, 0xF) == 0, "prbs: TRAIN");
    check(write_reg(TME_EDC_PRBS_POLY_OFFSET, poly, 0xF) == 0, "prbs: PRBS_POLY");
    check(write_reg(TME_EDC_RELOCK_OFFSET, relock, 0xF) == 0, "prbs: RELOCK");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "prbs: commit");
}

static uint32_t train_value(int enable, int hold, int lock_run, int words)
{
    return (uint32_t)enable | ((uint32_t)hold << 1) | ((uint32_t)lock_run << 8) | ((uint32_t)words << 16);
}

static uint32_t relock_value(int window, int limit)
{
    return (uint32_t)window | ((uint32_t)limit << 16);
}

/* Clean PRBS31 words, one per cycle. The commit changes none of the training
   registers, so the last restart is rst_n and word L, the first with
   t >= t_r + 512, locks. */
static void test_prbs_lock(void)
{
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    int samples[256] = {0}, symbols[128] = {0};
    long long lock_cycle = -1, first_ref_cycle;
    int lock_word = -1, words = 0;
    uint32_t status, irq, bits, errors;

    start();
    fixed_equalizer(1, train_value(0, 1, 64, 4096), TME_EDC_PRBS_POLY_PRBS31, relock_value(16, 400));
    check(write_reg(TME_EDC_IRQ_ENABLE_OFFSET, TME_EDC_IRQ_LOCK_MASK, 0xF) == 0, "lock: IRQ_ENABLE");
    for (;;) {
        prbs_word(&gen, 1, symbols, samples);
        send_word(samples, symbols);
        if (now >= released + 512) {
            lock_word = words;
            lock_cycle = now;
            words++;
            break;
        }
        words++;
    }

    /* STATUS and the interrupt bit from t_L + 19, counted by first access cycle */
    while (now < lock_cycle + 19)
        tick();
    status = read_now(TME_EDC_STATUS_OFFSET);
    irq = read_now(TME_EDC_IRQ_STATUS_OFFSET);
    check(!(status & TME_EDC_STATUS_LOCKED_MASK) && !(irq & TME_EDC_IRQ_LOCK_MASK), "lock: not shown at t_L + 18");
    check(tme_model_irq(now) == 0, "lock: irq line low at t_L + 19");
    tick();
    status = read_now(TME_EDC_STATUS_OFFSET);
    irq = read_now(TME_EDC_IRQ_STATUS_OFFSET);
    check((status & TME_EDC_STATUS_LOCKED_MASK) != 0, "lock: STATUS[6] from t_L + 19");
    check(!(status & TME_EDC_STATUS_TRAINING_MASK), "lock: STATUS[7] clear without TRAIN_EN");
    check((irq & TME_EDC_IRQ_ALL_MASK) == (TME_EDC_IRQ_LOCK_MASK | TME_EDC_IRQ_COMMIT_MASK),
          "lock: IRQ_STATUS[4] from t_L + 19");
    check(tme_model_irq(now) == 1, "lock: irq line from t_L + 20");

    /* words L+1 and on, L+2 the first counted */
    first_ref_cycle = -1;
    for (int n = 0; n < 40; n++) {
        prbs_word(&gen, 1, symbols, samples);
        send_word(samples, symbols);
        if (words == lock_word + 2)
            first_ref_cycle = now;
        words++;
    }
    idle(30);
    bits = read_now(TME_EDC_PRBS_BITS_OFFSET);
    errors = read_now(TME_EDC_PRBS_ERRORS_OFFSET);
    check(bits == (uint32_t)(words - lock_word - 2) * 2u * P, "lock: PRBS_BITS from word L + 2");
    check(errors == 0, "lock: no PRBS errors on a clean stream");
    check(first_ref_cycle > lock_cycle, "lock: stream went on past L + 2");
    check(write_reg(TME_EDC_PRBS_BITS_OFFSET, 0x1234u, 0x3) == 0, "lock: PRBS_BITS write accepted");
    idle(3);
    check(read_now(TME_EDC_PRBS_BITS_OFFSET) == 0x1234u, "lock: PRBS_BITS loaded by the write");
    if (bits != (uint32_t)(words - lock_word - 2) * 2u * P)
        printf("lock: PRBS_BITS %u, expected %u\n", bits, (words - lock_word - 2) * 2u * P);
}

/* Lock, then samples of consecutive symbols moved to the opposite rail. Returns
   the bit errors that the forcing caused. */
struct forced {
    int word;   /* words after the lock word */
    int first;  /* symbol in the word */
    int count;
};

/* restart is the cycle of the last restart, or -1 when the first word restarts.
   by_word, when given, takes the bit errors by the word that decides them,
   counted from the lock word. */
static long long play_forced(int pam4, struct prbs *gen, const struct forced *bursts, int burst_count, int after,
                             long long restart, long long *lock_cycle, long long *by_word)
{
    int samples[256] = {0}, symbols[128] = {0};
    long long wrong = 0;
    int words = 0, locked_word = -1;

    for (;;) {
        prbs_word(gen, pam4, symbols, samples);
        if (locked_word >= 0) {
            for (int b = 0; b < burst_count; b++) {
                if (words - locked_word != bursts[b].word)
                    continue;
                for (int k = bursts[b].first; k < bursts[b].first + bursts[b].count; k++) {
                    int decided = rail_symbol(symbols[k]);
                    int errors = bit_errors(pam4, symbols[k], decided);
                    int at = bursts[b].word + (k + DSYM) / P;
                    samples[k] = decided == 3 ? 127 : -128;
                    wrong += errors;
                    if (by_word && at < 64)
                        by_word[at] += errors;
                }
            }
        }
        send_word(samples, symbols);
        if (restart < 0)
            restart = now;
        if (locked_word < 0 && now >= restart + 512) {
            locked_word = words;
            *lock_cycle = now;
        }
        words++;
        if (locked_word >= 0 && words - locked_word > after)
            break;
    }
    idle(30);
    return wrong;
}

static void train_totals(int *locked, long long *locks, long long *losses, long long *trained)
{
    int training;
    long long errors, bits;
    tme_model_train_state(locked, &training, locks, losses, trained, &errors, &bits);
}

static void test_prbs_burst(void)
{
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    const struct forced bursts[] = {{10, 3, 6}, {11, 0, 5}};
    long long lock_cycle, wrong, locks, losses, trained;
    int locked;
    uint32_t errors, irq;

    start();
    fixed_equalizer(1, train_value(0, 1, 64, 4096), TME_EDC_PRBS_POLY_PRBS31, relock_value(16, 400));
    wrong = play_forced(1, &gen, bursts, 2, 40, released, &lock_cycle, NULL);
    errors = read_now(TME_EDC_PRBS_ERRORS_OFFSET);
    irq = read_now(TME_EDC_IRQ_STATUS_OFFSET);
    train_totals(&locked, &locks, &losses, &trained);
    check(wrong >= 11 && errors == (uint32_t)wrong, "burst: every forced bit error counted once");
    check(locked && locks == 1 && losses == 0 && !(irq & TME_EDC_IRQ_LOCK_LOST_MASK),
          "burst: 11 symbols below RELOCK.LIMIT keep the lock");
    if (errors != (uint32_t)wrong)
        printf("burst: PRBS_ERRORS %u, forced bit errors %lld\n", errors, wrong);
}

/* WIN 4, LIMIT 40: three whole words forced in one window lose the lock, and
   clean words after them relock without the restart gap. */
static void test_prbs_relock(void)
{
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    const struct forced bursts[] = {{4, 0, P}, {5, 0, P}, {6, 0, P}};
    long long lock_cycle, wrong, locks, losses, trained;
    int locked;
    uint32_t errors, irq, status;

    start();
    fixed_equalizer(1, train_value(0, 1, 64, 4096), TME_EDC_PRBS_POLY_PRBS31, relock_value(4, 40));
    long long by_word[64] = {0}, counted = 0, window = 0;
    int loss_word = -1;

    wrong = play_forced(1, &gen, bursts, 3, 30, -1, &lock_cycle, by_word);
    for (int n = 2; n < 64 && loss_word < 0; n += 4) {
        window = by_word[n] + by_word[n + 1] + by_word[n + 2] + by_word[n + 3];
        if (window > 40)
            loss_word = n + 3;
    }
    for (int n = 2; n <= loss_word + 1; n++)
        counted += by_word[n];
    errors = read_now(TME_EDC_PRBS_ERRORS_OFFSET);
    irq = read_now(TME_EDC_IRQ_STATUS_OFFSET);
    status = read_now(TME_EDC_STATUS_OFFSET);
    train_totals(&locked, &locks, &losses, &trained);
    check(wrong > 40, "relock: forced errors exceed RELOCK.LIMIT");
    check(losses == 1 && locks == 2, "relock: one loss and one relock");
    check((irq & (TME_EDC_IRQ_LOCK_MASK | TME_EDC_IRQ_LOCK_LOST_MASK)) ==
          (TME_EDC_IRQ_LOCK_MASK | TME_EDC_IRQ_LOCK_LOST_MASK), "relock: both interrupt bits");
    check(locked && (status & TME_EDC_STATUS_LOCKED_MASK), "relock: locked again");
    /* Windows of four words from L+2. After a loss at w, w+1 still compares. */
    check(loss_word > 0 && errors == (uint32_t)counted && counted < wrong,
          "relock: errors counted up to the word after the loss");
    if (losses != 1 || locks != 2)
        printf("relock: %lld locks, %lld losses, PRBS_ERRORS %u of %lld forced\n", locks, losses, errors, wrong);
    if (errors != (uint32_t)counted)
        printf("relock: PRBS_ERRORS %u, expected %lld with the loss at word L + %d\n", errors, counted, loss_word);
}

static void test_prbs_nrz(void)
{
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    const struct forced bursts[] = {{8, 2, 7}};
    long long lock_cycle, wrong, locks, losses, trained;
    int locked;
    uint32_t errors, bits;

    start();
    fixed_equalizer(0, train_value(0, 1, 64, 4096), TME_EDC_PRBS_POLY_PRBS31, relock_value(16, 400));
    wrong = play_forced(0, &gen, bursts, 1, 50, -1, &lock_cycle, NULL);
    errors = read_now(TME_EDC_PRBS_ERRORS_OFFSET);
    bits = read_now(TME_EDC_PRBS_BITS_OFFSET);
    train_totals(&locked, &locks, &losses, &trained);
    check(locked && locks == 1, "nrz: lock on P bits per word");
    check(errors == (uint32_t)wrong && wrong == 7, "nrz: one error per forced symbol");
    check(bits == 49u * P, "nrz: P bits per word from L + 2");
}

/* x^7 + x + 1, where every bit depends on the one before it */
static void test_prbs_delay_one(void)
{
    const uint32_t poly = 0x41u;
    struct prbs gen = {0x7Fu, poly};
    const struct forced bursts[] = {{6, 1, 3}};
    long long lock_cycle, wrong, locks, losses, trained;
    int locked;
    uint32_t errors, bits;

    start();
    fixed_equalizer(1, train_value(0, 1, 8, 4096), poly, relock_value(16, 400));
    wrong = play_forced(1, &gen, bursts, 1, 20, -1, &lock_cycle, NULL);
    errors = read_now(TME_EDC_PRBS_ERRORS_OFFSET);
    bits = read_now(TME_EDC_PRBS_BITS_OFFSET);
    train_totals(&locked, &locks, &losses, &trained);
    check(locked && locks == 1 && losses == 0, "delay 1: lock");
    check(errors == (uint32_t)wrong, "delay 1: forced errors counted");
    check(bits == 19u * 2u * P, "delay 1: counted bits");
}

/* TRAIN_EN and HOLD with adaptation on: nothing adapts before the lock, the
   reference words train, and a DD_NOW write at t_c ends training for words
   from t_c - 15. */
static void test_training(void)
{
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    int samples[256] = {0}, symbols[128] = {0};
    int before[NTAPS + 8], after[NTAPS + 8];
    long long cycles[WORDS_MAX];
    long long first_cycle = -1, dd_cycle = -1, locks, losses, trained;
    int lock_word = -1, locked, counted = 0, words = 0;
    uint32_t mode = TME_EDC_MODE_PAM4_MASK | TME_EDC_MODE_ADAPT_FFE_MASK | TME_EDC_MODE_ADAPT_TAP_MASK |
        TME_EDC_MODE_ADAPT_LVL_MASK;
    uint32_t status;

    start();
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "training: MODE");
    check(write_reg(TME_EDC_TRAIN_OFFSET, train_value(1, 1, 64, 0), 0xF) == 0, "training: TRAIN");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "training: commit");
    state_snapshot(before);
    for (int n = 0; lock_word < 0 || n < lock_word + 120; n++) {
        prbs_word(&gen, 1, symbols, samples);
        for (int k = 0; k < P; k++)
            samples[k] += (int)(next_random() % 9u) - 4;
        send_word(samples, symbols);
        cycles[n] = now;
        if (first_cycle < 0)
            first_cycle = now;
        if (lock_word < 0 && now >= first_cycle + 512) {
            lock_word = n;
            idle(18);
            state_snapshot(after);
            check(memcmp(before, after, sizeof before) == 0, "training: HOLD freezes adaptation before L + 2");
            status = read_now(TME_EDC_STATUS_OFFSET);
            check((status & TME_EDC_STATUS_TRAINING_MASK) != 0, "training: STATUS[7] while training");
        }
        if (lock_word >= 0 && n == lock_word + 100) {
            check(apb_now(1, TME_EDC_CTRL_OFFSET, TME_EDC_CTRL_DD_NOW_MASK, NULL) == 0, "training: DD_NOW");
            dd_cycle = now;
        }
        words = n + 1;
    }
    idle(30);
    for (int n = lock_word + 2; n < words; n++)
        if (cycles[n] < dd_cycle - 15)
            counted++;
    train_totals(&locked, &locks, &losses, &trained);
    state_snapshot(after);
    check(memcmp(before, after, sizeof before) != 0, "training: reference words adapt");
    check(trained == counted, "training: DD_NOW ends training from t_c - 15");
    status = read_now(TME_EDC_STATUS_OFFSET);
    check(!(status & TME_EDC_STATUS_TRAINING_MASK) && (status & TME_EDC_STATUS_LOCKED_MASK),
          "training: STATUS[7] clear after DD_NOW, lock kept");
    check(read_now(TME_EDC_CTRL_OFFSET) == 0, "training: DD_NOW reads 0");
    if (trained != counted)
        printf("training: %lld words trained, expected %d, %lld locks, %lld losses, lock word %d\n", trained, counted,
               locks, losses, lock_word);
}

static void test_training_registers(void)
{
    uint32_t value;

    start();
    check(read_reg(TME_EDC_TRAIN_OFFSET, &value) == 0 && value == train_value(0, 1, 64, 4096), "train regs: TRAIN reset");
    check(read_reg(TME_EDC_PRBS_POLY_OFFSET, &value) == 0 && value == 0x48000000u, "train regs: PRBS_POLY reset");
    check(read_reg(TME_EDC_RELOCK_OFFSET, &value) == 0 && value == relock_value(16, 400), "train regs: RELOCK reset");
    check(write_reg(TME_EDC_TRAIN_OFFSET, train_value(1, 0, 7, 5), 0xF) == 1, "train regs: LOCK_RUN 7 refused");
    check(write_reg(TME_EDC_TRAIN_OFFSET, train_value(1, 0, 0, 5), 0xF) == 1, "train regs: LOCK_RUN 0 refused");
    check(write_reg(TME_EDC_TRAIN_OFFSET, train_value(1, 0, 255, 0) | 0xFCu, 0xF) == 0, "train regs: LOCK_RUN 255");
    check(read_reg(TME_EDC_TRAIN_OFFSET, &value) == 0 && value == train_value(1, 0, 255, 0),
          "train regs: reserved TRAIN bits read 0");
    check(write_reg(TME_EDC_PRBS_POLY_OFFSET, 0x80000000u, 0xF) == 1, "train regs: PRBS_POLY of bit 31 only refused");
    check(write_reg(TME_EDC_PRBS_POLY_OFFSET, 0x80000041u, 0xF) == 0 && read_reg(TME_EDC_PRBS_POLY_OFFSET, &value) == 0 &&
          value == 0x41u, "train regs: PRBS_POLY bit 31 reserved");
    check(write_reg(TME_EDC_RELOCK_OFFSET, relock_value(0, 3), 0xF) == 1, "train regs: RELOCK.WIN 0 refused");
    check(write_reg(TME_EDC_RELOCK_OFFSET, relock_value(65535, 0), 0xF) == 0, "train regs: RELOCK.WIN 65535");
    check(write_reg(TME_EDC_CTRL_OFFSET, 3, 0xF) == 0 && read_reg(TME_EDC_CTRL_OFFSET, &value) == 0 && value == 1,
          "train regs: CTRL reads FREEZE only");
    check(read_reg(TME_EDC_PRBS_ERRORS_OFFSET, &value) == 0 && value == 0, "train regs: PRBS_ERRORS reset");
    rst_n = 0;
    check(read_reg(TME_EDC_PRBS_BITS_OFFSET, &value) == 1 && value == 0, "train regs: PRBS_BITS refused during rst_n");
    rst_n = 1;
}

/* START-POINT SEARCH REGISTERS */
static uint32_t search_value(int enable, int points, int hold)
{
    return (uint32_t)enable | (uint32_t)points << 8 | (uint32_t)hold << 16;
}

static void test_search_registers(void)
{
    uint32_t value;
    int hold_min = 26 + (64 + P - 1) / P;

    start();
    check(read_reg(0x078, &value) == 0 && value == search_value(0, 6, 64), "search regs: SEARCH reset");
    check(read_reg(0x400 + 16 * 5, &value) == 0 && value == ((uint32_t)(-166 & 0xFFFF) << 16 | (uint32_t)(-57 & 0xFFFF)),
          "search regs: entry 5 A reset");
    check(read_reg(0x400 + 16 * 5 + 8, &value) == 0 && value == (432u << 16 | (uint32_t)(-30 & 0xFFFF)),
          "search regs: entry 5 C reset");
    check(read_reg(0x400 + 16 * 7 + 4, &value) == 0 && value == 1024u, "search regs: entry 7 repeats entry 0");
    check(read_reg(0x40C, &value) == 1, "search regs: 0x40C unmapped");
    check(read_reg(0x480, &value) == 1, "search regs: 0x480 unmapped");
    check(write_reg(0x078, search_value(1, 6, hold_min - 1), 0xF) == 1, "search regs: HOLD below HOLD_MIN refused");
    check(write_reg(0x078, search_value(1, 9, 64), 0xF) == 1, "search regs: POINTS 9 refused");
    check(write_reg(0x078, search_value(1, 0, 64), 0xF) == 1, "search regs: POINTS 0 refused");
    check(write_reg(0x078, search_value(1, 8, hold_min), 0xF) == 0, "search regs: HOLD at HOLD_MIN");
    check(write_reg(TME_EDC_TRAIN_OFFSET, 1u | 2u | (64u + P) << 8, 0xF) == 1,
          "search regs: LOCK_RUN that raises HOLD_MIN above HOLD refused");
    check(write_reg(0x400 + 8, 512u << 16, 0xF) == 1, "search regs: DFE tap 512 refused");
    check(write_reg(0x400 + 8, (uint32_t)(-512 & 0xFFFF) << 16 | (uint32_t)(-2048 & 0xFFFF), 0xF) == 0,
          "search regs: most negative tap and coefficient");
    check(read_reg(0x308, &value) == 0 && value == 0, "search regs: SEARCH_STATUS zero before a word");
    rst_n = 0;
    check(read_reg(0x308, &value) == 1 && value == 0, "search regs: SEARCH_STATUS refused during rst_n");
    rst_n = 1;
}

/* MONITORS */
/* Adaptation and DC removal off and the tap at zero, so the slicer input of
   symbol m is 4 times the code sent DSYM symbols earlier. */
static int snr_history[WORDS_MAX * P];
static long long snr_sent;

static void snr_words(int offset, int words, uint64_t *signal, uint64_t *error)
{
    int samples[256] = {0}, symbols[128] = {0};
    const int level[4] = {-384, -128, 128, 384};
    *signal = *error = 0;
    for (int n = 0; n < words; n++) {
        random_pam4_word(symbols, samples);
        for (int k = 0; k < P; k++) {
            long long m = snr_sent + k;
            int x, d;
            samples[k] += offset;
            snr_history[m] = samples[k];
            x = m < DSYM ? 0 : 4 * snr_history[m - DSYM];
            d = (x >= -256) + (x >= 0) + (x >= 256);
            *signal += (uint64_t)(level[d] * level[d]);
            *error += (uint64_t)((level[d] - x) * (level[d] - x));
        }
        snr_sent += P;
        send_word(samples, symbols);
    }
}

static void test_monitors(void)
{
    uint64_t signal, error;
    uint32_t value;
    int expected;
    const int offsets[4] = {0, 1, 3, 7};

    start();
    snr_sent = 0;
    check(write_reg(TME_EDC_MODE_OFFSET, TME_EDC_MODE_PAM4_MASK, 0xF) == 0, "monitor: MODE");
    check(write_reg(TME_EDC_DC_OFFSET, 12u << TME_EDC_DC_SHIFT_SHIFT, 0xF) == 0, "monitor: DC off");
    check(write_reg(TME_EDC_SNR_CFG_OFFSET, TME_EDC_SNR_CFG_EN_MASK | (2u << TME_EDC_SNR_CFG_WIN_SHIFT), 0xF) == 0,
          "monitor: SNR_CFG");
    check(write_reg(TME_EDC_SNR_CFG_OFFSET, 17u << TME_EDC_SNR_CFG_WIN_SHIFT, 0xF) == 1, "monitor: WIN 17 refused");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "monitor: commit");
    idle(5);

    /* The commit is taken at the first word, which starts the first window. */
    for (int i = 0; i < 4; i++) {
        snr_words(offsets[i], 4, &signal, &error);
        idle(40);
        check(read_now(TME_EDC_SNR_SIGNAL_OFFSET) == (uint32_t)(signal >> 16), "monitor: SNR_SIGNAL is S >> 16");
        check(read_now(TME_EDC_SNR_ERROR_OFFSET) == (uint32_t)(error >> 16), "monitor: SNR_ERROR is E >> 16");
        value = read_now(TME_EDC_SNR_DB_OFFSET);
        if (error == 0) {
            check(value == 0x7FFFu, "monitor: SNR_DB 32767 without error");
            continue;
        }
        expected = (int)lround(256.0 * 10.0 * log10((double)signal / (double)error));
        check(abs((int)(int16_t)value - expected) <= 36 && (value >> 16) == 0,
              "monitor: SNR_DB within 0.14 dB of 10 log10(S/E)");
        if (abs((int)(int16_t)value - expected) > 36)
            printf("monitor: offset %d SNR_DB %d, exact %d\n", offsets[i], (int16_t)value, expected);
    }
    check((read_now(TME_EDC_STATUS_OFFSET) & TME_EDC_STATUS_SNR_VALID_MASK) != 0, "monitor: SNR_VALID");
    check((read_now(TME_EDC_IRQ_STATUS_OFFSET) & TME_EDC_IRQ_SNR_MASK) != 0, "monitor: SNR interrupt");

    /* one word of 2P decided bits per word in PE_BITS, none near a threshold on clean codes */
    check(read_now(TME_EDC_PE_BITS_OFFSET) == 2u * P * (uint32_t)sent.count, "monitor: PE_BITS counts 2P per word");

    /* saturation */
    check(write_reg(TME_EDC_PE_BITS_OFFSET, 0xFFFFFFFFu - 2u * P, 0xF) == 0, "monitor: PE_BITS load");
    idle(3);
    check((read_now(TME_EDC_STATUS_OFFSET) & TME_EDC_STATUS_CNT_SAT_MASK) == 0, "monitor: not yet saturated");
    snr_words(0, 2, &signal, &error);
    idle(30);
    check(read_now(TME_EDC_PE_BITS_OFFSET) == 0xFFFFFFFFu, "monitor: PE_BITS saturates");
    check((read_now(TME_EDC_STATUS_OFFSET) & TME_EDC_STATUS_CNT_SAT_MASK) != 0, "monitor: CNT_SAT");
    check((read_now(TME_EDC_IRQ_STATUS_OFFSET) & TME_EDC_IRQ_CNT_SAT_MASK) != 0, "monitor: saturation interrupt");
    check(write_reg(TME_EDC_CTRL_OFFSET, TME_EDC_CTRL_CNT_CLEAR_MASK, 0xF) == 0, "monitor: CNT_CLEAR");
    idle(3);
    check(read_now(TME_EDC_PE_BITS_OFFSET) == 0 && read_now(TME_EDC_CTRL_OFFSET) == 0, "monitor: counters cleared");
}

/* MLSE BUILD */
#define MLSE_BLOCK 4
#define MLSE_ACQ 8
#define MLSE_TB 8
#define MLSE_WIN (MLSE_ACQ + MLSE_BLOCK + MLSE_TB)
#define TABLE_INIT(i, j) (0x500u + 4u * (4u * (i) + (j)))
#define TABLE_RB(i, j) (0x580u + 4u * (4u * (i) + (j)))

static void start_mlse(void)
{
    start();
    tme_model_mlse_init(MLSE_BLOCK, MLSE_ACQ, MLSE_TB);
}

/* Channel with a quarter of the previous symbol, and a table that knows it. */
static int isi_sample(int symbol, int previous)
{
    return code_level[symbol] + code_level[previous] / 4;
}

static void test_mlse_isi(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    uint32_t mode = TME_EDC_MODE_PAM4_MASK;
    uint32_t value;
    int previous = 0, first_word, wrong_bits = 0, wrong_cycles = 0, table_ok = 1;
    long long decisions, agree, checked, violations, faults, left_out[3];

    start_mlse();
    check(read_reg(TME_EDC_BUILD_OFFSET, &value) == 0 && (value & TME_EDC_BUILD_MLSE_MASK), "mlse: BUILD shows the MLSE build");
    check(read_reg(0x0A0u, &value) == 0 && value == (MLSE_BLOCK | MLSE_ACQ << 8 | MLSE_TB << 16), "mlse: MLSE_CFG");
    check(read_reg(TABLE_INIT(2, 1), &value) == 0 && value == (uint32_t)(-128 & 0xFFFF), "mlse: TABLE_INIT reset is LEVEL_j");
    check(write_reg(TABLE_INIT(0, 0), 0x1000u, 0xF) == 1, "mlse: TABLE_INIT beyond Y_W refused");
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            check(write_reg(TABLE_INIT(i, j), (uint32_t)(4 * isi_sample(j, i)) & 0xFFFFu, 0xF) == 0, "mlse: TABLE_INIT write");
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "mlse: MODE with adaptation off");
    check(write_reg(TME_EDC_DC_OFFSET, 12u << TME_EDC_DC_SHIFT_SHIFT, 0xF) == 0, "mlse: DC off");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK | TME_EDC_COMMIT_RELOAD_LVL_MASK, 0xF) == 0,
          "mlse: commit with reload");
    idle(2);

    for (int n = 0; n < 300; n++) {
        for (int k = 0; k < P; k++) {
            symbols[k] = (int)(next_random() & 3u);
            samples[k] = isi_sample(symbols[k], previous);
            previous = symbols[k];
        }
        send_word(samples, symbols);
    }
    idle(MLSE_WIN + 40);

    /* every word but the last has its block, WIN + 20 after the word after it */
    check(got.count == sent.count - 1, "mlse: one block per word but the last");
    first_word = 2;
    for (int b = 0; b < got.count && b + 1 < sent.count; b++) {
        if (got.cycle[b] != sent.cycle[b + 1] + MLSE_WIN + 20)
            wrong_cycles++;
        for (int k = 0; k < P && b >= first_word; k++) {
            int s = sent.symbol[b * P + k - DSYM];
            if (bit_of(got.bits[b], 2 * k) != gray[s][0] || bit_of(got.bits[b], 2 * k + 1) != gray[s][1])
                wrong_bits++;
        }
    }
    check(wrong_cycles == 0, "mlse: rx_bits at t_(n+1) + WIN + 20");
    check(wrong_bits == 0, "mlse: decisions equal the transmitted symbols through a known channel");

    tme_model_mlse_stats(&decisions, &agree, &checked, &violations, left_out, &faults);
    check(decisions == 299 * P && agree == decisions, "mlse: untruncated Viterbi agrees on every decision");
    check(checked > 0 && violations == 0 && faults == 0, "mlse: merged blocks checked without violation");

    check(write_reg(TME_EDC_SNAP_OFFSET, 1, 0xF) == 0, "mlse: snapshot");
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            if (read_reg(TABLE_RB(i, j), &value) != 0 || value != ((uint32_t)(4 * isi_sample(j, i)) & 0xFFFFu))
                table_ok = 0;
    check(table_ok, "mlse: TABLE_RB holds TABLE_INIT with adaptation off");
}

/* A commit waits for the flagged word's publish at s_f + 9, which waits for word f + 1. */
static void test_mlse_commit_wait(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    uint32_t status;
    long long flagged_cycle;

    start_mlse();
    for (int n = 0; n < 10; n++) {
        random_pam4_word(symbols, samples);
        send_word(samples, symbols);
    }
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "mlse commit: first GO");
    idle(2);
    random_pam4_word(symbols, samples);
    send_word(samples, symbols);
    flagged_cycle = now;
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "mlse commit: second GO");
    idle(200);
    check(read_reg(TME_EDC_STATUS_OFFSET, &status) == 0 && (status & TME_EDC_STATUS_PENDING_MASK) &&
          (status & TME_EDC_STATUS_IN_FLIGHT_MASK), "mlse commit: pending and in flight while idle");
    random_pam4_word(symbols, samples);
    send_word(samples, symbols);
    idle(2);
    check(read_reg(TME_EDC_STATUS_OFFSET, &status) == 0 && (status & TME_EDC_STATUS_PENDING_MASK),
          "mlse commit: the word that completes the flagged word does not take the commit");
    while (now < sent.cycle[sent.count - 1] + MLSE_WIN + 17 + 9)
        tick();
    check(read_reg(TME_EDC_STATUS_OFFSET, &status) == 0 && !(status & TME_EDC_STATUS_IN_FLIGHT_MASK),
          "mlse commit: in flight ends with the flagged word's publish");
    random_pam4_word(symbols, samples);
    send_word(samples, symbols);
    idle(2);
    check(read_reg(TME_EDC_STATUS_OFFSET, &status) == 0 && !(status & TME_EDC_STATUS_PENDING_MASK),
          "mlse commit: taken by the next word");
    (void)flagged_cycle;
}

/* Start-point search in the MLSE build at the product size. The channel has a
   post-cursor of 0.45, which only entry 1's table holds. Every point's table
   must decide for the whole of its hold, so entry 1 locks within one pass of
   the table after the 512 cycles, and its lock is kept. */
#define SEARCH_P 100
#define SEARCH_POINTS 3
#define SEARCH_HOLD 30
#define SEARCH_TABLE_DELAY 188  /* words from a load to the first word decided with its table */

static void test_mlse_search(void)
{
    static const int level[4] = {-72, -24, 24, 72};
    static const int post_cursor[SEARCH_POINTS] = {-5, 230, -18};
    struct prbs gen = {0x7FFFFFFFu, TME_EDC_PRBS_POLY_PRBS31};
    int samples[256] = {0}, symbols[128] = {0};
    int previous = 0, locked, training, point, cur, last, tried, cur_at_lock;
    long long locks, losses, trained, errors, bits, loads, lock_cycle = -1, restart_slicer, bound;
    int last_at_lock = -1;
    uint32_t status;

    tme_model_init(SEARCH_P, 31, ADC_W, COEF_W, 1, 8);
    tme_model_mlse_init(50, 16, 16);
    now = 0;
    rst_n = 0;
    presetn = 0;
    tme_model_cycle(now, rst_n, presetn);
    idle(3);
    rst_n = 1;
    presetn = 1;
    idle(2);
    random_state = 4242u;

    for (int q = 0; q < SEARCH_POINTS; q++) {
        check(write_reg(TME_EDC_SP_OFFSET(q, 0), 0, 0xF) == 0, "mlse search: entry A");
        check(write_reg(TME_EDC_SP_OFFSET(q, 1), 1024u, 0xF) == 0, "mlse search: entry B");
        check(write_reg(TME_EDC_SP_OFFSET(q, 2), ((uint32_t)post_cursor[q] & 0xFFFFu) << 16, 0xF) == 0,
              "mlse search: entry C");
    }
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            check(write_reg(TABLE_INIT(i, j), (uint32_t)(4 * level[j]) & 0xFFFFu, 0xF) == 0,
                  "mlse search: TABLE_INIT");
    check(write_reg(TME_EDC_TRAIN_OFFSET, 0x01143A03u, 0xF) == 0, "mlse search: TRAIN");
    check(write_reg(TME_EDC_SEARCH_OFFSET, 0x001E0301u, 0xF) == 0, "mlse search: SEARCH");
    check(write_reg(TME_EDC_GEAR_OFFSET, 0x80001602u, 0xF) == 0, "mlse search: GEAR");
    check(write_reg(TME_EDC_RELOCK_OFFSET, 0x01900010u, 0xF) == 0, "mlse search: RELOCK");
    check(write_reg(TME_EDC_LEVEL01_OFFSET, (-288 & 0xFFFF) | ((uint32_t)(-96 & 0xFFFF) << 16), 0xF) == 0,
          "mlse search: LEVEL01");
    check(write_reg(TME_EDC_LEVEL23_OFFSET, 96u | (288u << 16), 0xF) == 0, "mlse search: LEVEL23");
    check(write_reg(TME_EDC_THR01_OFFSET, (uint32_t)(-192 & 0xFFFF), 0xF) == 0, "mlse search: THR01");
    check(write_reg(TME_EDC_THR2_OFFSET, 192u, 0xF) == 0, "mlse search: THR2");
    check(write_reg(TME_EDC_MODE_OFFSET, 0x0F01u, 0xF) == 0, "mlse search: MODE");
    check(write_reg(TME_EDC_ATC_OFFSET, 0x01081210u, 0xF) == 0, "mlse search: ATC");
    check(write_reg(TME_EDC_IRQ_ENABLE_OFFSET, 0x30u, 0xF) == 0, "mlse search: IRQ_ENABLE");
    check(write_reg(TME_EDC_COMMIT_OFFSET, 0x7u, 0xF) == 0, "mlse search: COMMIT");

    /* a word in every cycle, a_k + 0.45 a_(k-1) with noise of 1.5 codes */
    for (int n = 0; n < 2500; n++) {
        for (int k = 0; k < SEARCH_P; k++) {
            int first = prbs_next(&gen);
            double y;
            symbols[k] = symbol_of_bits(first, prbs_next(&gen));
            y = level[symbols[k]] + 0.45 * level[previous] + 1.5 * gaussian();
            samples[k] = (int)lround(y < -128.0 ? -128.0 : y > 127.0 ? 127.0 : y);
            previous = symbols[k];
        }
        tick();
        tme_model_word(now, samples, symbols);
        tme_model_train_state(&locked, &training, &locks, &losses, &trained, &errors, &bits);
        if (locks > 0 && lock_cycle < 0)
            lock_cycle = now;
        if (lock_cycle >= 0 && last_at_lock < 0 && now > lock_cycle + 20) {
            tme_model_search_state(&point, &cur, &last, &tried, &cur_at_lock, &loads);
            last_at_lock = last;
        }
    }
    idle(200);
    tme_model_train_state(&locked, &training, &locks, &losses, &trained, &errors, &bits);
    tme_model_search_state(&point, &cur, &last, &tried, &cur_at_lock, &loads);
    status = read_now(TME_EDC_SEARCH_STATUS_OFFSET);

    /* The model takes a word one cycle before its slicer cycle. */
    restart_slicer = tme_model_mlse_flag_cycle() + 17;
    bound = restart_slicer + 512 + SEARCH_POINTS * (SEARCH_TABLE_DELAY + SEARCH_HOLD) + 2;
    printf("mlse search: lock at cycle %lld, %lld after the restart's slicer cycle (bound %lld), point %d, "
           "%lld locks, %lld losses, %d tried\n", lock_cycle, lock_cycle - restart_slicer, bound - restart_slicer,
           last_at_lock, locks, losses, tried);
    check(lock_cycle >= 0, "mlse search: locks");
    check(last_at_lock == 1, "mlse search: the lock loads entry 1, the channel's post-cursor");
    check(lock_cycle >= 0 && lock_cycle + 1 >= restart_slicer + 512 && lock_cycle + 1 <= bound,
          "mlse search: lock within one pass of the table after the 512 cycles");
    check(locks == 1 && losses == 0 && locked, "mlse search: the lock is kept");
    check(((status >> 4) & 7u) == 1u && (status & (1u << 17)) != 0, "mlse search: SEARCH_STATUS shows the lock at 1");
}

/* A schedule at offset o steps exactly as STEP - o without one, and
   GEAR_STATUS counts the words that adapt. */
static void schedule_run(uint32_t step, uint32_t gear, int words, int *state, uint32_t *status)
{
    int samples[256] = {0}, symbols[128] = {0};
    uint32_t mode = TME_EDC_MODE_PAM4_MASK | TME_EDC_MODE_ADAPT_FFE_MASK | TME_EDC_MODE_ADAPT_TAP_MASK |
        TME_EDC_MODE_ADAPT_LVL_MASK;
    uint32_t value = PLACE(step, TME_EDC_STEP_FFE) | PLACE(step, TME_EDC_STEP_TAP) | PLACE(step, TME_EDC_STEP_LVL);

    start();
    random_state = 77u;
    check(write_reg(TME_EDC_MODE_OFFSET, mode, 0xF) == 0, "schedule: MODE");
    check(write_reg(TME_EDC_STEP_OFFSET, value, 0xF) == 0, "schedule: STEP");
    check(write_reg(TME_EDC_GEAR_OFFSET, gear, 0xF) == 0, "schedule: GEAR");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "schedule: commit");
    for (int n = 0; n < words; n++) {
        for (int k = 0; k < P; k++) {
            symbols[k] = (int)(next_random() & 3u);
            samples[k] = code_level[symbols[k]] + (k > 0 ? code_level[symbols[k - 1]] / 4 : 0) +
                (int)(next_random() % 9u) - 4;
        }
        send_word(samples, symbols);
    }
    idle(40);
    state_snapshot(state);
    check(read_reg(TME_EDC_GEAR_STATUS_OFFSET, status) == 0, "schedule: GEAR_STATUS read");
}

static void test_step_schedule(void)
{
    int plain[NTAPS + 8], geared[NTAPS + 8], slow[NTAPS + 8];
    uint32_t status;
    uint32_t gear = PLACE(1, TME_EDC_GEAR_EN) | PLACE(2, TME_EDC_GEAR_START) | PLACE(100, TME_EDC_GEAR_WORDS);

    schedule_run(8, PLACE(256, TME_EDC_GEAR_WORDS), 60, plain, &status);
    check(status == 0, "schedule: GEAR_STATUS zero while off");
    schedule_run(10, gear, 60, geared, &status);
    check(memcmp(plain, geared, sizeof plain) == 0, "schedule: offset 2 on STEP 10 adapts as STEP 8");
    check(status == (PLACE(2, TME_EDC_GEAR_STATUS_EXP) | PLACE(60, TME_EDC_GEAR_STATUS_COUNT)),
          "schedule: GEAR_STATUS offset 2 after 60 of 100 words");
    schedule_run(10, PLACE(256, TME_EDC_GEAR_WORDS), 60, slow, &status);
    check(memcmp(slow, geared, sizeof slow) != 0, "schedule: the offset changes adaptation");
    schedule_run(10, gear, 250, geared, &status);
    check(status == 0, "schedule: ended after two halvings of 100 words");
}

/* PRECONDITIONER */
struct precond_case {
    long long s[3];
    int adc_w;
    int h[3];
    const char *name;
};

/* Expected values worked out by hand from the integer steps */
static const struct precond_case precond_exact[] = {
    {{0, 0, 0}, 8, {256, 0, 0}, "precond: S0 = 0 gives unity"},
    {{-5, 3, 1}, 8, {256, 0, 0}, "precond: negative S0 gives unity"},
    {{6291456, 6291456, 0}, 8, {256, 0, 0}, "precond: D = 0 gives unity"},
    {{6291456, -6291456, 0}, 8, {256, 0, 0}, "precond: D = 0 at negative S1 gives unity"},
    {{1000, 2000, 0}, 8, {256, 0, 0}, "precond: D below zero gives unity"},
    {{33554432, 33554432, 33554432}, 8, {256, 0, 0}, "precond: full-scale constant input gives unity"},
    {{6291456, 0, 0}, 8, {256, 0, 0}, "precond: white at the reference power gives unity"},
    {{1572864, 0, 0}, 8, {1024, 0, 0}, "precond: white at a quarter of the power gives 4"},
    {{25165824, 0, 0}, 8, {64, 0, 0}, "precond: white at four times the power gives 1/4"},
    {{393216, 0, 0}, 6, {256, 0, 0}, "precond: white at the reference power of ADC_W 6 gives unity"},
    {{6291456, 3145728, 0}, 8, {597, -341, 127}, "precond: S1 = S0/2 gives 597, -341, 127"},
    {{16384, 0, 1048576}, 8, {8191, 0, -1008}, "precond: h0 past its range scales h1 and h2 with it"},
};

/* The real-valued coefficients c * A'A / sigma^2 with 8 fraction bits. */
static void precond_reference(double s0, double s1, double s2, int adc_w, double *h, double *a)
{
    double d = s0 * s0 - s1 * s1;
    double a1 = -s1 * (s0 - s2) / d;
    double a2 = (s1 * s1 - s0 * s2) / d;
    double sigma2 = (s0 + a1 * s1 + a2 * s2) / 2048.0;
    double c = 3.0 * ldexp(1.0, 2 * adc_w - 6);

    h[0] = 256.0 * c * (1.0 + a1 * a1 + a2 * a2) / sigma2;
    h[1] = 256.0 * c * a1 * (1.0 + a2) / sigma2;
    h[2] = 256.0 * c * a2 / sigma2;
    a[0] = a1;
    a[1] = a2;
}

/* Rounding of the sums to 15 bits, of the predictor to 12 fraction bits and of
   each step's quotient stays inside two LSBs and one percent. */
static int precond_close(const int *h, const double *reference)
{
    for (int k = 0; k < 3; k++)
        if (fabs(h[k] - reference[k]) > 2.0 + 0.01 * fabs(reference[k]))
            return 0;
    return 1;
}

static void test_precond_coefficients(void)
{
    const int count = (int)(sizeof precond_exact / sizeof precond_exact[0]);
    int h[3], wrong = 0, tried = 0;
    double reference[3], a[2];

    for (int i = 0; i < count; i++) {
        const struct precond_case *c = &precond_exact[i];
        tme_model_precond_coefficients(c->s[0], c->s[1], c->s[2], c->adc_w, h);
        check(h[0] == c->h[0] && h[1] == c->h[1] && h[2] == c->h[2], c->name);
    }

    /* [1/4, 1/2, 1/4] channel, mean products 1958, 1293, 319 per sample */
    tme_model_precond_coefficients(2048LL * 1958, 2048LL * 1293, 2048LL * 319, 8, h);
    precond_reference(2048.0 * 1958, 2048.0 * 1293, 2048.0 * 319, 8, reference, a);
    printf("precond: deep null h %d %d %d, real %.1f %.1f %.1f, a1 %.3f a2 %.3f\n", h[0], h[1], h[2],
           reference[0], reference[1], reference[2], a[0], a[1]);
    check(precond_close(h, reference), "precond: deep null within rounding of the real coefficients");
    /* exact values from a separate implementation of the integer steps */
    check(h[0] == 2043 && h[1] == -1354 && h[2] == 450, "precond: deep null gives 2043, -1354, 450");

    /* random three-tap channels with noise at random power */
    for (int i = 0; i < 2000; i++) {
        double b1 = 1.6 * (next_random() / 16777216.0) - 0.8;
        double b2 = (next_random() / 16777216.0) - 0.5;
        double noise = 0.05 + 0.95 * (next_random() / 16777216.0);
        double power = 300.0 + 11700.0 * (next_random() / 16777216.0);
        double r[3] = {1.0 + b1 * b1 + b2 * b2 + noise, b1 * (1.0 + b2), b2};
        long long sums[3];
        for (int l = 0; l < 3; l++)
            sums[l] = llround(2048.0 * power * r[l] / r[0]);
        precond_reference((double)sums[0], (double)sums[1], (double)sums[2], ADC_W, reference, a);
        if (fabs(reference[0]) > 8000.0 || fabs(reference[1]) > 8000.0 || fabs(reference[2]) > 8000.0)
            continue;
        tme_model_precond_coefficients(sums[0], sums[1], sums[2], ADC_W, h);
        tried++;
        if (!precond_close(h, reference)) {
            if (wrong < 5)
                printf("precond: sums %lld %lld %lld give %d %d %d, real %.2f %.2f %.2f\n", sums[0], sums[1],
                       sums[2], h[0], h[1], h[2], reference[0], reference[1], reference[2]);
            wrong++;
        }
    }
    check(tried > 1000 && wrong == 0, "precond: random channels within rounding of the real coefficients");
}

/* Windows of 256 words: the sums of window w set the coefficients of window w + 2. */
static void test_precond_windows(void)
{
    int samples[256] = {0}, symbols[128] = {0};
    long long sums[4][3];
    int expected[4][3], h[3];
    int history[2] = {0, 0};  /* the last two samples of the previous word */
    int late = 0;
    static const double post[4] = {0.5, 0.0, -0.5, 0.25};

    start();
    random_state = 4242u;
    check(write_reg(TME_EDC_DC_OFFSET, PLACE(12, TME_EDC_DC_SHIFT), 0xF) == 0, "precond windows: DC off");
    check(write_reg(TME_EDC_COMMIT_OFFSET, TME_EDC_COMMIT_GO_MASK, 0xF) == 0, "precond windows: commit");
    memset(sums, 0, sizeof sums);

    /* the flagged word of the commit restarts the windows and is not counted */
    send_word(samples, symbols);
    for (int n = 0; n < 4 * 256; n++) {
        int window = n / 256;
        int previous_symbol = symbols[P - 1];
        for (int k = 0; k < P; k++) {
            int before = k > 0 ? symbols[k - 1] : previous_symbol;
            symbols[k] = (int)(next_random() & 3u);
            samples[k] = (int)lround(0.8 * code_level[symbols[k]] + 0.8 * post[window] * code_level[before]) +
                (int)(next_random() % 9u) - 4;
        }

        /* sums of on-time samples 0 to 7, the sample itself unchanged by ingress */
        for (int k = 0; k < 8; k++) {
            int q1 = k >= 1 ? samples[k - 1] : history[1];
            int q2 = k >= 2 ? samples[k - 2] : history[k];
            sums[window][0] += (long long)samples[k] * samples[k];
            sums[window][1] += (long long)samples[k] * q1;
            sums[window][2] += (long long)samples[k] * q2;
        }
        history[0] = samples[P - 2];
        history[1] = samples[P - 1];

        send_word(samples, symbols);
        tme_model_precond_state(h);
        if (window < 2) {
            if (h[0] != 256 || h[1] != 0 || h[2] != 0)
                late++;
        } else if (memcmp(h, expected[window - 2], sizeof h) != 0) {
            late++;
        }
        if (n % 256 == 255)
            tme_model_precond_coefficients(sums[window][0], sums[window][1], sums[window][2], ADC_W,
                expected[window]);
    }
    printf("precond windows: h %d %d %d, then %d %d %d\n", expected[0][0], expected[0][1], expected[0][2],
           expected[1][0], expected[1][1], expected[1][2]);
    check(late == 0, "precond windows: unity in windows 0 and 1, then the sums of two windows back");
    check(memcmp(expected[0], expected[1], sizeof expected[0]) != 0 && expected[0][1] != 0,
          "precond windows: the windows differ and the first is not white");
    idle(40);
}

int main(void)
{
    test_pam4_decode();
    test_nrz_packing();
    test_zero_input();
    test_full_scale();
    test_lms_against_wiener();
    test_wiener_ber();
    test_wiener_ber_nrz();
    test_registers();
    test_ideal_thresholds();
    test_training_registers();
    test_prbs_lock();
    test_prbs_burst();
    test_prbs_relock();
    test_prbs_nrz();
    test_prbs_delay_one();
    test_training();
    test_search_registers();
    test_step_schedule();
    test_monitors();
    test_mlse_isi();
    test_mlse_commit_wait();
    test_precond_coefficients();
    test_precond_windows();
    test_mlse_search();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
