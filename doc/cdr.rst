Thames-CDR interface specification
==================================

``tme_cdr`` recovers the sampling phase of one lane. Every word it takes a
timing observation from the equalizer, runs a Mueller-Müller timing detector
over the word, filters the result in a second-order loop and drives the code
of the phase interpolator that sets the ADC sampling phase. A frequency
acquisition aid brings the loop into its pull-in range, and a lock detector
on the slicer-error magnitude decides when acquisition ends. It runs on the
equalizer's 531.25 MHz clock and has its own APB4 register port.

The DSP clock is divided from the recovered ADC clock, so every word carries
exactly P symbols whatever the frequency offset. An offset between the far
transmitter and the local reference shows as a steady ramp of the code. The
code is modular: 127 + 1 wraps to 0 and moves the sampling instant by one
step of 1/128 UI, never by a symbol.

This document is what verification works from. Every number and rule that
the reference model needs is given here once. The testbench's interpolator
and ADC model, with its delay, is given in the verification notes.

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
     - symbols per word, as in the equalizer
   * - ``SPS``
     - 1 or 2
     - 1
     - samples per symbol
   * - ``ADC_W``
     - 6 to 8
     - 8
     - sample width
   * - ``BUILD``
     - 0 or 1
     - 0 or 1
     - build of the equalizer, 0 DFE and 1 MLSE

The parameters must equal those of the equalizer instance that feeds the
block. ``BUILD`` decides whether the decided source may be selected (see
`Sources and states`_).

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
     - the equalizer's clock
   * - ``rst_n``
     - in
     - 1
     - synchronous loop reset, active low
   * - ``presetn``
     - in
     - 1
     - synchronous register reset, active low
   * - ``obs_early_valid``
     - in
     - 1
     - an early word is present
   * - ``obs_early_samples``
     - in
     - ``P*SPS*ADC_W``
     - ingress output word of the equalizer, sample ``i`` in bits
       ``[i*ADC_W +: ADC_W]``, earliest lowest
   * - ``obs_valid``
     - in
     - 1
     - a decided word is present
   * - ``obs_samples``
     - in
     - ``P*SPS*ADC_W``
     - the ingress word of the decided word, same layout
   * - ``obs_decisions``
     - in
     - ``2*P``
     - decided level index of symbol ``k`` in bits ``[2k +: 2]``, 0 the
       lowest level
   * - ``obs_pam4``
     - in
     - 1
     - the decided word was decided in PAM4, and the modulation of the
       early words (see `Modulation`_)
   * - ``los``
     - in
     - 1
     - loss of signal from the equalizer
   * - ``pi_code``
     - out
     - 7
     - phase interpolator code, 128 steps per UI, a larger code samples
       earlier
   * - ``lock``
     - out
     - 1
     - the loop is in lock (state ``TRACK``)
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
   * - ``irq``
     - out
     - 1
     - level interrupt

The observation ports connect to the equalizer ports of the same names. Their
timing is given in the equalizer specification.

Timing convention
-----------------

A word "at cycle c" is present with its valid high during cycle c and is
taken at the clock edge that ends cycle c. ``X(c)`` is the value that a
register ``X`` holds during cycle c. A register written by an APB transfer
that completes at cycle ``t_w`` holds the new value from cycle ``t_w + 1``,
and every setting is used from that cycle by the stage that reads it.

For a word of the active source at cycle c:

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - decisions, detector terms and error terms formed from the port
     - c
   * - word sums ``Z``, ``E`` and ``A`` ready
     - c + 4
   * - loop terms of the word applied, ``PH(c + 5)`` and ``F(c + 5)`` include them
     - c + 4
   * - ``pi_code`` moves toward the new target
     - c + 6

So the latency from an observation word to the code is 6 cycles.

Arithmetic
----------

All shifts written ``>>>`` are arithmetic (floor toward minus infinity).
``sgn(v)`` is +1, 0 or -1. ``sat(v, m)`` clamps ``v`` to ``[-m, m]``.
``wrap7(v)`` is ``v`` modulo 128 taken in -64 to 63. Every sum below is exact.
The widths are chosen so that nothing wraps except the phase accumulator and
the code.

Modulation
~~~~~~~~~~

The block takes the modulation from the equalizer and has no register for
it. A decided word carries its own modulation in ``obs_pam4``. The early port
carries none, so early words use the modulation register ``MOD``, which
holds the ``obs_pam4`` of the last decided word:

- ``MOD(c + 1) = obs_pam4(c)`` in a cycle c with ``obs_valid`` and ``rst_n``
  high, and ``MOD`` keeps its value otherwise.
- ``rst_n`` sets ``MOD`` to 1 (PAM4).
- An early word at cycle c is sliced, scaled and given its error target in
  the modulation ``MOD(c)``, which travels with the word.

After a modulation change of the equalizer, early words therefore follow
the old modulation until the first decided word of the new one arrives. The
lag is the difference of the two port latencies, about 14 cycles in the DFE
build and about 101 in the MLSE build. The lock window in progress is
discarded when the first early word of the new modulation reaches it (see
`Lock detection`_), so the mis-sliced words of the lag do not count toward a
lock decision unless a window ends inside the lag. The host needs no freeze
for a modulation change.

Samples and levels
~~~~~~~~~~~~~~~~~~

The detector uses one sample per symbol. Symbol ``k`` of a word (``k`` from 0
to P-1) has the sample ``x_k``, lane ``k*SPS`` of the word, so with
``SPS = 2`` the first sample of each pair is the on-time sample. A decision
``d`` is a level index 0 to 3 and has the level value ``L(d) = 2*d - 3``
(-3, -1, 1, 3). In NRZ the decisions are 0 and 3.

Own slicer
~~~~~~~~~~

Words of the early port are decided by the block's own slicer, whose
thresholds follow the mean absolute sample, so no host setting is needed.

- ``A_w`` is the sum of ``|x_k|`` over the P symbols of early word w.
- The level register ``LV`` (unsigned, 4 fraction bits) follows it:
  ``LV <- LV + (((A_w << 4) - LV) >>> 3)`` at cycle c + 4 of the word,
  unless the loop is held in that cycle. ``LV`` keeps its value while the loop
  is held, so that a loss of signal does not pull the level toward zero and
  cost the lock when the signal returns.
  ``LVI = LV >> 4``. After ``rst_n`` ``LV`` is 0.
- The slicer of an early word at cycle c uses ``LVI(c)`` and ``MOD(c)``. A
  symbol is outer when ``P*|x_k| >= LVI``. In PAM4 ``d_k`` is 3 (outer) or 2 for
  ``x_k >= 0``, and 0 (outer) or 1 for ``x_k < 0``. In NRZ ``d_k`` is 3 for
  ``x_k >= 0`` and 0 otherwise, and every symbol is outer.

With equiprobable PAM4 levels ``±a`` and ``±3a`` the mean absolute sample is
``2a``, so ``LVI/P`` converges to the threshold between inner and outer
levels.

Slicer error
~~~~~~~~~~~~

The error of an early symbol is taken against the target ``T(d)*LVI/(2P)``,
where ``T(d) = L(d)`` in PAM4 and ``T(d) = ±2`` (sign of ``L(d)``) in NRZ. In
integers, scaled by ``2P``:

``E_w = sum over k of |2*P*x_k - T(d_k)*LVI|``

The ratio of the mean error magnitude to the level spacing unit is then
``E_w / (P*LVI)``.

Timing detector
~~~~~~~~~~~~~~~

For each symbol of a word of the active source (see below):

``z_k = x_k*L(d_{k-1}) - x_{k-1}*L(d_k)``

where ``x_{-1}`` and ``d_{-1}`` are the last symbol of the previous valid word
of the same port. Each port keeps its own carry, updated by every valid word
of that port whether or not the port is active, so a source switch finds a
valid carry. ``rst_n`` clears both carries to ``x = 0``, ``d = 0``.

In acquisition a term counts only when ``d_{k-1}`` and ``d_k`` are both outer
levels (0 or 3) and differ, because decision-directed Mueller-Müller at unity
taps has false stable points near ±0.4 UI. In tracking every term counts.

``Z0_w`` is the sum of the counted terms. In PAM4 ``Z_w = Z0_w``. In NRZ the
decisions at ±3 raise the detector gain by 9/5, so
``Z_w = (Z0_w >>> 1) + (Z0_w >>> 4)``. The modulation is ``MOD(c)`` for an
early word at cycle c and ``obs_pam4`` for a decided word.

With ``h`` the sampled pulse, ``E[z] = h_1 - h_-1``, which is negative when
the sampling is late. A larger code samples earlier, so the loop subtracts
its terms.

Sources and states
------------------

The loop is in one of two states.

- ``ACQ`` (acquisition). The active source is the early port, the detector
  counts outer transitions only, the frequency aid runs, and the acquisition
  gains ``KP_ACQ`` and ``KI_ACQ`` apply.
- ``TRACK`` (lock). The active source is the early port when ``CTRL.SRC`` is
  0 and the decided port when it is 1. Every term counts, the frequency aid
  stops, and the tracking gains ``KP`` and ``KI`` apply.

The state, ``CTRL.SRC`` and the word's modulation are taken at the cycle c at
which a word enters and travel with it. The gains are taken at cycle c + 4
from the state the word entered in. ``A_w``, ``E_w`` and the lock windows
always come from the early port, whatever the active source.

In the MLSE build (``BUILD`` = 1) the loop tracks on the early source. The
decided port of that build is about 105 cycles late, and at the product gains
the loop peaks far above the jitter transfer limit there, so a write of
``CTRL`` with ``SRC`` set is refused and ``CTRL.SRC`` stays 0. The decided
port still feeds ``MOD`` and its own carry in that build.

Loop
----

Registers
~~~~~~~~~

- ``PH``, the phase accumulator, 24 bits unsigned, one UI per 2^24. It wraps
  modulo one UI, which is the one intended wrap in the block.
- ``F``, the frequency register, 28 bits signed, in units of 2^-32 UI per
  cycle. It saturates at ``FMAX = MAX_STEP * 2^25 - 1``, so holdover never
  moves the phase faster than the slew limit.
- ``pi_code``, 7 bits.
- ``OA``, the applied phase offset, 7 bits. It follows ``PHASE_OFFSET`` one
  step at a time (below).

Terms of a word
~~~~~~~~~~~~~~~

When the ``Z_w`` of a word of the active source is ready at cycle c + 4, and
the loop is not held (below):

- ``PT = (Z_w * 2^KP) >>> 6`` in units of 2^-24 UI,
- ``IT = (Z_w * 2^KI) >>> 4`` in units of 2^-32 UI per cycle,

with ``KP``, ``KI`` the gains of the state the word entered in. Otherwise
``PT = IT = 0``. ``FT`` is the frequency-aid term below and ``ESC`` is 2^23
in a cycle of a half-UI escape and 0 otherwise.

Every cycle
~~~~~~~~~~~

- ``F(c + 1) = sat(F(c) - IT - FT, FMAX(c))``
- ``PH(c + 1) = (PH(c) + (F(c) >>> 8) - PT + ESC - OS) mod 2^24`` while
  ``CTRL.OVERRIDE`` is clear, and ``PH(c + 1) = ((OVERRIDE_CODE(c) - OA(c +
  1)) mod 128) << 17`` while it is set. ``OS`` is ``(OA(c + 1) - OA(c)) *
  2^17`` (one step up or down, or 0) in a cycle in which the loop is not held
  (see `Holding the loop`_), and 0 in a held cycle
- the target code is ``TGT(c) = (PH(c) >> 17) + OA(c) mod 128``, or
  ``OVERRIDE_CODE(c)`` when ``CTRL.OVERRIDE`` is set
- the pending steps are ``D(c) = wrap7(TGT(c) - pi_code(c))``
- ``pi_code(c + 1) = (pi_code(c) + sat(D(c), MAX_STEP(c))) mod 128``
- ``OA(c + 1) = (OA(c) + sgn_o(c)) mod 128`` when ``OA(c)`` differs from
  ``PHASE_OFFSET(c)`` and ``|D(c)| <= MAX_STEP(c)``, and ``OA(c + 1) =
  OA(c)`` otherwise. ``sgn_o(c)`` is +1 when ``wrap7(PHASE_OFFSET(c) -
  OA(c))`` is positive and -1 when it is negative (so a difference of 64
  steps is taken downward).

The frequency register adds to the phase every cycle outside the override,
also while the loop is frozen, without signal or without words (holdover),
because at 200 ppm a held code walks off the eye centre in about 14 cycles.
The slew limit never drops phase: the
part of the target not yet reached stays between ``PH`` and the code and is
applied in later cycles. It is bounded while ``|F| >>> 25`` and the
proportional steps stay within ``MAX_STEP`` on average, which the
saturation of ``F`` ensures for holdover.

No register write moves the target by half a UI or more:

- While the override is set, ``PH`` is pinned to the override code, so the
  release finds ``TGT`` equal to the override code and moves nothing. ``F``
  keeps its value through the override and adds to ``PH`` again from the
  first cycle after the release. The sampling instant does not move while
  the code is held, so an override that lasts longer than half a UI of
  frequency offset leaves the loop to lock on a neighbouring symbol. That
  is the host's choice of code and duration, not an effect of the release.
- A change of ``PHASE_OFFSET`` moves ``OA`` one step at a time, the short
  way round, in cycles in which the code reaches its target. While the loop
  runs, each step is taken out of ``PH`` in the same cycle (``OS``), so the
  target and the sampling instant do not move and the change only shifts
  ``PH`` against the code. While the loop is held, the step moves the
  target, so the pending steps stay within ``MAX_STEP`` plus the cycle's own
  phase change.
- A ``KP`` or ``KP_ACQ`` for which ``PT`` could reach half a UI is refused
  (see `Register map`_), so ``PT`` never wraps.
- A ``MAX_STEP`` below the frequency in use clips ``F`` and sets the
  frequency-limit interrupt (see `Interrupts`_). The code then cannot follow
  the offset and will slip unless the host raises ``MAX_STEP`` again.

Holding the loop
~~~~~~~~~~~~~~~~

The loop is held while ``CTRL.FREEZE``, ``CTRL.OVERRIDE`` or ``los`` is set,
or ``CTRL.ENABLE`` is clear, each taken at cycle c + 4. A held loop makes
``PT``, ``IT`` and ``FT`` zero and adds no word to a lock window. The state,
the window count and the escape count keep their values. When the loop is
released it continues from where it stopped, without a new acquisition.

Frequency aid
-------------

A decision-directed detector averages zero while the phase slips, so the
second-order loop alone pulls in only a small offset. In ``ACQ`` a
rotational frequency detector pairs the sign of the timing error with the
sign of the change of the slicer error, which is an even function of the
phase. While the phase slips, the two are in quadrature, and their product
has the sign of the slip whatever the phase.

For a word w of the active source that entered in ``ACQ`` (so an early
word), at its cycle c + 4:

``FD_w = sgn(Z_w) * sgn(E_w - E_{w-4})``

``FT = FD_w * 2^FD_SHIFT`` when ``CTRL.FD_EN`` is set and the loop is not
held, and 0 otherwise. ``E_{w-4}`` is the ``E`` of the fourth earlier early
word. The block keeps the last four ``E`` values, cleared to 0 by ``rst_n``.

When the sampling drifts later every cycle, the error grows while ``Z`` is
negative and shrinks while it is positive, so ``FD`` is -1 and ``F`` rises,
which moves the code up and the sampling earlier.

The pull-in range and the acquisition time at the product settings are
measured by the lane tests and given in the verification notes.

Lock detection
--------------

The lock detector works on windows of ``N = 2^LOCK_WIN`` early words whose
sums arrive (cycle c + 4) while the loop is not held. The first such word
starts a window, and ``LOCK_WIN``, ``THR_LOCK`` and ``THR_LOST`` are taken in
its cycle, with ``LOCK_RUN``. ``S`` is the sum of ``E_w`` over a window.
At the cycle c + 4 of the last word of a window, ``S`` is compared with:

``K(c) = THR * P * LVI``, with the window's ``THR`` and with ``LVI`` as it
was in cycle c - 1, so the product is registered,

- in ``ACQ``: the window is good when ``256*S < N*K`` with
  ``THR = THR_LOCK``. Good windows in a row are counted, and a window that
  is not good clears that count. When the count is at least ``LOCK_RUN`` (a
  lower ``LOCK_RUN`` taken by a later window counts the run so far), the
  state becomes ``TRACK`` from the next cycle and the lock interrupt is set.
- in ``TRACK``: lock lost when ``256*S >= N*K`` with ``THR = THR_LOST``. The
  state becomes ``ACQ``, ``LOCK_LOST`` counts one, and the lock-lost
  interrupt is set.

``THR/256`` is therefore a limit on the mean error magnitude relative to the
level unit. One good window is not enough for lock, because while a residual
frequency offset slips the phase slowly, a single window can sit near the eye
centre and pass. The frequency aid keeps running until the run is complete. A new window starts after each window ends and after a state
change, and every state change clears the count of good windows.
``WINDOW_ERROR`` takes the ``S`` of every window that ends, whatever
the decision.

An early word whose modulation differs from that of the early word before it
(PAM4 for the first early word after ``rst_n``) is a change word. At its
cycle c + 4 the window in progress is discarded with no decision, escape or
update of ``WINDOW_ERROR``. Its sum and word count clear, and the count of
good windows and the escape count are kept. When the loop is not held in
that cycle the change word is the first word of a new window and takes
``LOCK_CFG`` there. A change word in a held cycle only discards the window.
A restart that drops a window in the same cycle wins, and the word is not
counted.

Half-UI escape
~~~~~~~~~~~~~~

In ``ACQ`` the windows that are not good are counted. When the count
reaches ``ACQ_WINDOWS``, or passes it after a write of ``ACQ_CFG``, ``ESC``
adds half a UI to ``PH`` in that cycle, the escape interrupt is set and the
count starts again. Every state change clears the count. The frequency register
is kept. The code then moves to the new phase at the slew limit.

Operating notes
---------------

- Time runs in every cycle. A cycle without an observation word still
  carries P symbols, because the clock is divided from the ADC clock, so
  holdover adds ``F`` in every cycle, with or without words.
- ``PHASE_OFFSET`` moves the sampling instant only while the loop is held.
  When the loop runs again it returns the sampling instant to the
  detector's zero, so an offset of half a UI or more set while held can
  leave the loop to settle on a neighbouring symbol, as a long override can.
- The reset gains are the product gains at P = 100 with 8-bit samples. The
  detector gain grows with P and with the square of the sample level, so at
  another P the host adds ``round(log2(100/P))`` to ``KP``, ``KI``,
  ``KP_ACQ`` and ``KI_ACQ``. Below P = 64 the four-word lag of the frequency
  aid spans too little phase, so the host clears ``CTRL.FD_EN`` and relies on
  the loop's own pull-in, which covers the smaller phase step per cycle
  there.

Resets
------

Both resets are synchronous and active low, and one cycle is enough for
either.

``rst_n`` resets the loop. While it is low, no word is accepted, ``PH`` is
``(CODE_INIT - PHASE_OFFSET) << 17``, ``OA`` is ``PHASE_OFFSET``, ``F`` is 0,
``pi_code`` is ``CODE_INIT``, the state is ``ACQ``, ``MOD`` and the
modulation of the last early word are PAM4, and the carries, ``LV``, the
``E`` history, the pipeline, the lock window, ``WINDOW_ERROR`` and the
escape count are cleared. In a cycle c with ``rst_n`` low, ``PH(c + 1)`` and
``OA(c + 1)`` are formed from ``CODE_INIT(c)`` and ``PHASE_OFFSET(c)``.
The slew limit does not apply in a cycle with ``rst_n`` low, so the code jumps
to ``CODE_INIT`` there. From the first cycle with ``rst_n`` high it applies
again, and a word at that cycle is accepted. The interpolator accepts a jump
only while the lane is in reset. Registers, ``LOCK_LOST`` and the interrupt
registers are kept. A read of ``STATUS`` shows ``RESET``.

In a cycle with ``presetn`` low the loop takes ``CODE_INIT`` and
``PHASE_OFFSET`` at their reset value 0, so a reset of both domains in one
cycle from power-up leaves a known code.

``presetn`` resets the APB slave, the ``irq`` output and every read-write
and write-one-to-clear register of the map. A reset of ``presetn`` alone
clears ``CTRL.OVERRIDE`` and ``PHASE_OFFSET`` like a write would, so the
release moves nothing and ``OA`` steps back to 0. The read-only registers
show loop state, which ``presetn`` keeps, so ``WINDOW_ERROR`` still holds the
last window after it. The loop runs on with the new register values from the
first cycle after the reset. While ``presetn`` is low no transfer is accepted: ``pready`` is low, and nothing is
judged or written. A transfer in progress is judged in its first access
cycle after reset ends and completes normally in the next.

APB4
----

Every transfer takes one wait state. It is judged in its first access cycle,
where a read samples its data and every refusal is decided, and it completes
in the second, where a write takes effect. ``pstrb`` merges byte lanes into
the old value before the legality check. ``pslverr`` is set, and a write has
no effect, for an unmapped address, an address that is not a multiple of
four, a write to a read-only register and an illegal value (the ranges in
the register map, ``KP`` and ``KP_ACQ`` above ``KP_LIMIT``, and ``CTRL.SRC``
set in the MLSE build). A refused read
returns zero. Reserved bits are ignored on write and read as zero.

Register map
------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x544D4303
   * - 0x004
     - ``PARAM``
     - RO
     - [7:0] P, [9:8] SPS, [13:10] ADC_W, [14] BUILD, [19:16] ``KP_LIMIT``
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ENABLE, reset 1. [1] FREEZE, reset 0. [2] OVERRIDE, reset 0.
       [3] SRC, 0 early or 1 decided, reset 0, must be 0 in the MLSE build.
       [5] FD_EN, reset 1. [8] RESTART, write 1 to return to ``ACQ``, reads 0
   * - 0x00C
     - ``GAIN``
     - RW
     - [3:0] KP, 0 to ``KP_LIMIT``, reset 10. [7:4] KI, reset 6.
       [11:8] KP_ACQ, 0 to ``KP_LIMIT``, reset 11. [15:12] KI_ACQ, reset 11.
       [20:16] FD_SHIFT, 0 to 24, reset 19
   * - 0x010
     - ``SLEW``
     - RW
     - [2:0] MAX_STEP, 1 to 4, reset 4
   * - 0x014
     - ``PHASE_OFFSET``
     - RW
     - [6:0] added to the code, reset 0
   * - 0x018
     - ``OVERRIDE_CODE``
     - RW
     - [6:0] the target while ``CTRL.OVERRIDE`` is set, reset 0
   * - 0x01C
     - ``CODE_INIT``
     - RW
     - [6:0] the code during ``rst_n``, reset 0
   * - 0x020
     - ``LOCK_CFG``
     - RW
     - [3:0] LOCK_WIN, 2 to 10, reset 8. [15:8] THR_LOCK, reset 88.
       [23:16] THR_LOST, at least THR_LOCK, reset 112. [27:24] LOCK_RUN,
       1 to 15, reset 1
   * - 0x024
     - ``ACQ_CFG``
     - RW
     - [7:0] ACQ_WINDOWS, 1 to 255, reset 16
   * - 0x028
     - ``STATUS``
     - RO
     - [0] lock, [1] frequency aid running (``ACQ``, ``FD_EN`` set and the
       loop not held), [2] held, [3] override, [4] RESET (``rst_n`` low),
       [5] ``F`` at its limit (``|F| >= FMAX``), [6] ``MOD`` (1 PAM4),
       [7] offset moving (``OA`` differs from ``PHASE_OFFSET``)
   * - 0x02C
     - ``FREQ``
     - RO
     - ``F`` sign-extended to 32 bits
   * - 0x030
     - ``PHASE``
     - RO
     - [23:0] ``PH``, [30:24] ``pi_code``
   * - 0x034
     - ``LEVEL``
     - RO
     - [15:0] ``LVI``
   * - 0x038
     - ``WINDOW_ERROR``
     - RO
     - ``S`` of the last window, saturated to 32 bits
   * - 0x03C
     - ``LOCK_LOST``
     - RW
     - [15:0] lock losses, saturating. A write clears it
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - [0] lock, [1] lock lost, [2] half-UI escape, [3] ``F`` reached its
       limit
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - same bits, reset 0

A write of ``CTRL.RESTART`` that completes at ``t_w`` makes the state
``ACQ`` from cycle ``t_w + 2`` and starts a new window and escape count there.
A window that ends at ``t_w + 1`` is dropped with no event, escape or update
of ``WINDOW_ERROR``, so the restart wins over a lock decided in that cycle.
It does not clear ``PH`` or ``F``. A write of ``GAIN``, ``SLEW``, ``LOCK_CFG`` or ``ACQ_CFG`` with a
field out of its range is refused, and so is a write of ``CTRL`` with
``SRC`` set in the MLSE build. Bit 4 of ``CTRL`` is reserved.

``KP_LIMIT`` is the largest ``k`` up to 15 with ``3*P*2^(ADC_W + k) <
2^29``. The largest ``|Z_w|`` is ``3*P*2^ADC_W`` (every term at
``2*3*2^(ADC_W - 1)``), so at ``KP_LIMIT`` the phase term stays below half
a UI and never wraps.

.. list-table::
   :header-rows: 1

   * - P
     - ADC_W
     - ``KP_LIMIT``
   * - 8
     - 8
     - 15
   * - 16
     - 6
     - 15
   * - 64
     - 8
     - 13
   * - 100 or 128
     - 8
     - 12

A write of ``LOCK_CFG`` in the middle of a window takes effect from the next
window. ``STATUS``, ``FREQ``, ``PHASE``, ``LEVEL`` and ``WINDOW_ERROR`` are
sampled in the first access cycle.

Interrupts
----------

``IRQ_STATUS`` bits are set at the end of the cycle of their event. A write
of 1 clears a bit when byte lane 0 is strobed, and a set and a clear in the
same cycle leave the bit set. The ``F`` bit is set in a cycle c with ``rst_n``
high in which ``|F(c + 1)|`` equals ``FMAX(c)`` and ``|F(c)|`` differs from
it. That includes the cycle in which a lower ``MAX_STEP`` clips ``F``, and
the bit is set again each time ``F`` leaves its limit and returns. A write of
``LOCK_LOST`` and a loss in the same cycle leave the count at 1.
``irq`` is the registered OR of the enabled bits, one cycle after them.

Bring-up
--------

The loop locks first with the equalizer at its reset settings and
adaptation held, and the equalizer trains once the loop reports lock. This
needs a usable eye at unity taps.

- Release both resets of both blocks, with ``CTRL.FREEZE`` of the equalizer
  set.
- Keep ``tme_cdr`` at its reset settings, which are the product settings at
  P = 100 in PAM4, or write ``GAIN``, ``SLEW`` and ``LOCK_CFG`` first and
  then ``CTRL.RESTART``.
- Wait for ``lock`` (or the lock interrupt).
- Clear the equalizer's ``CTRL.FREEZE`` and start its training as its own
  specification describes.
- In the DFE build, optionally set ``CTRL.SRC`` to track on the equalized
  decisions, with the tracking gains of the decided source. The MLSE build
  tracks on the early source.

At P = 100 the product settings are ``GAIN`` 0x0013BB6A (``KP`` 10, ``KI``
6, ``KP_ACQ`` 11, ``KI_ACQ`` 11, ``FD_SHIFT`` 19), ``SLEW`` 4, ``ACQ_CFG``
16 and ``LOCK_CFG`` 0x01705808 in PAM4 or 0x01A08008 in NRZ (single windows
of 256 words, with the NRZ thresholds raised because its slicer error at the
eye centre is about twice that of PAM4 relative to the level unit). The PAM4
settings are the reset values. In NRZ the host writes the NRZ ``LOCK_CFG``,
which takes effect from the next window, so it can be written under traffic
before a change of modulation. The verification notes give the settings at
P = 8 and 16 and the measured jitter transfer.
