Thames-EDC interface specification
==================================

Thames-EDC equalizes one IM/DD optical lane. It takes one word of P symbols per
cycle of a single clock, runs a feed-forward equalizer (FFE) with adaptation,
decides the symbols with a one-tap speculative DFE (DFE build) or a four-state
MLSE (MLSE build), and hands 2P Gray-demapped bits per block to the FEC. The
datapath never stalls and has no backpressure.

This document is what verification works from. Every number and rule that the
reference model needs is given here once. Where two requests meet on one
register or resource in one cycle, the outcome is stated.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - product
     - meaning
   * - ``P``
     - 8 to 128, even
     - 100
     - symbols per word
   * - ``NTAPS``
     - 5 to 31
     - 31
     - FFE taps built
   * - ``ADC_W``
     - 6 to 8
     - 8
     - sample width
   * - ``COEF_W``
     - 8 to 12
     - 12
     - FFE coefficient width
   * - ``SPS``
     - 1 or 2
     - 1
     - samples per symbol
   * - ``MAX_POS``
     - 1 to 8
     - 8
     - gradient positions built
   * - ``BUILD``
     - DFE or MLSE
     - DFE
     - decision unit

Derived quantities used below:

- ``NS = P*SPS`` samples per word.
- ``Y_W = ADC_W + 4`` is the width of the FFE output, the levels and the
  thresholds. Their unit (one "y unit") is a quarter of one ADC code, so
  ``YF = 2`` fraction bits.
- ``X_W = Y_W + 1`` is the width of the slicer input.
- ``CF = COEF_W - 2`` fraction bits in an FFE coefficient, so unity is
  ``2**CF``.
- ``B_W = 10`` and ``BF = 9`` for the DFE tap, so the tap lies in [-1, 1).
- ``AF = 20`` fraction bits below the LSB of every adaptive quantity.
- ``DS = SPS*floor((NTAPS-1)/SPS)`` is the FFE decision delay in samples and
  ``DSYM = DS/SPS`` the same delay in symbols.

The MLSE build is specified in its own section below.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 531.25 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous datapath reset, active low
   * - ``presetn``
     - in
     - 1
     - synchronous register reset, active low
   * - ``adc_data``
     - in
     - ``NS*ADC_W``
     - two's complement samples, sample ``i`` in bits ``[i*ADC_W +: ADC_W]``,
       earliest in the lowest lane
   * - ``adc_valid``
     - in
     - 1
     - a word is present
   * - ``rx_bits``
     - out
     - ``2*P``
     - Gray-demapped bits, earliest bit in bit 0
   * - ``rx_valid``
     - out
     - 1
     - a block is present
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``los``
     - out
     - 1
     - loss of signal
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``obs_early_valid``
     - out
     - 1
     - an ingress word is on ``obs_early_samples``
   * - ``obs_early_samples``
     - out
     - ``NS*ADC_W``
     - ingress output word, see observation ports
   * - ``obs_valid``
     - out
     - 1
     - a decided word is on ``obs_samples``, ``obs_decisions`` and ``obs_pam4``
   * - ``obs_samples``
     - out
     - ``NS*ADC_W``
     - ingress output word of the decided word
   * - ``obs_decisions``
     - out
     - ``2*P``
     - the word's symbols as level indices
   * - ``obs_pam4``
     - out
     - 1
     - the word was decided in PAM4

Timing convention
-----------------

A word "at cycle t" is present on ``adc_data`` with ``adc_valid`` high during
cycle t and is sampled at the clock edge that ends cycle t. The word arriving
at cycle ``t_n`` is word n. Every fixed delay below is counted in cycles from
``t_n``. A register written by an APB transfer that completes at cycle
``t_w`` holds the new value from cycle ``t_w + 1``.

The pipeline positions of a word are fixed:

.. list-table::
   :header-rows: 1

   * - point
     - cycle
   * - ingress output (FFE input, regressor store)
     - ``t_n + 3``
   * - FFE output (DFE input)
     - ``t_n + 11``
   * - DFE output (slicer input)
     - ``t_n + 17``
   * - decisions and errors to adaptation
     - ``t_n + 18``
   * - ``rx_bits`` for a block that ends with word n
     - ``t_n + 20``
   * - adaptation state after word n published
     - ``t_n + 26``

So the latency from ``adc_data`` to ``rx_bits`` is 20 cycles in PAM4. In NRZ
it is 20 cycles from the second word of the block.

Blocks
------

A block is what one ``rx_bits`` word carries. In PAM4 a block is one input
word. In NRZ each symbol gives one bit, so a block is two consecutive valid
words and ``rx_valid`` is asserted once per two words. The first valid word
after ``rst_n`` and the first word of every configuration epoch start a block.
In NRZ the words then alternate between block start and block end, whatever
the gaps between them.

Every switch of configuration or of adaptive state happens at a block start.
No block is produced with two configurations or two sets of coefficients,
taps, levels or thresholds.

Datapath arithmetic
-------------------

All shifts written ``>>>`` are arithmetic (floor toward minus infinity).
``sat_W(v)`` clamps ``v`` to the signed range of W bits. ``sgn(v)`` is +1,
0 or -1.

Ingress
~~~~~~~

Let ``a_i`` be the raw samples of word n and ``sum_n`` their sum.

- The DC estimate ``dc`` is a signed register of ``ADC_W + 17`` bits with 16
  fraction bits, zero after ``rst_n``. Word n uses the value after words up to
  n-1. After word n, when ``DC_EN`` is set::

      dc = sat(dc + (((sum_n << 16) - NS*dc) >>> DC_SHIFT))

  When ``DC_EN`` is clear in the word's configuration, the word uses a DC
  value of zero and ``dc`` is cleared after it.
- ``dc_int = (dc + 2**15) >>> 16``.
- Each output sample is ``u = sat_ADC_W((((a - dc_int) * GAIN) + 32) >>> 6)``
  with ``GAIN`` unsigned and 6 fraction bits.
- Loss of signal counts the raw samples with ``|a| >= LOS_MAG`` over a window of
  ``LOS_WIN`` valid words. When a window closes with a count below
  ``LOS_ASSERT`` the ``los`` state is set, and at or above ``LOS_DEASSERT`` it is
  cleared. Otherwise it is kept. A count below ``LOS_ASSERT`` sets the state
  even when it is at or above ``LOS_DEASSERT``. The state is 0 after
  ``rst_n``. The first word after ``rst_n`` and every flagged word start a new
  window.
- Every word carries a freeze tag, set when the ``los`` state after that word
  (including a window that closes with it) is set or when ``CTRL.FREEZE`` is set
  during cycle ``t_n``. The ``los`` port shows the state from cycle
  ``t_n + 3`` of the word that changed it.

Level monitor
~~~~~~~~~~~~~

The ingress level monitor gives the host the mean magnitude of the ingress
output, from which it takes the received level (see the bring-up of the MLSE
build). Only the on-time samples count, output sample ``SPS*p`` of the word
for symbol p, because at two samples per symbol the other samples lie on the
transitions. With ``u_i`` the output samples of word n, the monitor forms for
every counted word::

    W_n = sum over p of |u_(SPS*p)|

A window is ``2**WIN`` consecutive counted words, where ``WIN`` is
``LEVEL_MON_CFG.WIN`` (0 to 12). When the window's last word j is counted, the
sum ``S`` of its ``W_n`` gives::

    MEAN = (4*S) >>> WIN

``MEAN`` is the mean of ``W_n`` over the window in y units, so ``MEAN/P`` is
the mean magnitude of an on-time sample in y units, and ``MEAN/(4*P)`` in ADC
codes. The block holds no divider, and the host divides by P. ``MEAN`` is
below ``2**17`` for every legal build.

- Word n is counted in cycle ``t_n + 5`` under ``LEVEL_MON_CFG`` as it stands
  in that cycle. While ``EN`` is clear no word is counted and the partial
  window is dropped.
- Every valid word is counted, frozen, flagged or not, and whatever the
  ``los`` state. A gap in ``adc_valid`` neither counts nor ends a window. A
  commit does not restart the monitor, so a window across a commit that
  changes ``GAIN`` or ``DC`` holds words of both settings.
- ``LEVEL_MON_CFG`` is not a shadow register and takes effect at once. A write
  to it that completes in cycle ``t_w``, or ``presetn`` low in cycle ``t_w``,
  restarts the monitor. The window in progress is dropped, also when its last
  word is counted in cycle ``t_w``, and ``LEVEL_MON`` is cleared at the end of
  cycle ``t_w``, where a result due in the same cycle is dropped. Words counted
  from cycle ``t_w + 1`` start a new window. A write restarts the monitor even
  when it leaves both fields unchanged. The first result with ``VALID`` set
  after a write therefore comes from words counted wholly under the written
  settings, and a change in mid-window never mixes two exponents.
- The first word after ``rst_n`` starts a window. ``rst_n`` low in cycle c
  drops the window in progress, every word with ``t_n <= c <= t_n + 5`` and
  the result of a window closed by word j with ``t_j <= c <= t_j + 6``, and
  clears ``LEVEL_MON`` at the end of cycle c.
- ``LEVEL_MON.MEAN`` and ``LEVEL_MON.VALID`` take the window closed by word j
  at the end of cycle ``t_j + 6``. A transfer whose first access cycle is
  ``t_j + 7`` or later reads them.

FFE
~~~

Let ``u(i)`` be the ingress output samples by global sample index, word n
holding ``i = n*NS .. n*NS + NS - 1``. Samples before the first word after
``rst_n`` are zero. With cursor ``c`` the alignment is ``A = DS - c``, and the
FFE output for symbol ``m = n*P + p`` is::

    y_m = sat_Y_W((sum_j coef_j * u(SPS*m - j - A) + 2**(CF-3)) >>> (CF-2))

over j from 0 to ``NTAPS-1``, with ``coef_j = 0`` for ``j >= NACT``. The main
cursor sample of ``y_m`` is always ``u(SPS*m - DS)``, so a cursor change never
drops or repeats a symbol. The decided symbol m is transmitted symbol
``m - DSYM`` counted from the first word after ``rst_n``.

DFE
~~~

Levels ``L_0 .. L_3`` and thresholds ``t_0 .. t_2`` are ``Y_W``-bit signed. They
may take any order, and the rules below apply as written.
For each hypothesis h of the previous decision::

    bL_h = (b * L_h + 2**(BF-1)) >>> BF

Symbol k of the block's serial order is decided from
``x_k = y_k - bL(d_(k-1))``. In PAM4, ``d_k`` is the number of thresholds
with ``x_k >= t_i``. In NRZ, ``d_k = 3`` when ``x_k >= t_1`` and 0 otherwise,
and only ``L_0``, ``L_3`` and ``t_1`` are used. ``d_(-1)`` of a word is the
last decision of the previous valid word. It is 0 after ``rst_n`` and at the
flagged word of a modulation change.

Slicer
~~~~~~

- Error: ``e_k = sat_Y_W(L(d_k) - x_k)``, or the trained error of the
  training rules below.
- Gray demapping: symbol 0, 1, 2, 3 gives bit pair 00, 01, 11, 10. In PAM4
  ``rx_bits[2k]`` is the first bit of symbol k's pair and ``rx_bits[2k+1]``
  the second. In NRZ ``rx_bits[k]`` is 1 for symbol 3, with the first word of
  the block in bits 0 to P-1.

Adaptation
~~~~~~~~~~

Adaptation processes every valid word in order, once the word's decisions and
errors are known. For word n it takes the gradient at positions ``pos_0 ..
pos_(NPOS-1)``. For position ``p`` the symbol is ``m = n*P + p`` and the
regressor for tap j is ``r_j = u(SPS*m - j - A)``, the same samples the FFE
used. A word with its freeze tag set changes nothing. Otherwise each enabled
quantity is updated as below, and every accumulator saturates to its width and
never wraps.

FFE coefficients have accumulators ``w_j`` of ``COEF_W + AF`` bits, and
``coef_j = w_j >>> AF``. With ``GSH = COEF_W + 18 - 2*ADC_W``, the
per-word sum ``G_j`` and step ``MU = STEP.FFE``:

.. list-table::
   :header-rows: 1

   * - ``ALG``
     - ``G_j``
     - added to ``w_j``
   * - LMS
     - ``sum e2_p * f_j``
     - ``(G_j << GSH) >>> MU``
   * - LMF
     - ``sum e3_p * r_j``
     - ``((2*G_j) << GSH) >>> MU``
   * - sign-sign
     - ``sum sgn(e_p) * sgn(r_j)``
     - ``(G_j << (CF + AF)) >>> MU``
   * - error-threshold
     - ``sum sgn(e_p) * r_j`` over ``|e_p| >= E_TH``
     - ``(G_j << (CF + AF - ADC_W + 1)) >>> MU``

Here ``e3 = sat_Y_W((e*e*e) >>> (2*ADC_W + 2))`` is the saturated cube in
y units. The LMS row takes the preconditioned regressor ``f_j`` of symbol
``m - 2`` and its error ``e2_p = e_(m-2)`` (see Preconditioner below), and the
other rows take ``r_j`` and ``e_p`` of symbol m. Leakage applies to the FFE accumulators only. Before the step is
added, it subtracts ``w_j >>> LEAK`` when ``LEAK`` is not zero. Accumulators
of taps ``j >= NACT`` are held at zero.
The sign is that of the lead paper, ``e`` being target minus slicer input.

The DFE tap has an accumulator ``wb`` of ``B_W + AF`` bits and ``b = wb >>> AF``.
Because the tap enters the slicer input with a minus sign, its update is::

    wb = wb - (((sum e_p * L(d_(p-1))) << BSH) >>> STEP.TAP)

with ``BSH = BF + AF - 2*ADC_W - 3``. The decision before position 0 is the
word's ``d_(-1)``. The tap and the FFE taps beside the cursor cancel the same
post-cursor, so their joint correction moves at the sum of their steps. The
tap therefore takes half the step that the FFE takes at the same exponent,
which keeps that joint mode inside the stable range of the 24-word
adaptation loop at exponent 6.

The inner levels ``L_1`` and ``L_2`` have accumulators ``wl`` of ``Y_W + AF``
bits, ``L = wl >>> AF``, and for each level l::

    wl_l = wl_l - (((sum over positions with d_p = l of e_p) << AF) >>> STEP.LVL)

``L_0`` and ``L_3`` are taken from the level registers of the word's epoch and
never adapt, so they hold the gain reference. Without a reload, the DFE and the
slicer take a changed ``L_0`` or ``L_3`` with the first publish of the new
epoch. The tap and level updates of a word both use the
levels and tap as they were before that word, and each accumulator is
saturated once, after the step is applied. ``MODE.ADAPT_FFE``,
``ADAPT_TAP`` and ``ADAPT_LVL`` enable the three updates. In NRZ the levels do not adapt. The algorithm choice
applies to the FFE only. The tap and the levels always use these LMS rules.

Adaptive state is published once per valid word, at cycle ``t_n + 26``, tagged
with the epoch of word n. The block that starts with word m uses the state
after the latest word n of its own epoch with ``t_n <= t_m - 24``. Where no
such word exists, it uses the state it held at the start of its epoch, which
is the state of the block before the flagged word f as changed by the commit
(see commits below). A publish of the old epoch made up to ``t_f + 2`` is not
taken.

Preconditioner
^^^^^^^^^^^^^^

The LMS gradient of a plain regressor approaches each eigenmode of the input
correlation at a speed proportional to its eigenvalue. Records with a deep
spectral null (one symbol of DGD sampled at the centre of the delay split,
where the channel is about [1/4, 1/2, 1/4]) have modes 100 to 1000 times
below the largest, and the 24-word loop bounds the step, so the LMS would not
converge in 2^18 symbols. The LMS row therefore correlates the error with a
regressor filtered by ``c * A'A / sigma^2``, where ``A`` is the second-order
linear predictor of the received samples, ``sigma^2`` its prediction error
power and ``c`` a reference power. This matrix approximates the inverse of
the input correlation, so every mode converges at about the same speed,
whatever the input spectrum and level. The other algorithms are not
preconditioned.

The filtered stream is, for every sample index i::

    f(i) = sat_(ADC_W+4)((h0*u(i) + h1*(u(i-SPS) + u(i+SPS))
                          + h2*(u(i-2*SPS) + u(i+2*SPS)) + 2**7) >>> 8)

with samples before the first word after ``rst_n`` taken as zero. The
coefficients ``h0``, ``h1`` and ``h2`` are signed 14-bit values with 8
fraction bits. The LMS regressor of position p is ``f_j = f(SPS*(m-2) - j -
A)``, the filtered stream at the samples of symbol ``m - 2``, so that every
sample it needs has arrived with word n. Its error ``e2_p`` is ``e_(m-2)``, the
slicer error of symbol ``m - 2``, which for ``p < 2`` is an error of the
previous valid word (zero for the first word after ``rst_n`` and for a
flagged word, so an error of one configuration never meets a regressor of
another). Sample ``f(i)`` is computed with
the coefficients in effect for the word that holds ``u(i + 2*SPS)``, the
newest sample it needs, and keeps that value in the regressors of later
words.

Estimation. The valid words form windows of 256 consecutive valid words.
For each of the first eight samples of a word, ``i = n*NS + t`` with t from 0
to 7, the samples ``q_l = u(i - SPS*l)`` (l = 0, 1, 2, reaching into the
previous word where ``i - SPS*l`` lies before it) add to three sums::

    S_l = sum of q_0 * q_l

over the 2048 samples of a window, so both sample phases count at two samples
per symbol. The coefficients computed from the sums of window w are in effect
for the words of window w + 2. Words of windows 0 and 1 use ``h0 = 256``,
``h1 = h2 = 0``, which makes ``f = u``.

A word with its freeze tag set (LOS or ``CTRL.FREEZE``) or a flagged word
restarts the estimation. It uses ``256, 0, 0``, its samples are not counted,
the sums and any computation in progress are dropped, and the next valid word
starts window 0 again. ``rst_n`` clears the sums, the computation and the
coefficients in the same way, and the first valid word after it starts
window 0. So a level or configuration change never meets coefficients
estimated before it, because an estimate lags the input by two windows.

Computation. With ``div(a, b)`` the quotient of a by b rounded toward zero
and ``sat_W`` the signed clamp, the coefficients are:

1. When ``S_0 <= 0`` the coefficients are ``256, 0, 0``. Otherwise
   ``s = max(0, msb(S_0) - 14)``, where ``msb`` is the index of the leading
   one, and ``r_l = sat_18(S_l >>> s)``.
2. ``D = r_0*r_0 - r_1*r_1``. When ``D <= 0`` the coefficients are
   ``256, 0, 0``.
3. ``a1 = sat_16(div(-4096*r_1*(r_0 - r_2), D))`` and
   ``a2 = sat_16(div(4096*(r_1*r_1 - r_0*r_2), D))``, the predictor with 12
   fraction bits.
4. ``e = r_0 + ((a1*r_1 + a2*r_2) >>> 12)``, raised to ``max(1, r_0 >>> 10)``
   when below it. The floor limits the gain of the filter to about 1000 times
   that of a white input, for inputs that the predictor nearly cancels.
5. ``g0 = 2**24 + a1*a1 + a2*a2``, ``g1 = a1*(2**12 + a2)`` and
   ``g2 = a2 << 12``, the entries of ``A'A`` with 24 fraction bits.
6. With ``X = 2*ADC_W - 11 - s``, ``qk = div(3*gk*2**X, e)`` when ``X >= 0``
   and ``qk = div(3*gk, e*2**(-X))`` otherwise. When ``q0 <= 8191`` each
   ``hk = sat_14(qk)``. Otherwise ``h0 = 8191`` and ``hk = div(8191*gk, g0)``
   for k = 1, 2, which scales the three together, because a coefficient
   clamped alone can turn the filter negative at some frequency and the LMS
   would then move away from the optimum.

In real terms step 6 gives ``hk = c * gk / sigma^2``, with ``gk`` read as a
fraction, ``sigma^2 = e * 2**s / 2048`` the mean prediction error power per
sample and the reference power ``c = 3 * 2**(2*ADC_W - 6)`` squared codes
(3072 at ``ADC_W = 8``). A white input at that power gives ``f = u``. The
steps of the 24-word loop therefore do not depend on the input level, and
their stable range changes little with the input spectrum.

Step schedule
^^^^^^^^^^^^^

A fixed step is either slow to converge or noisy once converged. With
``GEAR.EN`` set, adaptation therefore starts at a larger step and halves it
down to the ``STEP`` values. The schedule holds an offset ``o``, a count
``k`` and an armed flag, and every word is adapted with the step exponents::

    MU_FFE = max(STEP.FFE - o, 4)
    MU_TAP = max(STEP.TAP - o, 4)
    MU_LVL = max(STEP.LVL - o, 4)

in place of ``STEP.FFE``, ``STEP.TAP`` and ``STEP.LVL`` in the rules above.
``MU_LVL`` also steps the MLSE table. With ``o = 0`` the steps are those of
``STEP``, so a schedule that is off or has ended changes nothing, and the
exponent never goes below 4, the largest step that ``STEP`` allows.

The state is updated with every valid word at adaptation, in word order,
with the ``GEAR`` settings of the word's epoch. For word n:

1. Arm. When word n is the flagged word of a commit that changed ``GEAR`` or
   restarts training (see Restart under training), or carries a start-point
   load, the flag is set to ``GEAR.EN`` and ``o`` and ``k`` are cleared.
2. Start. When the flag is set and word n does not have its freeze tag set,
   the flag is cleared, ``o = GEAR.START`` and ``k = 0``.
3. Word n is adapted with the offset ``o`` as it now stands.
4. Count. When ``o > 0`` and word n does not have its freeze tag set, ``k``
   is incremented. When ``k`` reaches ``GEAR.WORDS``, ``o`` is decremented and
   ``k`` is cleared.

So the first word that adapts after arming uses ``GEAR.START``, and each
offset from ``GEAR.START`` down to 1 is used by exactly ``GEAR.WORDS`` words
that adapt. The word that starts the schedule depends on training:

- ``TRAIN_EN`` clear. The flagged word of the commit that set ``GEAR``
  starts it, as the first word of decision-directed adaptation, unless it is
  frozen.
- ``TRAIN_EN`` and ``HOLD`` set. Every word before the lock is held, and with
  ``SEARCH.EN`` every point load arms the schedule again. When the checker's
  lock is decided by word n, word n+1 carries the lock load (with
  ``SEARCH.EN``) or is held (without it), and word n+2, the first word that
  uses the reference, starts the schedule.
- ``TRAIN_EN`` set and ``HOLD`` clear. Words adapt decision-directed before the
  lock, and the first of them starts the schedule.

After a lost lock with ``SEARCH.EN`` set, the search loads points again, so a
relock starts the schedule again from ``GEAR.START``. Without ``SEARCH.EN`` a
relock does not arm it. The end of training changes nothing in the schedule.

Commits, freeze and resets:

- A commit that changes neither ``GEAR`` nor the training settings keeps
  ``o``, ``k`` and the flag. A new ``STEP`` or ``ALG`` takes effect at the
  flagged word with the offset of the running schedule, which goes on down
  to the new ``STEP``.
- A commit that changes any field of ``GEAR`` or restarts training arms the
  schedule again at its flagged word, and one that clears ``GEAR.EN`` ends
  it.
- A word with its freeze tag set (``CTRL.FREEZE``, LOS, the training hold or a
  load) neither starts nor counts. ``FREEZE`` and LOS thus pause a running
  schedule, which goes on with the same ``o`` and ``k`` at the next word that
  adapts.
- ``rst_n`` clears ``o``, ``k`` and the flag, and the active ``GEAR`` returns
  to its reset value, in which ``EN`` is clear. ``presetn`` resets only the
  shadow ``GEAR``, and a running schedule goes on with its active settings.

``GEAR_STATUS`` shows ``o``, the flag and ``k`` after word n from cycle
``t_n + 26`` (``s_n + 9`` in the MLSE build), the cycle of the word's
publish. It is not a datapath window, so it can be read while ``rst_n`` is
low, and it reads zero from the cycle after the first cycle with ``rst_n``
low until the first word after ``rst_n`` is published.

Threshold control
~~~~~~~~~~~~~~~~~

With ``ATC.EN`` set, the slicer moves each active threshold (three in PAM4,
``t_1`` in NRZ) to the edge with the lowest estimated error count over a
window of symbols. We estimate the error count from two arrays of 64 bins per
threshold, ``below`` and ``above``, as in the lead paper, Section 2.4. A window
is labelled when its symbols carry a reference symbol that does not depend on
the thresholds, and decision-directed otherwise. Both kinds of window feed the
same search and differ only in how a symbol is binned.

Each active threshold i has a lower level ``lo(i)`` and an upper level
``hi(i)``. In PAM4 they are ``i`` and ``i+1``. In NRZ, ``t_1`` has levels 0
and 3. ``w = 2**ATC.BIN`` is the bin width in y units.

Labels
^^^^^^

A word carries a label symbol ``a_k`` for each of its symbols when
``ATC.NO_LABEL`` is clear and one of these holds, the first that applies:

- The word uses the PRBS reference (see training below, from word n+2 after a
  lock until word w+1 after a loss), whether or not training is enabled or has
  ended. ``a_k`` is the reference symbol, the same one training uses.
- In the MLSE build, every word carries its MLSE decisions as labels.

Otherwise the word has no label. A label is taken in the cycle its word
reaches the slicer (``t_n + 17``), together with the word, so it adds no
delay. The slicer has a label port for this (``label_valid``, ``label``, one
2-bit symbol per symbol in the order of the decisions), sampled in the same
cycle as the decision interface. The MLSE build drives ``label_valid`` with
the word's valid and ``label`` with the word's MLSE decisions. The DFE build
ties ``label_valid`` low. A slicer decision of the DFE build is never used as
a label, because the running sum built from it always has its minimum at the
current threshold.

Counting
^^^^^^^^

Every symbol of a counted word (see windows below) is binned for every
active threshold. With
``x_k`` the slicer input, ``d_k`` the decision from the DFE or MLSE, ``t_i``
the slicer's threshold and ``L_l`` the level targets that the slicer uses for
the word's errors, all in the cycle ``t_n + 17``:

- Labelled word. ``off = x_k - t_i``. The symbol goes to ``above`` when
  ``a_k > i`` and to ``below`` otherwise.
- Decision-directed word with ``d_k = lo(i)``. ``off = (2*C_lo(i) - t_i) -
  x_k``, and the symbol goes to ``below``.
- Decision-directed word with ``d_k = hi(i)``. ``off = (2*C_hi(i) - t_i) -
  x_k``, and the symbol goes to ``above``.
- Decision-directed word with any other decision. The symbol is not binned
  for threshold i.

The bin is ``b = (off >>> ATC.BIN) + 32`` and the symbol is counted only when
b lies in 0 to 63. Bin counters are 21 bits and saturate. The symbols of a
counted word are in the bins from cycle ``t_n + 21``.

The level centres are ``C_l = sat_Y_W(L_l - D_l)``, where ``D_l`` is the mean
error of level l measured over the last closed window. ``D_l`` is zero after
``rst_n``. Each window sums, over the symbols of its counted words, ``S_l`` =
the sum of ``e_k`` over the symbols whose symbol as sent to adaptation (the
decision, or the training reference) is l, ``e_k`` being the error sent to
adaptation. When a window closes with word j, every ``D_l`` becomes
``sat_Y_W(S_l >>> (ATC.WIN - 2))`` in PAM4 and ``sat_Y_W(S_l >>> (ATC.WIN -
1))`` in NRZ, with the settings of word j, whether or not its search is later
dropped. Words that reach the slicer from cycle ``t_j + 22`` on use the new
values. The shift takes a quarter of the window's symbols (a half in NRZ) to
belong to each level, as with scrambled or PRBS traffic, because a divider by
the true count is not wanted.

Apart from the arrays, each threshold has an occupied flag per window. It is
set by any symbol of a counted word, whatever its label or decision, with
``((x_k - t_i) >>> ATC.BIN) + 32`` in 0 to 63.

For a decision-directed word, the two arrays hold each adjacent level's spread
reflected about its centre. ``below`` holds the symbols decided as the lower
level that lie below ``C_lo``, placed at their mirror image ``2*C_lo - x``
above it, and ``above`` holds the upper level's symbols above ``C_hi`` at
their mirror image below it. So each array estimates that level's
tail on the threshold side from its other side, where the neighbouring level
and the decision errors do not reach. The search below then finds the edge
where the two reflected tails cross, which is where the two level densities
are equal. The minimum of the plain histogram lies where the sum of the two
densities is flat instead, which is nearer the wider level when the noise is
signal-dependent. We chose the reflection because it needs only a different
bin centre per symbol, no divider and no table, and it uses the search of the
labelled windows unchanged. It assumes that each level's own spread is
symmetric about its mean. We reflect about the measured mean and not about the
level target, because ``L_0`` and ``L_3`` do not adapt and the minimum-MSE
gain leaves the outer levels some y units inside them. A centre off by d moves
the estimate by about 2d. The mean lags by one window, and the skew of
square-law beat noise still biases the estimate slightly toward the wider
level. Note also that a level's other side is seen only as far as the next
threshold on that side, because beyond it the symbols are decided as the
neighbouring level. Where the threshold under search lies farther from an
inner level than that neighbour, the reflected tail is cut off short of the
optimum and the result leans away from that level. Labelled windows have
neither limit.

Windows
^^^^^^^

A window takes the kind of its opening word, labelled or decision-directed.
A valid word is eligible when ``ATC.EN`` is set, its freeze tag is clear,
training does not hold it (the Hold rule below), it is labelled or ``ATC.LABEL_ONLY``
is clear, and it is flagged, or no window has closed since ``rst_n`` or since
the last flagged word, or ``t_n >= t_j + 30`` for the last closing word j.
Then:

- A flagged word abandons the open window, whether or not it is eligible.
- An eligible word opens a window when the readback ``hold`` (below) is low
  and no window is open, or the word is flagged, or its kind differs from the
  open window's. The opening word clears the bins, the occupied flags and the
  symbol count before its own symbols enter.
- Any other eligible word is counted into the open window when its kind
  matches. Otherwise it is not counted and the window stays open, unless the
  readback ``hold`` is high (below).

A window closes with the first counted word j that brings the number of
counted symbols (P per word, the opening word included) to ``2**ATC.WIN`` or
more. No window is open after it. Then, for each active threshold, in the
cycles that follow:

- Error estimate per edge. Edge e, for e from 0 to 63, lies at
  ``p_e = t_i + (e - 32)*w``. ``E(e) = sum over b < e of (above_b -
  below_b)``, so ``E(0) = 0``. ``E(e)`` differs by a constant from the number
  of symbols that a threshold at ``p_e`` would decide against their label.
- Margin. ``E(32)`` is reduced by ``ATC_MARGIN.MARGIN`` before the compare.
- Allowed edges. Edge e is allowed when ``L_lo(i) < p_e < L_hi(i)``, with the
  levels and thresholds that the closing word j was binned with.
- Of the allowed edges with the lowest value, let ``e_a`` be the lowest and
  ``e_b`` the highest. The result e is ``(e_a + e_b)/2`` when the sum is even.
  When it is odd, e is whichever of ``(e_a + e_b - 1)/2`` and
  ``(e_a + e_b + 1)/2`` is nearer 32.
- Flat estimate. When ``e_a`` is the first allowed edge, ``e_b`` the last
  allowed edge (both taken within 0 to 63) and edge 32 is allowed and has the
  lowest value, the tie goes to the current threshold and e is 32.
- Move ``m = (e - 32)*w``, clamped to ``±ATC.STEP``, and saturate
  ``t_i + m`` to ``Y_W`` bits. The threshold keeps its value (``m = 0``) when
  no edge is allowed or when the threshold's occupied flag is clear.

We take the middle of the lowest values rather than the edge nearest the
current threshold because a short window leaves only a few errors near the
optimum, so the estimate is flat over several bins there. Taking the edge
nearest the current threshold would then stop the threshold wherever it first
enters that flat stretch. Note that the middle is that of the first and the
last lowest edge, even if higher values lie between them. A stretch that
covers every allowed edge has no walls, and its middle would depend only on
where the threshold already is. This happens on a labelled window of an open
eye, where no symbol lies between the two levels, and on an empty window. So
a flat or empty estimate keeps the threshold, as long as the threshold lies
between its levels. A threshold outside them still moves toward the middle of
its allowed edges. The search only moves a threshold toward an edge strictly
between its two level targets. In
PAM4 the three moved thresholds are kept only if each neighbour pair stays at
least ``w`` apart. Otherwise all three keep their old values. ``ATC.SMOOTH``
has no effect on the search.

The result is published at cycle ``t_j + 40`` for the closing word j, tagged
with the epoch of word j, and the slicer's own thresholds take it in that
cycle. A block that starts with word m uses it when ``t_m >= t_j + 30`` and m
is of the same epoch as j. The next window opens with the first eligible
word after the close.

A symbol is binned against the slicer's thresholds and levels in the cycle
its word reaches the slicer (``t_n + 17``), so a window that spans a change of
either is binned against both. A search whose closing word j has a flagged word f with
``t_f - t_j <= 22`` is dropped and publishes nothing. A later flagged word
leaves the search to finish, and its result is published but used only by
blocks of its own epoch. When the flagged word reloads the thresholds or the
levels, it is binned against the reloaded values.

Histogram readback
^^^^^^^^^^^^^^^^^^

The monitors read the bins through a readback port of the slicer.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``hold``
     - to the slicer
     - 1
     - level, asks the slicer to hold the bins after the open window
   * - ``held``
     - from the slicer
     - 1
     - the bins are held and will not change
   * - ``addr``
     - to the slicer
     - 9
     - word index, ``(paddr - 0x800) / 4``
   * - ``data``
     - from the slicer
     - 32
     - the value of index ``addr`` of the previous cycle

``data`` in cycle c+1 is the value that index ``addr(c)`` had in cycle c, so
it is ready in the access cycle of an APB transfer. The index layout:

.. list-table::
   :header-rows: 1

   * - index
     - value
   * - ``128*i + b``
     - [20:0] ``below_b`` of threshold i, b from 0 to 63
   * - ``128*i + 64 + b``
     - [20:0] ``above_b`` of threshold i
   * - 384
     - [0] ``held``, [1] the last opened window is labelled, [4:2] occupied
       flags of ``t_0``, ``t_1``, ``t_2``
   * - 385 to 387
     - ``t_0``, ``t_1``, ``t_2`` that the last closing word was binned
       against, signed, sign-extended
   * - 388 to 391
     - ``L_0`` to ``L_3`` that the last closing word was binned with, signed,
       sign-extended
   * - 392 to 511
     - zero

A counted word changes the readback from cycle ``t_n + 21``, its bins, its
occupied flags, bit [1] of index 384 when it opens a window, and indices 385
to 391 when it closes one. Indices 385 to 391 are zero until the first window
closes after ``rst_n``. The bins and the flag of a threshold that is not active
keep their values. ``rst_n`` clears every index.

``hold`` is sampled in every cycle, and a word sees the value of the cycle in
which it reaches the slicer (``t_n + 17``). While it is high no window opens.
A window that is already open goes on counting as long as a word is counted
into it in every cycle, and then closes as usual, and its search runs and
publishes as usual. In the first cycle with ``hold`` high in which no word is
counted into it, because no valid word reaches the slicer or the word is not
eligible, is flagged or is of the other kind, the open window is abandoned
without a search, and no other window opens. The bins, the flags and the level
means then keep their values. We abandon the window rather than wait for it,
because a window that receives no more words, for example a decision-directed
window once the PRBS checker locks or any window while threshold control is
frozen, would otherwise keep ``held`` low for as long as ``hold`` stays high.

``held`` is high in cycle c+1 exactly when, in cycle c, ``hold`` is high, no
window is open, no search is in progress and no counted word reached the
slicer in cycles c-2 to c. A window is open from the cycle after its opening
word reaches the slicer to the cycle in which its closing word or a flagged
word reaches it, or in which it is abandoned, inclusive. A search is in
progress from the cycle after its closing word reaches the slicer
(``t_j + 18``) to its publish cycle (``t_j + 40``), whether or not it is
dropped. While ``held`` is high nothing but ``rst_n`` changes the bins, the
flags, bit [1] of index 384 or indices 385 to 391. After ``hold`` falls, the
next eligible word opens a window.

Let ``t_h`` be the last cycle in which ``hold`` or ``rst_n`` was low. Let
``N = ceil(2**ATC.WIN / P)`` be the number of words in a window, with the
``ATC.WIN`` of the window that is open in cycle ``t_h + 1``, and ``N = 1``
when no window is open in that cycle. Then ``held`` is high in every cycle
from ``t_h + N + 24`` on for as long as ``hold`` stays high. The bound holds
with any traffic and any setting, including a request that meets a window
close, whose search ends by ``t_j + 40``, and a commit, whose flagged word
abandons the open window. With no window open the bound is ``t_h + 25``. The
largest bound is ``t_h + 131096``, at P = 8 and ``ATC.WIN = 20``.

Registers
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - range
     - reset
     - meaning
   * - ``ATC.NO_LABEL``
     - 0x068 [24]
     - 0 or 1
     - 0
     - ignore labels, so every window is decision-directed
   * - ``ATC.LABEL_ONLY``
     - 0x068 [25]
     - 0 or 1
     - 0
     - count labelled words only, so no window is decision-directed
   * - ``ATC_MARGIN.MARGIN``
     - 0x09C [15:0]
     - 0 to 65535
     - 0
     - error counts by which an edge must beat the current threshold

They are shadow fields and take effect at the flagged word like the rest of
``ATC``. The reset values give both kinds of window, so software written for
the older fields of ``ATC`` keeps working.

Training
~~~~~~~~

Training runs in the slicer, where the error is formed. It uses the decided
bit stream, which is the ``rx_bits`` order of every valid word: 2P bits of a
PAM4 word and P bits of an NRZ word, earliest first. ``PRBS_POLY`` gives the
recurrence ``b_i = XOR of b_(i-k)`` over the taps k.

- Checker. Every decided bit is predicted from the decided bits before it
  (zero before the first bit after a restart), and the run of matching
  predictions that ends with the last bit of a word is counted. A word n that
  ends a run of at least ``LOCK_RUN`` locks the generator when it is not
  locked already and ``t_n >= t_r + 512`` for the last restart at ``t_r``. In
  the MLSE build the start-point search can also hold a lock back (see Start
  points in the MLSE build).
  The generator takes the last 31 decided bits of word n as its state.
- Generator. Locked, it continues the recurrence from its own bits, one word
  of bits per valid word. Word n+1 passes unused, and from word n+2 on every
  word uses the generated bits as its reference.
- Count. A word that uses the reference adds its mismatched bits to
  ``PRBS_ERRORS`` and its bit count to ``PRBS_BITS``, and to a window of
  ``RELOCK.WIN`` such words. When a window whose last word is w holds more than
  ``RELOCK.LIMIT`` mismatches, the lock is lost. Words from w+2 do not use the
  reference, and the checker's run starts again with word w+1.
- Training. With ``TRAIN_EN`` set, a word that uses the reference before
  training ends has its error taken against the reference symbols (Gray
  demapping in reverse in PAM4, a one bit is symbol 3 in NRZ). The error word
  to adaptation then carries the reference symbols as its decisions, and the
  reference symbol before its first symbol as the previous decision. In the
  DFE build the error of such a word is also taken with the reference symbol
  before it in the feedback, ``e_k = sat_Y_W(L(r_k) - x_k - bL(d_(k-1)) +
  bL(r_(k-1)))``, with the word's ``bL_h`` and ``d_(-1)`` of the DFE rules and
  ``r_(-1)`` the reference symbol before the word. We do this because at a
  DFE tap near 1 a decision error moves the next slicer input by about a level
  spacing, and the bursts that follow would otherwise drive the trained taps
  away from the channel. The decisions, the bits and the checker still use
  ``x_k``. Training ends after ``TRAIN_WORDS`` such words (never when it is
  zero), or for words that reach the slicer at ``t_n + 17 >= t_c + 2`` after a
  ``CTRL.DD_NOW`` write completing at ``t_c``. Then the error is
  decision-directed again and the count goes on.
- Hold. While ``TRAIN_EN`` and ``HOLD`` are set and training has not ended, a
  word that does not use the reference reaches adaptation with its freeze tag
  set.
- Restart. ``rst_n`` and a flagged word whose commit changed ``TRAIN``,
  ``PRBS_POLY``, ``RELOCK``, ``SEARCH`` or the modulation restart training: unlocked,
  history and run cleared, training not ended. ``t_r`` is the first cycle
  after ``rst_n`` or ``t_f`` of the flagged word, which is then the first
  word of the new stream. ``rst_n`` clears the counters.
- Timing. A lock or loss of lock decided by word n shows in ``STATUS`` and
  sets its interrupt bit from cycle ``t_n + 19``. A word's bits are in the
  counters read by a transfer whose first access cycle is ``t_n + 19`` or
  later. ``STATUS.training`` is set while ``TRAIN_EN`` is set and training has
  not ended, and clears from ``t_c + 3`` after a ``DD_NOW`` write. For a word n
  that restarts training or ends it by ``TRAIN_WORDS`` it changes from
  ``t_n + 19`` (``s_n + 2`` in the MLSE build). A restart
  clears ``STATUS`` bit 6 from ``t_f + 19`` without setting interrupt bit 5.
- Windows. Relock windows are consecutive groups of ``RELOCK.WIN`` words that
  use the reference, counted from the lock. When ``DD_NOW`` and a restart reach
  the slicer in the same cycle, training ends.

Start-point search
^^^^^^^^^^^^^^^^^^

At a large differential delay the unity centre tap leaves the eye closed, so
the checker never sees a run long enough to lock. With ``SEARCH.EN`` set,
training therefore steps the FFE taps around the cursor and the DFE tap
through a table of start points while the checker is out of lock, and then
trains from the point whose decisions locked. The table has 8 entries, of
which the first ``SEARCH.POINTS`` are used. Entry Q holds five coefficients
``sp_Q(d)`` for the taps ``j = c + d``, d from -2 to 2, and a DFE tap
``spb_Q``.

A point is applied by a load, which is carried by one word through
adaptation. A word that carries a load of point Q reaches adaptation with its
freeze tag set, and adaptation, after any reload of its own flagged word,
sets::

    w_j = sp_Q(j - c) << AF     for c-2 <= j <= c+2 and j < NACT
    w_j = 0                      for every other j
    wb  = spb_Q << AF

with the cursor ``c``, ``NACT`` and the table of that word's epoch. The
levels and thresholds are not changed. In the MLSE build ``spb_Q`` sets the
post-cursor of the MLSE table instead (see Start points in the MLSE build).
The result is published after that word like any other update, so it
reaches the datapath at a block start
under the rules above. Every publish carries the point index of the latest
load (0 after ``rst_n``), and every word carries the index of the publish
whose levels it uses (its table in the MLSE build, see Start points in the
MLSE build). A flagged word keeps the index of the word before it. This index
is written ``point(m)`` for word m below.

The search state is kept at the slicer and is updated with every valid word
m, in the cycle ``t_m + 17``. It holds the current point ``cur``, a count of
held words ``count``, the number of loads ``tried`` (saturating at 255), the
point that last locked ``last``, a flag ``fresh`` and a pending lock load.
``rst_n`` sets ``fresh`` and clears the rest. The search settings
(``SEARCH.EN``, ``POINTS``, ``HOLD``) are those of the training stream and
change only at a restart.

Word m is a search word when ``SEARCH.EN`` and ``TRAIN_EN`` and ``HOLD`` are
set, training has not ended, word m does not use the reference, and the
generator is not locked after word m-1 (it is never locked at a restart
word). So a search word is a held word that follows no lock. In the DFE
build every search word is counted, and in the MLSE build only a search word
decided with ``cur`` as it stands after rule 2 (see Start points in the MLSE
build). The rules are taken in this order for word m:

1. A restart word sets ``cur``, ``count``, ``tried`` and ``last`` to 0,
   drops a pending lock load and sets ``fresh``. Any other flagged word sets
   ``fresh``.
2. Unless word m restarts training, a lock decided by word m-1 when m-1 was
   a search word makes a lock load pending with ``last = point(m-1)``, and a
   loss of lock decided by word m-1 sets ``cur = last`` and sets ``fresh``.
3. When a lock load is pending, word m carries a load of ``last``,
   ``cur = last``, and the pending load is cleared. Word m is never a
   search word in this case.
4. Otherwise, a search word with ``fresh`` set carries a load of ``cur``,
   clears ``fresh``, sets ``count = 0`` and adds 1 to ``tried``.
5. Otherwise, a counted search word with ``count + 1 = HOLD`` sets
   ``cur = (cur + 1) mod POINTS``, carries a load of the new ``cur``, sets
   ``count = 0`` and adds 1 to ``tried``.
6. Otherwise, a counted search word adds 1 to ``count``.

So after its load each point is held for ``HOLD`` counted words, the search
wraps from the last used entry to entry 0, a relock after a loss starts from
the point that last locked, and a point's decisions that lock stop the search
on that point even when later points have already been loaded.

Threshold control is frozen during the search and kept between the levels:

- A word that reaches adaptation held (see Hold) is not counted by threshold
  control, as if it carried the freeze tag. This holds with or without
  ``SEARCH.EN``.
- When the ``SEARCH.EN`` held by the slicer in cycle ``t_j + 39`` is set, every
  active threshold of a window's result is clamped to ``[L_i + 1, L_(i+1) - 1]``
  (``t_1`` to ``[L_0 + 1, L_3 - 1]`` in NRZ), as
  ``min(max(t_i, L_i + 1), L_(i+1) - 1)`` without overflow, whether or not the
  window moved it. The clamp comes after the move, the saturation and the PAM4
  order check, which is made on the unclamped values. So a PAM4 window whose
  order check fails publishes its old thresholds, clamped. The levels are
  those of the latest word that reached the slicer at or before cycle
  ``t_j + 38``, or the reset levels if none did since ``rst_n``. The
  ``SEARCH.EN`` held by the slicer is that of the latest flagged word to reach
  it.

The hold must cover the loop delay of a point, which is 25 words at one word
per cycle, and the lock run, so ``HOLD`` must satisfy
``(HOLD - 26) * P >= LOCK_RUN``. ``HOLD_MIN`` is the least such hold (27 for a
``LOCK_RUN`` of 64 at P = 100, and 34 at P = 8). In the MLSE build the count
starts only when the point's taps and table have arrived, so the same
``HOLD_MIN`` leaves room for the lock run there. A write of ``SEARCH`` whose
``HOLD`` is below ``HOLD_MIN`` of the shadow ``LOCK_RUN``, and a write of
``TRAIN`` whose ``LOCK_RUN`` puts the shadow ``HOLD`` below ``HOLD_MIN``, are
refused with ``PSLVERR``.

``SEARCH_STATUS`` shows the search after word m from cycle ``t_m + 19``:
``point(m)``, ``last``, ``tried``, whether m was a search word, and the lock
state after word m (``STATUS`` bit 6). It reads zero until the first word
after ``rst_n``. The lock and loss interrupts are those of the checker.

Resets and commits in the middle of a search:

- A commit whose flagged word restarts training starts the search again from
  entry 0 with ``tried`` at 1 when that word is a search word. A change of
  ``SEARCH`` restarts training.
- A commit that does not restart training keeps ``cur``, ``tried`` and
  ``last``, and its flagged word, when it is a search word, loads ``cur``
  again from the new epoch's table with ``count = 0``. So a table, cursor or
  ``NACT`` change takes effect at once, and a reload of the FFE by the commit
  is overwritten by the point.
- ``rst_n`` returns the search state to its reset values and the active
  configuration to its defaults, in which ``SEARCH.EN`` is clear.
- ``presetn`` alone resets ``SEARCH`` and the table in the shadow registers
  only. The search runs on with its active settings and state.

The reset values of the table (``COEF_W = 12``) are the least-squares
equalizers of the channel model at gamma 0.5 for the differential delays in
the table, for one sample per symbol. Entry 1 is fitted on the second
filter set of the verification records (a faster transmitter, no optical
filter, a third-order Bessel front end and the gain of the channel without
PMD) and the others on the first, because at one symbol the points of one
filter set do not open the eye of the other. Entry 1 is made without noise
and the others at 34 dB OSNR. A coefficient's reset value is
``V >>> (12 - COEF_W)``, and entries 6 and 7 repeat entry 0. The table is
generated by ``dv/scripts/tme_start_points.py``.

.. list-table::
   :header-rows: 1

   * - entry
     - delay (symbols)
     - ``sp(-2)`` to ``sp(2)``, V
     - ``spb``
   * - 0
     - 0
     - 0, 0, 1024, 0, 0
     - 0
   * - 1
     - 1, second filter set
     - 312, -802, 1355, 1624, -575
     - 464
   * - 2
     - 0.625
     - 19, -146, 1083, 149, -22
     - 144
   * - 3
     - 0.75
     - 46, -250, 1210, 242, -52
     - 212
   * - 4
     - 0.875
     - 105, -431, 1397, 390, -118
     - 300
   * - 5
     - 1
     - -57, -166, 1719, 71, -30
     - 432
   * - 6, 7
     - 0
     - 0, 0, 1024, 0, 0
     - 0

Monitors
~~~~~~~~

The monitors measure the link without touching the datapath. Their settings
(``SNR_CFG``, ``PE_MARGIN``) are shadow registers, so they take effect through a
commit, and each monitor takes them from the active copy when the flagged word
reaches it. After ``rst_n`` every monitor starts from the default settings and
empty results.

Error-variance SNR. The SNR monitor reads the error word that goes to
adaptation, at cycle ``t_n + 18`` for word n, and with it the symbols the error
was taken against (the decisions, or the reference symbols of a trained word).
For every valid word it forms two sums over the word's P symbols::

    S_n = sum LEVEL(d_k)**2
    E_n = sum e_k**2

where ``d_k`` is the symbol of the error word and ``LEVEL(d)`` is the signed
``Y_W``-bit value of register ``LEVEL_d`` in the active configuration of the
word's epoch (the nominal level power, not the adapted levels). In NRZ the
symbols are 0 and 3, so only ``LEVEL_0`` and ``LEVEL_3`` enter. Both sums
are exact.

A window is ``2**SNR_CFG.WIN`` consecutive valid words, frozen words
included. The first valid word
after ``rst_n`` and every flagged word start a window, and the word after a
closing word starts the next. While ``SNR_CFG.EN`` of the word's epoch is
clear, words are not counted and the partial window is dropped. When the
window's last word j arrives, the window sums ``S`` and ``E`` (each below
``2**48``) give the result::

    lg(v)  = 1024*k + T[i]         for v >= 1, k the index of the leading one of v,
                                   i = floor(v * 32 / 2**k) - 32
    D      = lg(S) - lg(E)
    SNR_DB = sat_16((D * 49321 + 2**15) >>> 16)

``lg`` is log2 in units of ``2**-10``, and 49321 is ``10*log10(2)`` with 14
fraction bits, so ``SNR_DB`` is ``10*log10(S/E)`` in units of ``2**-8`` dB.
When ``E`` is zero ``SNR_DB`` is 32767, and when ``S`` is zero and ``E`` is not
it is -32768. The table holds ``T[i] = round(1024*log2(1 + (2i+1)/64))``:

.. list-table::
   :header-rows: 1

   * - i
     - T[i]
   * - 0 to 7
     - 23, 68, 111, 153, 194, 234, 273, 311
   * - 8 to 15
     - 348, 384, 419, 454, 487, 520, 552, 584
   * - 16 to 23
     - 614, 644, 674, 703, 731, 759, 787, 813
   * - 24 to 31
     - 840, 866, 891, 916, 941, 965, 989, 1012

``SNR_DB``, ``SNR_SIGNAL`` (``S >> 16``), ``SNR_ERROR`` (``E >> 16``) and
``STATUS.SNR_VALID`` take the values of the window closed by word j at the
end of cycle ``t_j + 27``, and interrupt bit 6 is set at the end of the same
cycle. A transfer whose first access cycle is ``t_j + 28`` or later reads
them. ``rst_n`` clears the results and ``STATUS.SNR_VALID``, and drops the
window in progress. A result whose cycle ``t_j + 27`` has ``rst_n`` low is
dropped and does not set interrupt bit 6.

Pseudo-errors. Symbol k of a valid word is a pseudo-error when
``t_i - M <= x_k < t_i + M`` for at least one active threshold (all three in
PAM4, ``t_1`` in NRZ, after the word's modulation). ``M`` is
``PE_MARGIN`` of the word's epoch, so a margin of zero counts none. The
thresholds are those the word is binned against by threshold control: the
slicer's values during cycle ``t_n + 17``, or the reloaded values for a flagged
word that reloads them. Every valid word, frozen or not, adds its number of
pseudo-errors to
``PE_ERRORS`` and its decided bits (2P in PAM4, P in NRZ) to ``PE_BITS`` at the
end of cycle ``t_n + 19``, so a transfer whose first access cycle is
``t_n + 20`` or later reads them. ``PRBS_ERRORS`` and ``PRBS_BITS`` change at the
end of cycle ``t_n + 18`` as stated under training.

Counters. ``PRBS_ERRORS``, ``PRBS_BITS``, ``PE_ERRORS`` and ``PE_BITS`` are
32 bits and saturate at ``2**32 - 1``. ``rst_n`` clears them. The host can load
them:

- A write of 1 to ``CTRL.CNT_CLEAR`` loads all four with zero.
- A write to one counter register loads that counter with the written value,
  merged by ``pstrb`` with the value read in the first access cycle. This is
  how software and tests bring a counter near saturation.

For a write that completes at ``t_w`` the load takes place at the end of cycle
``t_w + 1``, and an increment due at the end of that same cycle is dropped.
Increments from the end of cycle ``t_w + 2`` on add to the loaded value. When
``rst_n`` is low in cycle ``t_w + 1`` the counters are cleared and the load is
dropped. ``rst_n`` low in cycle ``t_w`` alone does not stop the load.

Interrupt bit 7 is set at the end of cycle ``u + 1`` when an increment at the
end of cycle ``u`` brings a counter from below ``2**32 - 1`` to ``2**32 - 1``
and ``rst_n`` is high in cycle ``u + 1``. A load never sets it. ``STATUS.CNT_SAT`` is set while any of the four counters
reads ``2**32 - 1``.

Histogram readback. The 512 words from 0x800 to 0xFFC read the histogram of
threshold control. Word index ``(paddr - 0x800) / 4`` is driven to the slicer
in every cycle, and a read returns the slicer's value for the index as it
stood in the cycle before the first access cycle. What each index holds is
given under threshold control. ``HIST_CTRL.HOLD`` drives ``hold``
from the cycle after the write completes, and clearing it releases the bins.
``HIST_CTRL.HELD`` and ``STATUS.HIST_HELD`` show ``held`` as it stands in the
first access cycle of the read, so a read sequence started after ``HELD`` is
seen sees one window, complete or abandoned. For a write of ``HOLD`` that
completes in cycle ``t_w`` while ``HOLD`` is clear, ``t_h = t_w`` in the bound
given under threshold control, so a read whose first access cycle is at or
after ``t_w + N + 24`` shows ``HELD``. Bins read while ``HELD`` is clear are
live and can change between reads.

Snapshot. A ``SNAP`` write captures the coefficients, the tap, the levels and
the thresholds in one cycle (see the register map), so the readback registers
always show one coherent set until the next snapshot.

Configuration, commit and epochs
--------------------------------

The host writes shadow registers and then writes ``COMMIT.GO``. The commit is
pending from the next cycle. It is taken at the first valid block-start word n
with ``t_n >= t_w + 1`` and at least 27 cycles after the previous commit was
taken. A commit with no input traffic waits for the next word. When it is
taken, the active configuration is loaded from the shadow registers at the end
of cycle ``t_n``, the epoch counter (2 bits) increments, and word n carries the
epoch flag. Each unit takes its settings from the active copy when the flagged
word reaches it. ``STATUS.IN_FLIGHT`` is set from ``t_n + 1`` to ``t_n + 26``.

At the flagged word:

- Reload of the FFE, when ``COMMIT.RELOAD_FFE`` is set or the cursor changes.
  Accumulators and the FFE's own bank both take ``COEF_INIT_j`` for
  ``j < NACT`` and zero above.
- Reload of the levels, when ``COMMIT.RELOAD_LVL`` is set or the modulation
  changes. The DFE tap takes ``TAP_INIT``, the levels take ``LEVEL_i`` and the
  thresholds take ``THR_i``, in every unit that holds them.
- A tap-count change zeroes the taps at and above the new ``NACT``.
- A modulation change resets the DFE carry to symbol 0.
- Step, algorithm, position and leakage changes keep every accumulator.
- The step schedule is armed again when ``GEAR`` changes or training
  restarts, and is kept otherwise (see step schedule).
- The threshold-control window restarts at the flagged word, and a valley
  search is dropped as stated under threshold control.

Adaptation applies the reload, the mask and the new settings before it takes
the flagged word's own update. Without a reload, a consumer keeps what it held when the flag arrived until
the first publish of the new epoch reaches it. Publishes from older epochs are
ignored.

Requests that meet:

- A ``COMMIT.GO`` write while a commit is pending is refused with ``PSLVERR``,
  and the pending commit is kept.
- A shadow register write while a commit is pending, including the cycle in
  which it is taken, is refused with ``PSLVERR`` and the register keeps its
  value.
- A commit taken in the same cycle as an adaptation publish: the publish is
  tagged with its word's epoch and is ignored by consumers already in the new
  epoch.
- A publish in the same cycle as a block-start swap is not seen by that swap.

Resets
------

Both resets are synchronous and active low. One cycle is enough for either,
and for both together from power-up.

``rst_n`` resets the datapath. While it is low, ``adc_valid`` is ignored,
``rx_valid`` is low and no publish is made. Pipeline valids, histories, the
DC estimate, LOS, adaptation accumulators, threshold control, the DFE carry
and the commit sequencer return to defaults. A pending commit is cancelled.
The active configuration returns to its defaults, so the adaptive state starts
from the default initial values. The shadow registers are kept, so one commit
restores the host's settings. A word at the first cycle with ``rst_n`` high is
accepted. Writes to ``COMMIT`` and every access to a datapath window (see
the register map) complete with ``PSLVERR`` while ``rst_n`` is low.
``CTRL.CNT_CLEAR`` is accepted, and the counters stay at zero until ``rst_n``
rises. A read whose first access cycle is the first cycle of ``rst_n`` low
shows ``STATUS`` and ``COMMIT`` as they were before the reset, except
``STATUS`` bit 3. ``rst_n`` low in cycle c clears ``los`` from cycle c + 1, and
that fall sets interrupt bit 2 under the same ``presetn`` rule as any change
of ``los``.

``presetn`` resets the APB slave, the shadow registers, ``CTRL``, the interrupt
registers, ``HIST_CTRL`` and ``LEVEL_MON_CFG``, cancels a pending commit and
restarts the ingress level monitor. A block-start word in a cycle with
``presetn`` low takes no commit. The datapath runs on
with its active configuration, and the counters and the SNR results are kept.
While ``presetn`` is low no transfer is accepted: ``pready`` is low, and nothing
is judged or written. A transfer in progress is judged in its first access
cycle after reset ends and completes normally in the next.

Observation ports
-----------------

Two output ports let a clock-recovery block follow the datapath. Each carries
one word for every valid input word, in word order, and neither can be
stalled. The early port shows the ingress output of word n (the FFE input,
after DC removal and gain) one register after the ingress. The decided port
shows the same ingress output again, together with the P symbols decided for
it and the modulation it was decided in. It is taken from the regressor FIFO
of adaptation, where the word meets its decisions, in the cycle after the
decisions and errors reach adaptation.

.. list-table::
   :header-rows: 1

   * - port
     - DFE build
     - MLSE build
   * - early, word n present in cycle
     - ``t_n + 4``
     - ``t_n + 4``
   * - decided, word n present in cycle
     - ``t_n + 19``
     - ``s_n + 2 = t_(n+WL) + WIN + 19``

These cycles hold in PAM4 and NRZ and for every P, and ``s_n`` is the slicer
cycle of the MLSE build (see launch and output timing). In the product MLSE
build the decided port of word n is at ``t_(n+1) + 101``, which is
``t_n + 102`` with continuous input. In NRZ every word comes out on its own
and does not wait for the other word of its block.

.. list-table::
   :header-rows: 1

   * - field
     - layout
   * - ``obs_early_samples``, ``obs_samples``
     - sample ``i`` of the word in bits ``[i*ADC_W +: ADC_W]``, earliest in
       the lowest lane, two's complement, the ingress output ``u`` of the
       ingress rules
   * - ``obs_decisions``
     - symbol ``k`` of the word in bits ``[2*k +: 2]``, earliest in the lowest
       lane, as the level index 0 (lowest level) to 3 before Gray mapping,
       0 or 3 in NRZ
   * - ``obs_pam4``
     - 1 when the word was decided in PAM4, 0 in NRZ, from the word's own
       configuration epoch

``obs_decisions`` holds the symbols that adaptation uses with the word. These
are the slicer decisions, except in a word that adaptation trains against the
PRBS reference, where they are the reference symbols.

Gaps in ``adc_valid`` do not move the early port or the decided port of the
DFE build. In the MLSE build the decided port of word n waits for word
``n + WL``, as its decisions do, so with no traffic after a word the decided
port of the last WL words waits too.

Both valids are low in every cycle with ``rst_n`` low, as ``rx_valid`` is. A
word whose port cycle falls in or after the first cycle of ``rst_n`` low never
appears on that port, so a word can show on the early port and be lost from
the decided port. After ``rst_n`` both ports start again with the first word
accepted. The data fields are defined only in a cycle with their valid high.

APB4
----

Every transfer takes one wait state. It is judged in its first access cycle,
where a read samples its data and every refusal below is decided, and it
completes in the second, where a write takes effect. ``pstrb`` merges byte
lanes into the old value before the legality check. Write-only bits of a lane
that is not strobed are zero. ``pslverr`` is set, and a write has no
effect, for an unmapped address, a write to a read-only register, an illegal
value (see the field ranges), a shadow write while a commit is pending, and
the datapath windows during ``rst_n``. A refused read returns zero. An address
that is not a multiple of four is unmapped. Reserved bits are ignored on write
and read as zero, and a 16-bit field occupies bits [15:0] unless the map says
otherwise. ``COMMIT.RELOAD_FFE`` and ``RELOAD_LVL`` act only in a write that sets
``GO``, and a write without ``GO`` has no effect. ``IRQ_STATUS`` clears the bits
set in ``pwdata`` on strobed byte lanes. The order rule of ``LOS_ASSERT`` and
``LOS_DEASSERT`` is checked on writes of ``LOS_ASSERT`` only.

Register map
------------

Offsets are bytes. ``S`` marks shadow registers, which reach the datapath only
through a commit. Reset values are after ``presetn`` (shadow) or ``rst_n``
(active copy).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x544D4501
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] P, [12:8] NTAPS, [16:13] ADC_W, [20:17] COEF_W, [22:21] SPS,
       [26:23] MAX_POS, [27] MLSE build
   * - 0x008
     - ``CTRL``
     - RW
     - [0] FREEZE, reset 0. [1] DD_NOW, write 1 to end training, reads 0.
       [2] CNT_CLEAR, write 1 to clear the counters, reads 0
   * - 0x00C
     - ``COMMIT``
     - RW
     - write: [0] GO, [1] RELOAD_FFE, [2] RELOAD_LVL. read: [0] pending,
       [1] in flight
   * - 0x010
     - ``STATUS``
     - RO
     - [0] commit pending, [1] flag in flight, [2] los, [3] ``rst_n`` low,
       [5:4] active epoch, [6] PRBS locked, [7] training, [8] SNR_VALID,
       [9] CNT_SAT, [10] HIST_HELD
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] commit taken, [1] los set, [2] los cleared, [3] window done,
       [4] PRBS lock, [5] PRBS lock lost, [6] SNR window done, [7] counter
       saturated
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - same bits, reset 0
   * - 0x020
     - ``MODE`` S
     - RW
     - [0] PAM4 (1) or NRZ (0), reset 1. [5:4] ALG: 0 LMS, 1 LMF, 2 sign-sign,
       3 error-threshold, reset 0. [8] ADAPT_FFE, [9] ADAPT_TAP, [10]
       ADAPT_LVL, reset 1 each. [11] ATC_EN, reset 0
   * - 0x024
     - ``STEP`` S
     - RW
     - [4:0] FFE, [12:8] TAP, [20:16] LVL, each 4 to 20, reset 10.
       [28:24] LEAK, 0 or 8 to 31, reset 0
   * - 0x028
     - ``FFE`` S
     - RW
     - [4:0] NACT, 5 to NTAPS, reset NTAPS. [12:8] CURSOR, at most
       ``min(NACT-1, DS)``, reset ``floor((NTAPS-1)/2)``
   * - 0x02C
     - ``NPOS`` S
     - RW
     - [3:0] NPOS, 1 to MAX_POS, reset MAX_POS
   * - 0x030
     - ``POS0`` S
     - RW
     - [6:0] pos_0, [14:8] pos_1, [22:16] pos_2, [30:24] pos_3, each below P
   * - 0x034
     - ``POS1`` S
     - RW
     - pos_4 to pos_7 likewise. Reset ``pos_i = floor(i*P/MAX_POS)``. The
       fields of positions at and above MAX_POS are reserved
   * - 0x038
     - ``ETH`` S
     - RW
     - [15:0] E_TH, 0 to ``2**(Y_W-1)-1``, reset 64
   * - 0x040
     - ``LEVEL01`` S
     - RW
     - [15:0] LEVEL_0, [31:16] LEVEL_1, signed ``Y_W`` bits sign-extended,
       reset -384 and -128 (scaled by ``2**(ADC_W-8)``)
   * - 0x044
     - ``LEVEL23`` S
     - RW
     - LEVEL_2, LEVEL_3, reset 128 and 384 (scaled likewise)
   * - 0x048
     - ``THR01`` S
     - RW
     - THR_0, THR_1, reset -256 and 0 (scaled likewise)
   * - 0x04C
     - ``THR2`` S
     - RW
     - [15:0] THR_2, reset 256 (scaled likewise)
   * - 0x050
     - ``TAP_INIT`` S
     - RW
     - [15:0] signed ``B_W`` bits sign-extended, reset 0
   * - 0x054
     - ``DC`` S
     - RW
     - [0] DC_EN, reset 1. [12:8] DC_SHIFT, 9 to 24, reset 12
   * - 0x058
     - ``GAIN`` S
     - RW
     - [7:0] GAIN, reset 64
   * - 0x05C
     - ``LOS_CFG`` S
     - RW
     - [7:0] LOS_MAG, reset 16. [31:16] LOS_WIN, 1 to 65535, reset 16
   * - 0x060
     - ``LOS_ASSERT`` S
     - RW
     - [23:0] count, reset 16, at most LOS_DEASSERT
   * - 0x064
     - ``LOS_DEASSERT`` S
     - RW
     - [23:0] count, reset 64
   * - 0x068
     - ``ATC`` S
     - RW
     - [4:0] WIN, 12 to 20, reset 16. [10:8] BIN, 0 to 4, reset 2.
       [13:12] SMOOTH, reset 1. [23:16] STEP, 1 to 255, reset 8.
       [24] NO_LABEL, reset 0. [25] LABEL_ONLY, reset 0
   * - 0x06C
     - ``TRAIN`` S
     - RW
     - [0] TRAIN_EN, reset 0. [1] HOLD, reset 1. [15:8] LOCK_RUN, 8 to 255,
       reset 64. [31:16] TRAIN_WORDS, reset 4096
   * - 0x070
     - ``PRBS_POLY`` S
     - RW
     - [30:0] taps, bit k-1 set for a term of delay k, not zero, reset
       0x48000000 (PRBS31)
   * - 0x074
     - ``RELOCK`` S
     - RW
     - [15:0] WIN in words, 1 to 65535, reset 16. [31:16] LIMIT in bits,
       reset 400
   * - 0x078
     - ``SEARCH`` S
     - RW
     - [0] EN, reset 0. [11:8] POINTS, 1 to 8, reset 6. [31:16] HOLD in words,
       at least ``HOLD_MIN``, reset 64
   * - 0x080
     - ``SNR_CFG`` S
     - RW
     - [0] EN, reset 0. [12:8] WIN, window of ``2**WIN`` words, 0 to 16,
       reset 10
   * - 0x084
     - ``PE_MARGIN`` S
     - RW
     - [15:0] M, 0 to ``2**(Y_W-1)-1``, reset 32 (scaled by
       ``2**(ADC_W-8)``)
   * - 0x088
     - ``GEAR`` S
     - RW
     - [4:0] START, 0 to 16, reset 0. [23:8] WORDS, 1 to 65535, reset 256.
       [31] EN, reset 0
   * - 0x08C
     - ``GEAR_STATUS``
     - RO
     - [4:0] EXP, the offset ``o``. [8] ARMED. [31:16] COUNT, the count
       ``k``. All after the latest published word
   * - 0x090
     - ``LEVEL_MON_CFG``
     - RW
     - [0] EN, reset 1. [11:8] WIN, window of ``2**WIN`` words, 0 to 12,
       reset 6. Not a shadow register, reset by ``presetn``. A write
       restarts the level monitor
   * - 0x09C
     - ``ATC_MARGIN`` S
     - RW
     - [15:0] MARGIN, reset 0
   * - 0x100 + 4j
     - ``COEF_INIT_j`` S
     - RW
     - signed ``COEF_W`` bits sign-extended, j below NTAPS. Reset unity
       (``2**CF``) at the reset cursor, zero elsewhere
   * - 0x200
     - ``SNAP``
     - RW
     - write [0] takes a snapshot. Read [0] is 1 once a snapshot has been taken
   * - 0x204
     - ``TAP_RB``
     - RO
     - DFE tap b
   * - 0x208
     - ``LEVEL01_RB``
     - RO
     - L_0, L_1 in the ``LEVEL01`` layout
   * - 0x20C
     - ``LEVEL23_RB``
     - RO
     - L_2, L_3
   * - 0x210
     - ``THR01_RB``
     - RO
     - t_0, t_1
   * - 0x214
     - ``THR2_RB``
     - RO
     - t_2
   * - 0x218
     - ``HIST_CTRL``
     - RW
     - [0] HOLD, reset 0 by ``presetn``. [1] HELD, read only
   * - 0x280 + 4j
     - ``COEF_RB_j``
     - RO
     - coefficient j, j below NTAPS
   * - 0x300
     - ``PRBS_ERRORS``
     - RW
     - [31:0] mismatched bits against the PRBS reference, saturating. A write
       loads it
   * - 0x304
     - ``PRBS_BITS``
     - RW
     - [31:0] bits compared against the PRBS reference, saturating. A write
       loads it
   * - 0x308
     - ``SEARCH_STATUS``
     - RO
     - [2:0] point in use, [6:4] point that last locked, [15:8] points
       tried, [16] search word, [17] PRBS locked
   * - 0x310
     - ``SNR_DB``
     - RO
     - [15:0] signed SNR of the last window in ``2**-8`` dB, bits [31:16]
       read as zero
   * - 0x314
     - ``SNR_SIGNAL``
     - RO
     - [31:0] ``S >> 16`` of the last window
   * - 0x318
     - ``SNR_ERROR``
     - RO
     - [31:0] ``E >> 16`` of the last window
   * - 0x31C
     - ``LEVEL_MON``
     - RO
     - [16:0] MEAN of the last closed level window, the mean sum of the
       on-time ``|u|`` of a word in y units. [31] VALID. Both zero after
       ``rst_n`` and after a restart of the level monitor
   * - 0x320
     - ``PE_ERRORS``
     - RW
     - [31:0] pseudo-errors, saturating. A write loads it
   * - 0x324
     - ``PE_BITS``
     - RW
     - [31:0] decided bits of the words examined for pseudo-errors,
       saturating. A write loads it
   * - 0x400 + 16q
     - ``SP_q_A`` S
     - RW
     - start point q below 8: [15:0] ``sp_q(-2)``, [31:16] ``sp_q(-1)``,
       signed ``COEF_W`` bits sign-extended
   * - 0x404 + 16q
     - ``SP_q_B`` S
     - RW
     - [15:0] ``sp_q(0)``, [31:16] ``sp_q(1)``, likewise
   * - 0x408 + 16q
     - ``SP_q_C`` S
     - RW
     - [15:0] ``sp_q(2)``, likewise. [31:16] ``spb_q``, signed ``B_W`` bits
       sign-extended
   * - 0x800 + 4i
     - ``HIST_i``
     - RO
     - histogram word i, i below 512

Every signed field is sign-extended on read. A value outside a field's range
is illegal. Every register from 0x200 up is a datapath window except the
start-point table and ``TABLE_INIT``, which are shadow registers. The offsets
0x40C + 16q and 0x480 to 0x4FC are unmapped. A snapshot
requested by a write completing at ``t_w`` holds, for the coefficients, the
tap and the levels, the latest publish made at a cycle up to ``t_w + 1``, or
the reset values if there was none since ``rst_n``. Before the first snapshot
after ``rst_n`` the readback registers read zero. For the thresholds it holds the
slicer's values during cycle ``t_w + 1``, which change at cycle ``t_j + 40``
after a window and at ``t_n + 18`` for a flagged word that reloads them.

Interrupts
----------

``IRQ_STATUS`` bits are set at the end of the cycle of their event: the cycle
a commit is taken, the first cycle in which ``los`` shows a new value, ``t_j + 40``
of a threshold-control window, and the cycles given under monitors for an SNR
window and a counter that saturates. A search dropped by a commit sets no
bit 3. A write of 1 clears a bit. A set and a clear in
the same cycle leave the bit set. ``irq`` is the registered OR of the enabled
bits, one cycle after them.

A change of ``los`` is an event only when ``presetn`` is high both in the cycle
of the change and in the cycle before. So the first cycle after ``presetn``
ends sets neither bit 1 nor bit 2, even when both resets end together and
``los`` falls there. We do not compare against a cycle with ``presetn`` low,
because after a reset of a single cycle from power-up the ``los`` of that cycle
is the power-up value.

MLSE build
----------

The MLSE build (``BUILD`` = MLSE) replaces the DFE by a four-state Viterbi
detector. Every other unit is the same, and every rule above holds unless this
section changes it. The build has three more parameters.

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - product
     - meaning
   * - ``MLSE_BLOCK``
     - 2 to P, divides P
     - 50
     - symbols decided per MLSE block
   * - ``MLSE_ACQ``
     - 1 to 32
     - 16
     - acquisition symbols before a block
   * - ``MLSE_TB``
     - 1 to 32
     - 16
     - traceback symbols after a block

Derived quantities:

- ``NB = P / MLSE_BLOCK`` MLSE blocks per word.
- ``WIN = MLSE_ACQ + MLSE_BLOCK + MLSE_TB`` trellis stages per window.
- ``WL = 1 + floor((MLSE_TB - 1) / P)`` words that must follow a word before
  its last window is complete (1 in the product).
- ``BMS = 2*ADC_W - 10`` branch metric shift, ``BM_MAX = 1023``, path metrics
  of ``PM_W = 12`` bits.

The detector holds ``NB * WIN`` add-compare-select engines (164 in the
product), one trellis stage per engine and cycle.

Table
~~~~~

The state is the previous symbol. Branch ``(i, j)`` from state i to state j
decides symbol j after symbol i and expects the level ``T[i][j]``, a signed
``Y_W``-bit entry of the 16-entry table. In NRZ only states 0 and 3 exist and
only the four entries with ``i, j`` in {0, 3} are used.

Trellis arithmetic
~~~~~~~~~~~~~~~~~~

Let ``y_m`` be the FFE output of global symbol m (the FFE rules above, with
``y_m = 0`` for m below zero after ``rst_n``). MLSE block b covers symbols
``b*MLSE_BLOCK`` to ``b*MLSE_BLOCK + MLSE_BLOCK - 1``. Its window is the
``WIN`` symbols from ``b*MLSE_BLOCK - MLSE_ACQ`` on, and window stage s
(0 to ``WIN - 1``) takes symbol ``b*MLSE_BLOCK - MLSE_ACQ + s``. A block
belongs to the word that holds its symbols, and it decodes with that word's
modulation and with the table of that word's output block (see banks below).

- Branch metric of stage s: ``BM[i][j] = min((D**2) >> BMS, BM_MAX)`` with
  ``D = |y - T[i][j]|`` in PAM4 and ``D = |y - T[i][j]| >> 1`` in NRZ, ``y``
  being the stage's symbol. The metric saturates at ``D = 2**ADC_W``, which
  is twice the half spacing of the PAM4 levels (256 y units against 128 at
  ``ADC_W = 8``). The NRZ levels are three times as far apart, so without the
  halving the saturation would lie inside their decision region, where the
  two branches of a sample near the middle of the eye would get equal
  metrics. Halving puts it at 512 y units, beyond the half spacing of 384.
- Path metrics ``PM[0..3]`` are unsigned ``PM_W``-bit values, all zero before
  stage 0.
- Normalization. At the start of every stage, when bit ``PM_W - 1`` is set in
  every path metric of the active states (all four in PAM4, states 0 and 3 in
  NRZ), that bit is cleared in all of them.
- Add-compare-select. For every active state j,
  ``PM'[j] = min over active i of (PM[i] + BM[i][j])``. The survivor of j is
  the lowest i that reaches the minimum.
- Decision. After stage ``WIN - 1`` the best final state is the active state
  with the lowest path metric, the lowest index on a tie. Tracing the
  survivors back from it gives the state after every stage, and the states
  after stages ``MLSE_ACQ`` to ``MLSE_ACQ + MLSE_BLOCK - 1`` are the decisions
  ``d_m`` of the block's symbols.

The path-metric spread after a stage is at most ``BM_MAX``, because every
state reaches every state in one step. With the normalization no path metric
or candidate sum exceeds 4093, so nothing wraps or saturates. Windows share no
state.

Launch and output timing
~~~~~~~~~~~~~~~~~~~~~~~~

The FFE output of word n reaches the detector at ``t_n + 11``. A window is
complete when the word that holds its last symbol has arrived, so every valid
word completes exactly ``NB`` windows, fewer for the first words after
``rst_n``, whose missing earlier blocks do not exist. The decisions of word n
are complete when word ``u = n + WL`` has arrived, and they reach the slicer,
with their slicer inputs, at cycle::

    s_n = t_u + WIN + 17

In the product this is ``t_(n+1) + 99``, so ``rx_bits`` of a PAM4 block follows
``adc_data`` of its word by 103 cycles with continuous input (limit 110). With
no traffic after word n its decisions wait for word u. Gaps never starve or
stall the engines in flight.

In the MLSE build every delay that the sections above count from the slicer
input of word n (``t_n + 17`` there) is counted from ``s_n`` instead. So the
decisions and errors reach adaptation at ``s_n + 1``, ``rx_bits`` of a block
that ends with word n appears at ``s_n + 3``, adaptation state after word n is
published at ``s_n + 9``, the training and counter timings move likewise, and
threshold control closes its windows and publishes at ``s_j + 23``. Where
two words are compared by their arrival cycles for a rule at the slicer (such
as the 512 cycles after a training restart), their slicer cycles are compared
instead. The FFE block that starts with word m uses the coefficients of the
latest publish of its own epoch made at a cycle up to ``t_m + 2``, which in
the DFE build is the rule ``t_n <= t_m - 24`` above. The thresholds serve only
the pseudo-error monitor and the histogram in this build.

The slicer-side rules then read as follows, where ``t_r`` after ``rst_n`` is
the first cycle with ``rst_n`` high, as above.

.. list-table::
   :header-rows: 1

   * - rule
     - DFE build
     - MLSE build
   * - training lock allowed after ``rst_n``
     - ``t_n >= t_r + 512``
     - ``s_n >= t_r + 529``
   * - training lock allowed after a restart by flagged word f
     - ``t_n >= t_f + 512``
     - ``s_n >= s_f + 512``
   * - ``DD_NOW`` written at ``t_c`` ends training for word n
     - ``t_n + 17 >= t_c + 2``
     - ``s_n >= t_c + 2``
   * - lock, loss of lock and counters of word n in ``STATUS`` and registers
     - ``t_n + 19``
     - ``s_n + 2``
   * - a restart clears ``STATUS`` bit 6
     - ``t_f + 19``
     - ``s_f + 2``
   * - threshold-control window of closing word j published
     - ``t_j + 40``
     - ``s_j + 23``
   * - next window starts with counted word m
     - ``t_m >= t_j + 30``
     - ``s_m >= s_j + 30``
   * - search of closing word j dropped by flagged word f
     - ``t_f - t_j <= 22``
     - ``s_f - s_j <= 22``
   * - slicer thresholds reloaded by flagged word f
     - ``t_f + 18``
     - ``s_f + 1``

Start points in the MLSE build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There is no DFE tap, so the DFE tap field of a point gives the post-cursor
of the table. A load of point Q sets the FFE taps as above and the table
accumulators to::

    c_l     = sat_Y_W(TI[0][l] - ((TI[0][0] + TI[0][3]) >>> 1))
    T[i][j] = sat_Y_W(c_j + ((spb_Q * c_i) >>> BF))

with ``TI`` the ``TABLE_INIT`` of the loading word's epoch. This is the
table ``g*(L_j + b*L_i)`` of the bring-up with ``b = spb_Q / 2**BF``, and the
block takes the scale ``g`` from ``TABLE_INIT``. Row 0 of a bring-up
``TABLE_INIT`` is ``g*L_j + g*b*L_0``, whose post-cursor term is the same in
every entry, so ``c_l``, row 0 about the mean of its outer entries, is
``g*L_l`` whatever post-cursor the host wrote, for levels symmetric about
zero (``L_0 = -L_3``, as the reset levels are). The reset ``TABLE_INIT``
gives ``g = 1``. The load comes after any reload of the same flagged word,
and the loading word is frozen like every search word.

The point's table is published with the word that loads it, like its FFE
taps, and reaches each word through the table banks below. Every table
publish carries the point index of the latest load, and a bank keeps the
index of the table written into it. A bank loaded from ``TABLE_INIT`` by a
flagged word holds no point's table and keeps the index of the bank it
replaces. ``point(m)`` is the index of the bank that word m is decided with.
Word m is decided with point Q when that bank holds Q's table from a publish
and the FFE block of word m uses a publish of point Q, by the rule
``t_m + 2`` above.

The banks drop a publish while fewer than two banks are free, so a point's
table can reach the detector well after its taps, by an amount that depends
on when the banks last changed. With one PAM4 word per cycle, the first word
decided with a point reaches the slicer between ``WL + WIN + 24`` and
``2*(WL + WIN) + 22`` words after the word that loads it (107 and 188 in the
product):

- The taps are published at ``s_m + 9`` and reach the FFE block of word k
  when ``t_k + 2 >= s_m + 9``, so ``s_k >= s_m + WL + WIN + 24``.
- A write at cycle c replaces the current bank, which the words that took it
  up to cycle c hold until ``c + WL + WIN + 6``. The write before the point's
  first publish came at ``s_m + 8`` at the latest, so two banks are free by
  ``s_m + WL + WIN + 15``. Search words are frozen, so every publish up to the
  next load carries the point's table, and the one of that cycle is written.
- A table written at cycle c serves the words with ``t_k + 11 > c``, whose
  decisions reach the slicer from ``c + WL + WIN + 7``.

The search therefore judges a point only by the words decided with it:

- Only search words decided with ``cur`` count toward the hold, so the hold
  of a point starts when both its taps and its table have arrived, and the
  ``HOLD``-th word decided with it loads the next point.
- A search word that is not decided with ``cur``, as it stands after the rules
  for that word, does not lock the generator. Its bits still count in the
  checker's run. The word that steps the search and the words after it that
  still carry the old point never lock, so no later point is on its way
  through the banks when a lock load is made, and the words after the lock
  keep the locked point's table.

A lock thus loads the point whose taps and table made the decisions that
locked.

Previous decision and slicer input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``d_(-1)`` of a word is the last decision of the previous valid word, 0 after
``rst_n`` and at the flagged word of a modulation change. The slicer input of
symbol k, with the table of its output block, is::

    x_k = sat_X_W(y_k - T[d_(k-1)][d_k] + T[d_k][d_k])

and the slicer's level targets are the table diagonal ``L_l = T[l][l]`` of the
same table, so the error is ``e_k = sat_Y_W(T[d_(k-1)][d_k] - y_k)`` where
nothing saturates. Threshold control labels every symbol with its MLSE
decision, which does not depend on the thresholds. It also bins each word with
the diagonal of the word's own table, so the level centres of a window without
labels (``ATC.NO_LABEL`` set), the allowed edges of its search and indices 388
to 391 of the readback all use that diagonal, and so does the threshold clamp
of the start-point search.

Table adaptation
~~~~~~~~~~~~~~~~

Adaptation owns the table. Each entry has an accumulator ``wt[i][j]`` of
``Y_W + AF`` bits and ``T[i][j] = wt[i][j] >>> AF``. With ``MODE.ADAPT_LVL``
set, word n adds, for each entry::

    g[i][j] = sum over positions p with (d_(p-1), d_p) = (i, j) of e_p
    wt[i][j] = wt[i][j] - ((g[i][j] << AF) >>> STEP.LVL)

The decision before position 0 is the word's ``d_(-1)``. The current-symbol
swing ``T[0][3] - T[0][0]`` is the gain reference, so those two entries move
together: both take the update computed from ``g[0][0] + g[0][3]``. Every other
entry adapts, ``T[3][3]`` included. Each accumulator saturates to its width.
The table adapts in NRZ as well. There only the four entries with ``i, j`` in
{0, 3} see errors, and the others keep their values.

During training the error of symbol k is ``sat_Y_W(T[r_k][r_k] - x_k)``
with ``r`` the reference symbols and ``x_k`` the slicer input formed from the
MLSE decisions, and the update above takes the pair ``(r_(p-1), r_p)``.
The FFE adapts by the rules above with this error. There is no DFE tap, and
``MODE.ADAPT_TAP`` and ``STEP.TAP`` have no effect.

A commit that reloads the levels (``COMMIT.RELOAD_LVL`` or a modulation
change) loads the accumulators from ``TABLE_INIT``, and so does ``rst_n``
with the reset values of ``TABLE_INIT``. A start-point load sets them to the
point's table (see Start points in the MLSE build).

Bring-up
~~~~~~~~

The FFE and the table adapt together, and either of them can take the channel
memory. Every gradient position updates the whole FFE but only one of the
sixteen table entries, so from a table without intersymbol interference the
FFE removes the post-cursor long before the table can take it. The detector is
then left with a memoryless table behind a linear equalizer, whose noise
enhancement costs more than the trellis gains. On a dispersion-limited link
the host therefore starts the table as a partial response, and the FFE
converges toward it:

- After ``rst_n`` and ``presetn`` the host writes ``MODE`` (modulation, LMS,
  ``ADAPT_FFE`` and ``ADAPT_LVL`` set) and keeps the reset steps.
- It measures the received outer level ``A`` at the FFE input in y units with
  the ingress level monitor. Once the signal has been present for
  ``4 * 2**DC_SHIFT / NS`` words (164 words at the reset ``DC_SHIFT`` and
  P = 100), so that the DC loop has settled, it writes ``LEVEL_MON_CFG`` with
  ``EN`` set (``WIN`` = 6 serves) and reads ``LEVEL_MON`` until ``VALID`` is
  set. The write restarts the monitor, so the result comes from a window that
  began after it.
- With the unity centre tap the FFE passes the on-time sample through, and
  ``MEAN/P`` is its mean magnitude in y units. With equiprobable
  PAM4 levels ``±A/3`` and ``±A`` the mean magnitude is ``2A/3``, so
  ``A = 1.5 * MEAN / P``. With equiprobable NRZ levels ``±A`` it is ``A``, so
  ``A = MEAN / P``. Intersymbol interference and noise that leave the sign of a
  sample unchanged do not move the mean magnitude, because they are
  independent of the symbol and symmetric, so only samples pushed across zero
  bias ``A`` upward. The scale is ``g = A / L_3``.
- It writes ``TABLE_INIT`` with ``T[i][j] = g*(L_j + b*L_i)``, where ``L`` are
  the ``LEVEL`` values and ``b`` is the first post-cursor of the link relative
  to the main cursor. Without an estimate it takes ``b = 1/4``, which suits
  positive post-cursors near a quarter. A link with a negative or a much
  larger post-cursor needs ``b`` from a channel estimate, because from a start
  of the wrong sign adaptation settles on a wrong table.
- It commits with ``RELOAD_FFE`` and ``RELOAD_LVL``, so the FFE restarts from
  ``COEF_INIT`` (the unity centre tap) and the table from ``TABLE_INIT``,
  whatever adaptation did while the level was measured. Adaptation is
  decision-directed from the flagged word. The host may instead measure ``A``
  first, pulse ``rst_n`` and commit before the next word. ``rst_n`` keeps the
  shadow registers, so the commit loads the written table, and adaptation
  then starts from the datapath reset.
- The slicer's level targets are then the diagonal ``g*(1 + b)*L_l``, and the
  thresholds serve only the pseudo-error monitor. A host that reads that
  monitor scales ``THR`` by ``g*(1 + b)`` or sets ``ATC_EN``.

The scale matters because the swing ``T[0][3] - T[0][0]`` is the only gain
reference of the table. A start at the nominal levels on a link whose
received level is well below them leaves the held swing far above the signal.
The FFE then raises its gain toward that swing while the free entries move
down toward the signal, so the rows of the table part and the detector
settles on a table that fits no channel. With the start at the received level
the FFE and the table begin consistent and no row has to move far.

The reset value of ``TABLE_INIT`` has no post-cursor and suits links without
channel memory, where a quarter start leaves decision errors that
decision-directed adaptation does not remove. The DFE build is brought up by
the same sequence, with ``b`` in ``TAP_INIT`` (128 for one quarter) and with
``LEVEL`` and ``THR`` scaled by ``g``, and the two builds are compared after
it.

Table banks
~~~~~~~~~~~

Adaptation publishes the whole table once per valid word, at ``s_n + 9``,
tagged with the word's epoch and the point index of the latest load. The
detector keeps three banks and a current bank.

- A word holds the bank of its output block from cycle ``t_n + 11`` to cycle
  ``s_n``. A bank is free when it is not current and no word holds it.
- A block-start word takes the current bank at ``t_n + 11``. The block-end
  word of an NRZ block takes the bank of its block start. Every MLSE block of
  a word and the slicer inputs of the word use that bank.
- A publish at cycle c with the detector's epoch is written to the lowest
  free bank when at least two banks are free during cycle c, and that bank is
  current from cycle c + 1. Otherwise it is dropped. A publish with an older
  epoch is dropped.
- A flagged word that reloads the levels writes ``TABLE_INIT`` of the active
  configuration into the lowest free bank at ``t_f + 11`` and takes it as the
  current bank. A flagged word without a reload keeps the current bank. From
  ``t_f + 11`` the detector's epoch is that of the flagged word, so a publish
  in that cycle is of an older epoch and is dropped.
- After ``rst_n`` bank 0 is current and holds the reset values of
  ``TABLE_INIT``.

An ordinary publish leaves a bank free, and the commit rule below keeps the
words before a flagged word out of the detector by the next commit, so a
flagged word always finds a free bank.

Commits in the MLSE build
~~~~~~~~~~~~~~~~~~~~~~~~~

The flag is in flight from ``t_f + 1`` until the cycle of the flagged word's
publish, ``s_f + 9``, inclusive, and ``STATUS.IN_FLIGHT`` shows it. A commit
is taken only at a block-start word that arrives after that cycle. In the
DFE build the same rule gives the 27 cycles stated above. Note that the
flagged word's publish waits for word ``f + WL``, so a commit can stay
pending while the input is idle.

Registers of the MLSE build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x0A0
     - ``MLSE_CFG``
     - RO
     - [6:0] MLSE_BLOCK, [13:8] MLSE_ACQ, [21:16] MLSE_TB. Reads zero in
       the DFE build, where it is mapped too
   * - 0x500 + 4*(4i + j)
     - ``TABLE_INIT_ij`` S
     - RW
     - signed ``Y_W`` bits sign-extended. Reset ``LEVEL_j`` reset value (no
       intersymbol interference). Unmapped in the DFE build
   * - 0x580 + 4*(4i + j)
     - ``TABLE_RB_ij``
     - RO
     - entry ``T[i][j]`` from the snapshot, under the snapshot rule of the
       coefficients. Unmapped in the DFE build

In the MLSE build ``TAP_RB`` reads zero, and ``LEVEL01_RB`` and
``LEVEL23_RB`` read the table diagonal ``T[l][l]`` of the same snapshot.

Untruncated reference
~~~~~~~~~~~~~~~~~~~~~

For acceptance the reference model also runs one Viterbi over the whole record
from the first symbol after ``rst_n``, with the same branch metrics (each
symbol with the table its block used) and unbounded path metrics. At least
99.99% of the MLSE decisions must agree with it. Across a modulation change
the untruncated Viterbi uses the states of each symbol's own modulation, and a
state that was not used before the change starts from a metric that no path
reaches.

A window differs from the untruncated Viterbi in three ways only: it starts
from equal path metrics, it ends after its traceback symbols, and it decodes
its acquisition and traceback symbols with its own block's table. Its
decisions must therefore equal the untruncated ones wherever all three make
no difference, which the model checks on every MLSE block where:

- every symbol of the window has the same table and the same modulation in
  the untruncated Viterbi as the block,
- the window's path metrics before the block's first stage differ from the
  untruncated path metrics at that symbol by one constant over all active
  states (the acquisition has merged), and
- the four survivors of the window, traced back from its last stage, pass
  through one state at the block's last stage (the traceback has merged).

The model reports the number of blocks checked, the number left out by each
condition and every block whose decisions differ, which fails the test.
