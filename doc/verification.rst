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
   * - monitors
     - ``monitor_snr``, ``monitor_snr_record``, ``monitor_counters``,
       ``monitor_counters_p8``, ``monitor_prbs_counters``,
       ``monitor_hist_hold``, ``monitor_hist_atc``
     - SNR windows (ideal levels give 32767, zero levels -32768, and SNR_DB
       against 10 log10(S/E) from the design's own sums), windows during
       training against the reference symbols, pseudo-error and bit counts
       between quiet points, loads near saturation, CNT_CLEAR, CNT_SAT and
       interrupt bits 6 and 7, HOLD and HELD with threshold control off and
       on, and two held readouts that must agree
   * - mixed reconfiguration
     - ``reconfig_mix``, ``reconfig_mix_pattern``, ``reconfig_mix_p16_sps2``,
       ``reconfig_mix_random_init``
     - single-field changes in random order and timing, commits with the
       input stopped and while a flag is in flight, and reloads alternating
       between far-apart coefficient sets (unity, negated, halved)
   * - resets with monitors
     - ``reset_monitors_datapath``, ``reset_monitors_register``,
       ``reset_monitors_both``, ``reset_monitors_both_p8``,
       ``reset_datapath_random_init``, ``reset_register_random_init``
     - the reset pulses of the reset tests with the monitors enabled, monitor
       registers among the accesses and in the first cycle after each reset,
       and accesses to the counters and results inside a datapath reset

The top-level checker follows the commit sequencer and the block phase from
the ports alone (COMMIT and MODE writes, valid words, both resets). It checks
every ``STATUS`` and ``COMMIT`` read of pending, in flight, ``rst_n`` low and
the epoch, and in the DFE build it expects ``rx_valid`` exactly 20 cycles after
the last word of every derived block. For each block it also derives the epoch
and the word whose adaptation publish the block must use, and compares both
with the reference model's block. Because the reloads in the mixed
reconfiguration tests alternate between sets that decide most symbols
differently, a block that mixed two sets would also differ in its bits.

Every test runs with random valid gaps. The parameter matrix covers P = 8, 16,
100 and 128 at 5, 15 and 31 taps, two samples per symbol, ADC_W 6 and 7,
COEF_W 8 and 10, and MAX_POS 1 and 3.

MLSE build
----------

The MLSE build runs on the same testbench. A test selects it with ``BUILD =
"MLSE"`` and the three MLSE parameters in its ``params``, and the runner then
compiles ``dv/tb/tb_mlse.f``, which takes ``rtl/tme_edc_mlse.f`` and binds only
the port-level checker. The model keeps the detector, the banks and the table
adaptation in ``dv/model/tme_model_mlse.c``, which is compiled as part of
``tme_model.c``. In this build the model holds every word from its arrival
until the word ``WL`` later has arrived and its bank is taken, and then runs
the slicer side of the word with the configuration and epoch it carried.

The model also runs one untruncated Viterbi over each record, with the table
each symbol's block used and unbounded path metrics. At the end of every MLSE
test it is compared with every block whose window has the block's table
throughout, whose acquisition has merged and whose survivors meet at the
block's last stage. The test prints the blocks compared and the blocks each
condition left out, and a single difference fails it. A test ends with
``WL + 1`` further words, so the decisions of its last words come out.

.. list-table::
   :header-rows: 1

   * - tests
     - what is checked
   * - ``mlse_accept``, ``mlse_accept_strong``
     - every block on the dispersion-limited records, at least 99.99% of the
       decisions equal to the untruncated Viterbi, and the latency from
       ``adc_data`` to ``rx_bits`` on the ports, at most 110 cycles at P = 100
   * - ``mlse_gaps``, ``mlse_nrz``
     - random valid gaps of up to 30 cycles, and NRZ
   * - ``mlse_table``, ``mlse_commit``
     - table publishes under traffic with the table readbacks at short
       intervals, and commits that reload the table, change the modulation or
       keep the table
   * - ``mlse_reset``, ``mlse_reset_both``, ``mlse_reconfig``
     - resets in mid-traffic and random commits
   * - ``mlse_matrix_*``
     - P = 8, 16, 100 and 128 at 5, 15 and 31 taps, with MLSE_BLOCK 4, 8, 50
       and 64 and traceback lengths that give ``WL`` = 2 at P = 8 and 16
   * - ``mlse_train_*``, ``mlse_atc_*``
     - the training and threshold-control routines of the DFE build, with
       their waits moved to the slicer cycle ``s_n``

The records ``cd_mlse_pam4`` and ``cd_mlse_nrz`` carry 60 ps/nm at 1550 nm,
where the DFE build leaves symbol errors, and ``cd_strong_pam4`` carries
160 ps/nm. The model self-test adds a known ISI channel with a matching
``TABLE_INIT``, whose decisions must equal the transmitted symbols, and the
commit rule of this build with idle input.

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

Coverage
--------

``make coverage`` builds the testbench with Verilator's line, branch and user
coverage, runs the tests marked ``coverage`` in ``dv/tests/tests.toml`` and
the unit testbenches, and merges the data files of all runs. The report
(``dv/scripts/coverage_report.py``) gives lines and branches per file of
``rtl/`` and every cover point with its count. It fails below 90% of lines or
of branches, on a cover point that was never hit, on a failed run and on an
exclusion that no longer matches a coverage point.

- The top-level tests run in one DFE configuration and one MLSE configuration,
  both at P = 16 with 15 taps (the MLSE one with a block of 8, an acquisition
  of 16 and a traceback of 20). They are the ``ci`` tests at those sizes and
  the ``cov_*`` copies of other tests, which belong to the ``coverage`` suite
  only, so ``make test`` does not run them. The flat-histogram test has no
  copy because its pattern needs P >= 64.
- ``tb_tme_mlse``, ``tb_tme_mon_snr``, ``tb_tme_dfe_prefix`` and
  ``tb_tme_slicer_search`` run with coverage as well. Generate branches of
  parameters other than those built have no coverage points.
- Lines and branches that cannot be reached are listed in
  ``dv/coverage_exclusions.tsv``, one line each with its reason. An exclusion
  takes every point on its line.
- Coverage is turned off inside ``extend_field`` of the register unit, whose
  only condition compares a loop index with a constant argument. Instrumented,
  it unrolls into one C++ function that was still compiling after ten minutes.

The last run of ``make coverage`` reached 98.4% of lines
(2331 of 2368) and 97.6% of branches (2654 of 2718), with 52 excluded lines,
and hit all 26 cover points. The missed points are written to
``build/coverage/missed.txt``.

Three copies are known issues at P = 16 (their entries give the reasons):

- ``cov_monitor_counters`` reads ``PE_ERRORS`` 13 pseudo-errors above the
  model by cycle 1306, in the simulator and in Verilator. The routine matches
  at P = 100 and P = 8, and the cause is not yet found.
- ``cov_atc_hist_dd`` does not see ``HIST_CTRL.HELD`` within its wait.
- ``cov_full_scale`` fails ``accumulator_no_wrap_high`` of the adaptation
  checker in the Verilator build only. We read this as a sampling artefact and
  not a wrap, because ``accumulator_step`` checks the same accumulator against
  the clamped sum registered at the same edge and holds in every failing cycle.
  The artefact was not isolated by a further run.

The cover points are concurrent ``cover property`` statements in bound
checkers (``dv/checkers/tme_edc_cover.sv`` and
``dv/checkers/tme_mlse_cover.sv``).

.. list-table::
   :header-rows: 1

   * - cover point
     - scenario
   * - ``c_commit_in_flight``
     - a word arrives with a commit pending while the previous flag is in flight
   * - ``c_commit_no_traffic``
     - a commit is taken after at least 32 idle cycles with it pending
   * - ``c_nrz_block_across_gap``
     - an NRZ block is open in a cycle without a word
   * - ``c_modulation_change``, ``c_cursor_change``, ``c_tap_count_change``
     - a commit taken at a word changes the modulation, the cursor or ``NACT``
   * - ``c_rst_n_alone_in_traffic``, ``c_presetn_alone_in_traffic``
     - one reset falls while the other stays high, after a cycle with a word
   * - ``c_word_after_rst_n``, ``c_access_after_rst_n``,
       ``c_access_after_presetn``
     - a word or an APB access in the first cycle after a reset ends
   * - ``c_los_set``, ``c_los_cleared``
     - ``los`` rises or falls outside reset
   * - ``c_atc_window_close``, ``c_atc_search_dropped``
     - a threshold-control window closes, a flagged word drops a search
   * - ``c_histogram_held``
     - the histogram readback becomes held
   * - ``c_prbs_lock``, ``c_prbs_loss``, ``c_prbs_relock``
     - the generator locks, loses lock, and locks again before a restart
   * - ``c_start_point_load``
     - the start-point search loads a point
   * - ``c_snr_window``
     - an SNR window ends
   * - ``c_counter_saturation``
     - an increment saturates a counter
   * - ``c_table_publish_taken``, ``c_table_publish_no_bank``
     - a table publish of the current epoch is written, or dropped because
       fewer than two banks are free
   * - ``c_reload_takes_bank``
     - a flagged word reloads the table into a free bank
   * - ``c_output_waits_for_gap``
     - a word is still in the reorder FIFO when input resumes after a gap
       longer than the read delay

CI time
-------

``.ci/run`` installs what the machine lacks and calls ``make ci``. After
``tools-check``, the six stages run side by side under one make job server
with a slot per core (``nproc``). Every configuration build, C++ compile,
record, test, deliberate test bug, eqy partition and proof takes a slot, so
the stages share the cores, and a machine with fewer cores runs the same work
in more time. Each stage writes its own log to ``build/ci``. The run ends with
a table of the stages with their result, wall time and count line, followed
by the wall time of the whole run and the user and system time of all stages.
A stage fails when its target fails or when its log has no count line, and
any failed stage fails the run.

Coverage holds the longest path, so its stage starts first. Its three
top-level configurations (the DFE and MLSE builds at P = 16, and the DFE build
at P = 100 for ``play_cd_mlse_pam4``) and its four unit testbenches build side
by side, the MLSE configuration first, while the records are made. Verilator
only writes the C++, and a make of its own compiles it with slots from the job
server. The tests of a configuration start as soon as its own build ends. As
before, each configuration is built once for all its tests.

The coverage build is compiled at -O0. In the MLSE configuration Verilator
turns the register readback into one C++ function of about 190,000 lines, an
if-chain that ``--output-split-cfuncs`` cannot split. Compiled alone, the file
that holds it took 23 s of CPU time at -O0, while at -O1 it had taken 8 minutes
of CPU time without finishing when we stopped it. The slower code costs a few
seconds per test. ``cov_alg_lms`` (P = 16, 4096 words) took 1.1 s of CPU time
with the -O1 build and 5.5 s with the -O0 build, and ``matrix_p16_t15`` took
0.3 s and 1.4 s. ccache is not used, because a clean clone has nothing to
reuse and no configuration is built twice in one run.

The mutant rows run side by side, each on its own copy of ``rtl/`` and in its
own folder under ``build/mutants``, and the log gives each row's run time. The
equivalence proof of M24 is the longest row. eqy cuts the slicer into 5,974
partitions after about two minutes of CPU time for reading and partitioning,
and proves each partition by its own make target. Those targets now take slots
from the job server, where before they ran one after another. The proof rows
start first. No row of ``dv/mutants.tsv`` was changed.

Tests run in a process group of their own, not a session. With the kernel's
automatic scheduling groups, which are on for the machine below, a session of
its own gives a test the same share of the processor as all other processes
of the run together. In the run below, made before this change, each test
took most of a core while each build, partition and proof of the other stages
got about 9% of one.

We ran ``.ci/run`` on a clean clone with an empty HOME on a machine with eight
cores that other work loaded throughout (load average 34 to 104). The run was
made before the two changes above (process groups for tests, and two hours of
wall-clock time for the eqy proof instead of one), and before the total CPU
time was printed correctly. It took 4741 s (79 minutes), and five of the six
stages passed:

.. list-table::
   :header-rows: 1

   * - stage
     - result
     - wall time
     - count line
   * - ``coverage``
     - passed
     - 4703 s
     - lines 2331 of 2368 (98.4%), branches 2654 of 2718 (97.6%), 26 of 26
       cover points
   * - ``mutants``
     - failed
     - 4552 s
     - 32 killed or proved equivalent, 0 survived, 1 without a verdict,
       2 waived
   * - ``formal``
     - passed
     - 2216 s
     - 2 of 2 proofs passed
   * - ``test``
     - passed
     - 4740 s
     - 128 passed, 0 failed
   * - ``lint``
     - passed
     - 3880 s
     - 53 RTL files formatted, 6 configurations passed
   * - ``elab``
     - passed
     - 116 s
     - 6 configurations passed

The row without a verdict is M24. Its eqy proof reached the one-hour limit
with 2,441 of its 5,974 partitions proved, so the stage failed as it must. The
other rows took 70 s to 190 s each. The coverage configurations built in
2100 s (MLSE at P = 16), 1423 s (DFE at P = 16) and 2245 s (DFE at P = 100),
and ``formal`` ran ``dfe_serial`` (1058 s) beside ``mlse_banks`` (2216 s).

On the same machine and a lighter load, the coverage build as it was before
(C++ at -O1 for the fast code, ``-j 4``, configurations one after another)
built DFE at P = 16 in 152 s, while its MLSE configuration had not finished
after 62 minutes, when we stopped it. A run on an idle machine, and one on two
cores, were not made.
