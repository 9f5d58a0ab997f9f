#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tme_pi_adc.h"

#define COUNT 1024
#define OVERSAMPLE 32
#define TWO_PI 6.283185307179586

static int checks, failures;
static signed char symbols[COUNT];
static float wave[COUNT * OVERSAMPLE];
static int samples[256], carried[128];
static double offset;
static long long first;

static void check(int condition, const char *label)
{
    checks++;
    if (!condition)
        failures++;
    printf("%s  %s\n", condition ? "ok  " : "FAIL", label);
}

/* Periodic over the record, so the interpolated value has an exact reference */
static double tone(double time, double amplitude)
{
    return amplitude * sin(TWO_PI * 410.0 / COUNT * time) + 0.4 * amplitude * cos(TWO_PI * 200.0 / COUNT * time + 0.3);
}

static void fill(double amplitude)
{
    for (int i = 0; i < COUNT; i++)
        symbols[i] = (signed char)((i * 7 + i / 5) % 4);
    for (int i = 0; i < COUNT * OVERSAMPLE; i++)
        wave[i] = (float)tone((double)i / OVERSAMPLE, amplitude);
}

static int load(int p, int sps, int delay, double centre_phase)
{
    return tme_pi_adc_load(symbols, wave, COUNT, OVERSAMPLE, centre_phase, p, sps, 8, delay);
}

static int word(int code, int rst_n)
{
    return tme_pi_adc_word(code, rst_n, samples, carried, &offset, &first);
}

/* UNWRAPPING */
static void test_unwrap(void)
{
    static const int codes[] = {124, 126, 0, 4, 127, 125, 2, 7, 3};
    static const long long thetas[] = {124, 126, 128, 132, 127, 125, 130, 135, 131};
    static const int slews[] = {0, 0, 0, 0, 1, 0, 1, 1, 0};
    int theta_ok = 1, slew_ok = 1;
    char label[128];

    load(8, 1, 1, 0.0);
    tme_pi_adc_set_initial_code(120);
    for (int i = 0; i < 9; i++) {
        int slew = word(codes[i], 1);
        theta_ok &= tme_pi_adc_theta() == thetas[i];
        slew_ok &= slew == slews[i];
    }
    check(theta_ok, "codes across the wrap unwrap to 124, 126, 128, 132, 127, 125, 130, 135, 131");
    check(slew_ok && tme_pi_adc_slew_errors() == 3, "changes of 5, 5 and 5 steps break the slew limit, 4 does not");

    /* The reset acts on the code register at the edge where rst_n is low, so the
       jump shows at the next sample. */
    check(word(3, 0) == 0 && word(3 + 70, 1) == 0 && tme_pi_adc_slew_errors() == 3,
          "the jump of 70 after an edge with rst_n low is no error");
    snprintf(label, sizeof label, "that jump moves the phase by -58 (%lld)", tme_pi_adc_theta());
    check(tme_pi_adc_theta() == 131 - 58, label);
    check(word(73 + 5, 0) == 1 && tme_pi_adc_slew_errors() == 4,
          "a change of 5 made before the reset edge is an error");
    word(78 + 64, 0);
    check(tme_pi_adc_theta() == 78 - 64 && tme_pi_adc_slew_errors() == 4, "a jump of 64 in reset counts as -64");
    check(word(14 + 5, 1) == 0 && word(19 + 5, 1) == 1 && tme_pi_adc_slew_errors() == 5,
          "the change of 5 leaving reset is no error, the next one is");

    load(8, 1, 1, 0.0);
    check(word(100, 1) == 0 && word(105, 1) == 1, "the first code is not checked, the second is");
}

/* DELAY */
static void test_delay(void)
{
    static const int delays[] = {1, 4, 7};
    double times[128];

    for (int d = 0; d < 3; d++) {
        int ok = 1;
        char label[128];
        load(8, 1, delays[d], 0.0);
        tme_pi_adc_set_initial_code(10);
        for (int w = 0; w < 30; w++) {
            /* the code passed with word 12 was seen in cycle 11 */
            int code = w < 12 ? 10 : 13;
            long long expected = w - delays[d] + 1 < 12 ? 10 : 13;
            word(code, 1);
            tme_pi_adc_times(times);
            ok &= tme_pi_adc_theta() == expected;
            for (int k = 0; k < 8; k++)
                ok &= fabs(times[k] - (w * 8 + k - expected / 128.0)) < 1e-9;
        }
        snprintf(label, sizeof label, "PI_DELAY %d: a code seen in cycle 11 samples word %d", delays[d], 11 + delays[d]);
        check(ok, label);
    }
}

/* FREQUENCY AND JITTER */
static void test_ramp_and_jitter(void)
{
    double times[128], worst_ramp = 0.0, worst_jitter = 0.0, worst_both = 0.0;
    char label[160];

    load(100, 1, 4, 0.0);
    tme_pi_adc_set_offset_ppm(200.0);
    for (int w = 0; w < 3000; w++) {
        word(0, 1);
        tme_pi_adc_times(times);
        for (int k = 0; k < 100; k++) {
            double n = w * 100.0 + k;
            worst_ramp = fmax(worst_ramp, fabs(times[k] - n * (1 + 200e-6)));
        }
    }
    snprintf(label, sizeof label, "+200 ppm walks n * 2e-4 UI over 300,000 symbols (error %.1e UI)", worst_ramp);
    check(worst_ramp < 1e-9, label);

    load(100, 1, 4, 0.0);
    tme_pi_adc_set_jitter(0.3, 0.01, 0.5);
    for (int w = 0; w < 500; w++) {
        word(0, 1);
        tme_pi_adc_times(times);
        for (int k = 0; k < 100; k++) {
            double n = w * 100.0 + k;
            worst_jitter = fmax(worst_jitter, fabs(times[k] - n - 0.3 * sin(TWO_PI * 0.01 * n / 100 + 0.5)));
        }
    }
    snprintf(label, sizeof label, "jitter 0.3 UI at 0.01 per cycle (error %.1e UI)", worst_jitter);
    check(worst_jitter < 1e-9, label);

    /* all together, with a code ramp held back by the delay */
    load(16, 1, 4, 0.0);
    tme_pi_adc_set_offset_ppm(-150.0);
    tme_pi_adc_set_jitter(0.05, 0.002, 0.0);
    tme_pi_adc_set_start_phase(0.125);
    for (int w = 0; w < 2000; w++) {
        long long theta = w < 3 ? 0 : 3 * (w - 3);
        word((3 * w) & 127, 1);
        tme_pi_adc_times(times);
        for (int k = 0; k < 16; k++) {
            double n = w * 16.0 + k;
            double expected = n - n * 150e-6 + 0.125 - theta / 128.0 + 0.05 * sin(TWO_PI * 0.002 * n / 16);
            worst_both = fmax(worst_both, fabs(times[k] - expected));
        }
    }
    snprintf(label, sizeof label, "ramp of 3 steps a cycle, -150 ppm, jitter and start phase (error %.1e UI, %lld errors)",
             worst_both, tme_pi_adc_slew_errors());
    check(worst_both < 1e-9 && tme_pi_adc_slew_errors() == 0, label);
}

/* INTERPOLATION AND ADC */
static void test_samples(void)
{
    double worst = 0.0;
    int wrong = 0, low = 0, high = 0, order_ok = 1;
    char label[160];

    fill(60.0);
    load(8, 2, 1, 0.0);
    srand(7);
    for (int i = 0; i < 200000; i++) {
        double time = (double)rand() / RAND_MAX * 3 * COUNT - COUNT;
        worst = fmax(worst, fabs(tme_pi_adc_value(time) - tone(time, 60.0)));
    }
    snprintf(label, sizeof label, "cubic interpolation at 32 points per UI within 1e-3 LSB (worst %.1e)", worst);
    check(worst < 1e-3, label);

    tme_pi_adc_set_start_phase(0.37);
    tme_pi_adc_set_offset_ppm(50.0);
    for (int w = 0; w < 400; w++) {
        double times[128];
        word(0, 1);
        tme_pi_adc_times(times);
        for (int k = 0; k < 8; k++)
            for (int s = 0; s < 2; s++) {
                double exact = tone(times[k] + 0.5 * s, 60.0);
                double fraction = exact - floor(exact);
                if (fabs(fraction - 0.5) < 1e-3)
                    continue;
                wrong += samples[2 * k + s] != (int)nearbyint(exact);
                order_ok &= s == 0 || samples[2 * k + 1] == (int)nearbyint(tone(times[k] + 0.5, 60.0)) ||
                            fabs(fraction - 0.5) < 1e-3;
            }
    }
    check(wrong == 0 && order_ok, "SPS 2 gives the rounded on-time sample, then the one half a UI later");

    fill(200.0);
    load(8, 1, 1, 0.0);
    wrong = 0;
    for (int w = 0; w < 200; w++) {
        double times[128];
        word(0, 1);
        tme_pi_adc_times(times);
        for (int k = 0; k < 8; k++) {
            double exact = tone(times[k], 200.0);
            int expected = exact > 127 ? 127 : exact < -128 ? -128 : (int)nearbyint(exact);
            if (fabs(exact - floor(exact) - 0.5) < 1e-3)
                continue;
            wrong += samples[k] != expected;
            low += samples[k] == -128;
            high += samples[k] == 127;
        }
    }
    snprintf(label, sizeof label, "8-bit saturation at -128 and 127 (%d and %d samples)", low, high);
    check(wrong == 0 && low > 20 && high > 20, label);
}

/* SYMBOLS AND OFFSET */
static void test_symbols(void)
{
    int ok_near = 1, ok_far = 1, ok_code = 1;

    fill(60.0);
    load(8, 1, 1, 40.0);
    tme_pi_adc_set_start_phase(40.0 / 128 + 0.2);
    for (int w = 0; w < 300; w++) {
        word(0, 1);
        ok_near &= fabs(offset - 0.2) < 1e-9 && first == w * 8;
        for (int k = 0; k < 8; k++)
            ok_near &= carried[k] == symbols[(w * 8 + k) % COUNT];
    }
    check(ok_near, "0.2 UI late: offset 0.2, own symbols, across the wrap of the record");

    load(8, 1, 1, 40.0);
    tme_pi_adc_set_start_phase(40.0 / 128 + 0.7);
    for (int w = 0; w < 300; w++) {
        word(0, 1);
        ok_far &= fabs(offset + 0.3) < 1e-9 && first == w * 8 + 1;
        for (int k = 0; k < 8; k++)
            ok_far &= carried[k] == symbols[(w * 8 + k + 1) % COUNT];
    }
    check(ok_far, "0.7 UI late: offset -0.3 from the next symbol, which it carries");

    /* code 40 samples 40 steps earlier, 0.3125 UI before the centre */
    load(8, 1, 1, 0.0);
    tme_pi_adc_set_initial_code(40);
    for (int w = 0; w < 20; w++) {
        word(40, 1);
        ok_code &= fabs(offset + 0.3125) < 1e-9 && first == w * 8;
    }
    check(ok_code, "a larger code samples earlier: code 40 gives -0.3125 UI");
}

/* RECORD FILE */
static void test_file(const char *folder)
{
    char path[512];
    FILE *file;
    long long count;

    fill(60.0);
    snprintf(path, sizeof path, "%s/tme_pi_adc_selftest.wfm", folder);
    file = fopen(path, "wb");
    if (!file) {
        check(0, "scratch record written");
        return;
    }
    fprintf(file, "# tme waveform record\n# name selftest\n# pam4 1\n# sps 1\n# adc_w 8\n# symbols %d\n"
                  "# oversample %d\n# centre_phase 40.0\n# best_phase 41\n# prbs_taps 31,28\n# end\n",
            COUNT, OVERSAMPLE);
    fwrite(symbols, 1, COUNT, file);
    fwrite(wave, sizeof(float), COUNT * OVERSAMPLE, file);
    fclose(file);

    count = tme_pi_adc_open(path, 8, 1, 8, 4);
    check(count == COUNT && tme_pi_adc_header("best_phase") == 41.0 && isnan(tme_pi_adc_header("prbs_taps")) &&
              isnan(tme_pi_adc_header("missing")),
          "record file read with its header");
    tme_pi_adc_set_start_phase(0.3);
    word(0, 1);
    check(samples[3] == (int)nearbyint(tone(3.3, 60.0)) && carried[3] == symbols[3], "file samples and symbols");
    check(tme_pi_adc_open(path, 8, 1, 7, 4) < 0, "ADC_W other than the record's is refused");
    check(tme_pi_adc_open(path, 8, 1, 8, 0) < 0, "PI_DELAY 0 is refused");
    check(word(0, 1) < 0, "no word without a record");

    file = fopen(path, "wb");
    fprintf(file, "# tme waveform record\n# pam4 1\n# sps 1\n# adc_w 8\n# symbols %d\n# oversample %d\n"
                  "# centre_phase 40.0\n# end\n",
            COUNT, OVERSAMPLE);
    fwrite(symbols, 1, COUNT, file);
    fwrite(wave, sizeof(float), 100, file);
    fclose(file);
    check(tme_pi_adc_open(path, 8, 1, 8, 4) < 0, "a short record is refused");
    remove(path);
}

int main(int argc, char **argv)
{
    fill(60.0);
    test_unwrap();
    test_delay();
    test_ramp_and_jitter();
    test_samples();
    test_symbols();
    printf("the refusals below print their reasons on stderr\n");
    fflush(stdout);
    test_file(argc > 1 ? argv[1] : ".");
    printf("tme_pi_adc self-test: %d checks, %d failed\n", checks, failures);
    return failures ? 1 : 0;
}
