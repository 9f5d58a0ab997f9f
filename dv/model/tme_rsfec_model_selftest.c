#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_rsfec_model.h"

#define N 544
#define K 514
#define PARITY 30
#define CW_BITS 5440
#define CW_WORDS 17
#define L_OUT 62  /* first output word after the cycle of the last input bit */
#define AT_RESULT 61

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
#define REG_CODEWORDS 0x100
#define REG_CORRECTED_CW 0x108
#define REG_UNCORRECTABLE 0x110
#define REG_SYMBOLS 0x118
#define REG_BITS 0x120
#define REG_HIST 0x140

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

/* RANDOM */
static unsigned long long rng_state = 0x2545F4914F6CDD1DULL;

static unsigned long long rng(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static int rng_below(int limit)
{
    return (int)(rng() % (unsigned long long)limit);
}

static unsigned rng_symbol(void)
{
    return 1 + (unsigned)rng_below(1023);
}

/* FIELD */
/* Shift-and-add multiply, kept apart from the model's log tables */
static unsigned gf_mul(unsigned a, unsigned b)
{
    unsigned product = 0;
    for (int bit = 0; bit < 10; bit++) {
        if (b & (1u << bit))
            product ^= a;
        a <<= 1;
        if (a & 0x400u)
            a ^= 0x409u;
    }
    return product;
}

static unsigned alpha_power[1023];

static unsigned gf_alpha(long exponent)
{
    long reduced = exponent % 1023;
    return alpha_power[reduced < 0 ? reduced + 1023 : reduced];
}

static unsigned gf_inverse(unsigned a)
{
    unsigned result = 1;
    for (int i = 0; i < 1022; i++)
        result = gf_mul(result, a);
    return result;
}

static int popcount(unsigned value)
{
    int count = 0;
    for (; value; value &= value - 1)
        count++;
    return count;
}

/* CODE */
static unsigned generator[PARITY + 1];

static void code_init(void)
{
    unsigned value = 1;
    for (int i = 0; i < 1023; i++) {
        alpha_power[i] = value;
        value = gf_mul(value, 2);
    }

    /* product of (x - alpha^i), i = 0 to 29 */
    memset(generator, 0, sizeof generator);
    generator[0] = 1;
    for (int i = 0; i < PARITY; i++) {
        for (int j = i + 1; j > 0; j--)
            generator[j] = generator[j - 1] ^ gf_mul(generator[j], alpha_power[i]);
        generator[0] = gf_mul(generator[0], alpha_power[i]);
    }
}

/* Systematic encoder. Symbol k is the coefficient of x^(543 - k), so
   symbols 514 to 543 hold the remainder of m(x) x^30 by the generator. */
static void encode(unsigned short *cw)
{
    unsigned reg[PARITY];
    memset(reg, 0, sizeof reg);
    for (int k = 0; k < K; k++) {
        unsigned feedback = cw[k] ^ reg[PARITY - 1];
        for (int j = PARITY - 1; j > 0; j--)
            reg[j] = reg[j - 1] ^ gf_mul(feedback, generator[j]);
        reg[0] = gf_mul(feedback, generator[0]);
    }
    for (int j = 0; j < PARITY; j++)
        cw[K + j] = (unsigned short)reg[PARITY - 1 - j];
}

static void random_codeword(unsigned short *cw)
{
    for (int k = 0; k < K; k++)
        cw[k] = (unsigned short)rng_below(1024);
    encode(cw);
}

static int is_codeword(const unsigned short *word)
{
    unsigned short copy[N];
    memcpy(copy, word, sizeof copy);
    encode(copy);
    return memcmp(copy, word, sizeof copy) == 0;
}

static int distance(const unsigned short *a, const unsigned short *b)
{
    int count = 0;
    for (int k = 0; k < N; k++)
        count += a[k] != b[k];
    return count;
}

static int nonzero_symbols(const unsigned short *word)
{
    int count = 0;
    for (int k = 0; k < N; k++)
        count += word[k] != 0;
    return count;
}

/* Adds a pattern on the parity symbols whose syndromes are the given ones,
   by solving the Vandermonde system of the 30 parity positions. */
static void add_syndromes(unsigned short *word, const unsigned *syndrome)
{
    unsigned matrix[PARITY][PARITY + 1];

    for (int i = 0; i < PARITY; i++) {
        for (int e = 0; e < PARITY; e++)
            matrix[i][e] = gf_alpha((long)i * e);
        matrix[i][PARITY] = syndrome[i];
    }
    for (int col = 0; col < PARITY; col++) {
        int pivot = col;
        unsigned scale;
        while (!matrix[pivot][col])
            pivot++;
        for (int j = 0; j <= PARITY; j++) {
            unsigned swap = matrix[col][j];
            matrix[col][j] = matrix[pivot][j];
            matrix[pivot][j] = swap;
        }
        scale = gf_inverse(matrix[col][col]);
        for (int j = 0; j <= PARITY; j++)
            matrix[col][j] = gf_mul(matrix[col][j], scale);
        for (int row = 0; row < PARITY; row++) {
            unsigned factor = matrix[row][col];
            if (row == col || !factor)
                continue;
            for (int j = 0; j <= PARITY; j++)
                matrix[row][j] ^= gf_mul(factor, matrix[col][j]);
        }
    }
    for (int e = 0; e < PARITY; e++)
        word[N - 1 - e] ^= (unsigned short)matrix[e][PARITY];
}

/* TRANSMITTED CODEWORDS */
struct sent {
    unsigned short clean[N];
    unsigned short rx[N];
    int errors;  /* symbol errors, or -1 if uncorrectable */
    int bits;
};

static void add_random_errors(struct sent *s, int count, int low, int high)
{
    memcpy(s->rx, s->clean, sizeof s->rx);
    s->errors = count;
    s->bits = 0;
    for (int n = 0; n < count; n++) {
        int k;
        unsigned value = rng_symbol();
        do
            k = low + rng_below(high - low);
        while (s->rx[k] != s->clean[k]);
        s->rx[k] ^= (unsigned short)value;
        s->bits += popcount(value);
    }
}

/* With S_0 to S_14 zero and another syndrome nonzero no pattern of 15 or fewer
   symbols fits, because 15 rows of its Vandermonde system force it to zero. */
static void make_uncorrectable(struct sent *s)
{
    unsigned syndrome[PARITY];
    memset(syndrome, 0, sizeof syndrome);
    for (int i = 15; i < PARITY; i++)
        syndrome[i] = (unsigned)rng_below(1024);
    syndrome[15 + rng_below(15)] = rng_symbol();
    memcpy(s->rx, s->clean, sizeof s->rx);
    add_syndromes(s->rx, syndrome);
    s->errors = -1;
    s->bits = 0;
}

static void make_sent(struct sent *s, int errors)
{
    random_codeword(s->clean);
    if (errors < 0)
        make_uncorrectable(s);
    else
        add_random_errors(s, errors, 0, N);
}

/* DECODER */
static void expect_decode(const struct sent *s, const char *name)
{
    unsigned short out[N];
    int errors, bits, zero;
    int correctable = tme_rsfec_model_decode(s->rx, out, &errors, &bits, &zero);
    char label[96];

    snprintf(label, sizeof label, "%s correctable", name);
    check_value(correctable, s->errors >= 0, label);
    snprintf(label, sizeof label, "%s delivered", name);
    check(memcmp(out, s->errors >= 0 ? s->clean : s->rx, sizeof out) == 0, label);
    snprintf(label, sizeof label, "%s errors", name);
    check_value(errors, s->errors >= 0 ? s->errors : 0, label);
    snprintf(label, sizeof label, "%s bit errors", name);
    check_value(bits, s->bits, label);
    snprintf(label, sizeof label, "%s zero", name);
    check_value(zero, nonzero_symbols(s->rx) <= 15, label);
}

static void test_decoder(void)
{
    static struct sent s;
    char name[64];
    int uncorrectable = 0, beyond = 0;

    /* random patterns of 0 to 15 errors */
    for (int count = 0; count <= 15; count++) {
        for (int trial = 0; trial < 40; trial++) {
            make_sent(&s, count);
            snprintf(name, sizeof name, "decode %d errors", count);
            expect_decode(&s, name);
        }
    }

    /* 15 errors in one word */
    for (int word = 0; word < CW_WORDS; word++) {
        random_codeword(s.clean);
        add_random_errors(&s, 15, 32 * word, 32 * word + 32);
        snprintf(name, sizeof name, "decode 15 in word %d", word);
        expect_decode(&s, name);
    }

    /* parity only, and the first and last symbols */
    for (int trial = 0; trial < 10; trial++) {
        random_codeword(s.clean);
        add_random_errors(&s, 15, K, N);
        expect_decode(&s, "decode 15 in parity");
        random_codeword(s.clean);
        add_random_errors(&s, 13, 1, N - 1);
        s.rx[0] ^= (unsigned short)(1 + trial);
        s.rx[N - 1] ^= 0x3FF;
        s.errors = 15;
        s.bits += popcount(1u + (unsigned)trial) + 10;
        expect_decode(&s, "decode symbols 0 and 543");
    }

    /* all-zero and all-ones messages */
    memset(s.clean, 0, sizeof s.clean);
    add_random_errors(&s, 0, 0, N);
    expect_decode(&s, "decode zero codeword");
    add_random_errors(&s, 15, 0, N);
    expect_decode(&s, "decode zero codeword with 15 errors");
    for (int k = 0; k < K; k++)
        s.clean[k] = 0x3FF;
    encode(s.clean);
    add_random_errors(&s, 0, 0, N);
    expect_decode(&s, "decode all-ones message");
    add_random_errors(&s, 15, 0, N);
    expect_decode(&s, "decode all-ones message with 15 errors");

    /* syndromes that no pattern of 15 fits */
    for (int trial = 0; trial < 40; trial++) {
        random_codeword(s.clean);
        make_uncorrectable(&s);
        expect_decode(&s, "decode high syndromes only");
    }
    {
        unsigned syndrome[PARITY];
        memset(syndrome, 0, sizeof syndrome);
        syndrome[PARITY - 1] = 1;
        random_codeword(s.clean);
        memcpy(s.rx, s.clean, sizeof s.rx);
        add_syndromes(s.rx, syndrome);
        s.errors = -1;
        s.bits = 0;
        expect_decode(&s, "decode only S_29");
    }

    /* A locator of degree v with v roots at real positions and an evaluator of
       degree v or more. A codeword within 15 would make the locator a multiple
       of its own and the evaluator the same multiple of a lower one, so none
       exists. A register-length decoder sees L = deg(evaluator) + 1 > v. */
    for (int trial = 0; trial < 40; trial++) {
        unsigned locator[PARITY], evaluator[PARITY], inverse[PARITY], syndrome[PARITY];
        int roots = 1 + rng_below(13);
        int evaluator_degree = roots + rng_below(15 - roots);
        int used[N];

        memset(locator, 0, sizeof locator);
        memset(evaluator, 0, sizeof evaluator);
        memset(used, 0, sizeof used);
        locator[0] = 1;
        for (int n = 0; n < roots; n++) {
            int e;
            do
                e = rng_below(N);
            while (used[e]);
            used[e] = 1;
            for (int j = n + 1; j > 0; j--)
                locator[j] ^= gf_mul(locator[j - 1], gf_alpha(e));
        }
        for (int j = 0; j < evaluator_degree; j++)
            evaluator[j] = (unsigned)rng_below(1024);
        evaluator[evaluator_degree] = rng_symbol();

        /* syndromes = evaluator / locator mod x^30 */
        memset(inverse, 0, sizeof inverse);
        inverse[0] = 1;
        for (int i = 1; i < PARITY; i++)
            for (int j = 1; j <= i && j <= roots; j++)
                inverse[i] ^= gf_mul(locator[j], inverse[i - j]);
        for (int i = 0; i < PARITY; i++) {
            syndrome[i] = 0;
            for (int j = 0; j <= i; j++)
                syndrome[i] ^= gf_mul(evaluator[j], inverse[i - j]);
        }
        random_codeword(s.clean);
        memcpy(s.rx, s.clean, sizeof s.rx);
        add_syndromes(s.rx, syndrome);
        s.errors = -1;
        s.bits = 0;
        expect_decode(&s, "decode locator below register length");
    }

    /* miscorrection: 16 of the 31 terms of x^shift g(x) added to a codeword
       leave it 15 from the neighbour, which must be delivered */
    for (int trial = 0; trial < 20; trial++) {
        unsigned short neighbour[N];
        int shift = rng_below(K);
        int taken = 0;
        int chosen[PARITY + 1];
        random_codeword(s.clean);
        memcpy(neighbour, s.clean, sizeof neighbour);
        memcpy(s.rx, s.clean, sizeof s.rx);
        memset(chosen, 0, sizeof chosen);
        while (taken < 16) {
            int i = rng_below(PARITY + 1);
            if (!chosen[i]) {
                chosen[i] = 1;
                taken++;
            }
        }
        s.bits = 0;
        for (int i = 0; i <= PARITY; i++) {
            int k = N - 1 - (shift + i);
            neighbour[k] ^= (unsigned short)generator[i];
            if (chosen[i])
                s.rx[k] ^= (unsigned short)generator[i];
            else
                s.bits += popcount(generator[i]);
        }
        check(is_codeword(neighbour), "miscorrection neighbour is a codeword");
        memcpy(s.clean, neighbour, sizeof s.clean);
        s.errors = 15;
        expect_decode(&s, "decode miscorrection");
    }

    /* 16 to 30 errors: uncorrectable, or a codeword within 15 */
    for (int count = 16; count <= 30; count++) {
        for (int trial = 0; trial < 30; trial++) {
            unsigned short out[N];
            int errors, bits, zero, correctable, bit_distance = 0;
            make_sent(&s, count);
            correctable = tme_rsfec_model_decode(s.rx, out, &errors, &bits, &zero);
            if (!correctable) {
                uncorrectable++;
                check(memcmp(out, s.rx, sizeof out) == 0 && errors == 0 && bits == 0,
                      "decode beyond 15 uncorrectable leaves the word");
                continue;
            }
            beyond++;
            for (int k = 0; k < N; k++)
                bit_distance += popcount((unsigned)(out[k] ^ s.rx[k]));
            check(is_codeword(out), "decode beyond 15 delivers a codeword");
            check(distance(out, s.rx) <= 15, "decode beyond 15 within 15");
            check_value(errors, distance(out, s.rx), "decode beyond 15 errors");
            check_value(bits, bit_distance, "decode beyond 15 bits");
        }
    }
    printf("16 to 30 errors: %d uncorrectable, %d decoded to another codeword\n", uncorrectable, beyond);
    check_value(uncorrectable + beyond, 15 * 30, "decode beyond 15 count");
}

/* BENCH */
#define MAX_CYCLES 160000
#define MAX_WORDS (MAX_CYCLES + 1)

struct stream {
    int prefix;  /* bits before the first codeword */
    int count;
    const struct sent *const *word;
    int flip_period;  /* flips one bit in every period, or 0 */
    int quiet;  /* zeros instead of random bits outside the codewords */
};

struct bench {
    int model, p;
    long long now;  /* the cycle about to run */
    int rst_n, presetn;
    int gap;  /* in_valid low in every gap-th cycle, or 0 */
    int silent;  /* in_valid low */
    struct stream stream;
    long long fed;  /* bits since rst_n */
    long long *valid_cycle;  /* cycle of each valid word since rst_n */
    int psel, penable, pwrite, paddr, pstrb;
    unsigned pwdata;
    int pready, pslverr;
    unsigned prdata;
    unsigned char *out_valid, *out_first, *out_last, *out_errors, *out_unc, *lock, *degraded, *irq;
    unsigned *out_data;
};

static int noise_bit(long long position)
{
    unsigned long long z = (unsigned long long)position * 0x9E3779B97F4A7C15ULL + 0x632BE59BD9B4E019ULL;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return (int)((z ^ (z >> 31)) & 1);
}

static int stream_bit(const struct stream *s, long long position)
{
    int bit;
    if (position < s->prefix || (position - s->prefix) / CW_BITS >= s->count) {
        bit = s->quiet ? 0 : noise_bit(position);
    } else {
        long long offset = position - s->prefix;
        const struct sent *w = s->word[offset / CW_BITS];
        int index = (int)(offset % CW_BITS);
        bit = w->rx[index / 10] >> (index % 10) & 1;
    }
    if (s->flip_period && position % s->flip_period == s->flip_period / 2)
        bit ^= 1;
    return bit;
}

static void bench_new(struct bench *b, int p, int cnt_w, int gap)
{
    memset(b, 0, sizeof *b);
    b->model = tme_rsfec_model_new(p, cnt_w);
    if (b->model < 0) {
        printf("FAIL no model slot\n");
        exit(1);
    }
    b->p = p;
    b->gap = gap;
    b->valid_cycle = calloc(MAX_WORDS, sizeof *b->valid_cycle);
    b->out_valid = calloc(MAX_CYCLES, 8);
    b->out_data = calloc((size_t)MAX_CYCLES * 10, sizeof *b->out_data);
    if (!b->valid_cycle || !b->out_valid || !b->out_data) {
        printf("FAIL out of memory\n");
        exit(1);
    }
    b->out_first = b->out_valid + MAX_CYCLES;
    b->out_last = b->out_first + MAX_CYCLES;
    b->out_errors = b->out_last + MAX_CYCLES;
    b->out_unc = b->out_errors + MAX_CYCLES;
    b->lock = b->out_unc + MAX_CYCLES;
    b->degraded = b->lock + MAX_CYCLES;
    b->irq = b->degraded + MAX_CYCLES;
    b->rst_n = 1;
    b->presetn = 1;
}

static void bench_free(struct bench *b)
{
    tme_rsfec_model_free(b->model);
    free(b->valid_cycle);
    free(b->out_valid);
    free(b->out_data);
}

static int valid_at(const struct bench *b, long long cycle)
{
    return !(b->gap && cycle % b->gap == b->gap - 1);
}

static void step(struct bench *b)
{
    unsigned in[TME_RSFEC_IN_WORDS];
    unsigned out[TME_RSFEC_OUT_WORDS];
    int valid = !b->silent && valid_at(b, b->now);
    int bits = 2 * b->p;
    int ov, of, ol, oe, ou, lk, dg, iq;
    long long c = b->now;

    if (c >= MAX_CYCLES) {
        printf("FAIL bench ran past %d cycles\n", MAX_CYCLES);
        exit(1);
    }
    memset(in, 0, sizeof in);
    for (int i = 0; valid && i < bits; i++) {
        int bit = b->rst_n ? stream_bit(&b->stream, b->fed + i) : (int)(rng() & 1);
        in[i / 32] |= (unsigned)bit << (i % 32);
    }
    tme_rsfec_model_cycle(b->model, b->rst_n, b->presetn, valid, in, b->psel, b->penable, b->pwrite,
                          b->paddr, b->pwdata, b->pstrb, &ov, out, &of, &ol, &oe, &ou, &lk, &dg, &iq,
                          &b->pready, &b->prdata, &b->pslverr);
    if (!b->rst_n) {
        b->fed = 0;
    } else if (valid) {
        b->valid_cycle[b->fed / bits] = c;
        b->fed += bits;
    }
    b->out_valid[c] = (unsigned char)ov;
    b->out_first[c] = (unsigned char)of;
    b->out_last[c] = (unsigned char)ol;
    b->out_errors[c] = (unsigned char)oe;
    b->out_unc[c] = (unsigned char)ou;
    b->lock[c] = (unsigned char)lk;
    b->degraded[c] = (unsigned char)dg;
    b->irq[c] = (unsigned char)iq;
    memcpy(&b->out_data[c * 10], out, sizeof out);
    b->now++;
}

static void run_until(struct bench *b, long long cycle)
{
    while (b->now < cycle)
        step(b);
}

/* Cycle whose in_bits carry a stream position, from the record or, for bits
   still to come, from the in_valid pattern with rst_n high */
static long long arrival(const struct bench *b, long long position)
{
    int bits = 2 * b->p;
    long long fed = b->fed, cycle = b->now;
    if (position < b->fed)
        return b->valid_cycle[position / bits];
    for (;; cycle++) {
        if (!valid_at(b, cycle))
            continue;
        if (position < fed + bits)
            return cycle;
        fed += bits;
    }
}

/* cycle T of the codeword starting at a stream position */
static long long last_bit_cycle(const struct bench *b, long long start)
{
    return arrival(b, start + CW_BITS - 1);
}

/* Transfer from the coming cycle, so it completes two cycles later */
static int apb(struct bench *b, int write, int addr, unsigned data, int strb, unsigned *read)
{
    int ready_early;
    b->psel = 1;
    b->penable = 0;
    b->pwrite = write;
    b->paddr = addr;
    b->pwdata = data;
    b->pstrb = strb;
    step(b);
    b->penable = 1;
    step(b);
    ready_early = b->pready;
    step(b);
    check(!ready_early && b->pready, "apb completes in its second access cycle");
    b->psel = 0;
    b->penable = 0;
    if (read)
        *read = b->prdata;
    return b->pslverr;
}

static int apb_at(struct bench *b, long long complete, int write, int addr, unsigned data, int strb,
                  unsigned *read)
{
    if (b->now > complete - 2) {
        printf("FAIL transfer for cycle %lld asked at %lld\n", complete, b->now);
        failed++;
    }
    run_until(b, complete - 2);
    return apb(b, write, addr, data, strb, read);
}

static unsigned reg_read(struct bench *b, int addr)
{
    unsigned value = 0;
    check(!apb(b, 0, addr, 0, 0, &value), "register read without error");
    return value;
}

static void reg_write(struct bench *b, int addr, unsigned data)
{
    check(!apb(b, 1, addr, data, 0xF, NULL), "register write without error");
}

static void write_at(struct bench *b, long long complete, int addr, unsigned data)
{
    check(!apb_at(b, complete, 1, addr, data, 0xF, NULL), "timed write without error");
}

static unsigned long long counter_read(struct bench *b, int addr)
{
    unsigned long long low = reg_read(b, addr);
    return low | (unsigned long long)reg_read(b, addr + 4) << 32;
}

static void reset_both(struct bench *b)
{
    b->rst_n = 0;
    b->presetn = 0;
    step(b);
    step(b);
    b->rst_n = 1;
    b->presetn = 1;
}

/* OUTPUT CHECKS */
static void expect_codeword(const struct bench *b, long long first, const struct sent *s, int corrected,
                            const char *name)
{
    const unsigned short *symbols = corrected && s->errors >= 0 ? s->clean : s->rx;
    int ok = first >= 1 && first + CW_WORDS < b->now && !b->out_valid[first - 1] &&
             !b->out_valid[first + CW_WORDS];

    for (int w = 0; ok && w < CW_WORDS; w++) {
        long long c = first + w;
        unsigned word[10];
        memset(word, 0, sizeof word);
        for (int j = 0; j < 32; j++)
            for (int i = 0; i < 10; i++) {
                int bit = 10 * j + i;
                word[bit / 32] |= (unsigned)(symbols[32 * w + j] >> i & 1) << (bit % 32);
            }
        ok = b->out_valid[c] && b->out_first[c] == (w == 0) && b->out_last[c] == (w == CW_WORDS - 1) &&
             b->out_errors[c] == (s->errors >= 0 ? s->errors : 0) && b->out_unc[c] == (s->errors < 0) &&
             memcmp(word, &b->out_data[c * 10], sizeof word) == 0;
    }
    if (!ok)
        printf("  codeword expected from cycle %lld\n", first);
    check(ok, name);
}

static int firsts_between(const struct bench *b, long long from, long long to)
{
    int count = 0;
    for (long long c = from; c < to; c++)
        count += b->out_first[c];
    return count;
}

static int lock_changes(const struct bench *b, long long from, long long to)
{
    int count = 0;
    for (long long c = from + 1; c < to; c++)
        count += b->lock[c] != b->lock[c - 1];
    return count;
}

/* HUNT */
/* Clean codewords from stream position d. Trial k sits at k * 5441 until the
   trial at offset d, whose result in R makes d the TARGET. Trials assembled in
   a cycle E up to R still drop one bit, the first one after R drops back to d,
   and the third codeword at d locks. */
#define POOL 8

static void test_hunt(int p, int gap, int d)
{
    static struct sent pool[POOL];
    static const struct sent *words[6000];
    struct bench b;
    long long found_result, start, slips = 0, first_out, lock_start;
    int tx, count = (int)(((long long)d + 1) * 5441 / CW_BITS) + 30, delivered = 0;
    int state, target, good, bad;
    long long assembled, judged, delivered_events, slip_events, losses;
    char name[96];
    unsigned value;

    for (int i = 0; i < POOL; i++)
        make_sent(&pool[i], 0);
    for (int j = 0; j < count; j++)
        words[j] = &pool[j % POOL];
    bench_new(&b, p, 48, gap);
    b.stream.prefix = d;
    b.stream.count = count;
    b.stream.word = words;
    reset_both(&b);

    /* expected starts */
    start = (long long)d * 5441;
    slips = d;
    found_result = last_bit_cycle(&b, start) + AT_RESULT;
    while (last_bit_cycle(&b, start) + 1 <= found_result) {
        start += 5441;
        slips++;
    }
    start += CW_BITS + ((d - start % CW_BITS) % CW_BITS + CW_BITS) % CW_BITS;
    slips++;
    tx = (int)((start - d) / CW_BITS) + 2;
    first_out = last_bit_cycle(&b, d + (long long)CW_BITS * tx) + L_OUT;

    /* HUNT shows the offset of the last judged trial */
    if (d >= 2) {
        long long second = last_bit_cycle(&b, 5441) + AT_RESULT;
        check(!apb_at(&b, second + 2, 0, REG_STATUS, 0, 0, &value), "hunt STATUS read");
        check_value(value, 1u << 16, "hunt STATUS in HUNT");
    }

    run_until(&b, last_bit_cycle(&b, d + (long long)CW_BITS * (count - 3)) + L_OUT + CW_WORDS + 2);
    lock_start = b.now;

    snprintf(name, sizeof name, "hunt P=%d gap %d offset %d", p, gap, d);
    check_value(firsts_between(&b, 0, first_out), 0, name);
    check(!b.lock[first_out - 1] && b.lock[first_out] && lock_changes(&b, 0, b.now) == 1, name);
    for (int j = tx; j <= count - 3; j++) {
        expect_codeword(&b, last_bit_cycle(&b, d + (long long)CW_BITS * j) + L_OUT, words[j], 1, name);
        delivered++;
    }
    check_value(firsts_between(&b, 0, b.now), delivered, name);

    tme_rsfec_model_lock_state(b.model, &state, &target, &good, &bad);
    check(state == 2 && target == d && good == 3 && bad == 0, "hunt lock state");
    tme_rsfec_model_events(b.model, &assembled, &judged, &delivered_events, &slip_events, &losses);
    check_value(slip_events, slips, "hunt slip events");
    check_value(delivered_events, delivered, "hunt delivered events");
    check_value(losses, 0, "hunt losses");
    check_value(reg_read(&b, REG_SLIPS), slips, "hunt SLIPS");
    value = reg_read(&b, REG_STATUS);
    check_value(value, 1u | 2u << 2 | (unsigned)d << 16, "hunt STATUS");
    check_value(reg_read(&b, REG_IRQ_STATUS), 1, "hunt IRQ_STATUS");
    check(b.now > lock_start, "hunt reads after the run");
    bench_free(&b);
}

/* LOCK RULES */
/* At P = 8 a result comes before the next codeword is assembled, but the drop
   before it was fixed one codeword earlier, so every success in HUNT is
   followed by one trial at the next offset. LOCK_GOOD and LOSS_BAD are 2. */
struct trial {
    int tx;  /* transmitted codeword, or -1 for a trial between two */
    long long start;
    int delivered;
};

static void test_lock_rules(void)
{
    static struct sent pool[28];
    static const struct sent *words[28];
    static const char types[] = "CCCZCCUCUZUCCCCUCCCCCCCCCCCC";
    static const struct trial trials[] = {
        {0, 0, 0},      {-1, 5441, 0},  {3, 0, 0},      {4, 0, 0},      {5, 0, 1},
        {6, 0, 1},      {7, 0, 1},      {8, 0, 1},      {9, 0, 1},      {10, 0, 0},
        {11, 0, 0},     {-1, 65281, 0}, {14, 0, 0},     {15, 0, 0},     {16, 0, 0},
        {-1, 92481, 0}, {19, 0, 0},     {20, 0, 1},     {21, 0, 1},     {22, 0, 0},
        {23, 0, 0},     {24, 0, 1},     {25, 0, 1},     {26, 0, 1},
    };
    enum { TRIALS = sizeof trials / sizeof trials[0] };
    long long result[TRIALS], first[TRIALS];
    struct bench b;
    unsigned value;
    int delivered = 0, lock_ok = 1;
    int state, target, good, bad;
    long long assembled, judged, delivered_events, slip_events, losses;

    for (int j = 0; j < 28; j++) {
        if (types[j] == 'U') {
            make_sent(&pool[j], -1);
        } else if (types[j] == 'Z') {
            memset(pool[j].clean, 0, sizeof pool[j].clean);
            add_random_errors(&pool[j], 3, 0, N);
        } else {
            make_sent(&pool[j], rng_below(6));
        }
        words[j] = &pool[j];
    }
    bench_new(&b, 8, 48, 0);
    b.stream.count = 28;
    b.stream.word = words;
    reset_both(&b);
    reg_write(&b, REG_LOCK_CFG, 2u | 2u << 8);
    reg_write(&b, REG_IRQ_ENABLE, 1);

    for (int a = 0; a < TRIALS; a++) {
        long long start = trials[a].tx >= 0 ? (long long)CW_BITS * trials[a].tx : trials[a].start;
        result[a] = last_bit_cycle(&b, start) + AT_RESULT;
        first[a] = result[a] + 1;
    }

    /* W1C in the cycle lock rises, then the registered irq */
    check(!apb_at(&b, result[4] + 1, 1, REG_IRQ_STATUS, 1, 0x1, NULL), "W1C write");
    run_until(&b, result[4] + 4);
    check(!b.irq[result[4] + 2] && b.irq[result[4] + 3], "irq one cycle after IRQ_STATUS");
    check_value(reg_read(&b, REG_IRQ_STATUS), 1, "IRQ_STATUS event wins over W1C");
    check(!apb(&b, 1, REG_IRQ_STATUS, 0xE, 0x1, NULL), "W1C other bits");
    check_value(reg_read(&b, REG_IRQ_STATUS), 1, "IRQ_STATUS keeps bits written 0");
    check(!apb(&b, 1, REG_IRQ_STATUS, 1, 0x2, NULL), "W1C without byte lane 0");
    check_value(reg_read(&b, REG_IRQ_STATUS), 1, "IRQ_STATUS needs byte lane 0");
    check(!apb(&b, 1, REG_IRQ_STATUS, 1, 0x1, NULL), "W1C");
    check_value(reg_read(&b, REG_IRQ_STATUS), 0, "IRQ_STATUS cleared");
    run_until(&b, b.now + 2);
    check(!b.irq[b.now - 1], "irq falls after W1C");

    /* loss of lock, with a clear of LOCK_LOST in the cycle it shows */
    check(!apb_at(&b, result[9] + 1, 1, REG_LOCK_LOST, 0, 0xF, NULL), "LOCK_LOST write");
    value = reg_read(&b, REG_STATUS);
    check_value(value, 0, "STATUS after the loss");
    check_value(reg_read(&b, REG_LOCK_LOST), 1, "LOCK_LOST clear loses no event");
    check_value(reg_read(&b, REG_IRQ_STATUS), 2, "IRQ_STATUS LOCK_LOST");

    /* restart acting on a result */
    write_at(&b, result[19] - 1, REG_CTRL, 0x101);
    value = reg_read(&b, REG_STATUS);
    check_value(value, 1u << 2, "STATUS in CONFIRM after a restart");
    run_until(&b, first[TRIALS - 1] + CW_WORDS + 2);

    for (int a = 0; a < TRIALS; a++) {
        char name[64];
        snprintf(name, sizeof name, "lock rules trial %d", a);
        if (trials[a].delivered) {
            expect_codeword(&b, first[a], words[trials[a].tx], 1, name);
            delivered++;
        } else {
            check_value(firsts_between(&b, first[a], first[a] + CW_WORDS), 0, name);
        }
    }
    check_value(firsts_between(&b, 0, b.now), delivered, "lock rules deliveries");
    for (long long c = 0; c < b.now; c++) {
        int expected = (c > result[4] && c <= result[9]) || (c > result[17] && c <= result[19]) ||
                       c > result[21];
        if (b.lock[c] != expected && lock_ok) {
            printf("  lock %d at cycle %lld\n", b.lock[c], c);
            lock_ok = 0;
        }
    }
    check(lock_ok, "lock rules lock port");
    check_value(reg_read(&b, REG_LOCK_LOST), 1, "restart is no loss of lock");
    check_value(reg_read(&b, REG_SLIPS), 6, "lock rules SLIPS");
    check_value(reg_read(&b, REG_IRQ_STATUS), 3, "lock rules IRQ_STATUS");
    tme_rsfec_model_lock_state(b.model, &state, &target, &good, &bad);
    check(state == 2 && target == 0 && good == 2 && bad == 0, "lock rules lock state");
    tme_rsfec_model_events(b.model, &assembled, &judged, &delivered_events, &slip_events, &losses);
    check_value(losses, 1, "lock rules losses");
    check_value(slip_events, 6, "lock rules slip events");
    bench_free(&b);
}

/* SECOND LOSS */
/* P = 8 with LOCK_GOOD and LOSS_BAD 1: TX3 locks, TX4 loses, TX5 is found
   again, one trial follows, TX8 locks and TX9 loses. LOCK_LOST is cleared in
   the cycle that shows the second loss. */
static void test_second_loss(void)
{
    static struct sent pool[12];
    static const struct sent *words[12];
    struct bench b;
    long long second;

    for (int j = 0; j < 12; j++) {
        make_sent(&pool[j], j == 4 || j == 9 ? -1 : 2);
        words[j] = &pool[j];
    }
    bench_new(&b, 8, 48, 0);
    b.stream.count = 12;
    b.stream.word = words;
    reset_both(&b);
    reg_write(&b, REG_LOCK_CFG, 0x101);
    second = last_bit_cycle(&b, CW_BITS * 9LL) + AT_RESULT + 1;
    check(!apb_at(&b, second, 1, REG_LOCK_LOST, 0, 0xF, NULL), "second loss write");
    check(b.lock[second - 1] && !b.lock[second], "second loss shows");
    check_value(reg_read(&b, REG_LOCK_LOST), 1, "LOCK_LOST cleared, then the loss counted");
    expect_codeword(&b, last_bit_cycle(&b, CW_BITS * 3LL) + L_OUT, words[3], 1, "first lock");
    expect_codeword(&b, last_bit_cycle(&b, CW_BITS * 8LL) + L_OUT, words[8], 1, "second lock");
    check_value(firsts_between(&b, 0, b.now), 2, "second loss deliveries");
    bench_free(&b);
}

/* LOSS UNDER RST_N */
/* As above, TX3 locks and TX4 loses in its result cycle R, and rst_n is low
   for the one cycle R + after. lock falls in R + 1 either way, and only a fall
   with rst_n high is a loss. */
static void test_loss_under_rst_n(int after)
{
    static struct sent pool[12];
    static const struct sent *words[12];
    struct bench b;
    long long result;
    long long assembled, judged, delivered, slips, losses;
    int lost = after >= 2;
    char name[64];

    for (int j = 0; j < 12; j++) {
        make_sent(&pool[j], j == 4 ? -1 : 2);
        words[j] = &pool[j];
    }
    bench_new(&b, 8, 48, 0);
    b.stream.count = 12;
    b.stream.word = words;
    reset_both(&b);
    reg_write(&b, REG_LOCK_CFG, 0x101);
    reg_write(&b, REG_IRQ_ENABLE, 2);
    result = last_bit_cycle(&b, CW_BITS * 4LL) + AT_RESULT;

    run_until(&b, result + after);
    b.rst_n = 0;
    step(&b);
    b.rst_n = 1;
    run_until(&b, result + 4);

    snprintf(name, sizeof name, "loss with rst_n low in R + %d", after);
    check(b.lock[result] && !b.lock[result + 1], name);
    check_value(b.irq[result + 3], lost, name);
    check_value(reg_read(&b, REG_LOCK_LOST), lost, name);
    check_value(reg_read(&b, REG_IRQ_STATUS), 1 | lost << 1, name);
    tme_rsfec_model_events(b.model, &assembled, &judged, &delivered, &slips, &losses);
    check_value(losses, lost, name);
    bench_free(&b);
}

/* MONITOR AND RESETS */
/* P = 16 from offset 0 with LOCK_GOOD 3: TX0 is found, one trial follows at
   offset 1, TX3 to TX5 confirm, and TX5 is the first codeword delivered. */
#define MON_SENT 40
#define MON_FIRST_TX 5
#define UNC -1

static void expect_snapshot(struct bench *b, const int *errors, const int *bits, int from, int to,
                            const char *name)
{
    unsigned long long codewords = 0, corrected = 0, uncorrectable = 0, symbols = 0, bit_count = 0;
    unsigned long long hist[17];
    int ok;

    memset(hist, 0, sizeof hist);
    for (int n = from; n < to; n++) {
        codewords++;
        if (errors[n] == UNC) {
            uncorrectable++;
            hist[16]++;
        } else {
            corrected += errors[n] > 0;
            symbols += (unsigned long long)errors[n];
            bit_count += (unsigned long long)bits[n];
            hist[errors[n]]++;
        }
    }
    ok = counter_read(b, REG_CODEWORDS) == codewords && counter_read(b, REG_CORRECTED_CW) == corrected &&
         counter_read(b, REG_UNCORRECTABLE) == uncorrectable && counter_read(b, REG_SYMBOLS) == symbols &&
         counter_read(b, REG_BITS) == bit_count;
    for (int i = 0; i < 17; i++)
        ok = ok && counter_read(b, REG_HIST + 8 * i) == hist[i];
    check(ok, name);
}

static void test_monitor_and_resets(void)
{
    static struct sent pool[MON_SENT];
    static const struct sent *words[MON_SENT];
    static const int planned[] = {0, 6, 9, 5, 3, UNC, 3, 2, 2, 2, 2, 3, 0, 2, 3, 3, 1, 1, 1, 1, 1, 1};
    enum { PLANNED = sizeof planned / sizeof planned[0] };
    int errors[PLANNED], bits[PLANNED];
    long long out[PLANNED], result[PLANNED];
    struct bench b;
    int degraded_ok = 1;
    long long lock_rise, cut, release;

    for (int j = 0; j < MON_SENT; j++) {
        int n = j - MON_FIRST_TX;
        make_sent(&pool[j], n >= 0 && n < PLANNED ? planned[n] : 0);
        words[j] = &pool[j];
    }
    for (int n = 0; n < PLANNED; n++) {
        errors[n] = pool[MON_FIRST_TX + n].errors;
        bits[n] = pool[MON_FIRST_TX + n].bits;
    }
    bench_new(&b, 16, 48, 0);
    b.stream.count = MON_SENT;
    b.stream.word = words;
    reset_both(&b);

    /* thresholds in a legal order */
    check_value(apb(&b, 1, REG_DEGRADE_ACT, 20, 0xF, NULL), 1, "DEGRADE_ACT below DEGRADE_DEACT refused");
    reg_write(&b, REG_DEGRADE_DEACT, 8);
    reg_write(&b, REG_DEGRADE_ACT, 20);
    reg_write(&b, REG_DEGRADE_CFG, 2);
    reg_write(&b, REG_IRQ_ENABLE, 0xC);

    for (int n = 0; n < PLANNED; n++) {
        result[n] = last_bit_cycle(&b, (long long)CW_BITS * (MON_FIRST_TX + n)) + AT_RESULT;
        out[n] = result[n] + 1;
    }
    lock_rise = out[0];

    /* a window sum equal to DEGRADE_ACT leaves degraded low */
    run_until(&b, out[3] + 2);
    check_value(reg_read(&b, REG_DEGRADE_LAST), 20, "DEGRADE_LAST of the first window");

    /* snapshot and clear in the cycle n5 is counted */
    write_at(&b, out[5] - 1, REG_MON_CTRL, 3);
    check_value(reg_read(&b, REG_MON_CTRL), 2, "MON_CTRL keeps CLEAR");
    expect_snapshot(&b, errors, bits, 0, 5, "snapshot before the count of its cycle");

    /* correction off for n6 and n7 */
    write_at(&b, result[6] - 1, REG_CTRL, 0);
    write_at(&b, result[7], REG_CTRL, 1);

    /* snapshot without clear after n15 */
    write_at(&b, out[15], REG_MON_CTRL, 1);
    check_value(reg_read(&b, REG_MON_CTRL), 0, "MON_CTRL CLEAR written 0");
    expect_snapshot(&b, errors, bits, 5, 16, "snapshot after a clear");
    check_value(reg_read(&b, REG_DEGRADE_LAST), 8, "DEGRADE_LAST of the fourth window");
    check_value(reg_read(&b, REG_IRQ_STATUS), 0xD, "IRQ_STATUS lock and degraded");

    for (int n = 0; n < 16; n++) {
        char name[64];
        snprintf(name, sizeof name, "monitor codeword %d", n);
        expect_codeword(&b, out[n], words[MON_FIRST_TX + n], n != 6 && n != 7, name);
    }
    check(!b.lock[lock_rise - 1] && b.lock[lock_rise], "monitor lock");
    for (long long c = out[0]; c < out[15] + 10; c++) {
        int expected = c > out[7] && c <= out[15];
        if (b.degraded[c] != expected && degraded_ok) {
            printf("  degraded %d at cycle %lld\n", b.degraded[c], c);
            degraded_ok = 0;
        }
    }
    check(degraded_ok, "degraded windows");
    check(!b.irq[out[7] + 2] && b.irq[out[7] + 3], "irq on DEGRADED_SET");

    /* presetn alone in R and O of n17, with a transfer waiting */
    write_at(&b, result[16] - 1, REG_CTRL, 0);
    run_until(&b, result[17] - 1);
    b.psel = 1;
    b.pwrite = 0;
    b.paddr = REG_LOCK_CFG;
    step(&b);
    b.penable = 1;
    b.presetn = 0;
    step(&b);
    step(&b);
    check(!b.pready && b.lock[result[17]] && b.lock[out[17]] && !b.degraded[out[17]] && !b.irq[out[17]],
          "ports while presetn is low");
    b.presetn = 1;
    step(&b);
    check(!b.pready, "transfer judged in the first cycle after presetn");
    step(&b);
    check(b.pready && !b.pslverr && b.prdata == 0x303, "LOCK_CFG at reset after presetn");
    b.psel = 0;
    b.penable = 0;
    check_value(reg_read(&b, REG_CTRL), 1, "CTRL at reset after presetn");
    check_value(reg_read(&b, REG_DEGRADE_CFG), 10, "DEGRADE_CFG at reset after presetn");
    check_value(reg_read(&b, REG_DEGRADE_ACT), 2048, "DEGRADE_ACT at reset after presetn");
    check_value(reg_read(&b, REG_DEGRADE_DEACT), 1024, "DEGRADE_DEACT at reset after presetn");
    check_value(reg_read(&b, REG_DEGRADE_LAST), 0, "DEGRADE_LAST after presetn");
    check_value(reg_read(&b, REG_IRQ_STATUS), 0, "IRQ_STATUS after presetn");
    check_value(reg_read(&b, REG_IRQ_ENABLE), 0, "IRQ_ENABLE after presetn");
    check_value(reg_read(&b, REG_STATUS), 1 | 2u << 2, "STATUS keeps the lock after presetn");
    check_value(counter_read(&b, REG_CODEWORDS), 0, "snapshot after presetn");
    write_at(&b, out[18], REG_MON_CTRL, 1);
    expect_snapshot(&b, errors, bits, 18, 19, "no count while presetn is low");
    expect_codeword(&b, out[16], words[MON_FIRST_TX + 16], 0, "codeword before presetn");
    expect_codeword(&b, out[17], words[MON_FIRST_TX + 17], 1, "settings at reset while presetn is low");

    /* rst_n alone in mid-output, with a STATUS read judged in reset */
    reg_write(&b, REG_LOCK_CFG, 4u | 3u << 8);
    cut = out[19] + 5;
    run_until(&b, cut - 1);
    b.psel = 1;
    b.pwrite = 0;
    b.paddr = REG_STATUS;
    step(&b);
    b.penable = 1;
    b.rst_n = 0;
    step(&b);
    step(&b);
    check(b.pready && b.prdata == (1u << 4 | 2u << 2), "STATUS judged in the first cycle of rst_n");
    b.psel = 0;
    b.penable = 0;
    step(&b);
    b.rst_n = 1;
    release = b.now;
    b.psel = 1;
    b.paddr = REG_STATUS;
    step(&b);
    b.penable = 1;
    step(&b);
    step(&b);
    check(b.pready && b.prdata == 0, "STATUS read in the first cycles after rst_n");
    b.psel = 0;
    b.penable = 0;
    check(b.out_valid[cut - 1] && !b.out_valid[cut] && firsts_between(&b, cut, release) == 0,
          "rst_n cuts the output");
    check(!b.out_last[out[19] + CW_WORDS - 1] && !b.out_valid[out[19] + CW_WORDS - 1], "cut codeword has no last word");
    check(b.lock[cut - 1] && !b.lock[cut], "lock falls with rst_n");
    check_value(reg_read(&b, REG_LOCK_LOST), 0, "rst_n is no loss of lock");
    check_value(reg_read(&b, REG_IRQ_STATUS), 0, "rst_n sets no LOCK_LOST interrupt");
    check_value(reg_read(&b, REG_LOCK_CFG), 0x304, "rst_n keeps the registers");

    /* relock from stream position 0 with LOCK_GOOD 4 */
    {
        long long found = last_bit_cycle(&b, CW_BITS * 6LL) + AT_RESULT;
        run_until(&b, found + CW_WORDS + 3);
        check(!b.lock[found] && b.lock[found + 1] && firsts_between(&b, release, found + 1) == 0,
              "relock after rst_n");
        expect_codeword(&b, found + 1, words[6], 1, "first codeword after relock");
    }
    bench_free(&b);
}

/* SATURATION */
/* Every codeword carries 15 errors of ten bits, so BITS saturates at the
   second codeword and the others at the 255th */
static void test_saturation(void)
{
    static struct sent pool[POOL];
    static const struct sent *words[320];
    struct bench b;
    long long first = -1;
    int ok;

    for (int i = 0; i < POOL; i++) {
        random_codeword(pool[i].clean);
        memcpy(pool[i].rx, pool[i].clean, sizeof pool[i].rx);
        for (int n = 0; n < 15; n++)
            pool[i].rx[7 + 36 * n] ^= 0x3FF;
        pool[i].errors = 15;
        pool[i].bits = 150;
    }
    for (int j = 0; j < 320; j++)
        words[j] = &pool[j % POOL];
    bench_new(&b, 128, 8, 0);
    b.stream.count = 320;
    b.stream.word = words;
    reset_both(&b);
    check_value(reg_read(&b, REG_PARAM), 128 | 8 << 8, "PARAM");

    /* two codewords, then a snapshot */
    while (first < 0) {
        step(&b);
        if (b.out_first[b.now - 1])
            first = b.now - 1;
    }
    while (firsts_between(&b, first, b.now) < 2)
        step(&b);
    write_at(&b, b.now + 2, REG_MON_CTRL, 1);
    check_value(counter_read(&b, REG_CODEWORDS), 2, "two codewords");
    check_value(counter_read(&b, REG_SYMBOLS), 30, "30 symbols");
    check_value(counter_read(&b, REG_HIST + 8 * 15), 2, "two in bin 15");
    check_value(counter_read(&b, REG_BITS), 255, "BITS saturates at CNT_W = 8");

    run_until(&b, 300 * 22);
    check(firsts_between(&b, 0, b.now) > 256, "more than 255 delivered");
    write_at(&b, b.now + 2, REG_MON_CTRL, 1);
    ok = counter_read(&b, REG_CODEWORDS) == 255 && counter_read(&b, REG_CORRECTED_CW) == 255 &&
         counter_read(&b, REG_UNCORRECTABLE) == 0 && counter_read(&b, REG_SYMBOLS) == 255 &&
         counter_read(&b, REG_BITS) == 255;
    for (int i = 0; i < 17; i++)
        ok = ok && counter_read(&b, REG_HIST + 8 * i) == (i == 15 ? 255u : 0u);
    check(ok, "counters saturate at CNT_W = 8");
    check_value(reg_read(&b, REG_CODEWORDS + 4), 0, "high word at CNT_W = 8");
    bench_free(&b);
}

/* FALSE LOCK */
/* Every window of an all-zero stream, clean or with at most 14 flipped bits,
   is a zero codeword and never a good one */
static void test_false_lock(int quiet, int flip_period, const char *name)
{
    struct bench b;
    int state, target, good, bad;
    long long assembled, judged, delivered, slips, losses;

    bench_new(&b, 128, 48, 0);
    b.stream.quiet = quiet;
    b.stream.flip_period = flip_period;
    reset_both(&b);
    run_until(&b, 400 * 22);
    tme_rsfec_model_lock_state(b.model, &state, &target, &good, &bad);
    tme_rsfec_model_events(b.model, &assembled, &judged, &delivered, &slips, &losses);
    check(state == 0 && lock_changes(&b, 0, b.now) == 0 && !b.lock[0] && firsts_between(&b, 0, b.now) == 0,
          name);
    check(assembled >= 390 && slips == assembled && judged >= assembled - 4, name);
    bench_free(&b);
}

/* RESTART IN MID-OUTPUT */
/* One codeword repeated from offset 0 at P = 128. A restart two cycles into a
   delivery lets that codeword leave whole. The next result is judged in HUNT
   and finds offset 0 again, and the fourth codeword after it locks. */
static void test_restart_in_output(void)
{
    static struct sent one;
    static const struct sent *words[120];
    struct bench b;
    long long first = -1, write, m = 0, next;

    make_sent(&one, 4);
    for (int j = 0; j < 120; j++)
        words[j] = &one;
    bench_new(&b, 128, 48, 0);
    b.stream.count = 120;
    b.stream.word = words;
    reset_both(&b);
    while (first < 0) {
        step(&b);
        if (b.out_first[b.now - 1])
            first = b.now - 1;
    }
    while (last_bit_cycle(&b, CW_BITS * m) + L_OUT != first)
        m++;
    write = first + 3;
    check(last_bit_cycle(&b, CW_BITS * (m + 3)) + 1 <= write + 1, "restart premise");
    write_at(&b, write, REG_CTRL, 0x101);
    next = last_bit_cycle(&b, CW_BITS * (m + 4)) + L_OUT;
    run_until(&b, next + 40);
    expect_codeword(&b, first, &one, 1, "codeword in output at a restart leaves whole");
    check(b.lock[write + 1] && !b.lock[write + 2], "lock falls two cycles after the restart write");
    check_value(firsts_between(&b, first + 1, next), 0, "no delivery before relock");
    expect_codeword(&b, next, &one, 1, "delivery after relock");
    check(b.lock[next] && !b.lock[next - 1], "relock");
    check_value(reg_read(&b, REG_LOCK_LOST), 0, "restart is no loss");
    bench_free(&b);
}

/* REGISTER MAP */
struct refusal {
    int write;
    int addr;
    unsigned data;
    int strb;
};

static void test_registers(void)
{
    static const int reset_addr[] = {REG_CTRL, REG_LOCK_CFG, REG_STATUS, REG_LOCK_LOST, REG_SLIPS,
                                     REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_MON_CTRL, REG_DEGRADE_CFG,
                                     REG_DEGRADE_ACT, REG_DEGRADE_DEACT, REG_DEGRADE_LAST};
    static const unsigned reset_value[] = {1, 0x303, 0, 0, 0, 0, 0, 0, 10, 2048, 1024, 0};
    static const struct refusal refused[] = {
        {0, 0x038, 0, 0},       {0, 0x0FC, 0, 0},       {0, 0x128, 0, 0},       {0, 0x13C, 0, 0},
        {0, 0x1C8, 0, 0},       {0, 0xFFC, 0, 0},       {0, 0x002, 0, 0},       {0, 0x101, 0, 0},
        {1, REG_ID, 0, 0xF},    {1, REG_PARAM, 0, 0xF}, {1, REG_STATUS, 0, 0xF},
        {1, REG_DEGRADE_LAST, 0, 0xF},                  {1, REG_CODEWORDS, 0, 0xF},
        {1, 0x1C4, 0, 0xF},     {1, 0x038, 0, 0xF},     {1, 0x1C8, 0, 0xF},     {1, 0x00E, 0x0505, 0xF},
        {1, REG_LOCK_CFG, 0x300, 0xF},                  {1, REG_LOCK_CFG, 0x003, 0xF},
        {1, REG_LOCK_CFG, 0x000, 0x1},                  {1, REG_DEGRADE_CFG, 21, 0xF},
        {1, REG_DEGRADE_ACT, 1023, 0xF},                {1, REG_DEGRADE_DEACT, 2049, 0xF},
        {1, REG_DEGRADE_DEACT, 0x00FFFFFF, 0x4},
    };
    struct bench b;
    unsigned value;
    int error;
    long long e5, e6;

    bench_new(&b, 100, 32, 0);
    b.silent = 1;
    reset_both(&b);
    check_value(reg_read(&b, REG_ID), 0x544D5201, "ID");
    check_value(reg_read(&b, REG_PARAM), 100 | 32 << 8, "PARAM");
    for (unsigned i = 0; i < sizeof reset_addr / sizeof reset_addr[0]; i++)
        check_value(reg_read(&b, reset_addr[i]), reset_value[i], "reset value");
    for (int addr = REG_CODEWORDS; addr < 0x128; addr += 4)
        check_value(reg_read(&b, addr), 0, "counter at reset");
    for (int addr = REG_HIST; addr <= 0x1C4; addr += 4)
        check_value(reg_read(&b, addr), 0, "histogram at reset");

    /* refusals change nothing */
    for (unsigned i = 0; i < sizeof refused / sizeof refused[0]; i++) {
        char name[64];
        value = 0xDEAD;
        error = apb(&b, refused[i].write, refused[i].addr, refused[i].data, refused[i].strb, &value);
        snprintf(name, sizeof name, "PSLVERR at 0x%03X", refused[i].addr);
        check(error && value == 0, name);
    }
    check_value(reg_read(&b, REG_LOCK_CFG), 0x303, "LOCK_CFG after refusals");
    check_value(reg_read(&b, REG_DEGRADE_CFG), 10, "DEGRADE_CFG after refusals");
    check_value(reg_read(&b, REG_DEGRADE_ACT), 2048, "DEGRADE_ACT after refusals");
    check_value(reg_read(&b, REG_DEGRADE_DEACT), 1024, "DEGRADE_DEACT after refusals");
    check_value(reg_read(&b, REG_ID), 0x544D5201, "ID after a write");

    /* strobes and reserved bits */
    value = 0xDEAD;
    check(!apb(&b, 1, REG_LOCK_CFG, 0x0905, 0x2, &value) && value == 0, "LOCK_CFG byte 1");
    check_value(reg_read(&b, REG_LOCK_CFG), 0x903, "LOCK_CFG keeps byte 0");
    check(!apb(&b, 1, REG_LOCK_CFG, 0, 0, NULL), "write without strobes");
    check_value(reg_read(&b, REG_LOCK_CFG), 0x903, "LOCK_CFG without strobes");
    check(!apb(&b, 1, REG_DEGRADE_ACT, 0xFF40, 0x2, NULL), "DEGRADE_ACT byte 1");
    check_value(reg_read(&b, REG_DEGRADE_ACT), 0xFF00, "DEGRADE_ACT merged");
    check(!apb(&b, 1, REG_DEGRADE_DEACT, 0xFF00, 0xF, NULL), "DEGRADE_DEACT equal to DEGRADE_ACT");
    check(apb(&b, 1, REG_DEGRADE_ACT, 0xFEFF, 0xF, NULL), "DEGRADE_ACT below DEGRADE_DEACT");
    reg_write(&b, REG_CTRL, 0xFFFFFEFF);
    check_value(reg_read(&b, REG_CTRL), 1, "CTRL reserved bits");
    reg_write(&b, REG_IRQ_ENABLE, 0xFFFFFFFF);
    check_value(reg_read(&b, REG_IRQ_ENABLE), 0xF, "IRQ_ENABLE reserved bits");
    reg_write(&b, REG_DEGRADE_CFG, 0xFFFFFF14);
    check_value(reg_read(&b, REG_DEGRADE_CFG), 20, "DEGRADE_CFG 20");
    reg_write(&b, REG_MON_CTRL, 0xFFFFFFFE);
    check_value(reg_read(&b, REG_MON_CTRL), 2, "MON_CTRL reserved bits");

    /* a judged transfer left before its second cycle */
    b.psel = 1;
    b.pwrite = 1;
    b.paddr = REG_LOCK_CFG;
    b.pwdata = 0x0505;
    b.pstrb = 0xF;
    step(&b);
    b.penable = 1;
    step(&b);
    b.psel = 0;
    b.penable = 0;
    step(&b);
    check(!b.pready, "abandoned transfer has no pready");
    check_value(reg_read(&b, REG_LOCK_CFG), 0x903, "abandoned write changes nothing");

    /* SLIPS cleared in the cycle of a slip, on noise from offset 0 */
    b.silent = 0;
    b.rst_n = 0;
    step(&b);
    b.rst_n = 1;
    e5 = last_bit_cycle(&b, 5LL * 5441) + 1;
    e6 = last_bit_cycle(&b, 6LL * 5441) + 1;
    check(!apb_at(&b, e5, 1, REG_SLIPS, 0, 0, NULL), "SLIPS write without strobes");
    check_value(reg_read(&b, REG_SLIPS), 1, "SLIPS clear loses no slip");
    check(!apb_at(&b, e6 + 1, 1, REG_SLIPS, 0, 0xF, NULL), "SLIPS write");
    check_value(reg_read(&b, REG_SLIPS), 0, "SLIPS cleared after a slip");
    check(!apb_at(&b, last_bit_cycle(&b, 5LL * 5441) + AT_RESULT + 2, 0, REG_STATUS, 0, 0, &value),
          "STATUS read after a trial");
    check_value(value, 5u << 16, "STATUS offset of the last trial");
    bench_free(&b);
}

int main(void)
{
    code_init();
    test_decoder();
    test_hunt(128, 0, 2);
    test_hunt(8, 3, 7);
    test_hunt(100, 5, 1234);
    test_hunt(128, 0, 5439);
    test_hunt(90, 0, 0);
    test_hunt(92, 0, 6);
    test_lock_rules();
    test_second_loss();
    test_loss_under_rst_n(1);
    test_loss_under_rst_n(2);
    test_monitor_and_resets();
    test_saturation();
    test_false_lock(1, 0, "no lock on an all-zero stream");
    test_false_lock(1, 400, "no lock on an all-zero stream with errors");
    test_false_lock(0, 0, "no lock on random bits");
    test_restart_in_output();
    test_registers();
    printf("tme_rsfec_model_selftest: %d checks passed\n", passed);
    if (failed) {
        printf("tme_rsfec_model_selftest: %d checks failed\n", failed);
        return 1;
    }
    return 0;
}
