#ifndef TME_MODEL_MLSE_H
#define TME_MODEL_MLSE_H

#ifdef __cplusplus
extern "C" {
#endif

/* DPI ENTRY POINTS OF THE MLSE BUILD */
/* Called once after tme_model_init, before the first cycle. */
void tme_model_mlse_init(int block, int acquisition, int traceback);

/* Decided symbols compared with the untruncated Viterbi and how many agree,
   MLSE blocks compared with it and how many of those differ, the blocks left
   out because a window symbol had another table, because the acquisition had
   not merged and because the traceback had not merged (one block can count
   under several), and detector faults (no free bank for a reload, a path
   metric beyond PM_W bits). Counts run from tme_model_mlse_init. */
void tme_model_mlse_stats(long long *decisions, long long *agree, long long *blocks_checked,
                          long long *violations, long long *left_out, long long *faults);

/* The slicer cycle minus 17 of the latest flagged word, the cycle that its
   slicer-side rules count from, or -1 while it is not known. */
long long tme_model_mlse_flag_cycle(void);

/* The table of the adaptation owner, entry T[i][j] at 4i + j. */
void tme_model_mlse_table(int *table);

/* Blocks the model still has to put out, whatever their cycle, with the words
   whose decisions are complete but not yet taken at the slicer. */
int tme_model_blocks_queued(void);

#ifdef __cplusplus
}
#endif

#endif
