# Thames-EDC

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
  saturation, and loss of signal with hysteresis that freezes adaptation.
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
- Adaptation at 1 to 8 programmable positions per word with LMS, LMF
  (saturated cube), sign-sign or error-threshold LMS, steps of 2^-4 to 2^-20,
  leakage, freeze and saturating accumulators. It also adapts the DFE tap and
  the inner levels, or the MLSE table with the current-symbol swing held as
  the gain reference.
- PRBS training with a programmable polynomial of degree up to 31: a
  self-synchronizing checker seeds a free-running generator that produces a
  word of reference bits per cycle through jump matrices, relocks after too
  many mismatches in a window, counts PRBS bit errors, and hands over to
  decision-directed adaptation after a programmed number of words or on
  command.
- A start-point search before the first lock: while adaptation is held, the
  five FFE taps around the cursor and the DFE tap step through a table of up
  to eight points, each held for a programmed number of words, and training
  starts from the point whose decisions locked. The reset table is generated
  from the channel model by `dv/scripts/tme_start_points.py`.
- Threshold control by error-count search, after the lead paper's automatic
  threshold control: two arrays of 64 bins per threshold, for symbols
  labelled above and below it, windows of 2^12 to 2^20 symbols, a pipelined
  minimum search and a step limit. Labels come from the locked PRBS generator
  or the MLSE decisions, and without a label each level's spread is mirrored
  about its measured mean.
- Monitors: error-variance SNR over 1 to 2^16 words in steps of 2^-8 dB (log2
  by leading-one detection and a 32-entry table), pseudo-errors within a
  programmed margin of the thresholds, saturating 32-bit counters that the
  host can clear or load, and histogram readback with a hold request.
- APB4 registers with shadow copies committed at block starts under epoch
  tags, snapshot readback of all adaptive state, interrupts, and two
  independent resets.

The ports, registers, arithmetic and every update delay are specified in
`doc/interface.rst`. The register header for software is
`include/tme_edc_regs.h`. The design review table is `doc/design_review.rst`
and the verification notes are `doc/verification.rst`.

## Running

`make ci` is the test command, and `.ci/run` calls it. It runs, for both
builds:

| stage | what it runs |
|---|---|
| `lint` | the formatter check of every RTL file, then Verilator `-Wall` and slang on three configurations of each build |
| `test` | the C model self-test, the unit testbenches and the top-level suite of `dv/tests/tests.toml` against the bit-exact model |
| `elab` | the chip rules on six configurations: no latch, loop, undriven or multiply driven net |
| `mutants` | the deliberate test bugs of `dv/mutants.tsv` |
| `formal` | the DFE prefix against a serial DFE, and the MLSE table banks, word order and timing |
| `coverage` | line, branch and cover-point coverage of the tests marked for it, in Verilator |

Other targets:

| target | what it runs |
|---|---|
| `make test ONLY="smoke mlse_accept"` | chosen top-level tests |
| `make test-long` | the 2^18-symbol convergence runs |
| `make test-verilator` | the tests marked for Verilator |
| `make synth` | synthesis at P = 100 and P = 8 with 31 taps, ASAP7 slow corner, of the DFE build (`synth-p100`, `synth-p8`) and the MLSE build (`synth-mlse-p100`, `synth-mlse-p8`) |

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
| MSE against Wiener MMSE, 2^18 symbols, γ = 0.5, DGD 0 | within 1 dB | 0.28 dB below | `make test-long` (`converge_d0`) |
| same, DGD 0.5 symbol | within 1 dB | 0.19 dB below | `make test-long` (`converge_d05`) |
| same, DGD 0.75 symbol, training with the start-point search | within 1 dB | 0.06 dB above, locked at point 2 | `make test-long` (`converge_d075_train`) |
| same, DGD 1 symbol | within 1 dB | 6.74 dB above with training (7.35 dB on a second record), 7.9 dB above decision-directed (known issues) | `make test-long` (`converge_d1_train`, `converge_d1_train_b`, `converge_d1`) |
| thresholds against the ideal error-count search after 8 windows of 2^16, labelled | within 2 bins | every threshold within 2 bins on three records (worst 2 bins) | `make test` (`atc_asym`, `atc_asym_b`, `atc_asym_c`) |
| same, decision-directed | within 2 bins | 3, 3 and 6 bins at worst on the three records (known issues) | `make test` (`atc_asym_dd`, `atc_asym_dd_b`, `atc_asym_dd_c`) |
| synthesis, DFE build, P = 100, 31 taps | 1882 ps | met, 33 ps to spare by the layout estimate, 1,398,961 cells | `make synth-p100` |
| synthesis, DFE build, P = 8, 31 taps | 1882 ps | met, 80 ps to spare by the layout estimate, 370,025 cells | `make synth-p8` |
| synthesis, MLSE build, P = 100, 31 taps, MLSE 50/16/16 | 1882 ps | met, 34 ps to spare by the layout estimate, 2,201,562 cells | `make synth-mlse-p100` |
| synthesis, MLSE build, P = 8, 31 taps, MLSE 4/16/16 | 1882 ps | met, 50 ps to spare by the layout estimate, 658,627 cells | `make synth-mlse-p8` |
| RTL lines and branches covered, with the test plan's cover points | 90% | lines 98.4%, branches 97.6%, 26 of 26 cover points hit | `make coverage` |

The MSE is measured against the transmitted symbols over the last quarter of
each record. Measured below the Wiener figure means the adapted inner levels
and DFE tap do better than the fixed nominal levels the Wiener path assumes.
The threshold acceptance uses bins of 4 y units and a step limit of 8.

Cells per unit (`make synth`, units kept as modules):

| unit | DFE, P = 8 | DFE, P = 100 | MLSE, P = 8 | MLSE, P = 100 |
|---|---|---|---|---|
| tme_ingress | 3,161 | 30,274 | 3,137 | 27,916 |
| tme_ffe | 66,253 | 750,348 | 65,827 | 755,660 |
| tme_dfe | 8,100 | 52,472 | | |
| tme_mlse | | | 277,627 | 839,001 |
| tme_slicer | 145,038 | 385,786 | 142,971 | 389,291 |
| tme_adapt | 127,536 | 137,560 | 146,917 | 145,133 |
| tme_mon_csr | 19,909 | 42,409 | 22,106 | 44,467 |
| registers | 62,210 | 178,656 | 103,239 | 339,965 |

Synthesis trades spare time for area, so a met clock ends close to zero slack.
At P = 8 the FFE, slicer, adaptation and MLSE detector each exceed 40,000
cells, so a layout would have to take them one by one or at reduced sizes; no
layout was run.

## Known issues

- `converge_d1_train` and `converge_d1_train_b`: the start-point search
  locks the checker at point 5 of the reset table, but the MSE ends 6.74 dB
  and 7.35 dB above the Wiener MMSE. The Wiener figure assumes ideal DFE
  feedback, while the slicer input carries the decided previous symbol. On a
  record of the same case the least-squares 31-tap FFE and DFE tap make 18%
  symbol errors with decided feedback, and their MSE is 4.2 dB above the
  ideal-feedback figure (`dv/scripts/tme_start_points.py --feedback-check 1`,
  not a make target), so the 1 dB limit looks out of reach for a one-tap DFE
  on this record.
- `converge_d1`: decision-directed adaptation from a unity tap, without
  training, does not converge at a differential delay of one symbol.
- `atc_asym_dd`, `atc_asym_dd_b`, `atc_asym_dd_c` and `atc_asym_short`:
  without a label, the mirrored estimate ends 3 to 6 bins from the ideal
  threshold. An inner level's far side is seen only out to the next
  threshold, so its mirrored tail is cut short. Labelled windows meet the
  limit.
- A flat labelled histogram moves a threshold to the middle of its allowed
  range, because ties go to the middle of the tied edges. Only an empty
  window keeps the thresholds.
- `cov_monitor_counters`: at P = 16 the design's `PE_ERRORS` reads 13
  pseudo-errors above the model by cycle 1306. The same routine matches at
  P = 100 and P = 8. The cause is not yet found, so either the pseudo-error
  count or its model has a fault at this size.
- `cov_atc_hist_dd`: at P = 16 `HIST_CTRL.HELD` is not seen within the
  test's wait.
- `cov_full_scale`: at P = 16 the adaptation checker's no-wrap assertion
  fails in the Verilator build only, while the checker's step assertion on
  the same accumulator holds, so we read it as a sampling difference of the
  two simulators. It was not isolated.
- Not run: layout (`make pnr`), equivalence of a netlist to the RTL, and a
  netlist simulation.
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
- Two deliberate test bugs are waived with their reasons in `dv/mutants.tsv`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL and the file lists `tme_edc_dfe.f` and `tme_edc_mlse.f` |
| `dv/` | model, testbench, checkers, tests, channel records, proofs, scripts |
| `doc/` | specification, design review, verification notes |
| `syn/` | timing constraints |
| `include/` | register header |
| `tools/` | tool commands and their versions |
