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
  cleared. Otherwise it is kept. The state is 0 after ``rst_n``. The first word
  after ``rst_n`` and every flagged word start a new window.
- Every word carries a freeze tag, set when the ``los`` state after that word
  (including a window that closes with it) is set or when ``CTRL.FREEZE`` is set
  during cycle ``t_n``. The ``los`` port shows the state from cycle
  ``t_n + 3`` of the word that changed it.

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

Levels ``L_0 .. L_3`` and thresholds ``t_0 < t_1 < t_2`` are ``Y_W``-bit signed.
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

- Error: ``e_k = sat_Y_W(L(d_k) - x_k)``.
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
     - ``sum e_p * r_j``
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
y units. Before the step is added, leakage subtracts ``w_j >>> LEAK`` when
``LEAK`` is not zero. Accumulators of taps ``j >= NACT`` are held at zero.
The sign is that of the lead paper, ``e`` being target minus slicer input.

The DFE tap has an accumulator ``wb`` of ``B_W + AF`` bits and ``b = wb >>> AF``.
Because the tap enters the slicer input with a minus sign, its update is::

    wb = wb - (((sum e_p * L(d_(p-1))) << BSH) >>> STEP.TAP)

with ``BSH = BF + AF - 2*ADC_W - 2``. The decision before position 0 is the
word's ``d_(-1)``.

The inner levels ``L_1`` and ``L_2`` have accumulators ``wl`` of ``Y_W + AF``
bits, ``L = wl >>> AF``, and for each level l::

    wl_l = wl_l - (((sum over positions with d_p = l of e_p) << AF) >>> STEP.LVL)

``L_0`` and ``L_3`` are taken from the level registers of the word's epoch and
never adapt, so they hold the gain reference. The tap and level updates of a word both use the
levels and tap as they were before that word, and each accumulator is
saturated once, after leakage and step are applied. ``MODE.ADAPT_FFE``,
``ADAPT_TAP`` and ``ADAPT_LVL`` enable the three updates. In NRZ the levels do not adapt. The algorithm choice
applies to the FFE only. The tap and the levels always use these LMS rules.

Adaptive state is published once per valid word, at cycle ``t_n + 26``, tagged
with the epoch of word n. The block that starts with word m uses the state
after the latest word n of its own epoch with ``t_n <= t_m - 24``. Where no
such word exists, it uses the state it held at the start of its epoch (see
commits below).

Threshold control
~~~~~~~~~~~~~~~~~

With ``ATC.EN`` set, the slicer keeps, for each active threshold (three in
PAM4, ``t_1`` in NRZ), 64 histogram bins of width ``2**ATC.BIN`` y units
centred on the threshold's current value. Every symbol of every counted word
enters: bin ``((x_k - t_i) >>> ATC.BIN) + 32`` is incremented when it lies in
0 to 63. Bin counters are 21 bits and saturate. Words with the freeze tag are
not counted.

A window closes with the first counted word that brings the number of counted
symbols (P per word) to ``2**ATC.WIN`` or more. Then, for each threshold:

- Smooth over ``W = ATC.SMOOTH`` bins on each side:
  ``s_b = sum h_(b+k)`` for k from -W to W, for every b in [W, 63-W].
- Pick the minimum ``s_b``. Ties go to the b nearest 32, and of two equally
  near, to the lower b. So a flat or empty histogram keeps the threshold.
- Move ``m = (b - 32) * 2**ATC.BIN``, clamped to ``±ATC.STEP``, and saturate to
  ``Y_W`` bits.

In PAM4 the three moved thresholds are kept only if each neighbour pair stays
at least ``2**ATC.BIN`` apart. Otherwise all three keep their old values. The
result is published at cycle ``t_j + 40`` for the closing word j, tagged with
the epoch of word j, and the slicer's own thresholds take it in that cycle. A
block that starts with word m uses it when ``t_m >= t_j + 30`` and m is of the
same epoch as j. The next window starts with the first counted word m with
``t_m >= t_j + 30``. Words in between are not counted.

A symbol is binned against the slicer's thresholds in the cycle its word
reaches the slicer (``t_n + 17``), so a window that spans a change of the
slicer's thresholds is binned against both. A flagged word restarts the
window, including during the uncounted words after a close, and is the first
word of the new window when it is counted. A search whose closing word j has a
flagged word f with ``t_f - t_j <= 22`` is dropped and publishes nothing.
A later flagged word leaves the search to finish, and its result is published
but used only by blocks of its own epoch. When the flagged word reloads the
thresholds, it is binned against the reloaded values.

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
  locked already and ``t_n >= t_r + 512`` for the last restart at ``t_r``.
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
  reference symbol before its first symbol as the previous decision. Training
  ends after ``TRAIN_WORDS`` such words (never when it is zero), or for words
  that reach the slicer at ``t_n + 17 >= t_c + 2`` after a ``CTRL.DD_NOW``
  write completing at ``t_c``. Then the error is decision-directed again and
  the count goes on.
- Hold. While ``TRAIN_EN`` and ``HOLD`` are set and training has not ended, a
  word that does not use the reference reaches adaptation with its freeze tag
  set.
- Restart. ``rst_n`` and a flagged word whose commit changed ``TRAIN``,
  ``PRBS_POLY``, ``RELOCK`` or the modulation restart training: unlocked,
  history and run cleared, training not ended. ``t_r`` is the first cycle
  after ``rst_n`` or ``t_f`` of the flagged word, which is then the first
  word of the new stream. ``rst_n`` clears the counters.
- Timing. A lock or loss of lock decided by word n shows in ``STATUS`` and
  sets its interrupt bit from cycle ``t_n + 19``. A word's bits are in the
  counters read by a transfer whose first access cycle is ``t_n + 19`` or
  later. ``STATUS.training`` is set while ``TRAIN_EN`` is set and training has
  not ended, and clears from ``t_c + 3`` after a ``DD_NOW`` write. A restart
  clears ``STATUS`` bit 6 from ``t_f + 19`` without setting interrupt bit 5.
- Windows. Relock windows are consecutive groups of ``RELOCK.WIN`` words that
  use the reference, counted from the lock. When ``DD_NOW`` and a restart reach
  the slicer in the same cycle, training ends.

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

Both resets are synchronous and active low.

``rst_n`` resets the datapath. While it is low, ``adc_valid`` is ignored,
``rx_valid`` is low and no publish is made. Pipeline valids, histories, the
DC estimate, LOS, adaptation accumulators, threshold control, the DFE carry
and the commit sequencer return to defaults. A pending commit is cancelled.
The active configuration returns to its defaults, so the adaptive state starts
from the default initial values. The shadow registers are kept, so one commit
restores the host's settings. A word at the first cycle with ``rst_n`` high is
accepted. APB accesses to ``COMMIT`` (write), ``SNAP`` and the readback
registers complete with ``PSLVERR`` while ``rst_n`` is low.

``presetn`` resets the APB slave, the shadow registers, ``CTRL``, the interrupt
registers and cancels a pending commit. The datapath runs on with its active
configuration. While ``presetn`` is low ``pready`` is low, so no transfer
completes. A transfer in progress completes normally after reset ends.

APB4
----

Every transfer takes one wait state. It is judged in its first access cycle,
where a read samples its data and every refusal below is decided, and it
completes in the second, where a write takes effect. ``pstrb`` merges byte lanes into the old
value before the legality check. ``pslverr`` is set, and a write has no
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
     - [0] FREEZE, reset 0. [1] DD_NOW, write 1 to end training, reads 0
   * - 0x00C
     - ``COMMIT``
     - RW
     - write: [0] GO, [1] RELOAD_FFE, [2] RELOAD_LVL. read: [0] pending,
       [1] in flight
   * - 0x010
     - ``STATUS``
     - RO
     - [0] commit pending, [1] flag in flight, [2] los, [3] ``rst_n`` low,
       [5:4] active epoch, [6] PRBS locked, [7] training
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - [0] commit taken, [1] los set, [2] los cleared, [3] window done,
       [4] PRBS lock, [5] PRBS lock lost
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
       [13:12] SMOOTH, reset 1. [23:16] STEP, 1 to 255, reset 8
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
   * - 0x280 + 4j
     - ``COEF_RB_j``
     - RO
     - coefficient j, j below NTAPS
   * - 0x300
     - ``PRBS_ERRORS``
     - RO
     - [31:0] mismatched bits against the PRBS reference, saturating
   * - 0x304
     - ``PRBS_BITS``
     - RO
     - [31:0] bits compared against the PRBS reference, saturating

Every signed field is sign-extended on read. A value outside a field's range
is illegal. The registers at 0x200 and above are datapath windows. A snapshot
requested by a write completing at ``t_w`` holds, for the coefficients, the
tap and the levels, the latest publish made at a cycle up to ``t_w + 1``, or
the reset values if there was none since ``rst_n``. Before the first snapshot
after ``rst_n`` the readback registers read zero. For the thresholds it holds the
slicer's values during cycle ``t_w + 1``, which change at cycle ``t_j + 40``
after a window and at ``t_n + 18`` for a flagged word that reloads them.

Interrupts
----------

``IRQ_STATUS`` bits are set at the end of the cycle of their event: the cycle
a commit is taken, the first cycle in which ``los`` shows a new value, and ``t_j + 40``
of a threshold-control window. A write of 1 clears a bit. A set and a clear in
the same cycle leave the bit set. ``irq`` is the registered OR of the enabled
bits, one cycle after them.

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

- Branch metric of stage s: ``BM[i][j] = min(((y - T[i][j])**2) >> BMS,
  BM_MAX)`` with ``y`` the stage's symbol.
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

Previous decision and slicer input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``d_(-1)`` of a word is the last decision of the previous valid word, 0 after
``rst_n`` and at the flagged word of a modulation change. The slicer input of
symbol k, with the table of its output block, is::

    x_k = sat_X_W(y_k - T[d_(k-1)][d_k] + T[d_k][d_k])

and the slicer's level targets are the table diagonal ``L_l = T[l][l]`` of the
same table, so the error is ``e_k = sat_Y_W(T[d_(k-1)][d_k] - y_k)`` where
nothing saturates. Threshold control labels every symbol with its MLSE
decision, which does not depend on the thresholds.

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
with the reset values of ``TABLE_INIT``.

Table banks
~~~~~~~~~~~

Adaptation publishes the whole table once per valid word, at ``s_n + 9``,
tagged with the word's epoch. The detector keeps three banks and a current
bank.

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

``TABLE_INIT`` is a shadow register and not a datapath window, although it
lies above 0x200, so it can be written while ``rst_n`` is low. In the MLSE
build ``TAP_RB`` reads zero, and ``LEVEL01_RB`` and ``LEVEL23_RB`` read the
table diagonal ``T[l][l]`` of the same snapshot.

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

Rules for parts not built yet
-----------------------------

The start-point search of training is not in this release. The rule below
is fixed now so that it is built and tested as stated.

- Training start points. Before the self-synchronizing checker locks,
  adaptation is held, and the tap, levels and thresholds step through a small
  table of starting points (for example tap 0 with nominal levels, then tap 0.5 with halved
  levels) until the checker locks. Training then starts from the unity
  cursor tap. A record with a differential delay of one symbol and a split of
  0.5 must lock and train within the convergence budget of 2^18 symbols.
