Thames-RSFEC interface specification
====================================

``tme_rsfec`` is the lane's Reed-Solomon decoder. It takes the equalizer's
decided bits (``rx_valid`` and ``rx_bits``), finds the codeword boundaries by
decoding, corrects each codeword of the KP4 code RS(544,514) and hands it on
with its status. It also keeps the lane's symbol-error monitor. It runs on the
equalizer's 531.25 MHz clock, has its own APB4 register port, and has no
backpressure at either port.

This document is what verification works from. Every number and rule that
the reference model needs is given here once.

Code
----

The code is the RS(544,514) code of IEEE 802.3 Clause 91 (t = 15) over
GF(2^10) with the field polynomial x^10 + x^3 + 1. The generator has the roots
α^0 to α^29, where α is the class of x. We take only these facts from the
standard.

- The first symbol of a codeword in time is the coefficient of x^543, and the
  last 30 symbols in time are the parity.
- The first bit of a symbol in time is its bit 0.
- The input stream is ``in_bits`` in order, bit 0 of a valid word first, so
  the decoder works the same in PAM4 and NRZ.
- The time index k of a symbol (0 to 543) is its place in the codeword in
  time, so symbol k is the coefficient of x^(543-k).

The decoder is a bounded-distance decoder and its result is defined without
reference to an algorithm. If a codeword lies within 15 symbols of the
received word, that codeword is delivered and the codeword is correctable.
Otherwise the received word is delivered unchanged and the codeword is
uncorrectable. The number of errors of a correctable codeword is its
distance from the received word (0 to 15), and its number of bit errors is
the number of bits in which the two differ.

A received word with 15 or fewer nonzero symbols lies within 15 of the zero
codeword, which the code distance of 31 makes the only one. Such a codeword
is called a zero codeword here, and the lock unit treats it as neither good
nor bad.

Parameters
----------

========= ============== ======= ============================================
parameter range          product meaning
========= ============== ======= ============================================
``P``     8 to 128, even 100     symbols per equalizer word, 2P input bits
``CNT_W`` 8 to 48        48      width of the monitor counters
========= ============== ======= ============================================

At 48 bits every monitor counter holds more than an hour at full rate (at
P = 128 about 9.1e10 codewords and 1.4e13 bit errors in an hour).

Ports
-----

======================= ===== ===========================================
port                    dir   meaning
======================= ===== ===========================================
``clk``                 in    531.25 MHz, every register
``rst_n``               in    datapath reset, synchronous, active low
``presetn``             in    register reset, synchronous, active low
``in_valid``            in    ``in_bits`` holds 2P new bits (``rx_valid``)
``in_bits[2P-1:0]``     in    bit 0 first in time (``rx_bits``)
``out_valid``           out   a word of a delivered codeword
``out_data[319:0]``     out   32 symbols, symbol j in bits 10j+9 to 10j
``out_first``           out   word 0 of the codeword
``out_last``            out   word 16 of the codeword
``out_errors[3:0]``     out   symbols corrected in the codeword
``out_uncorrectable``   out   the codeword is uncorrectable
``lock``                out   codeword lock
``degraded``            out   degraded symbol error ratio
``paddr[11:0]``         in    APB4 address, bytes
``psel``                in    APB4
``penable``             in    APB4
``pwrite``              in    APB4
``pwdata[31:0]``        in    APB4
``pstrb[3:0]``          in    APB4 byte strobes
``pprot[2:0]``          in    APB4, not checked
``prdata[31:0]``        out   APB4, zero unless a read completes
``pready``              out   APB4
``pslverr``             out   APB4
``irq``                 out   interrupt, active high
======================= ===== ===========================================

``out_data``, ``out_errors`` and ``out_uncorrectable`` are defined only in a
cycle with ``out_valid``. ``out_first`` and ``out_last`` are low whenever
``out_valid`` is low.

Data path
---------

Words and offsets
~~~~~~~~~~~~~~~~~

Inside the block a codeword is 17 words of 32 symbols (320 bits), word w
holding the symbols of time index 32w to 32w + 31. The last word holds
symbols 512 to 543, so its symbols 2 to 31 are parity. Every output word is
in the same layout, and the parity is delivered corrected. The host drops it.

The stream position of a bit is its index in the input stream, counting
from 0 at the first bit that arrives after ``rst_n`` is released. The offset
of a codeword is the stream position of its first bit modulo 5,440. Every
codeword is 5,440 consecutive bits of the stream, so the boundary between
codewords moves only between codewords, by dropping bits.

The first codeword after ``rst_n`` starts at stream position 0. The bits
dropped before every later codeword are fixed in the cycle that assembles
word 16 of the codeword before it (see Timing) from the lock state in that
cycle, before a restart that acts in the same cycle:

============= ====================================================
lock state    bits dropped before the next codeword
============= ====================================================
HUNT          1
CONFIRM       (TARGET - offset) mod 5,440
LOCKED        (TARGET - offset) mod 5,440
============= ====================================================

Here offset is the offset of the codeword just assembled and TARGET the
offset held by the lock unit. A drop of one bit makes the next codeword a
trial at the next offset. A drop of 5,440 minus d returns the gearbox to an
offset d codewords back and costs about one codeword of input. Every
codeword before which one or more bits are dropped counts as one slip
(``SLIPS``).

Decoding and status
~~~~~~~~~~~~~~~~~~~

Every assembled codeword is decoded, whatever the lock state. Its result is
the correctable flag, the number of errors, the number of bit errors and
the zero flag, and it carries its offset. The corrected word (or the
received word, if uncorrectable) is delivered when the codeword is decoded
in lock, which is defined below. ``out_errors`` and ``out_uncorrectable`` are
the codeword's result on every one of its 17 words (``out_errors`` is 0 for
an uncorrectable codeword). With ``CTRL.CORRECT_EN`` low the received word
is delivered unchanged but the status and every count are the same as with
correction.

Lock
~~~~

The lock unit judges the result of every codeword in its result cycle R
(see Timing). It has three states and two counts, which ``rst_n`` and
``CTRL.RESTART`` set to HUNT and zero.

- HUNT. A correctable codeword that is not a zero codeword makes its offset
  the TARGET, clears the good count and enters CONFIRM. Any other result
  stays in HUNT.
- CONFIRM. A result whose offset is not TARGET is ignored. At TARGET a zero
  codeword changes nothing, a correctable codeword adds one to the good
  count and enters LOCKED when the count reaches ``LOCK_CFG.LOCK_GOOD``
  (clearing the bad count), and an uncorrectable codeword returns to HUNT.
- LOCKED. A result whose offset is not TARGET is ignored. A zero codeword
  changes nothing, another correctable codeword clears the bad count, and
  an uncorrectable codeword adds one to the bad count. When the bad count
  reaches ``LOCK_CFG.LOSS_BAD`` the unit returns to HUNT, which is a loss of
  lock.

A codeword is decoded in lock when the state after its result is LOCKED,
and only such codewords are delivered and counted by the monitor. So the
codeword that completes the lock is delivered, and the codeword that loses
it is not. A restart in the cycle of a result acts first, and the result is
then judged in HUNT. The counts are compared as "reaches or passes", so a
lowered limit acts at the next result.

Out of lock every codeword is a trial at the next offset, one offset per
codeword, so the hunt visits all 5,440 offsets in 5,440 codewords and never
waits for a result. When a trial succeeds, the later trials still in flight
are ignored and the gearbox returns to TARGET. Every shift of an all-zero
stream decodes to the zero codeword, noisy or not, which is why zero
codewords are neutral.

Only ``LOCK_GOOD`` correctable codewords at one offset give lock, so from
the worst offset the hunt takes about 5,440 codewords plus the confirmation,
which is 5,440 x 27.2 cycles at P = 100 and 5,440 x 340 cycles at P = 8 on an
uninterrupted stream.

Timing
~~~~~~

Every figure is counted from T, the cycle whose ``in_bits`` hold the last
bit of the codeword (``in_valid`` high). A codeword's timing is the same
whatever the lock state, the gaps or the results.

================================= =============================
event                             cycle
================================= =============================
word 16 assembled, drop fixed     E = T + 1
result judged by the lock unit    R = T + 61
``lock`` shows the new state      T + 62
first word out (``out_first``)    O = T + 62 (L_OUT = 62)
last word out (``out_last``)      O + 16
status counted by the monitor     O
================================= =============================

The 17 words of a delivered codeword leave in 17 consecutive cycles, so the
output needs no gaps. Codewords arrive no closer than every 21.25 cycles
(P = 128 without gaps), so output words of two codewords never meet.

Reset and restart
~~~~~~~~~~~~~~~~~

``rst_n`` resets the datapath. While it is low ``in_valid`` is ignored,
``out_valid``, ``out_first``, ``out_last`` and ``lock`` are low, every
codeword in flight is dropped, and the bits received so far are discarded.
After it the stream position restarts at 0 and the lock unit starts in
HUNT. ``rst_n`` in mid-output ends the codeword being delivered with
``out_valid`` low and no ``out_last``, and the host discards a codeword that
has no ``out_last``. This is the only way a codeword is cut. A fall of
``lock`` caused by ``rst_n`` is not a loss of lock. A loss judged in R with
``rst_n`` high is not counted in ``LOCK_LOST`` and sets no interrupt bit when
``rst_n`` is low in R + 1. ``rst_n`` changes no register, count or monitor
state.

A restart (``CTRL.RESTART``) sets the lock unit to HUNT with the counts
cleared. A write that completes in cycle W acts on the result judged in
cycle W + 1 (which is then judged in HUNT), so ``lock`` is low from W + 2. It
cuts no codeword: a codeword whose output has begun leaves whole, and every
later codeword is judged after the restart. It is not a loss of lock.

``presetn`` resets the registers, the interrupt state, ``LOCK_LOST``,
``SLIPS``, the monitor counters, their snapshot copies and the degraded
window, and clears ``degraded`` and ``irq``. With ``presetn`` low in the
cycle S of a snapshot, the copies read zero afterwards, as after any
``presetn``. While it is low the APB port
takes no transfer (``pready`` stays low), ``irq`` and ``degraded`` are low,
the monitor counts nothing, and the datapath runs with the reset values of
every setting. It has no effect on data in flight or on the lock state.
An access that is already in its access phase when ``presetn`` rises is
judged in its first access cycle after the release and completes in the
next.

Monitor
-------

The monitor counts the codewords decoded in lock, in the cycle O of each.

================== =============================================
counter            increment per delivered codeword
================== =============================================
``CODEWORDS``      1
``CORRECTED_CW``   1 if correctable with at least one error
``UNCORRECTABLE``  1 if uncorrectable
``SYMBOLS``        the number of errors (0 if uncorrectable)
``BITS``           the number of bit errors (0 if uncorrectable)
``HIST[i]``        1 in bin i = errors (0 to 15), or bin 16 if uncorrectable
================== =============================================

Every counter is ``CNT_W`` bits wide and saturates at 2^CNT_W - 1. The host
reads snapshot copies only. A snapshot (``MON_CTRL.SNAPSHOT``) written in a
write that completes in cycle W is taken in cycle S = W + 1. It copies every
counter as it stands at the start of cycle S, so a codeword counted in a
cycle before S is in the snapshot and a codeword counted in S is in the next
interval. With ``MON_CTRL.CLEAR`` set in the same write, the counters restart
from the codeword counted in S (or from zero if there is none), so no
codeword is lost.

Degraded symbol error ratio
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor also sums the symbol errors of windows of 2^N delivered
codewords, N = ``DEGRADE_CFG.WINDOW``. An uncorrectable codeword counts as
16. At the end of a window, in the cycle O of its last codeword, the sum is
compared with the thresholds in force in that cycle:

- sum above ``DEGRADE_ACT``: ``degraded`` is set;
- sum at or below ``DEGRADE_DEACT``: ``degraded`` is cleared;
- otherwise ``degraded`` keeps its value.

``degraded`` and ``DEGRADE_LAST`` (the sum of the last complete window) show
the result from O + 1. A new window starts with the next delivered codeword,
and takes N as it stands in the cycle O of its first codeword. A loss of lock
does not restart the window, which simply waits for the next delivered
codeword.

Registers
---------

Every register is 32 bits at a 4-byte aligned address. An access completes
in its second access cycle (one wait state) with ``pready``, and is judged
in its first. ``PSLVERR`` is set for an address outside the map, an address
that is not aligned, a write to a read-only register, or a write of an
illegal value, and such a write changes nothing. A write with some byte
strobes low keeps the other bytes of the register's read value. Reserved
bits read 0 and are ignored on write.

============ ================== ==== =============================================
offset       name               type fields
============ ================== ==== =============================================
0x000        ``ID``             RO   0x544D5201
0x004        ``PARAM``          RO   P [7:0], CNT_W [13:8]
0x008        ``CTRL``           RW   CORRECT_EN [0] (reset 1), RESTART [8] (write 1, reads 0)
0x00C        ``LOCK_CFG``       RW   LOCK_GOOD [3:0] (reset 3), LOSS_BAD [11:8] (reset 3)
0x010        ``STATUS``         RO   LOCK [0], DEGRADED [1], STATE [3:2], RESET [4], OFFSET [28:16]
0x014        ``LOCK_LOST``      RW   COUNT [15:0], any write clears
0x018        ``SLIPS``          RW   COUNT [31:0], any write clears
0x01C        ``IRQ_STATUS``     W1C  LOCK [0], LOCK_LOST [1], DEGRADED_SET [2], DEGRADED_CLEARED [3]
0x020        ``IRQ_ENABLE``     RW   same bits as ``IRQ_STATUS`` (reset 0)
0x024        ``MON_CTRL``       RW   SNAPSHOT [0] (write 1, reads 0), CLEAR [1] (reset 0)
0x028        ``DEGRADE_CFG``    RW   WINDOW [4:0] (reset 10)
0x02C        ``DEGRADE_ACT``    RW   THRESHOLD [31:0] (reset 2048)
0x030        ``DEGRADE_DEACT``  RW   THRESHOLD [31:0] (reset 1024)
0x034        ``DEGRADE_LAST``   RO   SUM [31:0]
0x100, 0x104 ``CODEWORDS``      RO   snapshot, bits 31:0 and bits CNT_W-1:32
0x108, 0x10C ``CORRECTED_CW``   RO   same
0x110, 0x114 ``UNCORRECTABLE``  RO   same
0x118, 0x11C ``SYMBOLS``        RO   same
0x120, 0x124 ``BITS``           RO   same
0x140 + 8i   ``HIST[i]``        RO   bin i = 0 to 16, low word, high word at + 4
============ ================== ==== =============================================

The map ends at 0x1C4. The high word of a counter reads 0 when ``CNT_W`` is
32 or less.

Legal values
~~~~~~~~~~~~

========================== =================================================
field                      illegal
========================== =================================================
``LOCK_CFG.LOCK_GOOD``     0
``LOCK_CFG.LOSS_BAD``      0
``DEGRADE_CFG.WINDOW``     above 20
``DEGRADE_ACT``            below the current ``DEGRADE_DEACT``
``DEGRADE_DEACT``          above the current ``DEGRADE_ACT``
========================== =================================================

Status
~~~~~~

``STATUS.STATE`` is 0 in HUNT, 1 in CONFIRM and 2 in LOCKED, and ``LOCK`` is
the ``lock`` port. Both change in the cycle after the result cycle R.
``STATUS.OFFSET`` is TARGET in CONFIRM and LOCKED, and in HUNT the offset of
the last judged codeword (0 after ``rst_n``), also from R + 1.
``STATUS.RESET`` reads 1 while ``rst_n`` is low. ``STATUS.DEGRADED`` is the
``degraded`` port.

Counts
~~~~~~

``LOCK_LOST`` counts losses of lock (LOCKED to HUNT by ``LOSS_BAD``), and
``SLIPS`` counts codewords before which bits are dropped. Both saturate. A
count changes at the end of the cycle in which its event shows (``lock``
falling for a loss, the cycle E for a slip). A write that completes in the
same cycle as an event clears the count and then counts that event, so the
count reads 1.

Controls
~~~~~~~~

A control written in a write that completes in cycle W is in force from
cycle W + 1. Each acts at a codeword boundary:

- ``CORRECT_EN`` is taken for a codeword in its result cycle R.
- ``LOCK_GOOD`` and ``LOSS_BAD`` are taken in every result cycle.
- ``DEGRADE_CFG.WINDOW`` is taken when a window starts, and the thresholds
  when a window ends.
- ``RESTART`` and ``SNAPSHOT`` act in cycle W + 1, as stated above.

Interrupts
~~~~~~~~~~

========================= ==============================================
bit                       event
========================= ==============================================
``LOCK``                  ``lock`` rises
``LOCK_LOST``             a loss of lock (``lock`` falls by ``LOSS_BAD``)
``DEGRADED_SET``          ``degraded`` rises
``DEGRADED_CLEARED``      ``degraded`` falls
========================= ==============================================

A status bit is set at the end of the first cycle in which its port shows
the new value, so it reads 1 from the next cycle. A write of 1 to a bit of
``IRQ_STATUS`` (byte lane 0) clears it, and an event in the same cycle
wins. ``irq`` is the OR of the enabled status bits, registered, so it rises
one cycle after a status bit reads 1.

Internal units
--------------

The units talk through SystemVerilog interfaces, and their timing is fixed
so that every unit can be built and tested alone. Cycles are counted from E.

============================ ========================== ================================
unit                         output                     timing
============================ ========================== ================================
``tme_rsfec_align``          ``tme_rsfec_word_if``      word k in the cycle after its last bit arrives, word 16 at E
``tme_rsfec_syndrome``       ``tme_rsfec_synd_if``      E + 3
``tme_rsfec_kes``            ``tme_rsfec_key_if``       E + 36
``tme_rsfec_chien``          ``tme_rsfec_result_if``    E + 60 = R, list held to R + 16
``tme_rsfec_lock``           ``tme_rsfec_lock_if``      state from R + 1, deliver in R
``tme_rsfec_correct``        ports, ``status_if``       O = E + 61
``tme_rsfec_mon``            ``tme_rsfec_mon_if``       counts at O, visible from O + 1
``tme_rsfec_csr``            ``tme_rsfec_cfg_if``       settings from W + 1
============================ ========================== ================================

The solver delivers Λ scaled by any nonzero constant, its register length L,
and the evaluator Ω = S(x)Λ(x) mod x^30 at the same scale, where
S(x) = S_0 + S_1 x + ... + S_29 x^29 and S_i is the received word at α^i. A
codeword with a nonzero syndrome is correctable exactly when L is at most
15, Λ has degree L, and Λ has L roots among the 544 positions (Λ(α^-e) = 0
at the position of degree e = 543 - k). The error value at such a position
is Ω(α^-e) / Λodd(α^-e), where Λodd holds the odd terms of Λ.

The Chien unit writes the errors of successive codewords to two lists in
turn, starting with list 0 after ``rst_n``, and the result names its list
(``list_select``).
The list of a result stays on ``tme_rsfec_result_if`` to R + 16, the cycle
that reads word 16, and to R + 17 unless the next result comes then.

The data buffer is a 1R1W RAM of 320-bit words behind ``tme_ram_1r1w``. A word
is held from its write until word 16 of its codeword is read for O + 16, so
the depth is the smallest power of two of at least 18 + ceil(78 P / 160)
words:

======== ======
P        depth
======== ======
8, 16    32
100, 128 128
======== ======
