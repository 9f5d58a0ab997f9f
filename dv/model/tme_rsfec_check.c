#include <stdint.h>

#define CHECK_N 544
#define CHECK_K 514
#define CHECK_PARITY 30
#define CHECK_POLY 0x409
#define CHECK_WORDS 170  /* 5,440 bits as 32-bit words, bit i of the codeword in word i/32 */

static int gf_exp[2046];
static int gf_log[1024];
static int generator[CHECK_PARITY + 1];
static int ready;

static int gf_mul(int a, int b)
{
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static void setup(void)
{
    int value = 1;
    if (ready) return;
    for (int power = 0; power < 1023; power++) {
        gf_exp[power] = value;
        gf_exp[power + 1023] = value;
        gf_log[value] = power;
        value <<= 1;
        if (value & 0x400) value ^= CHECK_POLY;
    }

    /* generator, product of (x - alpha^i) for i = 0 to 29 */
    generator[0] = 1;
    for (int i = 0; i < CHECK_PARITY; i++) {
        int root = gf_exp[i];
        for (int j = i + 1; j > 0; j--) generator[j] = generator[j - 1] ^ gf_mul(generator[j], root);
        generator[0] = gf_mul(generator[0], root);
    }
    ready = 1;
}

/* Symbol k in time, the coefficient of x^(543-k) */
static int symbol(const unsigned int *word, int k)
{
    int value = 0;
    for (int b = 0; b < 10; b++) {
        int bit = 10 * k + b;
        value |= (int)((word[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return value;
}

/* DPI ENTRY POINTS */
/* Number of nonzero syndromes S_0 to S_29 */
int tme_rsfec_check_syndromes(const unsigned int *word)
{
    int symbols[CHECK_N];
    int nonzero = 0;
    setup();
    for (int k = 0; k < CHECK_N; k++) symbols[k] = symbol(word, k);
    for (int j = 0; j < CHECK_PARITY; j++) {
        int root = gf_exp[j];
        int sum = 0;
        for (int k = 0; k < CHECK_N; k++) sum = gf_mul(sum, root) ^ symbols[k];
        if (sum) nonzero++;
    }
    return nonzero;
}

/* Parity symbols that differ from those of the re-encoded payload */
int tme_rsfec_check_reencode(const unsigned int *word)
{
    int parity[CHECK_PARITY] = {0};  /* parity[i] holds x^i */
    int differ = 0;
    setup();
    for (int k = 0; k < CHECK_K; k++) {
        int feedback = symbol(word, k) ^ parity[CHECK_PARITY - 1];
        for (int i = CHECK_PARITY - 1; i > 0; i--) parity[i] = parity[i - 1] ^ gf_mul(feedback, generator[i]);
        parity[0] = gf_mul(feedback, generator[0]);
    }
    for (int i = 0; i < CHECK_PARITY; i++)
        if (symbol(word, CHECK_K + i) != parity[CHECK_PARITY - 1 - i]) differ++;
    return differ;
}

int tme_rsfec_check_symbol_distance(const unsigned int *a, const unsigned int *b)
{
    int distance = 0;
    for (int k = 0; k < CHECK_N; k++)
        if (symbol(a, k) != symbol(b, k)) distance++;
    return distance;
}

int tme_rsfec_check_bit_distance(const unsigned int *a, const unsigned int *b)
{
    int distance = 0;
    for (int i = 0; i < CHECK_WORDS; i++) {
        uint32_t differ = a[i] ^ b[i];
        while (differ) {
            differ &= differ - 1;
            distance++;
        }
    }
    return distance;
}
