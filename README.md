# Thames-EDC

Release 1.0 of the equalizer with its changes since, the clock-recovery
block `tme_cdr` and the Reed-Solomon decoder `tme_rsfec`.

Thames-EDC is an adaptive receive equalizer for one 106 Gb/s PAM4 or NRZ
intensity-modulated, direct-detection optical lane. Every cycle of its single
531.25 MHz clock it takes one word of P symbols of ADC samples (P = 100 at
53.125 GBd), equalizes it with a feed-forward equalizer adapted by the
least-mean 2Nth-order family, decides the symbols with either a one-tap
speculative DFE resolved by a parallel prefix (DFE build) or a four-state
MLSE (MLSE build), sets its slicer thresholds from histograms, and hands 2P
Gray-demapped bits per block to the FEC. It is written in SystemVerilog for
ASAP7.

```
 adc_data ──► tme_ingress ──► tme_ffe ──┬─► tme_dfe ──┐              ┌──► rx_bits
 adc_valid    DC, gain, LOS   FIR, align │   prefix,   ├─► tme_slicer ─┤    rx_valid
                │   │         two banks  │   carry     │   error, Gray,│
                │   │                    └─► tme_mlse ─┘   ATC, PRBS   │
                │   │             ▲          164 engines,  training    │ decisions,
                │   │             │          three banks   ▲           │ errors
                │   │             │ publishes with epochs  │ thresholds│
                │   └──────────► tme_adapt ◄───────────────────────────┘
                │  regressor     LMS, LMF, sign-sign, error-threshold,
                ▼  FIFO          DFE tap, levels or MLSE table, start points
   los ◄────── tme_mon_csr
 APB4 ◄──────► shadow and active registers, commit, snapshot, SNR,
               counters, histogram readback, irq
```

The two builds share every unit but the decision unit. The DFE build lists
its files in `rtl/tme_edc_dfe.f` and the MLSE build in `rtl/tme_edc_mlse.f`,
and the top parameter `BUILD` selects the decision unit.

## Features

- Parameters P (8 to 128, even), NTAPS (5 to 31), ADC_W (6 to 8), COEF_W
  (8 to 12), SPS (1 or 2) and MAX_POS (1 to 8), and in the MLSE build the
  block, acquisition and traceback lengths. The product build is P = 100,
  31 taps, 8-bit samples, 12-bit coefficients, one sample per symbol, and
  MLSE blocks of 50 symbols with 16 of acquisition and 16 of traceback.
- Ingress DC removal by a tracking loop on the word sum, digital gain with
  saturation, loss of signal with hysteresis that freezes adaptation, and a
  level monitor that gives the mean magnitude of the on-time samples over
  2^0 to 2^12 words, from which the host takes the received level.
- Parallel FIR with overlap across several words, one multiply stage,
  pipelined adder trees, a programmable main cursor at a constant decision
  delay, and two coefficient banks swapped at block starts.
- DFE build: one-tap PAM4 and NRZ DFE unrolled four ways, with 4-to-4
  decision maps composed by a Sklansky prefix and a single carry register.
- MLSE build: a four-state Viterbi against an adaptive 16-entry table, every
  word cut into MLSE blocks that launch when their whole window has arrived,
  a systolic array of one add-compare-select engine per stage (164 at
  P = 100), branch metrics two cycles ahead, 12-bit path metrics with top-bit
  normalization, register exchange, reordering into symbol order, and three
  table banks that are never rewritten while a block in flight holds them.
  The specification's bring-up starts the table of a dispersion-limited link
  as a partial response at the received level, which the host reads from the
  ingress level monitor, so that the channel memory stays in the table while
  the FFE converges.
- Adaptation at 1 to 8 programmable positions per word with LMS, LMF
  (saturated cube), sign-sign or error-threshold LMS, steps of 2^-4 to 2^-20,
  leakage, freeze and saturating accumulators. It also adapts the DFE tap,
  at half the FFE step because both cancel the same post-cursor, and the
  inner levels, or the MLSE table with the current-symbol swing held as the
  gain reference.
- A preconditioned LMS: the regressor is filtered by an approximate inverse
  of the input correlation, taken from a second-order linear predictor of
  the received samples over windows of 256 words by a small sequential
  solver, so every mode converges at about the same speed whatever the
  input spectrum and level. Records with a spectral null near half the baud
  rate (one symbol of DGD sampled at the centre of the delay split) reach the
  limit in 2^18 symbols.
- A step schedule that starts adaptation up to 16 exponents above the
  programmed steps, at the PRBS lock or at the commit, and halves the steps
  every programmed number of words down to the programmed ones.
- PRBS training with a programmable polynomial of degree up to 31: a
  self-synchronizing checker seeds a free-running generator that produces a
  word of reference bits per cycle through jump matrices, relocks after too
  many mismatches in a window, counts PRBS bit errors, and hands over to
  decision-directed adaptation after a programmed number of words or on
  command. In the DFE build a trained word takes its error with the
  reference symbol before it in the feedback, so a decision error does not
  reach the trained taps.
- A start-point search before the first lock: while adaptation is held, the
  five FFE taps around the cursor and the DFE tap step through a table of up
  to eight points, each held for a programmed number of words, and training
  starts from the point whose decisions locked. In the MLSE build a point's
  DFE tap field sets the post-cursor of the MLSE table, and a point is held
  and judged only on the words decided with its own taps and table, whose
  index travels through the table banks. The reset table is
  generated by `dv/scripts/tme_start_points.py` from two filter sets of the
  channel model.
- Threshold control by error-count search, after the lead paper's automatic
  threshold control: two arrays of 64 bins per threshold, for symbols
  labelled above and below it, windows of 2^12 to 2^20 symbols, a pipelined
  minimum search and a step limit. Labels come from the locked PRBS generator
  or the MLSE decisions, and without a label each level's spread is mirrored
  about its measured mean.
- Monitors: error-variance SNR over 1 to 2^16 words in steps of 2^-8 dB (log2
  by leading-one detection and a 32-entry table), pseudo-errors within a
  programmed margin of the thresholds, saturating 32-bit counters that the
  host can clear or load, and histogram readback with a hold request that is
  answered within `ceil(2^WIN / P) + 24` cycles.
- Two observation ports for a clock-recovery block: every ingress word
  4 cycles after `adc_data`, and every ingress word again with its decided
  symbols at a fixed latency per build (19 cycles in the DFE build).
- APB4 registers with shadow copies committed at block starts under epoch
  tags, snapshot readback of all adaptive state, interrupts, and two
  independent resets.

The ports, registers, arithmetic and every update delay are specified in
`doc/interface.rst`. The register header for software is
`include/tme_edc_regs.h`. The design review table is `doc/design_review.rst`
and the verification notes are `doc/verification.rst`.

## Clock recovery

`tme_cdr` is the lane's clock-recovery block, a companion of the equalizer on
the same clock with its own APB4 port. It takes the equalizer's observation
words, runs a Mueller-Müller timing detector over every symbol of each word,
filters the timing error in a second-order loop and drives the 7-bit code of
the phase interpolator that sets the ADC sampling phase.

```
            ┌──────────── pi_code (128 steps per UI) ◄──────────────────┐
            ▼                                                           │
   PI and ADC ──► tme_edc ──────────► rx_bits                           │
   (outside)       │ early port: ingress word                           │
                   │ decided port: ingress word and decisions           │
                   └────► tme_cdr_ted ──► tme_cdr_loop ─────────────────┘
                          own slicer,      PT, IT, F, phase,
                          detector, sums   slew limit, holdover
                               │     ▲            ▲
                               ▼     │            │
                          tme_cdr_freq   tme_cdr_lock ◄──► tme_cdr_csr ◄──► APB4
                          frequency aid  windows, escape    registers, irq
```

- Parameters P, SPS and ADC_W, equal to those of the equalizer it serves,
  and BUILD, which names the equalizer's build.
- The settings reset to the product bring-up (P = 100, PAM4, early source),
  so a host that only enables the block gets a loop that acquires at
  ±200 ppm.
- The detector takes its decisions from its own slicer on the early port,
  whose thresholds follow the mean sample magnitude, or from the equalizer's
  decisions on the decided port. Acquisition counts only transitions between
  the outer levels, which removes the false stable points near ±0.4 UI of
  decision-directed Mueller-Müller at unity taps, and NRZ sums are scaled by
  9/16 so that one set of gains serves both modulations. The modulation is
  taken from the equalizer's decided words, so a change under traffic needs
  no freeze. The MLSE build tracks on the early port and refuses the decided
  source.
- A rotational frequency aid pairs the sign of the timing error with the
  sign of the change of the slicer error and steps the frequency register
  until the loop can pull in.
- A second-order loop with power-of-two gains, a saturating frequency
  register that adds to the phase every cycle (holdover through freeze, LOS,
  override and gaps), a phase accumulator that wraps modulo one UI, and a
  code that moves at most 1 to 4 steps per cycle without losing phase. From
  an observation word to the code takes 6 cycles. The override holds the
  phase accumulator at its code, so its release moves nothing, and a new
  `PHASE_OFFSET` is stepped through the accumulator, so neither slips a
  symbol while the loop runs.
- Lock on a run of windows of low slicer error, lock-lost detection, and a
  half-UI escape when acquisition does not lock.
- APB4 registers with refusal of illegal values (a `KP` that could overflow
  the phase term among them), interrupts (the frequency limit also when a
  lowered `MAX_STEP` clips the frequency) and a lock-lost counter, and two
  independent resets.

Its specification is `doc/cdr.rst`, its register header
`include/tme_cdr_regs.h`, and its file list `rtl/tme_cdr.f`. The lane tests
close the loop through a testbench model of the interpolator and the ADC,
which plays oversampled waveform records at any frequency offset and jitter.

## Reed-Solomon decoder

`tme_rsfec` is the lane's FEC decoder, the third block on the same clock,
with its own APB4 port. It takes `rx_valid` and `rx_bits` from the
equalizer, finds the codeword boundaries by decoding, corrects each
codeword of the KP4 code RS(544,514) over GF(2^10) and hands it on as 17
words of 32 symbols with its status. It also keeps the lane's symbol-error
monitor.

```
   PI and ADC ──► tme_edc ──► rx_valid, rx_bits ──► tme_rsfec ──► out_* (320 bits), lock, degraded
       ▲            │ observation words
       │            ▼
       └─────── tme_cdr (pi_code)

 in_bits ─► align ─► syndrome ─► kes ─────► chien ──────┬─► lock ─► drops to align
            gearbox, 30 syndromes  two riBM   32 positions│   hunt, confirm, loss
            offsets  Horner, 32    solvers,   per cycle,  │
              │      symbols/cycle alternate  Forney,     ▼
              │                    codewords  two lists  correct ─► out_data, out_first, out_last,
              └──► data buffer (tme_ram_1r1w) ──────────►  XOR       out_errors, out_uncorrectable
                                                          │
                                     APB4 ◄──► csr ◄── mon (counters, histogram, degraded SER), irq
```

- Parameters P (8 to 128, even), equal to the equalizer's, and CNT_W (8 to
  48), the width of the monitor counters. The product build is P = 100 with
  48-bit counters, more than an hour at full rate.
- A gearbox from 2P-bit words with any gaps to 320-bit words, 17 per
  codeword. The boundary moves only between codewords, and every codeword
  carries the offset of its first bit from syndromes to status.
- Syndromes by Horner's rule at 32 symbols a cycle, two inversionless
  reformulated Berlekamp-Massey solvers at one iteration a cycle on
  alternate codewords, and a Chien search with Forney's formula at 32
  positions a cycle with a pipelined inversion. A codeword is correctable
  exactly when a codeword lies within 15 symbols of it.
- The first output word leaves 62 cycles after the cycle of the codeword's
  last input bit, for every codeword, and the 17 words leave in 17
  consecutive cycles. No port has backpressure.
- Codeword lock on decode results: one trial offset per codeword, a return
  to the first correctable offset, `LOCK_GOOD` correctable codewords to lock
  and `LOSS_BAD` uncorrectable ones to lose it. A codeword that decodes to
  the zero codeword counts neither way. Only codewords decoded in lock are
  delivered, and only `rst_n` cuts a codeword.
- Saturating counters of codewords, correctable codewords with errors,
  uncorrectable codewords, corrected symbols and bits, and a 17-bin
  histogram, copied by a snapshot with an optional clear that loses no
  codeword. Degraded SER over windows of 2^N codewords with activate and
  deactivate thresholds.
- APB4 registers on the project's handshake module, with refusal of illegal
  values, lock-lost and slip counts, interrupts on lock, lock lost and
  degraded set and cleared, and two independent resets.

Its specification is `doc/rsfec.rst`, its register header
`include/tme_rsfec_regs.h`, its file list `rtl/tme_rsfec.f`, and its
verification notes `doc/rsfec_verification.rst`, `doc/fec_lane.rst`,
`doc/rsfec_formal.rst` and `doc/rsfec_layout.rst`. Its bit-exact model is
`dv/model/tme_rsfec_model.c`, which decodes with the Euclidean algorithm,
and its tests are listed in `dv/tests/rsfec.toml` and, behind the
equalizer, in `dv/tests/lane_fec.toml`.

## Running

`make ci` is the test command, and `.ci/run` calls it. Its six stages run
side by side under one make job server with a slot per core, each with its
own log in `build/ci`, and the run ends with every stage's result, wall time
and count line. A stage whose log has no count line fails.

| stage | what it runs |
|---|---|
| `lint` | the formatter check of every RTL file, then Verilator `-Wall` and slang on three configurations of each equalizer build, four of the clock recovery and four of the decoder |
| `test` | the C model self-tests, the unit testbenches and the CI suite of every test list in `dv/tests` against the bit-exact models |
| `elab` | the chip rules on every lint configuration: no latch, loop, undriven or multiply driven net |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv` |
| `formal` | the DFE prefix against a serial DFE, the MLSE table banks, word order and timing, the clock-recovery loop's slew limit and frequency saturation, and the decoder's gearbox, buffer and result offsets, each proof of the loop and the decoder also run as concurrent assertions in the simulator |
| `coverage` | line, branch and cover-point coverage of the tests marked for it, in Verilator |

Other targets, outside `make ci`:

| target | what it runs |
|---|---|
| `make test ONLY="smoke mlse_accept"` | chosen top-level tests |
| `make test-long` | the 2^18-symbol convergence runs, the threshold acceptance on the second filter set and at windows of 2^20, and the decoder's hunt from the worst offset at P = 8 and its false-lock runs over 20,000 codewords |
| `make test-lane-long` | the long runs of the closed-loop lane: the acquisition grid of both builds, 2^20 symbols of tracking, the jitter-transfer sweep and the jitter mask |
| `make test-verilator` | the tests marked for Verilator |
| `make records` | the code and waveform records at the product's SPS and ADC_W |
| `make loop-model` | the clock-recovery loop's detector gain on each waveform record and its linear jitter transfer at the reset gains |
| `make synth` | synthesis at P = 100 and P = 8 with 31 taps, ASAP7 slow corner, of the DFE build (`synth-p100`, `synth-p8`) and the MLSE build (`synth-mlse-p100`, `synth-mlse-p8`), of the clock-recovery block at P = 100 and P = 8 (`synth-cdr-p100`, `synth-cdr-p8`), and of the decoder at P = 100 and P = 8 (`synth-rsfec-p100`, `synth-rsfec-p8`) |
| `make pnr` | synthesis, layout at the WC and BC corners and equivalence of each equalizer and decoder unit alone and of the clock-recovery block whole at P = 8 (`make pnr-rsfec` for the decoder alone), then the layout report, failing on any check that does not pass (`make pnr-macro` lays out the MLSE detector with its word FIFO on macros) |
| `make gls` | the P = 8 netlists of both builds, of the clock-recovery block and of the decoder in the simulator: tests on each netlist and on the RTL, reset from X, and a lane test on the DFE and clock-recovery netlists together (`make gls-rsfec-p8` for the decoder alone) |

The commands of the simulator, synthesis, the router and the equivalence
checker are kept in `tools/`, whose README lists their versions and the step
each runs.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, ADC to bits, PAM4, P = 100, DFE build | at most 32 cycles | 20 cycles | `make test` (`smoke`) |
| latency, ADC to bits, PAM4, P = 100, MLSE build | at most 110 cycles | 103 cycles | `make test` (`mlse_accept`) |
| symbols per word with adaptation on | 100 | 100, no stall | `make test` |
| decisions and coefficients against the model | all match | all match in every passing test, both builds | `make test` |
| MLSE decisions agreeing with the untruncated Viterbi | at least 99.99% | 131,300 of 131,300 (100%) | `make test` (`mlse_accept`) |
| MLSE blocks equal to the untruncated Viterbi where survivors merge | all | 2,594 checked, none differ | `make test` (`mlse_accept`) |
| MSE against Wiener MMSE, 2^18 symbols, γ = 0.5, records at the KP4 operating point, one bring-up with the step schedule, DGD 0 / 0.5 / 0.75 symbol | within 1 dB | 0.01 / 0.06 / 0.10 dB above | `make test ONLY="converge_op_d0 converge_op_d05 converge_op_d075"` (long suite, `make test-long`) |
| same, DGD 1 symbol, two records | within 1 dB | 0.41 and 0.52 dB above | `make test ONLY="converge_op_d1 converge_op_d1_b"` (long suite) |
| same, DGD 1 symbol, the release 1.0 bring-up without the schedule | within 1 dB | 0.56 and 0.59 dB above | `make test-long` (`converge_op_d1_fast`, `converge_op_d1_b_fast`) |
| first PRBS lock of the start-point search on the five operating-point records | as early as the hold allows | symbols 50,800 / 41,600 / 41,400 / 47,900 / 47,700 at `HOLD` 27, against 45,200 / 41,700 / 53,400 / 72,400 / 72,300 at the reset hold of 64 | `make test ONLY="converge_op_d0 converge_op_d05 converge_op_d075 converge_op_d1 converge_op_d1_b"` |
| same, stress records at 34 dB OSNR, DGD 0 / 0.5 / 0.75 / 1 symbol | within 1 dB | 0.29 below, 0.18 below, 0.01 below; 7.18 and 5.66 above with training, 7.93 above decision-directed (known issues) | `make test-long` (`converge_d0`, `converge_d05`, `converge_d075_train`, `converge_d1_train`, `converge_d1_train_b`, `converge_d1`) |
| same, second filter set (raised-cosine transmitter, no optical filter, third-order Bessel receiver, sampled at the centre of the delay split), DGD 0.5 / 0.75 symbol | within 1 dB | 0.05 / 0.03 dB above, first lock by symbol 41,100 and 42,300 | `make test-long` (`converge_op_rc_d05`, `converge_op_rc_d075`) |
| same, second filter set, DGD 1 symbol, four records | within 1 dB | 0.87 / 0.79 / 0.98 / 0.63 dB above, one lock at point 1 by symbol 53,900, no loss; final taps 0.09 to 0.14 dB above under ideal feedback | `make test ONLY="converge_op_rc_d1"`, `make test-long` (`converge_op_rc_d1`, `_b`, `_c`, `_d`) |
| same, the project's channel at DGD 1 symbol sampled at the centre of the delay split | within 1 dB, the lock kept | 0.83 dB above, but the lock is lost three times before it holds (known issue) | `make test-long` (`converge_op_d1_split`) |
| the same five records from the Wiener point within the coefficient range, decision-directed at the reset steps | within 1 dB | 0.83 / 0.74 / 0.88 / 0.66 dB and 0.78 dB above, final taps at most 0.11 dB above under ideal feedback | `make test` (`converge_optimum_rc_d1`), `make test-long` (`converge_optimum_*`) |
| the operating-point bring-up with continuous words from the first cycle after `rst_n`, DGD 0 / 0.5 / 0.75 / 1 / 1 symbol and the second filter set at 0.5 / 0.75 / 1 symbol | within 1 dB, the lock kept | 0.01 / 0.13 / 0.12 / 0.46 / 0.54 / 0.04 / 0.04 / 0.89 dB above, one lock each | `make test-long` (`converge_op_*_continuous`) |
| same with the ingress gain 12.5% above unity, DGD 0.5 and 1 symbol | within 1 dB, the lock kept | 0.13 and 0.51 dB above, one lock each | `make test-long` (`converge_op_d05_gain72`, `converge_op_d1_gain72`) |
| the operating-point bring-up at two samples per symbol, P = 16, DGD 0.5 symbol and the second filter set at one symbol | within 1 dB | 0.14 dB above; 1.01 dB above (known issue) | `make test-long` (`converge_op_d05_p16_sps2`, `converge_op_rc_d1_p16_sps2`) |
| thresholds against the ideal error-count search after 8 windows of 2^18, labelled, three records of the second filter set and four of the project's channel | within 2 bins | every threshold within 2 bins on all seven records (worst 2 bins) | `make test` (`atc_asym_w18`, `_b`, `_c`, `_d`), `make test-long` (`atc_asym_rc_w18`, `_b`, `_c`) |
| same, windows of 2^20, one record of the project's channel | within 2 bins | every threshold within 2 bins (worst 2 bins) | `make test-long` (`atc_asym_w20`) |
| same, windows of 2^16, three records of the project's channel | within 2 bins | every threshold within 2 bins on two records (worst 2 bins); on the third `t_0` ends 3 bins off (known issue) | `make test` (`atc_asym`, `atc_asym_b`, `atc_asym_c`) |
| same, decision-directed, windows of 2^16 | within 2 bins | 2, 3 and 6 bins at worst on the three records (two known issues) | `make test` (`atc_asym_dd`, `atc_asym_dd_b`, `atc_asym_dd_c`) |
| `LEVEL_MON` against the model, both builds, P = 8, P = 16 at two samples per symbol, and P = 100 | all match | every read matches in 5 tests, windows of 2^0 to 2^12 words | `make test` (`level_monitor*`, `mlse_level_monitor*`) |
| decision errors over symbols 65,536 to 130,969 after the specified bring-up with the level from `LEVEL_MON`, MLSE against DFE, `cd_mlse_pam4` | MLSE fewer, both below 1% | 0 against 0, neither build makes an error (known issue) | `make test` (`mlse_vs_dfe`) |
| same, `cd_mlse_pam4_op` (operating point, 36.65 dB) | same | 59 against 90 | `make test` (`mlse_vs_dfe_op`) |
| same, `cd_mlse_nrz_op` (26.9 dB) | same | 14 against 14 (known issue) | `make test` (`mlse_vs_dfe_nrz_op`) |
| same, `cd_long_nrz_op` (27.4 dB) | same | 55 against 1,205, the DFE build above 1% (known issue) | `make test` (`mlse_vs_dfe_nrz_long_op`) |
| same, `cd_strong_pam4`, `cd_mlse_nrz`, `cd_long_nrz` | same | 32,636 against 33,377; 0 against 0; 0 against 0 (known issues) | `make test` (`mlse_vs_dfe_strong`, `mlse_vs_dfe_nrz`, `mlse_vs_dfe_nrz_long`) |
| MLSE agreement with the untruncated Viterbi on the comparison records | at least 99.99% | 100% in all seven runs | `make test` (`mlse_vs_dfe*`) |
| `HIST_CTRL.HELD` after a hold request, P = 100, windows of 2^12 | within the specified bound, 65 cycles | 3 to 48 cycles | `make test` (`atc_win12`) |
| `PRBS_ERRORS` and `PRBS_BITS` against a recount from `rx_bits` over the reference words, across restarts, lost locks, loads and saturation | all match | all match in 17 training tests, both builds | `make test` (`train_*`, `mlse_train_*`, `cov_train_*`) |
| flat labelled histogram, both builds | threshold kept | no threshold moves | `make test` (`atc_flat_labelled`, `mlse_atc_flat_labelled`) |
| MLSE start-point search from the reset table on `pmd_g05_d075`, P = 16 | locks | locks at point 2 after 10 points | `make test` (`mlse_search_thresholds_p16`) |
| first lock of the start-point search on a post-cursor of 0.45 that only one entry opens, P = 100, words from the first cycle after `rst_n` | within one pass of the table after the 512 cycles, at the good entry, the lock kept | MLSE build: by words 819, 1,194 and 1,734 (3 points at `HOLD` 30; 8 points at `HOLD` 34 with a commit in mid-search; 8 points at `HOLD` 120), against bounds of 1,166, 2,288 and 2,976 that count the table's delay, no loss; DFE build: by words 512, 512 and 759, no loss | `make test` (`mlse_search_post_cursor*`, `search_post_cursor*`) |
| observation ports against the model, both builds, P = 8 and 100, PAM4 and NRZ, gaps and `rst_n` | every word matches | every word matches; early port at `t_n + 4`, decided port at `t_n + 19` (DFE) and `s_n + 2` (MLSE, 102 cycles at P = 100 without gaps) | `make test` (`obs_ports*`, `mlse_obs_ports*`) |
| clock recovery: codes, lock, irq and registers against its model, open loop and in the closed lane | all match | all match in every cycle of every `cdr_*` and `lane_*` run | `make test` |
| clock recovery: latency from an observation word to the code | at most 6 cycles | 6 cycles, compared cycle by cycle with the model | `make test` (`cdr_*`) |
| clock recovery: code change per cycle outside reset | at most `MAX_STEP` steps modulo 128 | never exceeded in any checked cycle; proved for the loop unbounded and for the block at P = 8 to depth 24 | `make test` (`lane_*`), `make formal` |
| sign of the loop from a small static offset | as the interpolator model asks | +5 steps from 0.052 UI late, -7 steps from 0.068 UI early | `make test` (`lane_sign`) |
| acquisition at ±200 ppm, P = 100, OSNR 1 dB above the operating point | lock within 2^18 symbols at the eye centre (mean offset within ±0.05 UI, no word beyond ±0.2 UI) | DFE build 4 of 4 by 128,800 symbols, MLSE build 1 of 1 by 77,600 | `make test` (`lane_acquire`, `lane_acquire_mlse`) |
| acquisition grid, 16 phases at 0, ±100 and ±200 ppm, both builds | same | every start locked by 128,800 symbols and none at a false point; 73 of 80 (DFE) and 78 of 80 (MLSE) within ±0.05 UI, misses 0.055 to 0.092 UI (known issue) | `make test-lane-long` (`lane_acquire_grid_*`) |
| tracking ±200 ppm over 2^20 symbols, both builds | no cycle slip | no slip, bit error ratio 4.6e-5 to 1.6e-4 | `make test-lane-long` (`lane_track_long_*`) |
| clock recovery from its reset settings, only enabled, ±200 ppm | acquires | locks, no slip | `make test` (`cdr_reset_settings`, `cdr_acquire_reset_lock`, `lane_reset_settings`) |
| override release, `PHASE_OFFSET` change in lock | no slip | at most 3 steps pending after a release, worst 0.052 UI during an offset change, no slip | `make test` (`cdr_override_release`, `cdr_offset_change`) |
| random mixes of the code-moving writes that the operating rules allow, slip monitor on throughout | no slip | slips (known issues) | `make test` (`cdr_stress`, `cdr_stress_p16_sps2`, `cdr_override_drift`) |
| modulation change under traffic, both directions, both builds | no slip, transfer within 1 dB | no slip; transfer within 0.65 dB after the change | `make test` (`cdr_modulation`, `lane_modulation`, `lane_modulation_mlse`, `lane_jitter_transfer_pam4_nrz`) |
| MLSE build tracking on the early port at ±200 ppm, decided source refused | no slip | no slip, `CTRL.SRC` refused | `make test` (`lane_track_mlse`) |
| two samples per symbol in the closed lane, P = 16 | no slip | no slip | `make test` (`lane_track_sps2`) |
| freeze, LOS and a 64-cycle observation gap at ±200 ppm | no slip, lock kept | no slip, no new acquisition | `make test` (`lane_track`) |
| MSE in lock against the record sampled at its best fixed phase | within 0.5 dB | +0.04 dB | `make test` (`lane_mse`) |
| jitter transfer at the product gains against the linear loop model, PAM4 and NRZ, with a modulation change | within 1 dB, peaking at most 2 dB | CI form within 0.76 dB; long sweep within 0.47 dB in PAM4 with 0.65 dB of peaking, and within 0.56 dB in NRZ but 1.05 dB at 10 f_b after the change to PAM4 (known issue) | `make test` (`lane_jitter_transfer`), `make test-lane-long` |
| jitter tolerance, 1 UI at f_b/10, 0.2 UI at f_b, 0.05 UI at 10 f_b | bit error ratio at most 2.4e-4, no slip | CI form (2^14 symbols) 0, 9.2e-5 and 1.5e-4; long form (2^18 symbols) 6.1e-5, 5.9e-4 and 6.1e-5, no slip (known issue at f_b) | `make test` (`lane_jitter_tolerance`), `make test-lane-long` |
| bring-up with training after lock, each reset alone with an access right after it, random start, P = 8 and 16 | no slip, models match | pass | `make test` (`lane_bring_up`, `lane_random_init_p8`, `lane_track_p8`, `lane_track_p16`) |
| decoder: throughput at P = 8, 16, 100 and 128, with and without gaps | 2P input bits every cycle, no loss, no stall | every input bit delivered, every output word equal to the model | `make test` (`rsfec_throughput_*`) |
| decoder: first output word after the cycle of the codeword's last input bit | at most 64 cycles, the same for every codeword | 62 cycles for every codeword, measured by the testbench from its own stream at P = 8, 100 and 128 | `make test` (`rsfec_latency_*`) |
| decoder: correction of up to 15 symbol errors | every pattern corrected | every codeword corrected: random 0 to 15 errors, 15 in one word, parity, symbols 0 and 543, bursts, all-zero and all-ones codewords | `make test` (`rsfec_correct_*`) |
| decoder: 16 to 30 errors and miscorrection cases | output and status equal the model, every correctable output within 15 symbols of the received word | all equal, every correctable output re-encodes and lies within 15 | `make test` (`rsfec_correct_random_*`, `rsfec_correct_*`) |
| decoder: lock from the worst offset at a bit error ratio of 2.4e-4, P = 100 | within 2^19 cycles, at the true offset | 148,241 cycles, at the true offset | `make test` (`rsfec_rf1_hunt_worst_p100`) |
| same, P = 8 | within 2^22 cycles, at the true offset | 1,851,698 cycles, at the true offset; in CI from a nearer offset, 53,109 cycles | `make test-long` (`rsfec_hunt_worst_p8`), `make test` (`rsfec_rf2_hunt_near_p8`) |
| decoder: false lock on clean and noisy all-zero streams and on random bits | never, over at least 20,000 codewords | never, over 20,000 codewords each (2,000 each in CI) | `make test-long` (`rsfec_no_lock_*_long`), `make test` (`rsfec_no_lock_*`, `rsfec_rf4_zero_noisy_p128`) |
| decoder behind the DFE build and the clock recovery, P = 100 and 8, codewords after training | every codeword corrected, monitor counts equal to the errors found on `rx_bits` | every delivered codeword corrected (66 and 74), lock at the true offset, `SYMBOLS` and `BITS` 113 / 113 and 131 / 131 as counted, histogram equal | `make test` (`fec_lane_p100`, `fec_lane_p8`) |
| decoder: ports, status, lock, degraded, irq and registers against its model | all match | all match in every cycle of the 50 CI tests and 4 long tests | `make test`, `make test-long` |
| decoder: `RESTART` written in W with `presetn` low in W + 1, W + 2 or later, from LOCKED and from CONFIRM | lock low from W + 2, HUNT | lock low from W + 2 and HUNT in every case | `make test` (`rsfec_restart_presetn`, `rsfec_restart_presetn_p8`) |
| decoder: `rst_n` low in the cycle after the result that loses lock | no loss counted, no interrupt | `LOCK_LOST` 0 and no interrupt, and with `rst_n` low in R + 2 the loss is counted | `make test` (`rsfec_loss_reset_r0`, `_r1`, `_r2`) |
| `DD_NOW` reaching the slicer with the flagged word of a training restart, and one cycle before and after, both builds, P = 100, 16 and 8 | training ends with the restart word, `STATUS` bit 7 clear from `t_c + 3` | as specified in all three cases, every later word decision-directed | `make test` (`train_dd_now_restart`, `train_dd_now_restart_p16`, `mlse_train_dd_now_restart`, `mlse_train_dd_now_restart_p8`) |
| start-point search with the clamp on equal or crossed inner levels, P = 100 and 16 | the clamp rule, no assertion | first publish (99, 99, 256) and (150, 99, 256) as the rule gives, checker quiet | `make test` (`search_clamp_equal`, `search_clamp_crossed`, `_p16`) |
| synthesis, DFE build, P = 100, 31 taps, observation ports and resets timed | 1882 ps | met, 39 ps to spare by the layout estimate, 1,587,304 cells | `make synth-p100` |
| synthesis, DFE build, P = 8, 31 taps, observation ports and resets timed | 1882 ps | met, 68 ps to spare by the layout estimate, 431,904 cells | `make synth-p8` |
| synthesis, MLSE build, P = 100, 31 taps, MLSE 50/16/16, observation ports and resets timed | 1882 ps | met, 37 ps to spare by the layout estimate, 2,385,163 cells | `make synth-mlse-p100` |
| synthesis, MLSE build, P = 8, 31 taps, MLSE 4/16/16, observation ports and resets timed | 1882 ps | met, 12 ps to spare by the layout estimate, 720,458 cells | `make synth-mlse-p8` |
| synthesis, clock-recovery block, P = 100, resets timed | 1882 ps | met, 12 ps to spare by the layout estimate, 46,177 cells | `make synth-cdr-p100` |
| synthesis, clock-recovery block, P = 8, resets timed | 1882 ps | met, 34 ps to spare by the layout estimate, 7,063 cells | `make synth-cdr-p8` |
| synthesis, decoder, P = 100, buffer on register-file macros, resets timed | 1882 ps | met, 24 ps to spare by the layout estimate, 163,695 cells | `make synth-rsfec-p100` |
| synthesis, decoder, P = 8, resets timed | 1882 ps | met, 20 ps to spare by the layout estimate, 160,466 cells | `make synth-rsfec-p8` |
| paths from `rst_n` and `presetn` in the same eight runs | timed like data, 1882 ps | timed in every run and met by the layout estimate. The reset report (`resets.rpt`, ideal clock and no buffers, so every netlist's latest path shows negative slack there) gives the latest reset path as never the latest path of its netlist: worst `rst_n` to the decoder's monitor counters, -194.5 ps against -206.7 ps on the netlist's latest path at P = 8 | `make synth` |
| layout of each unit alone and of the clock-recovery block at P = 8, WC and BC corners, 1882 ps | every net routed, no router DRC violation, no negative setup or hold slack, a minimum and a maximum delay on every port | met by the seven equalizer units, the clock-recovery block and the eight decoder units (the decoder's buffer on seven register-file macros), the table below | `make pnr` |
| routed netlist of each unit equal to its RTL | proved | proved for the seven equalizer units, the clock-recovery block and the eight decoder units | `make pnr` (`pnr-equiv`) |
| DFE netlist, P = 8, 31 taps, against the model | all match | `gls_smoke_p8` and `gls_reconfig_p8` pass, no difference | `make gls` |
| MLSE netlist, P = 8, 31 taps, MLSE 4/16/16, against the model | all match | `gls_mlse_table_p8` and `gls_mlse_reconfig_p8` pass, no difference | `make gls` |
| `rx_valid`, `pready`, `pslverr`, `los` and `irq` known after reset from X, both resets one and two cycles long | all known | all known in every checked cycle, both netlists and the RTL | `make gls` |
| clock-recovery netlist, P = 8, against the model | all match | `gls_cdr_smoke_p8` and `gls_cdr_p8` pass, no difference in 5,781 and 10,740 compared cycles | `make gls` |
| `pi_code`, `lock`, `pready`, `pslverr` and `irq` of the clock-recovery block known after reset from X, both resets one and two cycles long, then each alone, with an access in the first cycle after each | all known | all known in every checked cycle (1,227 and 1,230 cycles), netlist and RTL | `make gls` |
| decoder netlist, P = 8, against the model | all match | `gls_rsfec_p8` passes, 41 of 46 codewords delivered and equal to the model | `make gls` (`gls-rsfec-p8`) |
| `out_valid`, `lock`, `degraded`, `pready`, `pslverr` and `irq` of the decoder known after reset from X, one- and two-cycle resets, then each alone | all known | all known in about 32,000 checked cycles, netlist and RTL | `make gls` (`gls-rsfec-p8`) |
| DFE and clock-recovery netlists, P = 8, in the closed lane against both models | all match | `gls_lane_track_p8` passes on both netlists and on the RTL, with the same lane figures, no slip | `make gls` (`gls-lane-p8`) |
| RTL lines and branches covered, with the test plan's cover points | 90% | lines 98.4% (3,932 of 3,996), branches 97.4% (3,886 of 3,991), 104 of 104 cover points hit | `make coverage` |
| same, clock-recovery block alone | 90% | lines 99.7% (384 of 385), branches 98.7% (153 of 155) | `make coverage` |
| same, decoder alone, with cover points for every histogram bin, lock transition, word of an error, return distance, solver, error list and a snapshot meeting a codeword's count | 90% | lines 98.1% (656 of 669), branches 98.0% (445 of 454), no exclusion, 53 of 53 decoder cover points hit | `make coverage` |
| deliberate test bugs, each on a copy of the RTL against its test | every row killed or proved equivalent, at most two waived | 120 of 122 killed or proved equivalent, 2 waived as before. Of the rows drawn in the preconditioner and the MLSE search step, four are killed (`precond_edges`, `mlse_search_post_cursor`) and two proved equivalent at their outputs (M120, M125) | `make mutants` |
| decoder proofs at small sizes: no bit lost or duplicated through the gearbox and the buffer, every result from the offset of its 17 words, output in codeword order, no correction of an uncorrectable codeword | proved, each also as concurrent assertions in the simulator | 5 proofs by k-induction at depth 4 at P = 8 and 64 with 4 covers, all pass; the 5 simulator benches pass | `make formal` |
| CI on a clean clone with an empty HOME, 8 cores | half an hour | 1125 s (19 minutes), 6 of 6 stages passed, 316 tests passed and 0 failed, 15 known issues failing as listed, 132 minutes of user time | `.ci/run` (`make ci`) |

The MSE is measured against the transmitted symbols over the last quarter of
each record. The OSNR of each operating-point record is chosen by the rule in
`doc/verification.rst` (the ideal-feedback Wiener receiver at the same taps and
delay has a bit error ratio of 2.4e-4) and written into the record header.
Measured below the Wiener figure means the adapted inner levels and DFE tap do
better than the fixed nominal levels the Wiener path assumes. The threshold
acceptance uses bins of 4 y units and a step limit of 8, and its records are
described in `doc/verification.rst`.

The synthesis, layout, netlist, coverage and CI figures were measured on the
final RTL, with the resets timed in synthesis. Both equalizer builds were
synthesized on it, the five units whose RTL or layout shell changed were laid
out and proved again, and every netlist test of `make gls` ran on the new
netlists. The clock-recovery and decoder rows come from the same RTL of those
blocks.

Cells per unit (`make synth`, units kept as modules):

| unit | DFE, P = 8 | DFE, P = 100 | MLSE, P = 8 | MLSE, P = 100 |
|---|---|---|---|---|
| tme_ingress | 3,183 | 29,599 | 3,127 | 28,197 |
| tme_ffe | 64,031 | 750,450 | 63,864 | 752,784 |
| tme_dfe | 8,192 | 52,704 | | |
| tme_mlse | | | 285,824 | 858,610 |
| tme_slicer | 143,139 | 401,669 | 137,190 | 384,274 |
| tme_adapt | 191,884 | 305,575 | 207,027 | 311,546 |
| tme_mon_csr | 21,166 | 44,736 | 23,182 | 47,236 |
| registers | 70,885 | 198,155 | 110,249 | 359,697 |

Synthesis trades spare time for area, so a met clock ends close to zero slack.
Every synthesis figure above, and the cells per unit, were measured on the
final RTL with `make synth`. The preconditioned LMS is the only change of the
DFE build since its previous synthesis, and the design grew with it from
1,417,204 to 1,587,304 cells at P = 100 and from 367,458 to 431,904 at
P = 8, because the filter works on every sample of the word and the
filtered regressor is 12 bits wide where the plain one is 8.

Layout of each unit alone at P = 8 on ASAP7, 1882 ps, slow (WC) and fast
(BC) corners (`make pnr`, slack in ps, area in um²), on the final RTL of all
three blocks. `tme_adapt`, `tme_dfe`, `tme_slicer`, `tme_mlse` and
`tme_mon_csr`, whose RTL or layout shell changed with the preconditioner and
the MLSE search, were laid out and proved again by `make pnr-tme_<unit>
pnr-equiv-tme_<unit>`, and the other units are unchanged since their layout.
An equalizer unit past 40,000 cells at full size is laid out with its own size
parameters reduced. The decoder's solver and Chien search
have no size parameter and are laid out at their one size:

| unit | parameters | cells after routing | area | WC setup / hold | BC setup / hold | router DRC | nets routed | routed netlist equal to the RTL |
|---|---|---|---|---|---|---|---|---|
| tme_ingress | P = 8, full size | 3,820 | 496 | 189.2 / 28.2 | 1057.8 / 17.1 | 0 | 4,456 of 4,456 | proved |
| tme_ffe | P = 8, 15 taps | 36,353 | 5,151 | 318.2 / 52.1 | 997.2 / 16.7 | 0 | 43,658 of 43,658 | proved |
| tme_dfe | P = 8, full size | 12,266 | 1,780 | 233.6 / 41.0 | 896.4 / 12.8 | 0 | 13,208 of 13,208 | proved |
| tme_mlse | P = 8, 6-bit samples, one block of 8, acquisition and traceback 1 | 45,207 | 6,091 | 613.3 / 52.1 | 1082.2 / 21.6 | 0 | 49,524 of 49,524 | proved |
| tme_slicer | P = 8, 6-bit samples | 155,374 | 21,676 | 35.2 / 42.0 | 650.2 / 13.6 | 0 | 167,584 of 167,584 | proved |
| tme_adapt | P = 8, 15 taps, 2 gradient positions | 81,510 | 11,032 | 58.4 / 51.3 | 826.7 / 20.7 | 0 | 90,446 of 90,446 | proved |
| tme_mon_csr | P = 8, full size | 30,414 | 3,884 | 143.1 / 46.6 | 696.7 / 19.4 | 0 | 32,202 of 32,202 | proved |
| tme_cdr | P = 8, whole block | 7,700 | 1,023 | 149.6 / 32.5 | 866.9 / 17.9 | 0 | 8,611 of 8,611 | proved |
| tme_rsfec_align | P = 8 | 6,075 | 758 | 258.8 / 58.4 | 690.9 / 31.7 | 0 | 6,135 of 6,135 | proved |
| tme_rsfec_syndrome | full size | 25,929 | 3,688 | 518.2 / 65.2 | 1044.1 / 23.8 | 0 | 26,301 of 26,301 | proved |
| tme_rsfec_kes | full size | 68,784 | 8,131 | 716.8 / 75.2 | 1135.1 / 35.0 | 0 | 69,107 of 69,107 | proved |
| tme_rsfec_chien | full size | 50,800 | 6,845 | 480.1 / 39.4 | 1000.9 / 13.6 | 0 | 51,435 of 51,435 | proved |
| tme_rsfec_lock | full size | 263 | 33 | 591.1 / 19.4 | 845.1 / 17.7 | 0 | 290 of 290 | proved |
| tme_rsfec_correct | P = 8, buffer on seven register-file macros | 8,890 | 1,691 | 758.8 / 44.5 | 931.5 / 21.1 | 0 | 9,861 of 9,861 | proved, macros at their pins |
| tme_rsfec_mon | 48-bit counters | 10,720 | 1,361 | 147.1 / 75.3 | 846.2 / 33.4 | 0 | 10,816 of 10,816 | proved |
| tme_rsfec_csr | P = 8, 48-bit counters | 3,085 | 329 | 193.7 / 34.8 | 853.7 / 25.5 | 0 | 4,249 of 4,249 | proved |

The FFE at 31 taps has 64,031 cells and adaptation at full size 191,884, so
both drop to 15 taps, and adaptation to two gradient positions. Adaptation
still has 81,510 cells there, because the preconditioner's solver has no size
parameter. The MLSE
detector is smallest with one 8-symbol block per word, one symbol of
acquisition and of traceback and 6-bit samples. The slicer's histogram bins depend on none of its parameters, so it
stays near 140,000 cells. None of these units has an array over 4,096 bits at
its layout size. `make pnr-macro` lays the MLSE detector out with a 27-symbol
window whose word FIFO maps to two register-file macros; on the RTL before
this release's fixes it reached 98,125 cells with WC setup / hold 570.3 / 45.6
ps, BC 1061.9 / 19.5 ps, no DRC, and the equivalence checker proved it with
the macros compared at their pins. Each unit was laid out on its own, so the
input and output delays of 400 ps on either side of every port are budgets,
not figures from a floor plan of the top.

## Known issues

- The start-point search cannot lock in the 512 cycles after a restart, so
  even at the least hold the first lock comes after about 41,000 to 51,000
  symbols. The least hold moved the lock on `op_g05_d0` from symbol 45,200 to
  50,800, because point 0 is passed over just before the 512 cycles end.
- Without `SEARCH.EN` a relock after a lost lock does not start the step
  schedule again, because only the search loads arm it between commits.
- The one-symbol records pass with 0.48 and 0.59 dB to spare on the
  project's channel and with 0.02 to 0.37 dB on the second filter set
  (`converge_op_rc_d1_c` ends 0.98 dB above). Their symbol error ratios in
  the last quarter stay at 2.4e-3 to 5.3e-3, far above the 5e-4 of the
  ideal-feedback receiver, because the DFE tap of about 0.9 carries each
  decision error into the next slicer input. Started from the Wiener point,
  the same adaptation ends 0.66 to 0.88 dB above on the second filter set,
  so decided feedback takes most of the limit.
- `converge_d1_train`, `converge_d1_train_b` and `converge_d1` are stress
  cases at 34 dB OSNR, where the Wiener bit error ratio at one symbol is about
  3e-2, far below the operating point. They end 7.18, 5.66 and 7.93 dB above.
  The older records start their PRBS from all ones, whose long runs near bit
  2^18 the DC loop follows, which raises their Wiener figure.
- `converge_op_d1_split`: the project's channel at one symbol, sampled at
  the centre of the delay split, ends 0.83 dB above the Wiener MMSE, but the
  PRBS checker loses the lock three times before a lock holds (4 locks).
  Only point 1 of the reset table, fitted on the second filter set, opens
  this eye, and it decides 25% of the symbols of the noiseless record wrongly
  (`tme_start_points.py --check op_g05_d1_split`). A lock taken on it is
  dropped by the relock window before the first trained update reaches the
  datapath, 24 words after the load. The table has no point fitted on this
  channel.
- `converge_op_rc_d1_p16_sps2`: the second filter set at one symbol, at two
  samples per symbol and P = 16, ends 1.01 dB above, with its final taps
  0.29 dB above under ideal feedback. The preconditioner is symbol-spaced, so
  at two samples per symbol it approximates the inverse of the sample
  correlation less closely, and the slowest modes are left further from the
  optimum.
- `converge_op_d0_step4`: the LMS at the largest step of the range, 2^-4,
  without the schedule loses the lock 19 times. With eight gradient
  positions the loop gain at exponent 4 exceeds the stable range of the
  24-word loop whatever the input level (design review PC-4). The documented
  schedule starts at 2^-6.
- `atc_asym_dd_b`, `atc_asym_dd_c` and `atc_asym_short`: without a label,
  the mirrored estimate ends 3 to 6 bins from the ideal threshold. An inner
  level's far side is seen only out to the next threshold, so its mirrored
  tail is cut short.
- `atc_asym_c`: after eight labelled windows of 2^16, `t_0` ends 3 bins from
  the exhaustive error-count optimum (-280 against -268 y units, which decide
  2 and 0 symbols of the record wrongly). Each window moves a threshold toward
  the middle of the lowest stretch of that window's own estimate, and
  `ATC.SMOOTH` has no effect on the search. The two lowest levels of this
  record do not overlap, so each window's estimate is flat across the gap
  between them, and its middle follows the outermost symbols of that window
  alone. A window of 2^16 leaves too few errors near the optimum for that
  middle to lie within two bins of the optimum over the record on every
  record. Windows of 2^18 meet the limit on all seven records of that
  length. On the project's channel the optimum of `t_0` leaves only one or
  two symbols per window on the wrong side even at 2^18 and 2^20, so the
  margin there stays small (2 bins on `atc_asym_w18` and `atc_asym_w20`).
- The MLSE build beats the DFE build only after the bring-up in the
  specification. From the reset settings it loses on `cd_mlse_pam4` (5,152
  against 3,912 decision errors over the record, `mlse_accept` and
  `play_cd_mlse_pam4`), because the reset table has no post-cursor and the
  FFE takes the channel memory first.
- The comparison runs measure the level on a first pass of the record and
  replay the record after `rst_n`. Committed in mid-record after the
  measurement instead (at word 322 of 1,310 in the MLSE build), the MLSE
  build was still converging in the counted half, and `mlse_vs_dfe_op` lost
  172 against 154. That run was made once and is not kept as a test.
- `mlse_vs_dfe_nrz_long_op`: the DFE build, with its levels scaled to the
  received level, is above 1% symbol errors (1,205 of 65,434), so the pair
  cannot pass.
- `mlse_vs_dfe` and `mlse_vs_dfe_nrz_op`: both builds make the same number
  of decision errors over the counted half of `cd_mlse_pam4` (none) and of
  `cd_mlse_nrz_op` (14), so the pairs cannot show the MLSE build ahead.
- `mlse_vs_dfe_strong` and `mlse_vs_dfe_strong_op`: neither build acquires
  `cd_strong_pam4`, and the ideal-feedback Wiener receiver does not reach
  2.4e-4 at any OSNR up to 46 dB, so no operating-point record exists.
  `mlse_vs_dfe_nrz` and `mlse_vs_dfe_nrz_long` make no errors in either build
  at 40 dB and do not separate them.
- The bring-up's quarter post-cursor suits positive post-cursors near a
  quarter. No record with a negative post-cursor is in the suite.
- A labelled histogram keeps its threshold only when its estimate is flat
  over every allowed edge. A valley that is flat over part of the allowed
  range still takes the middle of its lowest run of edges, because holding the
  threshold at the near edge of such a valley stopped `atc_approach` 13 bins
  short of the ideal.
- MLSE start-point search (design review SR-1 to SR-4, none tested): the
  point index names the point loaded, not the load, so after a lost lock the
  words decided with the trained taps still count toward the reloaded
  point's hold, and the relock can take a full pass of the table. Whether
  the words of a new epoch before its first publish count is not specified.
  At P = 8, or in NRZ with `LOCK_RUN` above P, a point can lock on a run
  that the previous point's words built. The table delay is given for PAM4
  only (189 words in NRZ at the product size by the reviewer's model).
- The MLSE table of a start point takes its scale from row 0 of
  `TABLE_INIT`, which gives `g*L_l` only for symmetric outer levels. It
  reaches the detector through the table banks, so at the product size the
  first word decided with a point reaches the slicer 107 to 188 words after
  the load. The search counts the hold only from then, so in the MLSE build
  each point takes that delay plus the hold.
- The DFE proof takes each word's settings from the unit's own selection and
  cuts the tap-times-level products, so those are covered by simulation only.
- The MLSE proof is bounded at depth 15 at P = 8 with one traceback word, and
  its Viterbi arithmetic is replaced by stand-ins, so the arithmetic, longer
  runs and two traceback words are covered by simulation only.
- In the MLSE build the trained error is taken against the table diagonal of
  the reference symbol, `T[r][r] - x_k`, because the slicer receives only the
  diagonal with each word.
- The 21-bit histogram counters cannot saturate within the longest window, so
  their saturation logic is never exercised.
- The PRBS recount of the testbench does not merge a partial-strobe counter
  write that completes just before an `rst_n` pulse and loads after it. No
  test makes such a write.
- The one-cycle reset tests (`irq_power_up`, `irq_power_up_random_init`,
  `mlse_irq_power_up_p8`) run in the simulator only, not in Verilator.
- Two deliberate test bugs are waived with their reasons in `dv/mutants.tsv`.
- The slicer was laid out at 155,374 cells and adaptation at 81,510, past
  the 40,000-cell guide, because no parameter shrinks the slicer's histogram
  bins or the preconditioner's solver.
- The MLSE detector was laid out at the shortest legal window, far from the
  product window, because that is the only setting under 40,000 cells. Only
  `make pnr-macro` puts an array on the register-file macros, and it was run
  on the RTL before this release's fixes.
- The slicer, adaptation and register block were laid out in their DFE-build
  form. Their MLSE-build forms and the whole top were not laid out.
- The early input delay of each unit is taken from the ideal clock while its
  own clock tree is 100 to 250 ps long, so the router pads input paths for
  hold with several hundred to several thousand buffers per unit.
- Clock recovery, acquisition: in the long grid 9 of 160 starts at ±100
  and ±200 ppm end 2^18 symbols with a mean offset of 0.055 to 0.092 UI,
  outside the ±0.05 UI that the tests take for the eye centre, because the
  tracking integrator is still removing the frequency left at lock
  (`lane_acquire_grid_p100`, `_p200`, `_m200`, `_mlse_m200`), measured on
  the final RTL with the specified lock settings.
- Clock recovery, jitter tolerance: 0.2 UI at f_b gives a bit error ratio of
  5.9e-4 over 2^18 symbols against 2.4e-4 (`lane_jitter_tolerance_long`).
  Tracking gains of KP 10, KI 7 and KP 11, KI 8 were worse.
- Clock recovery, jitter transfer: after a change from NRZ to PAM4 under
  traffic, |H| at 10 f_b is 1.05 dB above the loop model, where the code
  moves about 1.3 steps (`lane_jitter_transfer_nrz_long`).
- Clock recovery, writes that can still slip by the host's choice: an
  override held for longer than the frequency offset takes to move half a
  UI, or a `PHASE_OFFSET` change of 64 steps or more made while the loop is
  held and then released, can leave the loop on a neighbouring symbol, as
  `doc/cdr.rst` states. A lowered `MAX_STEP` raises the frequency-limit
  interrupt but is accepted, so the loop slips unless the host raises it
  again.
- Clock recovery, overrides shorter than the specification allows: at
  +120 ppm an override at the current code released after 0.1, 0.2 or 0.3 UI
  of drift returns to the eye centre, but one released after 0.35, 0.4 or
  0.45 UI slips, although `doc/cdr.rst` allows up to half a UI
  (`cdr_override_drift`). The detector's mean error changes sign near a third
  of a UI from the eye centre in this channel at unity taps.
- Clock recovery, random mixes of the writes that the operating rules allow,
  watched for slips throughout: `cdr_stress` slips twice in 1,500 steps
  (cycles 56,459 and 58,454), each a few hundred cycles after an override near
  +120 ppm that left the sampling 0.32 and 0.36 UI from the eye centre, and
  `cdr_stress_p16_sps2` slips 10 times with no hold in progress, on the
  P = 16, 6-bit bench where `cdr_p16_sps2` also slips. Design and model agree
  in both. The wider mix of every code-moving write, also those that can slip,
  is compared with the model alone (`cdr_random_writes`,
  `cdr_random_writes_p16_sps2`).
- Clock recovery: the applied offset steps only in cycles where the code has
  reached its target, so with the frequency near its limit an offset change
  can take long (`STATUS` bit 7 shows it). The NRZ lock thresholds
  (`TME_CDR_LOCK_CFG_NRZ`) must still be written by the host, because the
  reset values are the PAM4 product settings.
- Clock recovery, MLSE build: the modulation reaches the early words about
  101 words after a change, so up to four lock windows after a change are
  judged in the old modulation (`lane_modulation_mlse` keeps lock). The MLSE
  build tracks on the early port only, because the product gains peak
  5.5 dB on its decided port.
- Clock recovery: at the reset `ACQ_CFG` of 16 windows of 256 words the
  half-UI escape comes after about 4,096 words, beyond the 2^18-symbol
  acquisition budget. At P = 128, after the frequency reached its limit, a
  restart did not reacquire within 2^18 symbols, because a restart keeps the
  frequency register.
- The `cdr` bench takes only P, SPS and ADC_W, so the refusal of the decided
  source in the MLSE build is tested in the lane bench only.
- `gls_cdr_smoke_p8` runs `cdr_smoke` at P = 8 with the reset gains, which
  suit P = 100, so the loop slips there. Its loop figures are printed and not
  checked, and the test serves as a comparison of the netlist with the model.
- Two deliberate test bugs in copies of the clock-recovery netlist, an AND
  gate of the timing detector and one of the lock detector each turned into
  an OR gate, pass both netlist tests of the block. Whether they can reach an
  output is not known.

- Decoder: synthesis meets 1882 ps with 24 ps to spare at P = 100 and 20 ps
  at P = 8 (`make synth-rsfec-p100`, `make synth-rsfec-p8`). At P = 100 the
  latest path now runs from `rst_n` through the gate of the output valid into
  the monitor's 48-bit counters, which registering the count strobe would
  remove. At P = 8 it lies in the key-equation solver.
- Decoder: `SLIPS`, `STATUS.STATE` and `STATUS.OFFSET` during the hunt, the
  order of the hunt's offsets and most `PSLVERR` cases are checked against
  the model alone, and whether a codeword of 16 or more errors is truly
  uncorrectable is known only from the model and from re-encoding. After
  `rst_n` every test restarts its stream on a codeword boundary, so a relock
  after `rst_n` always starts at the true offset 0, and the access in the
  first cycle after a reset is always a read.
- Decoder, lane tests: no delivered codeword had more than 5 symbol errors,
  every symbol error was a single bit, and no codeword was uncorrectable, so
  the lane never shows a multi-bit symbol error, an uncorrectable codeword or
  a loss of lock. The hunt there reaches the true offset within 64 trials,
  the runs are at 0 ppm on one record, and the bench is not built in
  Verilator, so it adds no coverage. Its record takes about 90 s and 2 GB to
  make in each CI run.
- Decoder proofs: the buffer proof takes the Chien and lock units' outputs as
  free inputs, the proofs of the buffer and of the offsets take their words
  from a source whose order is assumed and proved separately in the gearbox,
  so "every result from 17 words of one offset" is the join of three proofs.
  The lock rules, the monitor, the registers, the error list and the macro
  form of the buffer are not proved, and there is no P = 8 cover of the
  buffer. Proofs at P = 128 passed once outside `make formal`.
- Decoder layout: the decoder was laid out unit by unit, never whole, so the
  paths between its units are timed only against the port budgets. The
  reset-from-X bench checks that the control outputs are known, not the data
  outputs, which the netlist test compares with the model.

Not run: layout of the whole equalizer top, of the whole decoder or of the
MLSE-build forms of the shared units, the full-size equalizer units at P = 8
past 40,000 cells, layout or netlist simulation at P = 100, netlist
simulation with timing, the MLSE netlist in the closed lane, the decoder's
netlist in the closed lane, and `make ci` on two cores. The layout rows of
all three blocks are from the final RTL. The long lane runs of
`make test-lane-long` (acquisition grid, 2^20-symbol tracking, jitter sweeps
and mask) ran on the final RTL, as did the CI forms of the lane tests.

## Folders

| folder | contents |
|---|---|
| `rtl/` | the RTL and the file lists `tme_edc_dfe.f`, `tme_edc_mlse.f`, `tme_cdr.f` and `tme_rsfec.f` |
| `dv/` | model, testbench, checkers, tests, channel records, proofs, scripts |
| `doc/` | specification, design review, verification notes |
| `syn/` | timing constraints, and the layout config, constraints and flat unit shells in `syn/pnr` |
| `include/` | register headers of the three blocks |
| `tools/` | tool commands and their versions |
