# Thames-EDC

Thames-EDC is an adaptive receive equalizer for one 106 Gb/s PAM4 or NRZ
intensity-modulated, direct-detection optical lane. Every cycle of its single
531.25 MHz clock it takes one word of P symbols of ADC samples (P = 100 at
53.125 GBd), equalizes it with a feed-forward equalizer adapted by the
least-mean 2Nth-order family, decides the symbols with a one-tap speculative
DFE resolved by a parallel prefix, sets its slicer thresholds from a
histogram, and hands 2P Gray-demapped bits per block to the FEC. It is written
in SystemVerilog for ASAP7.

```
 adc_data ──► tme_ingress ──► tme_ffe ──► tme_dfe ──► tme_slicer ──► rx_bits
 adc_valid    DC, gain, LOS   FIR, align   prefix,     error, Gray,     rx_valid
                 │   │        two banks    carry       NRZ pack, ATC,
                 │   │                                 PRBS training
                 │   │            ▲          ▲   ▲          │
                 │   │            │ publishes with epochs    │ decisions, errors
                 │   └──────────► tme_adapt ◄───────────────┘
                 │  regressor     LMS, LMF, sign-sign, error-threshold,
                 ▼  FIFO          DFE tap, levels, leakage, freeze
   los ◄────── tme_mon_csr
 APB4 ◄──────► shadow and active registers, commit, snapshot, irq
```

The DFE build and the MLSE build (`BUILD` = 1, a four-state Viterbi detector
with an adaptive 16-entry table in place of the DFE) ship from one top module.
The start-point search of PRBS training is specified in part and not built. The monitors
(SNR, pseudo-error and bit counters, counter loads, histogram readback
registers) are built, and the slicer side of the histogram readback is tied
to zero until threshold control drives it.

## Features

- Parameters P (8 to 128, even), NTAPS (5 to 31), ADC_W (6 to 8), COEF_W
  (8 to 12), SPS (1 or 2) and MAX_POS (1 to 8). The product build is P = 100,
  31 taps, 8-bit samples, 12-bit coefficients, one sample per symbol.
- Ingress DC removal by a tracking loop on the word sum, digital gain with
  saturation, and loss of signal with hysteresis that freezes adaptation.
- Parallel FIR with overlap across several words, one multiply stage,
  pipelined adder trees, a programmable main cursor at a constant decision
  delay, and two coefficient banks swapped at block starts.
- One-tap PAM4 and NRZ DFE unrolled four ways, with 4-to-4 decision maps
  composed by a Sklansky prefix and a single carry register.
- Adaptation at 1 to 8 programmable positions per word with LMS, LMF
  (saturated cube), sign-sign or error-threshold LMS, steps of 2^-4 to 2^-20,
  leakage, freeze, saturating accumulators, and adaptation of the DFE tap and
  the inner levels.
- MLSE build: the 16-entry table adapts from the error of each branch pair,
  with the swing `T[0][3] - T[0][0]` held as gain reference, and is
  published once per word to the detector's table banks. The regressor FIFO
  is indexed by word, so it follows the detector's variable decision latency.
- PRBS training with a programmable polynomial of degree up to 31: a
  self-synchronizing checker seeds a free-running generator that produces a
  word of reference bits per cycle through jump matrices, relocks after too
  many mismatches in a window, counts PRBS bit errors, and hands over to
  decision-directed adaptation after a programmed number of words or on
  command.
- A start-point search before the first lock: while adaptation is held, the
  FFE taps around the cursor and the DFE tap step through a table of up to
  eight points, each held for a programmed number of words, and training
  starts from the point whose decisions locked. The reset table is derived
  from the channel model by `dv/scripts/tme_start_points.py`.
- Automatic threshold control from 64-bin histograms of every symbol, windows
  of 2^12 to 2^20 symbols, a pipelined valley search with smoothing and a step
  limit.
- APB4 registers with shadow copies committed at block starts under epoch
  tags, snapshot readback of all adaptive state, interrupts, and two
  independent resets.
- Monitors: error-variance SNR over 1 to 2^16 words in steps of 2^-8 dB (log2
  by leading-one detection and a 32-entry table), pseudo-errors within a
  programmed margin of the thresholds, saturating 32-bit counters that the
  host can clear or load, and histogram readback with a hold request.

The ports, registers, arithmetic and every update delay are specified in
`doc/interface.rst`. The register header for software is
`include/tme_edc_regs.h`. The design review table is `doc/design_review.rst`
and the verification notes are `doc/verification.rst`.

## Running

`make ci` is the test command. It runs `lint` (Verilator `-Wall` and slang on
three configurations of each build), `test` (the C model self-test, two unit
testbenches and the top-level suite of `dv/tests/tests.toml` against the
bit-exact model), `elab` (no latch, loop, undriven or multiply driven net)
`mutants` (the deliberate test bugs of `dv/mutants.tsv`) and `formal` (the
proofs listed in `doc/verification.rst`). Other targets:

| target | what it runs |
|---|---|
| `make test ONLY="smoke reconfig"` | chosen top-level tests |
| `make test-long` | the 2^18-symbol convergence runs |
| `make test-verilator` | four tests built with Verilator |
| `make synth` | synthesis at P = 100 and P = 8 with 31 taps, ASAP7 slow corner, of the DFE build (`synth-p100`, `synth-p8`) and the MLSE build (`synth-mlse-p100`, `synth-mlse-p8`) |

The commands of the simulator, synthesis, the router and the equivalence
checker are kept in `tools/`, whose README lists their versions and the step
each runs.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, ADC to bits, PAM4, P = 100 | at most 32 cycles | 20 cycles | `make test` (`smoke`) |
| symbols per word with adaptation on | 100 | 100, no stall | `make test` |
| decisions and coefficients against the model | all match | all match in every passing test | `make test` |
| MSE against Wiener MMSE, 2^18 symbols, γ = 0.5, DGD 0 | within 1 dB | 0.28 dB below | `make test-long` (`converge_d0`) |
| same, DGD 0.5 symbol | within 1 dB | 0.19 dB below | `make test-long` (`converge_d05`) |
| same, DGD 0.75 symbol, training from the start-point search | within 1 dB | 0.06 dB above, locked on table entry 2 | `make test-long` (`converge_d075_train`) |
| same, DGD 1 symbol | within 1 dB | 7.9 dB above decision-directed; with training and the start-point search 6.74 dB above, and 7.35 dB on a second record, locked on entry 5 (known issues) | `make test-long` (`converge_d1`, `converge_d1_train`, `converge_d1_train_b`) |
| thresholds against the ideal error-count search after 8 windows | within 2 bins | t_0 4 bins, t_1 1, t_2 2 (known issue) | `make test` (`atc_asym`) |
| synthesis, P = 100, 31 taps | 1882 ps | met, 5 ps to spare by the layout estimate, 1,185,979 cells | `make synth` |
| synthesis, P = 8, 31 taps | 1882 ps | met, 14 ps to spare by the layout estimate, 287,472 cells | `make synth` |
| synthesis, MLSE build, P = 8, 31 taps, MLSE 4/16/16 | 1882 ps | met, 33 ps to spare by the layout estimate, 657,752 cells | `make synth-mlse-p8` |

The MSE is measured against the transmitted symbols over the last quarter of
each record. Measured below the Wiener figure means the adapted inner levels
and DFE tap do better than the fixed nominal levels the Wiener path assumes.

Cells per unit at P = 8 and P = 100 (`make synth`, units kept as modules):

| unit | P = 8 | P = 100 |
|---|---|---|
| tme_ingress | 3,177 | 29,220 |
| tme_ffe | 65,921 | 750,045 |
| tme_dfe | 8,084 | 52,607 |
| tme_slicer | 76,725 | 211,696 |
| tme_adapt | 125,170 | 133,958 |
| tme_mon_csr | 8,391 | 8,450 |

The MLSE build at P = 8, with MLSE_BLOCK, MLSE_ACQ and MLSE_TB of 4, 16 and
16, has the cells per unit below (`make synth-mlse-p8`). The MLSE build at
P = 100 (`make synth-mlse-p100`) has not been synthesized yet.

| unit | P = 8 |
|---|---|
| tme_ingress | 3,198 |
| tme_ffe | 65,883 |
| tme_mlse | 277,636 |
| tme_slicer | 142,767 |
| tme_adapt | 146,202 |
| tme_mon_csr | 22,031 |

Synthesis trades spare time for area, so a met clock ends close to zero slack.
At P = 8 the FFE, slicer and adaptation each exceed 40,000 cells, so a layout
would have to take them one by one or at reduced sizes; no layout was run.

## Known issues

- `converge_d1`: at a differential delay of one symbol, half of the
  decisions from a unity tap are wrong, so decision-directed adaptation does
  not converge.
- `converge_d1_train` and `converge_d1_train_b`: the start-point search
  locks the checker on entry 5 of the reset table, but the MSE ends 6.74 dB
  and 7.35 dB above the Wiener MMSE. The Wiener figure assumes ideal DFE
  feedback, while the measured slicer input carries the decided previous
  symbol. On a 2^16-symbol record of the same case, the least-squares 31-tap
  FFE and DFE tap make 18% symbol errors with decided feedback, and their MSE
  is 4.2 dB above the ideal-feedback figure (`dv/scripts/tme_start_points.py
  --feedback-check 1`, not a make target), so the 1 dB limit looks out of
  reach for a one-tap DFE on this record.
- `atc_asym`: with strongly asymmetric noise the valley of the smoothed
  histogram sits nearer the level midpoint than the minimum-error threshold,
  so t_0 ends 4 bins from the ideal against a limit of 2.
- The histogram readback reads zero and never shows the bins as held, because the slicer side of its interface is tied
  off in `rtl/tme_edc.sv`.
- Not run: layout (`make pnr`), equivalence of a netlist to the RTL, a
  netlist simulation, and line and branch coverage.
- The DFE proof takes each word's settings from the unit's own selection and
  cuts the tap-times-level products, so those are covered by simulation only.
- The MLSE detector proof is bounded (depth 15 at P = 8), and its Viterbi
  arithmetic is replaced by stand-ins, so the arithmetic and longer runs are
  covered by simulation only.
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
