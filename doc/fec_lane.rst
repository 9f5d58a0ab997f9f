Lane test with the decoder
==========================

The lane test puts ``tme_rsfec`` behind the closed lane. The testbench
``dv/tb/tb_tme_fec_lane.sv`` (file list ``dv/tb/tb_fec_lane.f``) holds the
interpolator and ADC model, the DFE build of ``tme_edc``, ``tme_cdr`` and
``tme_rsfec``, whose ``in_valid`` and ``in_bits`` are wired from ``rx_valid``
and ``rx_bits``. The equalizer, the clock recovery and the decoder are each
compared with their own C model in every cycle, the decoder's model taking the
same ``rx_bits``. The bring-up and the lane monitor are those of the other lane
tests, and the decoder's scoreboard is that of its own testbench.

Record
------

The record ``wf_fec_g05_d0`` is a PAM4 waveform record at the operating point
of ``op_g05_d0`` with no margin (OSNR 33.8 dB, Wiener BER 2.6e-4 in its
header), first-order PMD with a split of 0.5 and no differential delay. It
holds 2^19 symbols:

- symbols 0 to 262,143 are PRBS31, for the clock recovery and the equalizer's
  training;
- symbols 262,144 to 523,263 are 96 codewords of RS(544,514), whose messages
  are random symbols drawn from the case seed;
- the last 1,024 symbols stay PRBS31.

The case key ``payload = "rs"`` with ``training_symbols`` selects this payload
in ``dv/scripts/tme_channel.py``, and every other case is made as before. The
script's encoder is systematic over GF(2^10) with x^10 + x^3 + 1 and the
generator roots α^0 to α^29. Symbol 0 of a codeword is the coefficient of
x^543 and its bit 0 goes first, and two line bits make one Gray-mapped symbol
in ``rx_bits`` order. ``tme_channel.py --rs-self-test`` (also part of
``--self-test``) checks the encoder against ``tme_rsfec_model_decode`` of the
C model: clean codewords decode with no error, and 1 to 15 symbol errors are
corrected with their symbol and bit counts. Making the record takes about 90 s and
2 GB of memory, and a test reuses it from the build folder.

Sequence
--------

The test brings the lane up as a host would:

#. Both resets of all three blocks are released with the equalizer frozen,
   and the decoder's ``rst_n`` stays low.
#. The equalizer gets the training settings of the operating-point bring-up
   (``TRAIN_EN`` and ``HOLD``, ``LOCK_RUN`` 64, ``TRAIN_WORDS`` 1500,
   ``SEARCH`` with 6 points at ``HOLD_MIN``, ``GEAR`` from 2^-4 halving every
   350 words).
#. At 0 ppm the clock recovery locks on the early source.
#. ``CTRL.FREEZE`` is cleared and the settings are committed, so the equalizer
   trains on the PRBS.
#. 32,768 symbols before the first codeword the host writes ``CTRL.DD_NOW``.
#. The decoder's ``rst_n`` is released (see below) and the decoder hunts.
#. The input stops before the first word past the last whole codeword, and a
   snapshot of the monitor is read over APB.

Two things of the record shape the sequence. The codewords must never reach
the equalizer while it trains, because against the PRBS reference every
codeword word would be a burst of errors, and a loss of the PRBS lock before
training ends holds adaptation and restarts the start-point search. The
hand-over comes well before the codewords for that reason. The record is also
played circularly, so its PRBS part comes back after the last codeword, and
the decoder would see it as uncorrectable codewords in lock. The test
therefore checks the first pass only and stops the input before the wrap.

The testbench follows every input word through the equalizer with the record
index of its first symbol (``first_symbol`` and ``tx_symbols`` of the
interpolator model), and finds the lag of ``rx_bits`` once by correlation on
the last PRBS words. Every bit that the decoder takes is then placed in the
record, which gives each codeword's stream position and the true offset.

The decoder's hunt tries offset j with codeword j, so it meets the codewords
at the trial equal to the true offset. Words of 2P bits set that offset in
steps of gcd(2P, 5440), which is 40 at P = 100 and 16 at P = 8. The test draws
a hunt length from 8 to 24 on its seed and releases ``rst_n`` at the word that
puts the true offset at that length or up to one step above it. The hunt
starts 8 to 12 codewords ahead of the codewords, on PRBS, and the true offset
stays below 64.

Checks
------

- Every decoder output cycle equals the C model's (``out_*``, ``lock``,
  ``degraded``, ``irq`` and every APB response).
- Every delivered codeword is the transmitted codeword, with
  ``out_uncorrectable`` low and ``out_errors`` equal to its symbol distance
  from the received word, and re-encodes to itself.
- From the first delivered codeword on, every whole codeword is delivered in
  order, with the latency of 62 cycles.
- ``STATUS`` shows LOCKED with ``OFFSET`` equal to the true offset, and
  ``LOCK_LOST`` reads 0.
- After a snapshot, ``CODEWORDS``, ``CORRECTED_CW``, ``UNCORRECTABLE``,
  ``SYMBOLS``, ``BITS`` and the 17 bins of ``HIST`` equal the counts that the
  testbench finds between ``rx_bits`` and the transmitted codewords over the
  delivered codewords.
- The equalizer and the clock recovery pass the checks of the other lane
  tests (model comparison, slew limit), and the interpolator model slips no
  symbol after the alignment.

A planted error in the testbench's own copy of one received codeword (one bit
flipped, on a copy of the package outside the repository) made the test fail
on ``out_errors`` and on ``CORRECTED_CW``, ``SYMBOLS``, ``BITS`` and two
``HIST`` bins.

Results
-------

``make test ONLY="fec_lane_p100 fec_lane_p8"`` ran both tests (seeds 431 and
432, the P = 8 test with ``GAIN`` 0x13CEAD as in the other lane tests at
P = 8). The offset is the true offset, at which the decoder locked:

.. list-table::
   :header-rows: 1

   * - test
     - offset
     - delivered
     - ``CORRECTED_CW``
     - ``SYMBOLS``
     - ``BITS``
     - ``UNCORRECTABLE``
     - ``rx_bits`` BER
     - result
   * - ``fec_lane_p100``
     - 30
     - 66
     - 49
     - 110
     - 110
     - 0
     - 3.4e-4
     - pass, 13.8 s
   * - ``fec_lane_p8``
     - 28
     - 74
     - 59
     - 130
     - 130
     - 0
     - 3.4e-4
     - pass, 11.7 s

Every count read equals the testbench's, and so do the 17 ``HIST`` bins (bins
0 to 5 hold every codeword in both runs). No delivered codeword held more than
5 symbol errors, and every symbol error was a single bit error, so the record
exercises neither an uncorrectable codeword nor a multi-bit symbol error. The
decoder's model comparison covered 5,638 cycles at P = 100 and 66,430 at
P = 8, and the latency was 62 cycles for every codeword.

Limits
------

- The hunt reaches the true offset within 64 trials. Lock from the worst
  offsets is left to the decoder's own testbench.
- The lane runs at 0 ppm. At a frequency offset the interpolator model drops
  or repeats a symbol whenever its code wraps, which breaks the codeword
  stream, because the testbench has no elastic buffer.
- The clock recovery tracks on the early source, and the test covers one
  record, without differential delay.
- Only the first pass of the record is checked, so the decoder sees no loss
  of lock and no relock here.
- The bench has not been run in Verilator, so it adds no line or branch
  coverage.
