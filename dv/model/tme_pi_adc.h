#ifndef TME_PI_ADC_H
#define TME_PI_ADC_H

#ifdef __cplusplus
extern "C" {
#endif

#define TME_PI_STEPS 128
#define TME_PI_MAX_DELAY 64
#define TME_PI_MAX_STEP 4
#define TME_PI_CLOCK_HZ 531.25e6

/* DPI ENTRY POINTS */
/* Opens a waveform record and sets the build. Returns the record's symbols, or -1
   with the reason printed. Every setting below goes back to its default. */
long long tme_pi_adc_open(const char *path, int p, int sps, int adc_w, int pi_delay);
/* Header value of the open record, NaN when the key is missing or not a number */
double tme_pi_adc_header(const char *key);
void tme_pi_adc_set_offset_ppm(double ppm);
/* Amplitude in UI, frequency in cycles^-1, start phase of the sine in radians */
void tme_pi_adc_set_jitter(double amplitude, double frequency, double phase);
/* Static start phase in UI, added to every sampling instant */
void tme_pi_adc_set_start_phase(double phase);
/* Code in force before the first code arrives through the delay */
void tme_pi_adc_set_initial_code(int code);
/* One call per clock cycle, reset and gap cycles included. code and rst_n are the
   values sampled at the edge that ends the cycle before the word. Returns 1 when this
   code broke the slew limit, -1 when no record is open, else 0. A change is not
   checked when rst_n was low at the previous call, nor at the first call. samples[256] and symbols[128] in the port order,
   offset in UI from the eye centre and the unwrapped record index of the word's
   first symbol. */
int tme_pi_adc_word(int code, int rst_n, int *samples, int *symbols, double *offset, long long *first_symbol);
/* Words made, slew errors seen, and the unwrapped code in force for the last word */
long long tme_pi_adc_words(void);
long long tme_pi_adc_slew_errors(void);
long long tme_pi_adc_theta(void);

/* TESTS AND TOOLS */
/* Uses a record in memory (copied) in place of a file. centre_phase in 1/128 UI. */
int tme_pi_adc_load(const signed char *symbols, const float *wave, long long count, int oversample,
                    double centre_phase, int p, int sps, int adc_w, int pi_delay);
/* Sampling instants in UI of the last word's symbols, P of them */
void tme_pi_adc_times(double *times);
/* Waveform of the open record at a time in UI, before the ADC */
double tme_pi_adc_value(double time);

#ifdef __cplusplus
}
#endif

#endif
