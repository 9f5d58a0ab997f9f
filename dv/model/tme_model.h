#ifndef TME_MODEL_H
#define TME_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* DPI ENTRY POINTS */
void tme_model_init(int p, int ntaps, int adc_w, int coef_w, int sps, int max_pos);
void tme_model_cycle(long long cycle, int rst_n, int presetn);
void tme_model_word(long long cycle, const int *samples, const int *symbols);
int tme_model_apb(long long cycle, int write, int addr, unsigned int wdata, int strb,
                  unsigned int *rdata);
int tme_model_pop_block(long long *cycle, unsigned int *bits);
/* Words of the early and the decided observation ports due by now, one per
   call, and the words still queued on both. Samples are the ingress output,
   decisions the level indices that adaptation uses. */
int tme_model_pop_obs_early(long long *cycle, int *samples);
int tme_model_pop_obs(long long *cycle, int *samples, int *decisions, int *pam4);
int tme_model_obs_queued(void);
/* Epoch and adaptation set of the block due at an output cycle, kept for the
   last 64 blocks. Returns 0 when no such block was made. */
int tme_model_block_info(long long cycle, int *epoch, long long *set_word);
/* Words of the latest block taken by tme_model_pop_block, as training saw them,
   when it is due at this output cycle. Returns the number of words, else 0. */
int tme_model_block_training(long long cycle, int *uses_ref, int *lock, int *restart, int *offset, int *count,
                             unsigned int *poly, long long *add_cycle);
/* 1 while the last word at the slicer opened an NRZ block that has not come out */
int tme_model_block_open(void);
int tme_model_los(long long cycle);
/* Level monitor windows closed since tme_model_init */
long long tme_model_level_windows(void);
int tme_model_irq(long long cycle);
void tme_model_stats(long long from_symbol, double *mse, long long *symbol_errors,
                     long long *count);
double tme_model_wiener(double *coef, double *tap);
/* The Wiener solution with its coefficients held inside the COEF_W range, and its MSE. */
double tme_model_wiener_limited(double *coef, double *tap);
/* Ideal-feedback MSE of the given coefficients and DFE tap over the record so far. */
double tme_model_wiener_mse(const int *coef, int tap);
/* Bit error ratio of the Wiener equalizer with ideal feedback, -1 when nothing was
   accumulated. thresholds[3] in y units. */
double tme_model_wiener_ber(long long skip, double *thresholds, long long *bit_errors, long long *bits);
void tme_model_ideal_thresholds(long long from_symbol, int *thresholds);
/* Symbols that threshold i at value decides against their sent level, in the
   classes of the exhaustive search. */
long long tme_model_threshold_errors(long long from_symbol, int i, int value);
void tme_model_atc_times(long long *closed, long long *taken, int *open);
void tme_model_state(int *coef, int *tap, int *levels, int *thresholds);
/* Preconditioner coefficients h0, h1, h2 from the window sums S_0, S_1, S_2,
   and those in effect for the latest word. */
void tme_model_precond_coefficients(long long s0, long long s1, long long s2, int adc_w, int *h);
void tme_model_precond_state(int *h_active);
/* Checker lock and training now, lock and loss events and trained words since
   tme_model_init, and unsaturated totals of the PRBS counters. */
void tme_model_train_state(int *locked, int *training, long long *locks, long long *losses, long long *trained_words,
                           long long *errors, long long *bits);
/* Start point in use by the datapath, the current point of the search, the
   point that last locked, points tried since the restart, the current point
   just before the latest lock load and loads since tme_model_init. */
void tme_model_search_state(int *point, int *cur, int *last, int *tried, int *cur_at_lock, long long *loads);
/* Threshold-control windows closed since tme_model_init, of them labelled,
   windows left open for a word of the other kind, words counted, and the
   open window now (0 none, 1 decision-directed, 2 labelled). */
void tme_model_atc_stats(long long *closes, long long *labelled_closes, long long *switches, long long *counted_words,
                         int *kind);

/* WIENER PATH */
/* Used by the model only. The record restarts with every rst_n. */
void tme_wiener_setup(int p, int ntaps, int sps, int coef_w);
void tme_wiener_reset(void);
void tme_wiener_word(const int *samples, const int *symbols);
/* Current tap count, cursor and nominal levels of the active configuration. */
void tme_model_wiener_config(int *nact, int *cursor, int *levels);

#ifdef __cplusplus
}
#endif

#endif
