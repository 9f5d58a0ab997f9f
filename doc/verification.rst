Verification
============

We verify the block against one transaction-level reference model, a
bit-exact C model written from ``doc/interface.rst`` (``dv/model``). The
SystemVerilog testbench drives channel records and register traffic into
``tme_edc`` and into the model over DPI in the same cycles, and compares every
``rx_bits`` block, its cycle, ``los``, ``irq``, every APB response and every
snapshot readback. Expected values never come from the design.

Structure
---------

- ``dv/scripts/tme_channel.py`` makes channel records on fixed seeds with the
  channel model of the thesis, Section 3.2.2 (ASE added to the field in both
  polarizations, square-law detection, chromatic dispersion, first-order PMD
  with split and differential delay), followed by an AFE filter and an ADC
  sampled at a fixed phase. The cases are in ``dv/tests/cases/records.toml``,
  and records are made in the build folder when a test needs them.
- Every record is sampled at the noiseless eye centre, the peak of the pulse
  response that the CDR sees, shifted by the case's ``phase_offset``. The
  differential delay is split evenly about that phase (each principal state
  is delayed by half of it, in opposite directions), so at one symbol of delay
  and a split of 0.5 the sampled channel is about [1/4, 1/2, 1/4] (precursor,
  cursor, postcursor).
- ``dv/scripts/tme_start_points.py`` derives the reset values of the
  start-point table from the same channel model (least-squares equalizers at
  differential delays of 0.5 to 1 symbol, on seeds that no test uses) and
  writes them into ``rtl/tme_pkg.sv``.
- ``dv/tb`` holds the testbench: word driver with random valid gaps, APB4
  driver, scoreboard with a cycle watchdog, and the test routines.
- ``dv/checkers`` holds the bound checker modules with the concurrent
  assertions of every unit and of the top-level ports.
- ``dv/tests/tests.toml`` lists the tests with parameters, seeds and records.
  A test with a ``known_issue`` entry is expected to fail and does not fail
  the suite.
- ``dv/model/tme_wiener.c`` computes the double-precision Wiener MMSE of an
  FFE with one ideal-feedback DFE tap at the same taps and delay, used as the
  convergence reference.

Unit testbenches exist only where the top level reaches a corner poorly: the
DFE prefix (``tb_tme_dfe_prefix``, against a serial DFE at P = 4, 8, 100 and
128), the error-count search of threshold control (``tb_tme_slicer_search``,
allowed edges, margin and ties) and the SNR monitor (``tb_tme_mon_snr``,
windows of 1 to 16 and of 256 words, zero sums and resets, against the
integer rule and within 0.14 dB of the exact ratio). Its stimulus at P = 8
never reaches the clamps of the figure at ±128 dB. The MLSE detector has
``tb_tme_mlse``.

``tb_tme_mlse`` checks one add-compare-select engine against a single trellis
stage over reachable path metrics, and the whole detector at P = 8, 16 and 100
against a behavioural Viterbi (a forward pass with a traceback over each
window) and a cycle model of the table banks. The traffic has random valid
gaps, table publishes of the current and of older epochs, commits that change
the modulation or reload the table, and ``rst_n`` in mid-traffic. Every word
is compared at its slicer cycle: decisions, previous decision, slicer inputs,
levels and tag.

Tests
-----

.. list-table::
   :header-rows: 1

   * - group
     - tests
     - what is checked
   * - smoke and playback
     - ``smoke``, ``smoke_random_init``, ``play_clean_pam4``, ``play_clean_nrz``
     - every block, latency, decisions against the transmitted symbols
   * - adaptation
     - ``alg_lms``, ``alg_lmf``, ``alg_sign_sign``, ``alg_error_threshold``,
       ``step_change``, ``converge_d0``, ``converge_d05``, ``converge_d1``
     - MSE falls toward the Wiener MMSE for every algorithm, and the
       convergence acceptance on the PMD records (long suite)
   * - reconfiguration
     - ``reconfig``, ``reconfig_seed2``, ``commit_cases``, ``matrix_*``
     - commits changing modulation, algorithm, step, tap count and cursor at
       random times, a commit while a flag is in flight, a commit without
       traffic, reload bits, checkpoints of every coefficient
   * - resets
     - ``reset_datapath``, ``reset_register``, ``reset_both``,
       ``reset_both_random_init``, ``snap_reset``
     - each reset alone and both in mid-traffic, a word and an APB access in
       the first cycle after each, random start state
   * - corner cases
     - ``zero_input``, ``full_scale``, ``forced_error``
     - LOS and freeze, saturation without X, the error burst after a forced
       wrong decision
   * - threshold control
     - ``atc_flat``, ``atc_empty``, ``atc_win12``, ``atc_win20``, ``atc_edge``,
       ``atc_approach``, ``atc_nrz``, ``atc_commit``, ``atc_freeze``,
       ``atc_asym``
     - bit-exact thresholds at the shortest and longest windows, flat and
       empty histograms, step-limited approach, NRZ, commits around a window
       close, freeze, and the acceptance against the ideal error-count search
   * - training
     - ``train_lock``, ``train_burst``, ``train_relock``, ``train_dd_now``,
       ``train_nrz``, ``train_restart``, ``train_regs``,
       ``converge_d1_train``
     - lock, a forced error burst during lock, loss and relock, the switch to
       decision-directed by count and by command, NRZ, restarts by commit,
       the PRBS counters against the model and against the record itself
   * - registers
     - ``regs_reset``, ``regs_access``, ``regs_pending``
     - reset values, read and write, byte strobes, illegal values, unmapped
       addresses, shadow writes and GO while a commit is pending
   * - start-point search
     - ``search_last_point``, ``search_none``, ``search_short_hold``,
       ``search_relock``, ``search_commit``, ``search_reset_datapath``,
       ``search_reset_register``, ``search_thresholds``, ``search_regs``,
       ``converge_d1_train``, ``converge_d1_train_b``, ``converge_d075_train``
     - a lock at the last point only, no lock at all with the search wrapping
       and adaptation held, the shortest hold where the lock run ends after
       the next load, relock from the last locked point, commits and each
       reset in mid-search with an access in the first cycle after it,
       thresholds between their levels, and convergence from the reset table
       at 0.75 and one symbol (long suite)
   * - threshold acceptance and labels
     - ``atc_asym``, ``atc_asym_b``, ``atc_asym_c``, ``atc_asym_dd``,
       ``atc_asym_dd_b``, ``atc_asym_dd_c``, ``atc_asym_short``,
       ``atc_label_switch``, ``atc_label_gap``, ``atc_hist_asym``,
       ``atc_hist_dd``, ``atc_hist_label_switch``
     - eight windows of 2^16 symbols on three asymmetric records in labelled
       and in decision-directed mode against the exhaustive error-count
       search, the label source lost and regained in mid-window with and
       without decision-directed windows, and the histogram readback

Every test runs with random valid gaps. The parameter matrix covers P = 8, 16,
100 and 128 at 5, 15 and 31 taps, two samples per symbol, ADC_W 6 and 7,
COEF_W 8 and 10, and MAX_POS 1 and 3.

Formal
------

``make formal`` proves with SymbiYosys, at P = 4, that the decisions, slicer
inputs and carry of ``tme_dfe`` equal a serial DFE over consecutive words. The
proof is unbounded (k-induction, depth 10). It takes each word's tap, levels,
thresholds and modulation from the unit's own selection, so the publish and
swap timing is covered by simulation only, and the tap-times-level products
are cut to free values in their range. The same property runs as concurrent
SVA in the DFE checker during every simulation.

MLSE detector
~~~~~~~~~~~~~

``dv/formal/tme_mlse_formal.sv`` drives ``tme_mlse`` with free words, free
table publishes of any epoch and free commit settings. The environment keeps
to the specification: a block starts at the first word after ``rst_n`` and at
every flagged word, NRZ words alternate between block start and block end, and
a flagged word reaches the detector only after the previous flagged word has
left it. One word, picked freely, is followed from arrival to output. The
harness asserts that:

- no bank is written while it is current or while a word in flight holds it,
  the current bank is one of the three, and the detector's hold counts equal
  the words in flight on each bank,
- a flagged word that reloads the table finds a free bank and takes the bank
  that it wrote, any other block-start word takes the current bank, and a
  block-end word takes the bank of its block start,
- every word leaves once and in input order, with its own tag and bank, and
  nothing leaves that did not arrive,
- the picked word leaves exactly ``WIN + 6`` cycles after the next word
  arrives, whatever the gaps, with the decisions and level output of its own
  symbols and bank.

In the proof the branch metrics and the add-compare-select are replaced by
stand-ins with the same latency (``tme_mlse_metric_abstract.sv`` and
``tme_mlse_acs_abstract.sv``). The metric stand-in passes the two low bits of
each symbol, mixed with entry 0 of the bank read in that cycle, and every
survivor of the add-compare-select stand-in is the previous stage's label.
Launch, path registers, traceback, reorder chains, word FIFO and banks are the
RTL's own. The picked word's decisions must then equal its own labels, and a
wrong word, lane or bank, or a bank written under a window, changes them. The
Viterbi arithmetic is left to simulation.

The same properties run as concurrent SVA in ``tme_mlse_checker`` during the
detector's unit testbench: hold counts against the words in flight, the bank
of every block-start, block-end and leaving word and of every lane launch,
word order and the exact output cycle. The decision labels exist only in the
proof. In simulation the testbench compares every decision with its own
Viterbi model.

Proofs
~~~~~~

``make formal`` runs each proof in its own folder under ``build/formal`` and
fails when a proof fails or ends undecided. The run times below were measured
by ``make formal`` on a shared machine with eight cores and a load average of
about 19, and took 341 s in all. The bounded proof runs faster on a quieter
machine.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - result
     - run time
   * - ``dfe_serial``
     - ``tme_dfe``, P = 4, ADC_W = 6
     - unbounded, k-induction of depth 10
     - 79 s
   * - ``mlse_banks``
     - ``tme_mlse``, P = 8, MLSE_BLOCK = 2, MLSE_ACQ = 1, MLSE_TB = 1,
       ADC_W = 6
     - bounded, depth 15 from reset
     - 262 s

The MLSE proof is bounded. In 15 cycles from reset at most the first three
words leave the detector, so the proof covers the first bank releases and the
publishes and reloads around them, but no state that only a longer run or a
long gap reaches. The harness also holds the
invariants that an unbounded proof needs (the word FIFO and the launch history
against the shadow of words in flight, the hold counts and the reorder chain),
and its ``prove`` task runs k-induction at MLSE_BLOCK = 4. The base case
passes to depth 14, but the induction step gave no answer within five minutes,
so that task is not part of ``make formal``.

Applied to copies of the RTL, each of these deliberate faults makes the
bounded proof fail: a publish that ignores the hold counts, a block-end word
that takes the current bank, a word FIFO read one cycle early, a reorder chain
that is bypassed, a hold count released on the arriving word's bank, and a
publish that takes the last free bank.

Deliberate test bugs
--------------------

``dv/mutants.tsv`` holds twenty-nine deliberate test bugs, one line each, drawn
with ``shuf`` across the units (half in control logic) by
``dv/scripts/mutants.py``, with the test that catches each. ``make mutants``
applies each to a copy of ``rtl/`` and runs its test. One row is proved
equivalent by an eqy run (``dv/formal/tme_slicer_equiv.eqy``, at P = 4, with
threshold control and training as black boxes because both copies share those
modules unchanged), and two rows are waived with their reasons in the table.
The same eqy setup finds the waived NRZ padding fault not equivalent, so the
proof can fail.
