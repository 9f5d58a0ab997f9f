Reed-Solomon decoder verification
=================================

We verify ``tme_rsfec`` at its ports against the decoder's bit-exact C model
(``dv/model/tme_rsfec_model.c``), which is written from ``doc/rsfec.rst``.
The testbench drives the same input words, resets and APB transfers into the
design and into the model over DPI, and compares every port in every cycle.
The tests and the stream script were written from the specification and the
ports of ``rtl/tme_rsfec.sv`` alone.

Alongside the model, the testbench checks what it can derive from its own
stream, so that a fault shared by the model and the design is still found
where the specification fixes the answer.

Testbench
---------

============================================ ==========================================================
file                                         contents
============================================ ==========================================================
``dv/tb/tb_tme_rsfec.sv``                    top, parameters ``P`` and ``CNT_W``
``dv/tb/tme_rsfec_tb_if.sv``                 port bundle, sized for P = 128
``dv/tb/tme_rsfec_tb_pkg.sv``                stream reader, input driver, APB master, scoreboard
``dv/tb/tme_rsfec_tb_tests_pkg.sv``          test routines, selected by ``+test``
``dv/tb/tb_rsfec.f``                         design list, bound checkers of every unit, testbench
``dv/model/tme_rsfec_check.c``               syndromes, re-encoding and distances over DPI
``dv/scripts/tme_rsfec_stream.py``           stream cases, with their own RS(544,514) encoder
``dv/tests/rsfec.toml``                      test list
============================================ ==========================================================

The input driver sends 2P stream bits in every valid cycle, with no gaps
(``+gaps=0``), random gaps (``+gaps=1``, where a gap of 1 to 4 cycles starts
with a chance of 25% after each word) or periodic bursts (``+gaps=2``, 7
cycles on and 3 off).
Bits are taken from the stream only while ``rst_n`` is high. After ``rst_n``
the stream resumes at the start of the next segment, so the new stream
position 0 falls on a codeword boundary and the decoder can lock again within
a few codewords.

The APB master places one transfer at a time, with 0 to 3 idle cycles or at
a planned cycle. A write for cycle W starts its setup phase in W - 2, and the
test fails if the write does not complete in W.

The scoreboard samples the ports after the falling clock edge. It compares
``out_valid``, ``out_first``, ``out_last``, ``lock``, ``degraded``, ``irq``
and ``prdata`` in every cycle, ``out_data``, ``out_errors`` and
``out_uncorrectable`` in every cycle with ``out_valid``, ``pready`` in every
access cycle and every cycle with ``presetn`` low, and ``pslverr`` at every
completion. Comparison starts before the first clock edge. A cycle watchdog
(``+max_cycles``, set by each routine from its stream length) ends a hung test
with an error.

Stream files
------------

``python3 dv/scripts/tme_rsfec_stream.py --out DIR --case NAME --p P`` writes
``DIR/NAME.str``. The test runner makes the file that a test names in
``stream`` at the test's P and passes it as ``+stream``. The encoder is
systematic with the generator of roots α^0 to α^29 over x^10 + x^3 + 1, and
the script checks its own codewords for zero syndromes before it writes.

A file is plain text. A header gives the case, P, the seed, the offset of the
first codeword, the number of bits and of codewords. Each segment of the
stream follows as one line ``S KIND BITS ERRORS HEX``, where bit i of the hex
number is the i-th bit of the segment in time, then one line ``E K PATTERN``
per erroneous symbol K (the received word is the transmitted one with the
pattern XORed into symbol K) and, for kind M, a line ``O HEX`` with the other
codeword. The kinds are:

- ``B``: bits that are not a codeword (lead-in, inserted bits, zero and random
  streams);
- ``T``: a codeword with 15 or fewer errors, which must be delivered as
  transmitted;
- ``M``: a codeword moved to 15 symbols from another codeword, which must be
  delivered as that codeword with 15 errors;
- ``X``: a codeword with 16 or more errors, whose result the script does not
  decide.

Every case uses a fixed seed. Noise at a bit error ratio of 2.4e-4 is drawn
bit by bit over whole segments.

==================== =========================================================================
case                 contents
==================== =========================================================================
``mix_short``        6 clean codewords, then 40 with 0 to 15 random symbol errors
``mix``, ``mix_2k``  the same with 200 and 2,000
``correct``          the directed correction set of 116 codewords (see ``rsfec_correct_p100``)
``hunt_worst``       5,439 lead bits, then 5,500 codewords, all at 2.4e-4
``hunt_near``        150 lead bits, then 220 codewords, all at 2.4e-4
``zero_*``           2,000 or 20,000 codewords of zeros, clean or at 2.4e-4
``random_*``         2,000 or 20,000 codewords of random bits
``slips``            codewords with 0 to 8 errors and 3, 1 and 40 bits inserted between them
``loss``             runs of 1 to 4 codewords with 40 errors between clean runs
``traffic``          400 codewords with 0 to 15 errors and one with 24 errors in about 20
==================== =========================================================================

Own checks
----------

- Latency. Every ``out_first`` must come exactly 62 cycles after the cycle
  that carried the last bit of a stream codeword. The driver notes that cycle
  for every codeword, so the figure is measured from the stream and not taken
  from the model. Each test prints the smallest and largest latency seen.
- Content. Each delivered word is compared with the transmitted codeword
  (kind T), the other codeword (kind M) or the received word (uncorrectable,
  or ``CORRECT_EN`` low in the result cycle as written on the bus).
  ``out_errors`` must equal the distance to the received word, and status must
  not change within a codeword.
- Codewords. Every output delivered as correctable with correction on is
  re-encoded and its syndromes are computed in ``tme_rsfec_check.c``. Both
  must vanish, and the symbol distance to the received word must equal
  ``out_errors``.
- Continuity. In lock every codeword follows the last delivered one by 5,440
  bits. Where that is no stream codeword, because bits were inserted under
  lock, the received word is rebuilt from the input history and checked the
  same way.
- Delivery. In the stream tests every codeword whose last bit arrives after
  the first delivery must be delivered.
- Lock. The codeword that completes a lock must leave in the cycle ``lock``
  rises, and none may leave in the cycle it falls. A restart written in W must
  drop ``lock`` in W + 2.
- Monitor. Every delivered codeword, snapshot, clear and ``presetn`` is
  recorded, and every snapshot copy that is read (all 22 counters, both
  words) is compared with a replay of that record, with saturation at
  ``CNT_W``. Symbols and bits are taken from the stream, so they are checked
  against the specification's definition and not against the design's count.
- Degraded. The symbol errors of the delivered codewords are summed over
  windows of ``2^WINDOW`` with the settings written on the bus, and
  ``degraded`` is compared with the result in every cycle. Every read of
  ``DEGRADE_LAST`` is checked against the same sums.
- Interrupts. ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``LOCK_LOST`` are followed
  from the ports and the bus. A fall of ``lock`` counts as a loss unless
  ``rst_n`` is low or a restart written in W drops ``lock`` in W + 2. ``irq``
  is compared in every cycle, and every read of ``IRQ_STATUS`` and
  ``LOCK_LOST`` is checked. A loss judged in the cycle before a fall under
  ``rst_n`` is not counted either. The ``rsfec_loss_reset`` tests hold
  ``rst_n`` low for one cycle in R, R + 1 or R + 2, where R is the result
  cycle of the codeword that loses lock.
- Offset. The hunt, stream and slip tests read ``STATUS`` and require
  ``LOCKED`` at the offset of the last delivered stream codeword, and the hunt
  tests also the offset at which the script placed the stream.

Tests
-----

Every test compares with the model in every cycle and runs the own checks
above. Routines are chosen by ``+test`` and listed by their entries in
``dv/tests/rsfec.toml``.

The results below come from one run of every test in the list, CI and long
suites together, on the complete RTL::

   make test ONLY="<the 49 names of dv/tests/rsfec.toml>" TEST_JOBS=3

It took 1 min 55 s of wall time on 3 jobs, including the unit tests that
``make test`` runs first. The 45 CI tests take 148 s of simulator time in
all, and the four long ones 59 s. Each time is that of one simulator run,
compilation included.

.. list-table::
   :header-rows: 1

   * - test
     - P
     - stream
     - gaps
     - suite
     - checks
     - result
   * - ``rsfec_smoke``
     - 100
     - mix_short
     - none
     - ci
     - lock from offset 0, 0 to 15 random errors, every word and status
     - PASS, 2.0 s
   * - ``rsfec_throughput_p8``
     - 8
     - mix_short
     - none
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 3.6 s
   * - ``rsfec_throughput_p8_gaps``
     - 8
     - mix_short
     - random
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 5.5 s
   * - ``rsfec_throughput_p16``
     - 16
     - mix_short
     - none
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 2.8 s
   * - ``rsfec_throughput_p16_gaps``
     - 16
     - mix_short
     - random
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 3.2 s
   * - ``rsfec_throughput_p100``
     - 100
     - mix
     - none
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 2.5 s
   * - ``rsfec_throughput_p100_gaps``
     - 100
     - mix
     - random
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 4.7 s
   * - ``rsfec_throughput_p128``
     - 128
     - mix
     - none
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 3.8 s
   * - ``rsfec_throughput_p128_gaps``
     - 128
     - mix
     - random
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 3.2 s
   * - ``rsfec_latency_p8``
     - 8
     - mix_short
     - bursts
     - ci
     - latency 62 from the stream with periodic bursts, which move the last bit within the words
     - PASS, 3.4 s
   * - ``rsfec_latency_p100``
     - 100
     - mix_short
     - bursts
     - ci
     - latency 62 from the stream with periodic bursts, which move the last bit within the words
     - PASS, 2.1 s
   * - ``rsfec_latency_p128``
     - 128
     - mix_short
     - bursts
     - ci
     - latency 62 from the stream with periodic bursts, which move the last bit within the words
     - PASS, 1.8 s
   * - ``rsfec_throughput_p10_gaps``
     - 10
     - mix_short
     - random
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 4.2 s
   * - ``rsfec_throughput_p126``
     - 126
     - mix
     - none
     - ci
     - every codeword after lock delivered, latency 62, 0 to 15 random errors
     - PASS, 2.8 s
   * - ``rsfec_correct_p64``
     - 64
     - correct
     - bursts
     - ci
     - 0 to 15 errors, 15 in each word, parity, symbols 0 and 543, bursts, all-zero and all-ones, 16 to 30 errors, six miscorrections
     - PASS, 3.9 s
   * - ``rsfec_correct_p100``
     - 100
     - correct
     - none
     - ci
     - 0 to 15 errors, 15 in each word, parity, symbols 0 and 543, bursts, all-zero and all-ones, 16 to 30 errors, six miscorrections
     - PASS, 3.4 s
   * - ``rsfec_correct_p8``
     - 8
     - correct
     - random
     - ci
     - 0 to 15 errors, 15 in each word, parity, symbols 0 and 543, bursts, all-zero and all-ones, 16 to 30 errors, six miscorrections
     - PASS, 5.3 s
   * - ``rsfec_correct_p16``
     - 16
     - correct
     - bursts
     - ci
     - 0 to 15 errors, 15 in each word, parity, symbols 0 and 543, bursts, all-zero and all-ones, 16 to 30 errors, six miscorrections
     - PASS, 4.8 s
   * - ``rsfec_correct_p128``
     - 128
     - correct
     - random
     - ci
     - 0 to 15 errors, 15 in each word, parity, symbols 0 and 543, bursts, all-zero and all-ones, 16 to 30 errors, six miscorrections
     - PASS, 2.9 s
   * - ``rsfec_correct_random_p128``
     - 128
     - mix_2k
     - none
     - ci
     - 2,000 codewords with 0 to 15 random errors
     - PASS, 5.5 s
   * - ``rsfec_correct_random_p16``
     - 16
     - mix_2k
     - random
     - ci
     - 2,000 codewords with 0 to 15 random errors
     - PASS, 15.1 s
   * - ``rsfec_rf1_hunt_worst_p100``
     - 100
     - hunt_worst
     - none
     - ci
     - hunt from offset 5,439 at a bit error ratio of 2.4e-4, lock within 2^19 cycles (at 148,241), STATUS.OFFSET 5,439
     - PASS, 8.6 s
   * - ``rsfec_rf2_hunt_near_p8``
     - 8
     - hunt_near
     - none
     - ci
     - hunt from offset 150 at 2.4e-4, lock within 2^22 cycles (at 53,109), STATUS.OFFSET 150
     - PASS, 4.6 s
   * - ``rsfec_hunt_worst_p8``
     - 8
     - hunt_worst
     - none
     - long
     - hunt from offset 5,439 at 2.4e-4, lock within 2^22 cycles (at 1,851,698), STATUS.OFFSET 5,439
     - PASS, 24.0 s
   * - ``rsfec_rf4_zero_noisy_p128``
     - 128
     - zero_noisy_2k
     - none
     - ci
     - no lock and no output over 2,000 all-zero codewords at 2.4e-4
     - PASS, 3.7 s
   * - ``rsfec_no_lock_zero_clean_p128``
     - 128
     - zero_clean_2k
     - none
     - ci
     - no lock over 2,000 clean all-zero codewords
     - PASS, 2.4 s
   * - ``rsfec_no_lock_random_p128``
     - 128
     - random_2k
     - none
     - ci
     - no lock over 2,000 codewords of random bits
     - PASS, 5.0 s
   * - ``rsfec_no_lock_zero_noisy_long``
     - 128
     - zero_noisy_20k
     - none
     - long
     - as ``rsfec_rf4_zero_noisy_p128``, 20,000 codewords
     - PASS, 12.7 s
   * - ``rsfec_no_lock_zero_clean_long``
     - 128
     - zero_clean_20k
     - none
     - long
     - as ``rsfec_no_lock_zero_clean_p128``, 20,000 codewords
     - PASS, 7.0 s
   * - ``rsfec_no_lock_random_long``
     - 128
     - random_20k
     - none
     - long
     - as ``rsfec_no_lock_random_p128``, 20,000 codewords
     - PASS, 15.2 s
   * - ``rsfec_slips``
     - 100
     - slips
     - random
     - ci
     - 3, 1 and 40 bits inserted under lock, 4 locks and 3 losses, LOCK_LOST 3, final STATUS.OFFSET 44, STATUS reads throughout
     - PASS, 2.7 s
   * - ``rsfec_loss``
     - 100
     - loss
     - none
     - ci
     - runs of 1 to 4 uncorrectable codewords at LOSS_BAD 3 give 2 losses (the codewords in flight relock at once after the first)
     - PASS, 1.3 s
   * - ``rsfec_loss_bad4``
     - 100
     - loss
     - none
     - ci
     - the same at LOSS_BAD 4, 1 loss, LOCK_LOST and IRQ_STATUS
     - PASS, 1.4 s
   * - ``rsfec_loss_bad5``
     - 100
     - loss
     - none
     - ci
     - the same at LOSS_BAD 5, no loss
     - PASS, 1.8 s
   * - ``rsfec_rf5_cut``
     - 100
     - traffic
     - random
     - ci
     - restart 5 words into an output (codeword leaves whole, lock low from W + 2), restart in a result cycle, rst_n for one cycle 7 words into an output
     - PASS, 1.1 s
   * - ``rsfec_reset_rst_n``
     - 100
     - traffic
     - random
     - ci
     - rst_n alone in mid-traffic and in mid-output, a read starting in the first cycle after each
     - PASS, 1.4 s
   * - ``rsfec_reset_presetn``
     - 100
     - traffic
     - random
     - ci
     - presetn alone in mid-traffic and in mid-output with a read held in its access phase, a read in the first cycle after, lock kept
     - PASS, 1.4 s
   * - ``rsfec_restart_presetn``
     - 100
     - mix
     - none
     - ci
     - restart written in W from LOCKED and from CONFIRM at LOCK_GOOD 15, with presetn low in W + 1, W + 2 or later, STATUS in HUNT after it, lock low from W + 2 for three codeword intervals, relock at the reset LOCK_GOOD
     - PASS, 8.3 s
   * - ``rsfec_restart_presetn_p8``
     - 8
     - mix
     - random
     - ci
     - the same at P = 8
     - PASS, 20.3 s
   * - ``rsfec_random_traffic_p100``
     - 100
     - traffic
     - random
     - ci
     - random snapshots, clears, controls, interrupt clears, restarts and both resets under traffic
     - PASS, 3.6 s
   * - ``rsfec_random_traffic_p8``
     - 8
     - traffic
     - bursts
     - ci
     - random snapshots, clears, controls, interrupt clears, restarts and both resets under traffic
     - PASS, 4.8 s
   * - ``rsfec_random_traffic_p128``
     - 128
     - traffic
     - none
     - ci
     - random snapshots, clears, controls, interrupt clears, restarts and both resets under traffic
     - PASS, 2.4 s
   * - ``rsfec_random_init``
     - 100
     - mix_short
     - random
     - ci
     - random start state of the design, then both resets and traffic
     - PASS, 1.7 s
   * - ``rsfec_snapshot``
     - 100
     - traffic
     - none
     - ci
     - snapshot and snapshot with clear in the cycle O of a codeword, one cycle before and after, all 22 counters
     - PASS, 1.3 s
   * - ``rsfec_control``
     - 100
     - traffic
     - random
     - ci
     - CORRECT_EN off in mid-output and on in a result cycle, LOCK_CFG, window and thresholds in mid-codeword, degraded toggling
     - PASS, 2.4 s
   * - ``rsfec_saturate_cnt8``
     - 128
     - traffic
     - none
     - ci
     - CNT_W = 8, every counter against the bench's saturating count (CODEWORDS, SYMBOLS and BITS at 255), then a clear
     - PASS, 2.7 s
   * - ``rsfec_snapshot_cnt32``
     - 100
     - traffic
     - none
     - ci
     - the same at CNT_W = 32, high words 0
     - PASS, 1.7 s
   * - ``rsfec_regs_cnt33_p8``
     - 8
     - -
     - none
     - ci
     - the same at P = 8 and CNT_W = 33
     - PASS, 1.1 s
   * - ``rsfec_regs``
     - 100
     - -
     - none
     - ci
     - reset values, ID and PARAM, refused accesses, byte strobes, 600 random transfers
     - PASS, 1.0 s
   * - ``rsfec_rf3_buffer_p128``
     - 128
     - correct
     - none
     - ci
     - correction stream at P = 128 without gaps
     - PASS, 1.3 s
   * - ``rsfec_rf3_buffer_p8``
     - 8
     - correct
     - none
     - ci
     - correction stream at P = 8 without gaps
     - PASS, 2.2 s

The stream tests also require at least all but 10 of the stream's codewords
to be delivered. The first few are lost to the hunt, because the trials at
the next offsets are already in flight when the first one succeeds (5 to 7
codewords in every run). Between 39 and 2,001 outputs per stream test were
delivered as correctable and checked by re-encoding.

Review rows
-----------

========== ===================================================================
row        tests
========== ===================================================================
RF-1       ``rsfec_rf1_hunt_worst_p100``, ``rsfec_latency_p8``, ``rsfec_latency_p100``, ``rsfec_latency_p128``
RF-2       ``rsfec_rf2_hunt_near_p8``, ``rsfec_rf1_hunt_worst_p100``, ``rsfec_hunt_worst_p8`` (long)
RF-3       ``rsfec_rf3_buffer_p128``, ``rsfec_rf3_buffer_p8``, ``rsfec_throughput_p128``
RF-4       ``rsfec_rf4_zero_noisy_p128``, ``rsfec_no_lock_zero_clean_p128``, ``rsfec_no_lock_random_p128``
RF-5       ``rsfec_rf5_cut``, ``rsfec_reset_rst_n``
========== ===================================================================

Coverage and Verilator
----------------------

The tests marked ``verilator`` (``rsfec_smoke``, ``rsfec_correct_p100``,
``rsfec_rf5_cut``, ``rsfec_snapshot``, ``rsfec_regs``) pass when the testbench
is built with Verilator 5.052 and ``VERILATOR_OPTIONS`` of ``dv/tests.mk``,
through the runner's build mode as ``make test-verilator`` calls it. The
eight tests marked ``coverage`` pass in ``make coverage-top ONLY="..."``,
given the configuration file that ``make coverage`` writes first. We counted
the points of ``rtl/tme_rsfec*.sv`` in the LCOV export of their merged data
ourselves: 655 of 669 lines (97.9%) and 293 of 302 branches (97.0%). The
lowest are ``tme_rsfec_chien_eval`` (26 of 31 lines) and
``tme_rsfec_syndrome`` (51 of 56). The full ``make coverage`` target, its
report script and its exclusions were not run for these figures.

Mismatches
----------

One mismatch between the design and the model was raised while the RTL was
still arriving:

- ``rsfec_snapshot`` and every test that reads ``BITS`` found fewer bit
  errors than the model, for example 128 against 192 after six codewords.
  The testbench's own count from the stream agreed with the model. The cause
  was the bit count of the Chien unit, which lost 16 for an error value with
  8 to 10 ones. It was fixed in the RTL, and the tests pass.

No test fails on the complete RTL, so no test carries a known issue.

Limits
------

- ``SLIPS``, ``STATUS.STATE`` outside ``LOCKED``, ``STATUS.OFFSET`` in the
  hunt, the order of the hunt's offsets and most ``PSLVERR`` cases are
  checked against the model only. The testbench checks ``PSLVERR`` itself in
  eight directed cases.
- For a codeword with 16 or more errors the stream does not say whether a
  codeword lies within 15 symbols. An output marked uncorrectable there is
  checked against the received word and the model, but whether it should
  have been corrected is known only to the model.
- After ``rst_n`` the driver resumes at the next segment, so every relock
  after ``rst_n`` starts at offset 0. Hunts from other offsets are run only
  from the start of a test.
- The access in the first cycle after a reset is always a read.
- P is run at 8, 10, 16, 64, 100, 126 and 128, and ``CNT_W`` at 8, 32, 33
  and 48.
- The latency check assumes the 62 cycles of the specification and would
  flag a design that met the architecture's looser bound of 64.
