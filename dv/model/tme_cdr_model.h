#ifndef TME_CDR_MODEL_H
#define TME_CDR_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define TME_CDR_MODELS 4

/* DPI ENTRY POINTS */
/* Returns a model handle, or -1 when every slot is taken. build is 0 for the
   DFE build and 1 for the MLSE build. */
int tme_cdr_model_new(int p, int sps, int adc_w, int build);
void tme_cdr_model_free(int handle);

/* One cycle: the port inputs during the cycle in, the outputs of that cycle
   out. samples[] holds P*SPS signed samples, decisions[] P level indexes. */
void tme_cdr_model_cycle(int handle, int rst_n, int presetn, int early_valid, const int *early_samples,
                         int obs_valid, const int *obs_samples, const int *obs_decisions, int obs_pam4,
                         int los, int psel, int penable, int pwrite, int paddr, unsigned int pwdata,
                         int pstrb, int *pi_code, int *lock, int *irq, int *pready, unsigned int *prdata,
                         int *pslverr);

/* Outputs of the coming cycle without advancing, for a given presetn */
void tme_cdr_model_peek(int handle, int presetn, int *pi_code, int *lock, int *irq, int *pready,
                        unsigned int *prdata, int *pslverr);

/* [0] the loop state is known (a cycle of rst_n low with known registers has
   passed), [1] the registers are known (a cycle of presetn low has passed) */
int tme_cdr_model_known(int handle);

/* Loop state of the coming cycle */
void tme_cdr_model_state(int handle, int *ph, int *f, int *track, int *lvi, int *window_count,
                         int *window_words, long long *window_sum, int *escape_count);

/* Applied phase offset and modulation of early words, for the coming cycle */
void tme_cdr_model_offset(int handle, int *oa, int *mod);

/* Good windows in a row in ACQ, for the coming cycle */
int tme_cdr_model_run_count(int handle);

/* Terms of the latest word of the active source that reached the loop:
   its Z, E of the latest early word, and the PT, IT and FT applied */
void tme_cdr_model_terms(int handle, int *z, int *e, int *pt, int *it, int *ft);

/* Event counts since the model was made */
void tme_cdr_model_events(int handle, long long *locks, long long *losses, long long *escapes,
                          long long *limits, long long *windows, long long *active_words);

/* Change words since the model was made, those in a restart cycle and those
   in a held cycle */
void tme_cdr_model_change_words(int handle, long long *words, long long *with_restart, long long *held);

/* Register file read without a bus transfer, for reports */
unsigned int tme_cdr_model_peek_reg(int handle, int addr);

#ifdef __cplusplus
}
#endif

#endif
