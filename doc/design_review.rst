Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. The start-point search, the MLSE bring-up
and the trained error, which changed the plan later, each had a review of
their own. Each finding is a concrete failing case. The table gives the fix and the test or
run that covers it. Tests are the top-level tests of ``dv/tests/tests.toml``
unless another target is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The FFE update used the output minus the target as its error, so a tap
       above its optimum grew until the FFE saturated. A model written from
       the same text would have agreed with the RTL.
     - high
     - The error is target minus slicer input, as in the lead paper, and the
       specification gives every adaptive quantity its own rule and sign.
     - ``alg_lms``, ``alg_lmf``, ``alg_sign_sign``, ``alg_error_threshold``
       (MSE falls toward the Wiener MMSE), ``converge_d0``, ``converge_d05``
       (``make test-long``), and the LMS check of the model self-test
   * - DR-2
     - One output word carried two coefficient sets. In NRZ a swap or commit
       could land on the second word of a block, and in the MLSE build the two
       halves of a word could take different table banks.
     - high
     - A block is one output word, and every switch happens at a block start.
       The detector takes the bank once per block start, and both words of an
       NRZ block use it.
     - ``reconfig``, ``reconfig_seed2``, ``play_clean_nrz``, ``mlse_commit``,
       ``mlse_nrz``, ``mlse_table``; the FFE and slicer checkers assert that
       swaps happen only at block starts, and the detector checker and the
       ``mlse_banks`` proof (``make formal``) that both words of a block use
       one bank
   * - DR-3
     - After ``rst_n`` the cross-word histories held stale data, so a valid
       output could carry X or the first MLSE block could never launch.
     - high
     - Every history that reaches across words is cleared by ``rst_n``, and
       the model starts from the same zeros.
     - ``reset_datapath``, ``reset_both``, ``reset_both_random_init``,
       ``smoke_random_init``, ``mlse_reset``, ``mlse_reset_both``
   * - DR-4
     - A gap in ``adc_valid`` paired decisions with the wrong regressor word
       when stores were delay lines matched in cycles.
     - high
     - The regressor store is a FIFO indexed by word, and every update delay
       is stated as a rule that the model reproduces from time stamps.
     - random valid gaps in every top-level test, ``mlse_gaps`` (gaps of up
       to 30 cycles, so decisions wait for the next word); the adaptation checker's
       FIFO order assertions
   * - DR-5
     - At a differential delay of one symbol and a split of 0.5 the eye is
       closed, and a reference formed from decided bits is worse than the
       decisions.
     - medium
     - The checker only seeds a free-running generator that relocks, and bit
       errors are counted against the generator.
     - ``train_burst``, ``train_relock``; ``converge_d1`` and
       ``converge_d1_train`` are known issues (see R2-1)
   * - DR-6
     - A cursor change dropped or repeated symbols, and re-initialization
       reached the FFE some 25 words after the epoch flag.
     - medium
     - Constant decision delay through an alignment shift of the input
       samples, epoch-tagged publishes, initial values taken at each unit's
       own flag, and the DFE carry reset at a modulation change.
     - ``reconfig``, ``reconfig_seed2``, ``matrix_sps2``
   * - DR-7
     - An MLSE stage with its branch metric and radix-4 compare took 2 to
       3 ns against 1.88 ns.
     - high
     - Branch metrics two cycles ahead, 12-bit path metrics with top-bit
       normalization and an all-pairs compare with one comparator per pair.
     - ``make synth-mlse-p100`` and ``make synth-mlse-p8`` meet 1882 ps;
       ``mlse_accept`` measures 103 cycles of latency
   * - DR-8
     - At P = 8 and 31 taps the FFE, tme_adapt and tme_mlse each exceed
       40,000 cells, so no single layout could pass.
     - medium
     - MLSE window and gradient positions are parameters, and a unit that is
       too large is laid out alone or at reduced size.
     - ``make synth`` cell counts in the README; ``make pnr`` lays out each
       unit alone, the FFE, adaptation and MLSE detector at reduced sizes
   * - DR-9
     - Histogram windows counted 1 to 8 subsampled positions, so the shortest
       window was far longer than 2^12 symbols.
     - medium
     - Every symbol of every word enters the histogram.
     - ``atc_flat``, ``atc_win12``, ``atc_win20`` (the shortest and longest
       windows)
   * - DR-10
     - The MLSE skew buffer and survivor storage are about 110 kbit of flops
       that the plan did not count.
     - low
     - Stated in the storage plan. The detector also keeps about 50 kbit of
       branch-metric pipeline at P = 100 that the plan did not count.
     - ``make synth-mlse-p100`` register count in the README

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - With a differential delay of one symbol, only 44% of decisions from a
       unity tap are right, so a checker seeded from decided bits never locks
       within 2^18 symbols and training never starts.
     - high
     - Before lock, adaptation is held and a table of start points (FFE taps
       around the cursor and the DFE tap) is stepped through, see R3-1.
     - ``search_*`` tests; the checker now locks, but ``converge_d1_train``
       still ends 6.74 dB above the Wiener MMSE and stays a known issue
   * - R2-2
     - Holding ``T[0][0]`` and ``T[3][3]`` fixes only the sum of the two
       response terms, so joint adaptation drifts toward a 1+D target that
       loses 1.8 dB of detection margin.
     - medium
     - Hold the swing ``T[0][3] - T[0][0]`` instead. Both entries take one
       step from the summed gradients of the two branches, so the swing never
       moves.
     - ``mlse_table`` and ``mlse_accept``, which compare every ``TABLE_RB``
       snapshot with the model
   * - R2-3
     - Two MLSE table banks are both in use when a commit follows a table
       publish, so the commit cannot land on its flagged block.
     - medium
     - Three banks, and a publish takes a bank only while another stays free.
     - ``mlse_commit`` (reloads and modulation changes under traffic with
       publishes in flight), the ``mlse_banks`` proof (``make formal``,
       bounded at depth 15), and the detector checker's ownership assertions
   * - R2-4
     - At two samples per symbol an alignment of ``NTAPS-1-c`` symbols changed
       the total delay with the cursor, and a shift after the FIR mixed two
       banks in one word.
     - high
     - Already handled: the specification shifts the input samples by
       ``DS - c`` samples ahead of the FIR, and the regressor uses the same
       samples.
     - ``matrix_sps2`` (cursor changes at two samples per symbol against the
       model), ``reconfig``
   * - R2-5
     - A commit pending behind a flag could load a half-written configuration,
       or the reset values after ``presetn``.
     - high
     - Already handled: shadow writes are refused while a commit is pending,
       and ``presetn`` cancels a pending commit.
     - ``regs_pending`` (shadow writes and GO while pending, presetn cancelling
       a pending commit)

Start-point search review
-------------------------

The first build of training missed the convergence acceptance at one symbol
of differential delay, and the plan gained a start-point search. A review of
the changed plan against the requirements found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - The records sample at the noiseless eye centre with the delay split
       evenly, so at one symbol of delay the channel is about [1/4, 1/2, 1/4].
       A DFE tap cannot remove the precursor, and even an exact postcursor
       cancel leaves over a third of the symbols wrong.
     - high
     - Every start point carries the FFE taps from cursor-2 to cursor+2 as
       well as the DFE tap. The reset table holds least-squares equalizers of
       the channel model at delays of 0.5 to 1 symbol, and the records'
       sampling phase is stated in ``doc/verification.rst``.
     - ``converge_d1_train``, ``converge_d1_train_b``, ``converge_d075_train``;
       the checker now locks at one symbol, but ``converge_d1_train`` stays a
       known issue at about 6.7 dB (see the README)
   * - R3-2
     - A point that halves the levels while ``L_0`` and ``L_3`` stay at their
       registers decides every outer symbol as inner, and one that also
       scales ``L_0`` and ``L_3`` measures the MSE against smaller targets.
     - medium
     - No level scale is built. The points change only FFE taps and the DFE
       tap, so the gain reference stays at its registers and the MSE is
       measured against the nominal levels.
     - ``converge_d1_train``, ``search_last_point``
   * - R3-3
     - During the search, or after a point with a poor eye, ``t_1`` and
       ``t_2`` find their valley at the lowest bin every window and collapse
       onto ``t_0``, after which decision-directed adaptation diverges.
     - high
     - Threshold control skips every held word, and with the search enabled
       each threshold of a window result is clamped between its two adjacent
       level targets.
     - ``search_thresholds``, ``search_none``
   * - R3-4
     - A point's decisions reach the checker 25 words after the point is
       loaded. With a short hold the lock fires while the table is already
       several points further, and training starts from a closed eye.
     - medium
     - A ``HOLD`` with ``(HOLD - 26) * P`` below ``LOCK_RUN`` is refused with
       ``PSLVERR``. Each word carries the index of its point, and a lock loads
       the point of the word that locked.
     - ``search_short_hold``, ``search_regs``, ``search_hold_limit``
   * - R3-5
     - The labelled error-count search in windows of 2^12 symbols misses the
       two-bin limit in 8 to 13% of runs per threshold, because near the
       optimum a window holds about half an error at ``t_0``. Labels also
       vanished when training ended.
     - high
     - Threshold acceptance uses windows of at least 2^16 symbols with a step
       limit of at least 2 bins, both stated with the result. Labels come
       from the PRBS generator whenever it is locked, not only during
       training. The decision-directed estimator is measured against the same
       limit.
     - ``atc_asym``, ``atc_asym_b``, ``atc_asym_c`` (labelled, windows of
       2^16); ``atc_asym_dd``, ``atc_asym_dd_b``, ``atc_asym_dd_c`` and
       ``atc_asym_short`` are known issues; ``atc_label_switch`` and
       ``atc_hist_label_switch`` switch between labelled and unlabelled
       windows

MLSE bring-up
-------------

The MLSE build lost to the DFE build on the dispersion-limited record that it
exists for, and the specification gained a bring-up sequence. A reviewer with
the requirements, the specification, the plan of the change and the channel
records, but not the RTL, checked it with a floating-point model of the
adaptation loop. The first row is the failing case, the R4 rows are the
review's findings and B-2 to B-4 are cases found while testing.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B-1
     - On ``cd_mlse_pam4`` from the reset settings the MLSE build made 5,152
       decision errors against 3,401 for the DFE build, and 827 against 212
       over the second half. The table started without intersymbol
       interference, so the FFE removed the post-cursor long before the
       table, each of whose entries sees one sixteenth of the gradient
       positions, could take it. The detector was left behind a noisy linear
       equalizer.
     - high
     - The bring-up of a dispersion-limited link starts the table as a
       partial response, ``T[i][j] = L_j + b*L_i`` with ``b = 1/4`` without
       an estimate, and the DFE build takes the same ``b`` in ``TAP_INIT``.
     - ``mlse_vs_dfe`` against ``dfe_vs_mlse``
   * - R4-1
     - A quarter table at reset, as first planned, costs errors on links
       without memory. The review's model gave 102 second-half errors on
       ``short_pam4`` against 1 from the memoryless table, and more on
       ``asym_pam4``.
     - medium
     - The reset value of ``TABLE_INIT`` stays without a post-cursor, and the
       partial response is a step of the bring-up for dispersion-limited
       links. The training tests run from the reset table as before.
     - the existing MLSE tests, unchanged, on ``clean_pam4``, ``clean_nrz``
       and ``asym_pam4``
   * - R4-2
     - A post-cursor of the wrong sign or well above a quarter. In the
       review's model a quarter start on a channel with ``h1 = -0.25`` gave
       19,723 second-half errors, and one with ``h1 = 0.6`` gave 16,995.
     - medium
     - The specification says that the quarter start suits positive
       post-cursors near a quarter and that other links need ``b`` from a
       channel estimate.
     - none; no record with a negative post-cursor was added
   * - R4-3
     - A start-point load in the MLSE build sets FFE taps fitted to leave a
       post-cursor for a DFE tap, while the table keeps its values. The
       review's model gave 5.2% to 46.8% symbol errors at the loaded points.
     - medium
     - A load also sets the table to ``g*(L_j + spb*L_i)``, with ``g*L_l``
       taken as row 0 of ``TABLE_INIT`` about the mean of its outer entries,
       and the table follows the publish and bank rules of any update. From
       the reset table the search now locks on ``pmd_g05_d075`` at point 2.
     - ``mlse_search_thresholds_p16``
   * - R4-4
     - ``mlse_vs_dfe_strong`` passed although neither build acquires (61% and
       64% symbol errors), and ``mlse_vs_dfe_nrz`` cannot pass at 0 against 0.
     - medium
     - The comparison now also requires both runs to end below a symbol
       error ratio of 1% over the counted symbols. Both tests are listed
       known issues. No records at the link's operating point were made.
     - ``mlse_vs_dfe_strong``, ``mlse_vs_dfe_nrz`` (known issues)
   * - R4-5
     - The plan's counts of the failing case cover different symbols in the
       two builds (65,620 and 65,520).
     - low
     - Those were from a first version of the routine. Both builds now count
       symbols 65,536 to 130,969 of the record, the routine fails when it
       counted another number, and the runner fails when the ranges differ.
     - ``mlse_vs_dfe*``
   * - R4-6
     - The architecture holds ``T[0][0]`` and ``T[3][3]``, while the
       specification holds the swing ``T[0][3] - T[0][0]``.
     - low
     - The specification keeps the swing. Holding ``T[0][0]`` and
       ``T[3][3]`` was tried and gave the same counts on ``cd_mlse_pam4``
       and ``cd_strong_pam4`` and more errors on ``cd_long_nrz`` (35,775
       against 26,876). R2-2 already replaced the two entries by the swing,
       and only the wording of the plan was left behind.
     - ``mlse_vs_dfe``, ``mlse_vs_dfe_strong``
   * - R4-7
     - With a partial-response table the slicer's level targets are
       ``(1 + b)*L_l``, so the reset thresholds sit off the midpoints and the
       pseudo-error monitor counts more.
     - low
     - The bring-up scales ``THR`` by ``1 + b`` or sets ``ATC_EN``.
     - none
   * - B-2
     - On ``cd_long_nrz`` (100 ps/nm, noiseless eye closed, outer levels at
       ±43 LSB) the MLSE build makes 26,876 decision errors over the second
       half against none for the DFE build. Its errors are high from the
       first 8,192 symbols on, and the table settles on a fit to wrong
       decisions (``T[0][3]`` at 41, ``T[3][3]`` at 90). A memoryless start
       gave 14,970, starts of ``b`` = 0.39 and 0.55 gave 32,771 and 35,206, a
       table held at the quarter start 39,943, and doubling the ingress gain
       in both builds 1,720 against none. With none for the DFE build the
       MLSE build can at best tie on this record.
     - high
     - In NRZ the quarter start sets the four entries in use to 1.25 and
       0.75 of ``L_3`` with their signs, a proper partial response, and all
       four adapt. The start was at the nominal levels, about twice the
       received outer level, and only the swing of row 0 is held. So the FFE
       raised its gain toward that swing while the row-3 entries fell toward
       the signal, and the rows parted (the final table had a row-3 swing of
       207 against 768). The post-cursor was not the cause: the
       ideal-feedback Wiener tap is 0.85, and starts of 0.5 to 0.85 did
       worse in the model driven outside the testbench. In that model the
       agreement with the untruncated Viterbi fell with the windows whose
       survivors had not merged on such tables, to 88% to 96% with 392 to
       1,014 unmerged tracebacks from those starts. The bring-up now scales
       the table start, and the DFE levels and thresholds, by the received
       outer level over ``L_3``. Both builds then make no error over the
       second half, so the record does not separate them, and all seven
       MLSE runs of the comparison agree 100% with the untruncated Viterbi.
     - ``mlse_vs_dfe_nrz_long`` (known issue, 0 against 0)
   * - B-3
     - The comparison records were at 40 dB and not at the operating point.
     - medium
     - Operating-point versions of the four records, at the OSNR where the
       ideal-feedback Wiener receiver has a bit error ratio of 2.4e-4, with
       the NRZ count at one bit per symbol. ``cd_strong_pam4_op`` is beyond
       that receiver's reach (1.37e-2 at 46 dB) and has no record. Before
       the scaled start the PAM4 pair gave 207 against 339 and the NRZ pair
       308 against 14. With its levels scaled by 0.44 the DFE build does
       not acquire ``cd_long_nrz_op`` (2,117 errors), while the model driven
       outside the testbench with nominal DFE levels gives it 101 against the
       MLSE build's 109.
     - ``mlse_vs_dfe_op`` (63 against 86), ``mlse_vs_dfe_nrz_op`` and
       ``mlse_vs_dfe_nrz_long_op`` (known issues)
   * - B-4
     - In NRZ at the operating point the MLSE build loses, 66 against 17 on
       ``cd_mlse_nrz_op``. A branch metric saturates at ``BM_MAX`` when the
       sample lies 256 y units from the entry (``BMS = 6``), which is a third
       of the nominal NRZ swing, so samples near the middle of the eye get
       equal metrics on both branches. A copy of the model without the
       saturation, driven outside the testbench and not a make target, made
       13 on that record and 45 on ``cd_long_nrz_op`` against 109.
     - high
     - In NRZ the distance is halved before it is squared, so the metric
       saturates 512 y units from the entry, beyond the NRZ half spacing of
       384. ``BM_MAX`` and the 12-bit path metrics are unchanged. The MLSE
       build then makes 13 against 17 on ``cd_mlse_nrz_op`` and 55 against
       2,117 on ``cd_long_nrz_op``, and every comparison run still agrees
       100% with the untruncated Viterbi.
     - ``mlse_vs_dfe_nrz_op``, ``mlse_vs_dfe_nrz_long_op`` (known issue for
       the DFE build's count)

Clock-recovery plan review
--------------------------

The clock-recovery block and the equalizer changes after the release were
planned first, and one reviewer worked each case of that plan in a small
behavioural loop model (PMD channel at a split of 0.5 and 0.5 symbol of
delay, unity taps, 28 cycles of loop delay, P = 100). The findings were fixed
in the plan before the specification was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - The detector gives ``E[z] = h_1 - h_-1``, negative when sampling is
       late, and a larger code samples earlier, so adding the proportional
       term closed a positive loop. From 0.02 UI late the phase ran to
       0.29 UI. A model written from the same text would agree with the RTL.
     - high
     - The loop subtracts both terms, and the specification writes the sign
       chain once, from the sample instant to the code.
     - ``lane_sign``, whose expected direction comes from the interpolator
       model, and the sign checks of the model self-test
   * - CR-2
     - Decision-directed Mueller-Müller at unity taps has stable points near
       ±0.4 UI with 46% symbol errors, where 7 of 16 start phases ended, and
       a lock detector on the detector output reported lock there.
     - high
     - Outer-to-outer transitions only in acquisition, lock on the
       slicer-error magnitude, and a half-UI escape when no lock comes.
     - ``lane_acquire``, ``lane_acquire_mlse`` and the acquisition grid of
       ``make test-lane-long``, each checking the final phase against the
       eye centre
   * - CR-3
     - 200 ppm at P = 100 is a 10.6 MHz beat, a decision-directed detector
       averages zero while slipping, and no start phase locked at 50 ppm or
       more. At P = 8 the same offset locks, so small-P tests hide it.
     - high
     - A rotational frequency aid on the early decisions, which have about
       13 cycles of loop delay, with the pull-in stated.
     - ``lane_acquire`` and ``lane_acquire_mlse`` at ±200 ppm, P = 100
   * - CR-4
     - Freeze held phase and frequency, so at 200 ppm a held code walked off
       the eye in 14 cycles, and an equalizer reset of 4 cycles stopped the
       observation words for 22 cycles.
     - medium
     - Holdover: the frequency register adds to the phase every cycle
       through freeze, LOS, override and gaps, and only the loop terms stop.
     - ``lane_track`` (freeze, LOS and a 64-cycle gap at ±200 ppm),
       ``lane_holdover_long_m200``, ``cdr_override_freeze_gap``
   * - CR-5
     - NRZ decisions at ±3 raise the detector gain by 9/5, and gains set for
       2 dB of peaking in PAM4 gave 12.8 dB in NRZ.
     - medium
     - The detector scales its NRZ sum by 9/16.
     - ``lane_jitter_transfer`` and ``lane_jitter_transfer_nrz_long``, the
       NRZ scaling case of the model self-test, ``cdr_nrz``

Clock-recovery specification review
-----------------------------------

The specification written from that plan was reviewed once more by a
reviewer who read only the requirements, the plan and the specification,
and who worked the cases in an integer model of the loop written from the
specification, on a Gaussian-filtered pulse with additive noise. Findings
and what was done:

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CS-1
     - With the first reset step of the frequency aid, 2^16 per word, 200 ppm
       at P = 100 needs at least 1,311 words even with the aid's sign right
       in every word, and its mean was -0.27. No start code locked within
       2^18 symbols.
     - high
     - The reset step is 2^19.
     - ``lane_acquire``, ``lane_acquire_mlse`` and the acquisition grid
   * - CS-2
     - At +100 ppm one 32-word window passed the lock threshold with 63 ppm
       left, the phase moved 0.18 UI in the next window and lock was lost.
       This repeated five times.
     - high
     - Lock needs ``LOCK_RUN`` good windows in a row (reset 4), and the
       frequency aid runs until then. Only bad windows count toward the
       escape.
     - the lock-run cases of the model self-test, ``cdr_acquire``,
       ``lane_acquire``
   * - CS-3
     - At P = 8, four words at 200 ppm move the phase by 0.0064 UI, so the
       frequency aid has no signal and its steps made the frequency wander
       by ±90 ppm. The reset gains are also too small for P = 8.
     - high
     - The operating rules give the gain offset for other P and clear the
       frequency aid below P = 64. Lock and tracking at P = 8 and 16 run
       with those settings.
     - ``lane_track_p8``, ``lane_track_p16``, ``cdr_p8``, ``cdr_p16_sps2``
   * - CS-4
     - The level register followed the signal through LOS and fell toward
       zero, so the first window after 64 cycles of LOS read a ratio of
       about 1 and lock was lost.
     - medium
     - The level register holds while the loop is held.
     - the held-level case of the model self-test, ``lane_track``
   * - CS-5
     - Releasing override after 30 cycles of holdover at 200 ppm left 79
       steps pending, and the code went 49 steps the short way: one slip.
     - medium
     - None in the RTL. The operating rules bound the pending part to half
       a UI and say what happens beyond it. Listed as a known issue.
     - none
   * - CS-6
     - In lock the loop cancels a change of ``PHASE_OFFSET``, and a change
       of 60 steps lost the lock.
     - medium
     - The operating rules say that the offset moves the sampling instant
       only while the loop is held or overridden.
     - none
   * - CS-7
     - ``CTRL.PAM4`` is not tied to the equalizer's epoch, and 12 words of
       the wrong modulation in a window lost the lock.
     - medium
     - The operating rules give the order: freeze the loop across the
       equalizer's modulation change.
     - ``lane_jitter_transfer`` (modulation change under traffic)
   * - CS-8
     - On an open eye with post-cursors of 0.13 the window ratio sat at
       0.35, above the first lock threshold of 0.34, and the loop never
       locked.
     - medium
     - Thresholds raised to 112 and 128 (0.44 and 0.5), which the lock run
       of CS-2 makes safe against a drifting phase.
     - ``lane_acquire`` on the records at 0.5 symbol of delay
   * - CS-9
     - Lowering ``MAX_STEP`` below the frequency in use clips ``F`` without
       the interrupt, and the code slips.
     - low
     - The frequency-limit interrupt is raised whenever the frequency reaches
       its limit, also when a lowered ``MAX_STEP`` clips it.
     - ``cdr_slew_lowered``
   * - CS-10
     - ``KP`` = 15 at P = 128 lets the proportional term pass half a UI and
       act the other way.
     - low
     - A ``KP`` or ``KP_ACQ`` above ``KP_LIMIT`` (the largest k with
       3·P·2^(ADC_W+k) below 2^29) is refused with PSLVERR.
     - ``cdr_kp_limit``, ``cdr_kp_limit_p64``, ``cdr_kp_limit_p128``
   * - CS-11
     - Counted adder levels in cycle c and c + 4 exceed two per stage.
     - low
     - None. Synthesis of the top at P = 100 meets 1882 ps.
     - ``make synth-cdr``
   * - CS-12
     - The specification did not say whether holdover advances in a cycle
       without a word.
     - low
     - Time runs in every cycle, as stated in the operating rules and in the
       interpolator model.
     - ``lane_track`` (64-cycle gap)

Reed-Solomon decoder plan review
--------------------------------

The decoder's plan was reviewed in the same way before its RTL was written.
The five findings changed the solver, the hunt, the gearbox, the buffer depth
and the zero-codeword rule. Tests are those of ``dv/tests/rsfec.toml``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RF-1
     - Two solver iterations per cycle chain two general GF(2^10) multiplies,
       each fed by a discrepancy with about 460 loads, which is about 2.2 ns.
       One iteration per cycle then takes 30 cycles, over a 17-cycle budget,
       and a hunt that waits for each result needs about 592,000 cycles at
       P = 100, over 2^19.
     - high
     - One iteration per cycle in two solvers that take alternate codewords.
       The latency limit is 64 cycles. The hunt does not wait for results,
       because each codeword is a trial at the next offset.
     - ``make synth-rsfec``, ``rsfec_latency_p8``, ``rsfec_latency_p100``,
       ``rsfec_latency_p128``, ``rsfec_rf1_hunt_worst_p100``
   * - RF-2
     - A slip inside a codeword gave a codeword of two offsets, tagged with the
       later one. At P = 8 every trial straddled a slip and failed, so the
       hunt never locked.
     - high
     - The boundary moves only between codewords, and every codeword carries
       the offset latched at its word 0 through its syndromes, key, result
       and status.
     - ``rsfec_rf2_hunt_near_p8``, ``rsfec_rf1_hunt_worst_p100``,
       ``rsfec_hunt_worst_p8`` (long), the offset assertions of
       ``tme_rsfec_align_checker``
   * - RF-3
     - A buffer sized to the end of the Chien pass was rewritten at P = 128
       (word 0 overwritten near T + 39 and read near T + 44), and at P = 8 it
       was one word short.
     - medium
     - The depth runs from the write of word 0 to the read of word 16 and is
       stated for each P, with an assertion that no write reaches an unread
       address.
     - ``rsfec_rf3_buffer_p128``, ``rsfec_rf3_buffer_p8``, the buffer
       assertion of ``tme_rsfec_correct_checker``
   * - RF-4
     - The all-zero rule looked at the received word. At a bit error ratio of
       2.4e-4 about 73% of all-zero trials carry an error, decode as
       correctable and count as good, so a noisy zero stream locked at any
       offset.
     - medium
     - A codeword that decodes to the zero codeword (15 or fewer nonzero
       received symbols) is neither good nor bad.
     - ``rsfec_rf4_zero_noisy_p128``, ``rsfec_no_lock_zero_clean_p128``,
       ``rsfec_no_lock_random_p128``
   * - RF-5
     - ``rst_n`` for one cycle in mid-output, or a restart that drops lock in
       mid-output, cut a codeword after ``out_first``.
     - medium
     - The lock state travels with each codeword, so a restart or a change of
       lock acts between codewords. ``rst_n`` is the only cut, which ends
       with ``out_valid`` low and no ``out_last``.
     - ``rsfec_rf5_cut``, ``rsfec_reset_rst_n``

Trained error review
--------------------

At one symbol of delay on a second filter set the link locked and then lost
lock again and again, because a decision error moved the next slicer input by
about a level spacing and its trained error pushed wrong corrections into the
taps. The specification gained a trained error with the reference symbol in
the DFE feedback, and a reviewer who had no part in the change worked the
first word of a stream, gaps, the ends of training, relocks, NRZ, tap and
level commits in mid-training, P = 8 and 128, two samples per symbol and the
widths of the new sum through it. The one fault found was in the tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TE-1
     - With the trained error put back to decided feedback, or with the
       decision before the word in place of ``r_(-1)``, in a copy of the RTL,
       every training test still passed. Their DFE tap stays near zero, so
       the two feedback terms are equal even where a decision is wrong.
     - medium
     - The training tests also run with ``TAP_INIT`` off zero, in PAM4 and
       NRZ, at P = 8, 16 and 128 and at two samples per symbol.
     - ``train_burst_tap``, ``train_burst_tap_nrz``,
       ``train_burst_tap_sps2``, ``train_relock_tap``, ``train_dd_now_tap``,
       ``train_restart_tap``

Tap step review
---------------

With continuous words from the first cycle after ``rst_n``, the search locked
``op_g05_d05`` at point 0, and during the first stage of the step schedule
(exponent 6) the DFE tap and the FFE tap after the cursor swung in antiphase
with a period of about 90 words and a growing amplitude until the PRBS
checker lost the lock, four times in one run. Both taps cancel the same
post-cursor, so their joint mode moved at the sum of their steps and was
faster than any mode of the FFE alone. The tap now takes half the FFE step
at the same exponent. A reviewer who had no part in the change worked every
``ADC_W``, the tap widths and saturation, ``STEP.TAP`` from 4 to 20 with the
gear offset, ``TAP_INIT`` at its ends, NRZ, training, freeze, reloads and the
MLSE build through it, and computed the rate of every mode of the loop on the
records against the limit of a loop with the 24-word latency.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TS-1
     - The deliberate test bugs M14 and M16 are found by their line numbers,
       and a comment of two lines above the shift moved both, so the mutant
       stage failed.
     - high
     - The comment went to the end of the line.
     - ``make mutants``
   * - TS-2
     - The half step leaves little margin at exponent 6. The modes of the FFE
       alone come within about 15% of the limit, so 12.5% more amplitude at
       the adaptation input makes the loop oscillate and lose the lock again.
       NRZ, whose symbol power is 1.8 times that of PAM4, is above the limit
       at exponent 6 by the same analysis.
     - medium
     - The preconditioned LMS (preconditioner review below) normalizes the
       FFE step by the input power, and both runs now keep the lock.
     - ``converge_op_d05_gain72``, ``converge_op_d1_gain72``
   * - TS-3
     - Every convergence figure in the documents was measured with the full
       tap step.
     - low
     - Measured again on the new RTL.
     - ``make test``, ``make test-long``
   * - TS-4
     - ``atc_asym_c`` ends with ``t_0`` 3 bins from the exhaustive
       error-count optimum over its record (-280 against -268 y units, which
       decide two symbols wrongly and none). Each window moves a
       threshold toward the middle of the lowest stretch of its own estimate,
       and a window of 2^16 leaves too few errors near the optimum for that
       stretch to lie within two bins of the optimum over the record on every
       record. The two lowest levels of this record do not overlap, so each
       window's estimate is flat across the gap between them and its middle
       follows that window's outermost symbols. On the project's channel
       about one or two symbols per window lie on the wrong side at the
       optimum even at 2^18 and 2^20, so the margin of ``t_0`` stays small.
     - medium
     - The acceptance is given at windows of 2^18, which meet the limit on
       all seven records of that length. The miss at 2^16 is listed in the
       known issues.
     - ``atc_asym_w18``, ``_b``, ``_c``, ``_d``, ``atc_asym_rc_w18``, ``_b``,
       ``_c`` and ``atc_asym_w20`` (long suite), ``atc_asym_c`` (known issue)

Preconditioner review
---------------------

On records sampled at the centre of the delay split at one symbol of DGD the
LMS did not reach the optimum in 2^18 symbols, because the received spectrum
has a null near half the baud rate and the 24-word loop bounds the step. The
LMS regressor is now filtered by an inverse of the input correlation taken
from a second-order predictor, estimated over windows of 256 words (see
Preconditioner in ``doc/interface.rst``). A reviewer who had no part in the
change got the requirements and the adaptation section of the specification.
They worked the integer steps of the coefficient computation, the window
sequence, the pairing of the filtered regressor with the error of symbol
m - 2, the stability of the loop at exponents 4 and 6, and two samples per
symbol through it with short Python models, and reported five faults.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PC-1
     - Each coefficient was clamped to 14 bits alone, which can turn the filter
       negative at some frequency. The channel [0.2, 0.6, 0.2] at about 12
       codes RMS gave h = (8191, -8192, 2810), negative at DC, and the LMS at
       the reset step diverged. Full-scale alternating input gave
       (8191, 0, -8192), and an NRZ 1100 pattern drove the prediction error
       below 1.
     - high
     - The prediction error is floored at ``r_0 >>> 10``, and when ``h0``
       would pass its range the other two are scaled with it by
       ``gk / g0``, which keeps the filter non-negative.
     - ``precond_edges``, ``precond_edges_p16_sps2`` (low-level record
       reaches the scaled branch and the response is checked at three
       frequencies), model self-test
   * - PC-2
     - The coefficients lag their input by two windows, and the windows
       counted frozen words. An estimate taken on noise during LOS and used
       after the signal returned diverged at exponent 10, and a commit that
       raises ``GAIN`` raises the loop gain with the power for up to 767 words.
     - high
     - A frozen or flagged word restarts the estimation: it and the next two
       windows use unity, so an estimate never spans a level or
       configuration change.
     - ``precond_restart``, ``precond_restart_p8``
   * - PC-3
     - At two samples per symbol the estimate used only the even samples, so a
       pulse whose even samples fall on the transitions got a filter fitted
       to the weaker phase, and the loop diverged at exponents 6 and 8.
     - high
     - The estimate takes the first eight samples of each word, both phases.
     - ``precond_edges_p16_sps2``, ``converge_op_d05_p16_sps2`` (long suite).
       ``converge_op_rc_d1_p16_sps2`` ends 1.01 dB above (known issue)
   * - PC-4
     - At exponent 4 and eight gradient positions the loop gain exceeds the
       limit of the 24-word loop for every input level, where low-level
       inputs used to be safe.
     - medium
     - None. The plain LMS also diverged at exponent 4 on the reviewer's
       record, and the documented schedule starts at exponent 6. Listed in
       the known issues.
     - ``converge_op_d0_step4`` (known issue, 19 lock losses)
   * - PC-5
     - At a flagged word, positions 0 and 1 paired an error of the previous
       configuration with a regressor of the new one.
     - low
     - The errors of the previous word count as zero for a flagged word.
     - ``gear_commit``, ``reconfig_mix`` (model comparison in every word)

MLSE start-point search review
------------------------------

In the MLSE build a start point's table reaches the detector through the
table banks, up to 188 words after its load at the product size. The point
index now travels with the table, only search words decided with the current
point's own taps and table count toward its hold, and a search word that is
not decided with the point current after it does not lock the checker (see
Start points in the MLSE build in ``doc/interface.rst``). A reviewer who had
no part in the change got the requirements and the specification's sections
on the search, the start points of the MLSE build and the table banks. They
worked the bank timing, losses and relocks, commits, restarts, ``rst_n``,
``POINTS`` 1, ``HOLD`` at ``HOLD_MIN``, NRZ and gaps in ``adc_valid``
through it with short Python models, and reported four faults. None stalls
the search under steady traffic or changes the DFE build. None is fixed in
this release.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - The index names the point loaded, not the load, and publishes after a
       lock keep it while training moves the taps. After a loss at word 500
       with ``HOLD`` 27 and point 3 locked, word 502 reloads point 3, but
       words 503 to 529, still decided with the trained taps, carry index 3
       and count, so word 529 loads point 4 before point 3's own start values
       arrive at words 609 to 690. The relock comes after a full pass of the
       table (word 1,539 instead of 639), and a lock on the trained taps would
       load start values that did not make the decisions.
     - medium
     - None in this release, listed in the known issues. The fix is a tag of
       the load, cleared by any word that adapts and by an FFE reload, that
       a word must carry in both its coefficients and its table to count.
     - none, not tested
   * - SR-2
     - The specification does not say whether words of a new epoch count
       before that epoch's first publish or after the flagged word reloads
       the FFE from ``COEF_INIT``. Counting them lets unity taps after a
       cursor change count and lock; not counting them stops the search from
       ever stepping when commits come every 150 words at ``HOLD`` 64.
     - medium
     - None in this release, listed in the known issues. The tag of SR-1
       settles it.
     - none, not tested
   * - SR-3
     - Words not decided with the current point still add to the checker's
       run, so at P = 8 with ``LOCK_RUN`` 64, or in NRZ with ``LOCK_RUN``
       above P, the first word decided with point Q can lock on a run that
       the words of point Q-1 built. At P = 100 in PAM4 one word's 200 bits
       exceed every legal ``LOCK_RUN``, so the product is not affected.
     - medium
     - None in this release, listed in the known issues. Such a word should
       restart the run after its last bit.
     - none, not tested
   * - SR-4
     - The table delay is given for PAM4 only. In NRZ at the product size
       the reviewer's model gives 189 words, when a block-end word carries
       the load.
     - low
     - None in this release, listed in the known issues.
     - none, not tested

