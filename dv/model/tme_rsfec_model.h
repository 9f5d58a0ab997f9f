#ifndef TME_RSFEC_MODEL_H
#define TME_RSFEC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define TME_RSFEC_MODELS 4
#define TME_RSFEC_IN_WORDS 8    /* 2P bits of a cycle, up to 256 */
#define TME_RSFEC_OUT_WORDS 10  /* 320 bits of an output word */

/* DPI ENTRY POINTS */
/* Returns a model handle, or -1 when every slot is taken or a parameter is out of range. */
int tme_rsfec_model_new(int p, int cnt_w);
void tme_rsfec_model_free(int handle);

/* One clock cycle. The inputs are the port values during the cycle, sampled at
   its closing edge. The outputs are the port values during the same cycle,
   which for the APB response depend on psel and penable of that cycle.
   Bit i of in_bits is bit i%32 of in_bits[i/32], bit i of out_data likewise. */
void tme_rsfec_model_cycle(int handle, int rst_n, int presetn, int in_valid,
                           const unsigned int *in_bits, int psel, int penable, int pwrite,
                           int paddr, unsigned int pwdata, int pstrb, int *out_valid,
                           unsigned int *out_data, int *out_first, int *out_last,
                           int *out_errors, int *out_uncorrectable, int *lock, int *degraded,
                           int *irq, int *pready, unsigned int *prdata, int *pslverr);

/* Lock unit of the coming cycle: state (0 HUNT, 1 CONFIRM, 2 LOCKED), TARGET,
   good and bad counts */
void tme_rsfec_model_lock_state(int handle, int *state, int *target, int *good, int *bad);

/* Counts since the model was made: codewords assembled, results judged, codewords
   delivered, slips, losses of lock */
void tme_rsfec_model_events(int handle, long long *assembled, long long *judged,
                            long long *delivered, long long *slips, long long *losses);

/* Register read without a bus transfer, for reports */
unsigned int tme_rsfec_model_peek_reg(int handle, int addr);

/* Decodes 544 received symbols in time order. Returns 1 if correctable and fills
   delivered with the symbols that leave with correction enabled, errors and
   bit_errors (0 if uncorrectable) and the zero flag. */
int tme_rsfec_model_decode(const unsigned short *received, unsigned short *delivered, int *errors,
                           int *bit_errors, int *zero);

#ifdef __cplusplus
}
#endif

#endif
