#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_pi_adc.h"

#define MAX_P 128
#define MAX_KEYS 128
#define KEY_CHARS 64
#define VALUE_CHARS 512
#define LINE_CHARS 1024
#define TWO_PI 6.283185307179586

static struct {
    signed char *symbols;
    float *wave;
    long long count;
    long long length;
    int oversample;
    double centre;  /* noiseless eye centre in UI */
    int p, sps, adc_w, delay;

    /* settings */
    double delta;
    double jitter_amplitude, jitter_frequency, jitter_phase;
    double start_phase;
    int initial_code;

    /* code path */
    int last_code;
    int last_rst_n;  /* rst_n sampled with the last code */
    long long theta_seen;
    long long history[TME_PI_MAX_DELAY];
    long long words;
    long long slew_errors;
    long long theta;
    double times[MAX_P];

    int keys;
    char key[MAX_KEYS][KEY_CHARS];
    char value[MAX_KEYS][VALUE_CHARS];
} pi;

static void restart(void)
{
    pi.delta = 0.0;
    pi.jitter_amplitude = 0.0;
    pi.jitter_frequency = 0.0;
    pi.jitter_phase = 0.0;
    pi.start_phase = 0.0;
    pi.initial_code = 0;
    pi.last_code = 0;
    pi.last_rst_n = 0;
    pi.theta_seen = 0;
    pi.words = 0;
    pi.slew_errors = 0;
    pi.theta = 0;
    memset(pi.history, 0, sizeof pi.history);
    memset(pi.times, 0, sizeof pi.times);
}

static int configure(int p, int sps, int adc_w, int pi_delay)
{
    if (p < 1 || p > MAX_P || (sps != 1 && sps != 2) || adc_w < 2 || adc_w > 16 || pi_delay < 1 ||
        pi_delay > TME_PI_MAX_DELAY) {
        fprintf(stderr, "tme_pi_adc: P %d, SPS %d, ADC_W %d or PI_DELAY %d out of range\n", p, sps, adc_w, pi_delay);
        return -1;
    }
    pi.p = p;
    pi.sps = sps;
    pi.adc_w = adc_w;
    pi.delay = pi_delay;
    restart();
    return 0;
}

static void release(void)
{
    free(pi.symbols);
    free(pi.wave);
    pi.symbols = NULL;
    pi.wave = NULL;
    pi.count = 0;
    pi.length = 0;
    pi.keys = 0;
}

/* RECORD */
static const char *lookup(const char *key)
{
    for (int i = 0; i < pi.keys; i++)
        if (strcmp(pi.key[i], key) == 0)
            return pi.value[i];
    return NULL;
}

double tme_pi_adc_header(const char *key)
{
    const char *text = lookup(key);
    char *end;
    double value;

    if (!text)
        return NAN;
    value = strtod(text, &end);
    return end == text || *end ? NAN : value;
}

long long tme_pi_adc_open(const char *path, int p, int sps, int adc_w, int pi_delay)
{
    char line[LINE_CHARS];
    FILE *file;
    int ended = 0;
    double count, oversample, centre, width, record_sps;

    release();
    if (configure(p, sps, adc_w, pi_delay))
        return -1;
    file = fopen(path, "rb");
    if (!file) {
        fprintf(stderr, "tme_pi_adc: cannot open %s\n", path);
        return -1;
    }
    if (!fgets(line, sizeof line, file) || strcmp(line, "# tme waveform record\n") != 0) {
        fprintf(stderr, "tme_pi_adc: %s is not a waveform record\n", path);
        fclose(file);
        return -1;
    }

    /* header */
    while (fgets(line, sizeof line, file)) {
        char *key, *value;
        size_t size = strlen(line);
        if (size && line[size - 1] == '\n')
            line[size - 1] = 0;
        if (strcmp(line, "# end") == 0) {
            ended = 1;
            break;
        }
        if (line[0] != '#' || pi.keys == MAX_KEYS)
            continue;
        key = strtok(line + 1, " ");
        value = strtok(NULL, "");
        if (!key || !value)
            continue;
        snprintf(pi.key[pi.keys], KEY_CHARS, "%s", key);
        snprintf(pi.value[pi.keys], VALUE_CHARS, "%s", value);
        pi.keys++;
    }
    count = tme_pi_adc_header("symbols");
    oversample = tme_pi_adc_header("oversample");
    centre = tme_pi_adc_header("centre_phase");
    width = tme_pi_adc_header("adc_w");
    record_sps = tme_pi_adc_header("sps");
    if (!ended || !(count > 0) || !(oversample > 0) || isnan(centre) || isnan(width) || isnan(record_sps)) {
        fprintf(stderr, "tme_pi_adc: %s has no complete header\n", path);
        fclose(file);
        release();
        return -1;
    }
    if ((int)width != adc_w || (int)record_sps != sps) {
        fprintf(stderr, "tme_pi_adc: %s has sps %d adc_w %d, build has SPS %d ADC_W %d\n", path, (int)record_sps,
                (int)width, sps, adc_w);
        fclose(file);
        release();
        return -1;
    }

    /* symbols, then the waveform as little-endian float32 */
    pi.count = (long long)count;
    pi.oversample = (int)oversample;
    pi.length = pi.count * pi.oversample;
    pi.centre = centre / TME_PI_STEPS;
    pi.symbols = malloc((size_t)pi.count);
    pi.wave = malloc((size_t)pi.length * sizeof(float));
    if (!pi.symbols || !pi.wave || fread(pi.symbols, 1, (size_t)pi.count, file) != (size_t)pi.count ||
        fread(pi.wave, sizeof(float), (size_t)pi.length, file) != (size_t)pi.length) {
        fprintf(stderr, "tme_pi_adc: %s is shorter than its header says\n", path);
        fclose(file);
        release();
        return -1;
    }
    fclose(file);
    return pi.count;
}

int tme_pi_adc_load(const signed char *symbols, const float *wave, long long count, int oversample,
                    double centre_phase, int p, int sps, int adc_w, int pi_delay)
{
    release();
    if (count < 1 || oversample < 1 || configure(p, sps, adc_w, pi_delay))
        return -1;
    pi.count = count;
    pi.oversample = oversample;
    pi.length = count * oversample;
    pi.centre = centre_phase / TME_PI_STEPS;
    pi.symbols = malloc((size_t)count);
    pi.wave = malloc((size_t)pi.length * sizeof(float));
    if (!pi.symbols || !pi.wave)
        abort();
    memcpy(pi.symbols, symbols, (size_t)count);
    memcpy(pi.wave, wave, (size_t)pi.length * sizeof(float));
    return 0;
}

/* SETTINGS */
void tme_pi_adc_set_offset_ppm(double ppm)
{
    pi.delta = ppm * 1e-6;
}

void tme_pi_adc_set_jitter(double amplitude, double frequency, double phase)
{
    pi.jitter_amplitude = amplitude;
    pi.jitter_frequency = frequency;
    pi.jitter_phase = phase;
}

void tme_pi_adc_set_start_phase(double phase)
{
    pi.start_phase = phase;
}

void tme_pi_adc_set_initial_code(int code)
{
    pi.initial_code = code & (TME_PI_STEPS - 1);
    if (pi.words == 0) {
        pi.last_code = pi.initial_code;
        pi.theta_seen = pi.initial_code;
        pi.theta = pi.initial_code;
    }
}

/* SAMPLING */
/* Four-point Lagrange interpolation, circular over the record */
double tme_pi_adc_value(double time)
{
    double position, u, x[4];
    long long base;

    if (!pi.wave)
        return 0.0;
    position = fmod(time * pi.oversample, (double)pi.length);
    if (position < 0)
        position += (double)pi.length;
    base = (long long)floor(position);
    u = position - (double)base;
    for (int i = 0; i < 4; i++) {
        long long index = (base + i - 1) % pi.length;
        x[i] = pi.wave[index < 0 ? index + pi.length : index];
    }
    return -u * (u - 1) * (u - 2) / 6 * x[0] + (u + 1) * (u - 1) * (u - 2) / 2 * x[1] -
           (u + 1) * u * (u - 2) / 2 * x[2] + (u + 1) * u * (u - 1) / 6 * x[3];
}

static int adc(double value)
{
    double top = (double)(1 << (pi.adc_w - 1));
    double code = nearbyint(value);
    if (code > top - 1)
        code = top - 1;
    if (code < -top)
        code = -top;
    return (int)code;
}

int tme_pi_adc_word(int code, int rst_n, int *samples, int *symbols, double *offset, long long *first_symbol)
{
    long long w = pi.words;
    long long source = w - pi.delay + 1;
    int change, slew = 0;

    if (!pi.wave) {
        fprintf(stderr, "tme_pi_adc: no record is open\n");
        return -1;
    }

    /* unwrap the code seen */
    /* The code register resets at the edge where rst_n is seen low, so the jump to
       the reset code shows with the next sample. A change is therefore exempt when
       rst_n was low at the previous edge, not at this one. */
    code &= TME_PI_STEPS - 1;
    change = (code - pi.last_code) & (TME_PI_STEPS - 1);
    if (change >= TME_PI_STEPS / 2)
        change -= TME_PI_STEPS;
    if (pi.last_rst_n && abs(change) > TME_PI_MAX_STEP) {
        slew = 1;
        pi.slew_errors++;
    }
    pi.theta_seen += change;
    pi.last_code = code;
    pi.last_rst_n = rst_n != 0;
    pi.history[w % TME_PI_MAX_DELAY] = pi.theta_seen;

    /* code in force for this word */
    pi.theta = source < 0 ? pi.initial_code : pi.history[source % TME_PI_MAX_DELAY];

    for (int k = 0; k < pi.p; k++) {
        double n = (double)(w * pi.p + k);
        double jitter = pi.jitter_amplitude * sin(TWO_PI * pi.jitter_frequency * n / pi.p + pi.jitter_phase);
        double rest = n * pi.delta + pi.start_phase - (double)pi.theta / TME_PI_STEPS + jitter;
        double within = fmod(n, (double)pi.count) + rest;
        double from_centre = rest - pi.centre;
        double whole = floor(from_centre + 0.5);
        long long index = (long long)n + (long long)whole;
        long long wrapped = index % pi.count;

        for (int s = 0; s < pi.sps; s++)
            samples[pi.sps * k + s] = adc(tme_pi_adc_value(within + 0.5 * s));
        symbols[k] = pi.symbols[wrapped < 0 ? wrapped + pi.count : wrapped];
        pi.times[k] = n + rest;
        if (k == 0) {
            *offset = from_centre - whole;
            *first_symbol = index;
        }
    }
    for (int i = pi.p * pi.sps; i < 2 * MAX_P; i++)
        samples[i] = 0;
    for (int k = pi.p; k < MAX_P; k++)
        symbols[k] = 0;
    pi.words++;
    return slew;
}

/* STATE */
long long tme_pi_adc_words(void)
{
    return pi.words;
}

long long tme_pi_adc_slew_errors(void)
{
    return pi.slew_errors;
}

long long tme_pi_adc_theta(void)
{
    return pi.theta;
}

void tme_pi_adc_times(double *times)
{
    memcpy(times, pi.times, (size_t)pi.p * sizeof(double));
}
