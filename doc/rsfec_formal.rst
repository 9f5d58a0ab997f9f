Reed-Solomon decoder proofs
===========================

The decoder's data path is a gearbox (``tme_rsfec_align``) that cuts the
input stream into 32-symbol words, a pipeline of syndromes, key-equation
solvers and Chien search that turns each codeword into a result at
R = E + 60, and a data buffer (``tme_rsfec_correct``) that holds every word
until its result is known and then delivers the codeword in 17 cycles. We
prove four properties of this path with SymbiYosys at small sizes:

- no bit is lost or duplicated through the gearbox and the buffer,
- every result comes from 17 words of one offset,
- a codeword leaves in codeword order, as 17 consecutive words,
- no correction is applied to an uncorrectable codeword, or with
  ``CTRL.CORRECT_EN`` low.

The whole decoder is too large for one proof, so each harness under
``dv/formal`` takes one unit or cluster, and the harnesses pass facts to each
other as assumptions that another harness proves. All proofs are unbounded
(k-induction at depth 4 with the ``smtbmc`` engine and Bitwuzla). The
harnesses state the inductive invariants that the proofs need, so a proof
also shows that the unit's internal state stays tied to the specification's
view of the stream. ``CNT_W`` does not enter any of these proofs, because no
monitor counter lies on the path.

Harnesses
---------

========================================= ================================== ==============
harness                                   units                              sizes
========================================= ================================== ==============
``tme_rsfec_align_formal.sv``             ``tme_rsfec_align``                P = 8, P = 64
``tme_rsfec_buffer_formal.sv``            ``tme_rsfec_correct``, RAM wrapper P = 8, P = 64
``tme_rsfec_offset_formal.sv``            syndrome, solver, Chien units      any P
========================================= ================================== ==============

Gearbox
~~~~~~~

The input bits and valid are free, and so are the lock state and target in
every cycle (within their legal values), so the proof holds in lock and out
of it. The harness keeps the specification's view of the stream, counted
from the first bit of the codeword being assembled: a word is due in the
cycle after its last bit arrives, the drop before the next codeword is fixed
in the cycle that shows word 16 (1 bit in HUNT, (TARGET - offset) mod 5,440
otherwise), and the offset is the stream position of word 0 modulo 5,440. One
input bit, picked freely, is followed to its place. The harness asserts that:

- a word is shown exactly in the cycle after its last bit arrives, with the
  next index in order and the offset of its codeword,
- the picked bit, if it is not dropped, sits in its own word at its own
  place, and it is held in the gearbox at its own place until then,
- the bits taken equal the bits dropped, the bits of the words shown and the
  bits held, and bits are dropped only between codewords (``slip`` exactly
  when a drop is made),
- two words are at least ``ceil((320 - 2P + 1) / 2P)`` cycles apart, which is
  20 cycles at P = 8.

The last item is the guarantee that the buffer harness assumes, so the
gearbox is proved at both sizes of the buffer proof.

Data buffer and output
~~~~~~~~~~~~~~~~~~~~~~

The buffer harness drives ``tme_rsfec_correct`` with a word source that keeps
to what the gearbox proof gives: words in codeword order, no closer than the
spacing above. The Chien unit and the lock unit are left out. Their outputs
(correctable, errors, the error list, ``deliver``) and ``correct_en`` are free
inputs in every cycle, which is weaker than their interface timing, so the
proof holds for any result. The harness follows every codeword from its E and
takes its result, delivery and enable as they stand in R. One written word
and one of its bits, picked freely, are followed to the output. It asserts
that:

- no word is written to an address that has not been read since its last
  write, and no address is read that has not been written since its last
  read,
- the picked word is read exactly once, at E + 59 + its index, from its own
  address, and the RAM returns its bit one cycle later,
- ``out_valid`` is high for exactly the 17 cycles O to O + 16 of a codeword
  delivered in R, ``out_first`` in O and ``out_last`` in O + 16, and low
  otherwise, so no word of another codeword comes in between,
- ``out_uncorrectable`` is the result of the codeword in output,
- when the result of a codeword is uncorrectable or correction is off in R,
  every output word equals the word read from the buffer, and the picked bit
  equals the bit written,
- all output flags are low while ``rst_n`` is low.

At P = 8 a codeword has left the buffer before the next one ends. At P = 64
words can follow each other every two cycles and up to three codewords are in
the read schedule at once, which is the case that P = 100 and P = 128 run at
full rate.

Result offsets
~~~~~~~~~~~~~~

The offset harness drives the syndrome unit with a free word source: at most
one word per cycle, in codeword order, with one offset for all 17 words of a
codeword. This is the fastest input that any P gives (a codeword every 17
cycles), and the gearbox proof shows that the offset is the same across a
codeword. It asserts that every codeword has its syndromes at E + 3, its key
at E + 36 and its result at R = E + 60, that each carries the offset of the
codeword's words, and that nothing else is presented on these interfaces.
Together with the buffer proof, which reads word 0 of the same codeword in
R, every result is matched with the words it was computed from.

The properties name only valid flags and offsets. Before the proof the
harness keeps only the logic that can reach an assertion or assumption
(``splitcells``, then deletion of every cell outside that cone), which removes
the syndrome trees, the solver arithmetic and the Chien evaluation. This is
not an abstraction, because what is removed cannot change a checked signal.
The solvers' and the Chien pass's own control stays, including the choice of
solver.

Covers
------

Every proof has a cover task on the same harness. The buffer and offset
covers run with the assertions removed, which makes them faster and does not
change what can be reached.

- Gearbox, P = 8: the picked bit is checked in word 1 (step 41).
- Gearbox, P = 128: a drop of more than one bit in LOCKED, and word 0 of the
  codeword after such a drop holding the picked bit (step 24). At P = 8 the
  first codeword ends after 341 cycles, and a cover run that deep took more
  than 4 minutes, so these covers run at P = 128.
- Buffer, P = 64: a picked bit leaves from an uncorrectable codeword, and from
  a correctable one with correction off (step 95), a codeword leaves whole
  while the next one waits in the buffer (step 111), and ``rst_n`` cuts a
  codeword in output (step 96).
- Offsets: two results of different offsets 17 cycles apart (step 94).

There is no buffer cover at P = 8, where the first codeword leaves after
about 420 cycles.

Simulation of the same properties
---------------------------------

Each harness has a testbench under ``dv/formal`` that runs the same
properties as concurrent SVA on random stimulus in the simulator, with the
bound checkers of the units compiled in. The benches keep a full reference
(every stream bit, every written word), where the proofs follow one picked
bit. A bench fails when an assertion fails or when a property had nothing to
check.

=============================== ======================================================
bench                           stimulus
=============================== ======================================================
``tb_tme_rsfec_align_sva``      P = 8 and P = 64, 200,000 cycles, input gaps, lock
                                state and target changed at random, resets
``tb_tme_rsfec_buffer_sva``     P = 8 and P = 64, 300,000 cycles, words at random
                                rates down to the gearbox spacing, random result,
                                list, delivery and enable, resets in mid-output
``tb_tme_rsfec_offset_sva``     100,000 cycles, bursts of codewords every 17 cycles
                                and random rates, random offsets and data
=============================== ======================================================

Results
-------

``make formal`` runs the proofs and the benches. The figures below come from
one run of ``make formal`` on a shared machine, with the proofs one after
another. The whole target, with the older proofs of the equalizer and the
clock-recovery block, took 10 min 35 s of wall time, of which the decoder's
proofs took about 6 min 40 s. With ``make -j2 formal`` the whole target took
6 min 27 s, and every proof and bench passed again.

.. list-table::
   :header-rows: 1

   * - proof
     - task
     - engine
     - depth
     - result
     - time
   * - ``rsfec_align``
     - gearbox, P = 8
     - k-induction
     - 4
     - PASS
     - 10 s
   * - ``rsfec_align_p64``
     - gearbox, P = 64
     - k-induction
     - 4
     - PASS
     - 145 s
   * - ``rsfec_align_cover``
     - cover, P = 8
     - BMC
     - 45
     - PASS
     - 7 s
   * - ``rsfec_align_cover_p128``
     - cover, P = 128
     - BMC
     - 50
     - PASS
     - 3 s
   * - ``rsfec_buffer``
     - buffer and output, P = 8
     - k-induction
     - 4
     - PASS
     - 25 s
   * - ``rsfec_buffer_p64``
     - buffer and output, P = 64
     - k-induction
     - 4
     - PASS
     - 85 s
   * - ``rsfec_buffer_cover_p64``
     - cover, P = 64
     - BMC
     - 120
     - PASS
     - 40 s
   * - ``rsfec_offset``
     - result offsets
     - k-induction
     - 4
     - PASS
     - 28 s
   * - ``rsfec_offset_cover``
     - cover
     - BMC
     - 100
     - PASS
     - 50 s

The benches passed in that run with seed 1, each in about a second.

========================= ================================================================
bench run                 work done
========================= ================================================================
``align``, P = 8          6,521 words, 383 codewords, 32 drops in lock, 3 resets
``align``, P = 64         54,282 words, 3,191 codewords, 41 drops in lock, 3 resets
``buffer``, P = 8         623 codewords delivered, 312 uncorrectable, 74 with correction
                          off, 5 cut by ``rst_n``
``buffer``, P = 64        4,729 codewords delivered, 4,316 with the next one waiting,
                          2,398 uncorrectable, 597 with correction off, 85 cut by ``rst_n``
``offset``                4,509 results, 3,242 of them 17 cycles after the one before
========================= ================================================================

Outside ``make formal`` we also ran the buffer proof at P = 128 (PASS in
about 3 minutes) and the gearbox proof at P = 128 (PASS in about 6 minutes),
which are too slow for CI.

Deliberate faults were applied to copies of the RTL, one at a time, outside
``make formal``:

- a bit of word 5 flipped when the gearbox holds 307 bits, caught by the
  gearbox proof and its bench (the same flip at 3 held bits cannot occur, and
  the proof passed it, as expected),
- the correction applied whenever correction is on, whatever the result,
  caught by the buffer proof at P = 8 and its bench,
- the solver's offset always taken from solver 0, caught by the offset proof
  and its bench.

Each proof failed in its induction step, which ``make formal`` counts as a
failure.

Limits
------

- The proofs cover the units on the data path. The lock unit's rules, the
  monitor and the register block are not proved, and their outputs are free
  inputs here.
- The error list and the XOR of the correction are not proved, only that
  nothing is changed without a correctable result and correction on.
- The RAM wrapper is proved in its behavioural form. The register-file macro
  form (``TME_USE_MACROS``) is not.
- The three proofs are joined by assumptions that another proof shows (the
  word spacing, the word order and the offset of every word of a codeword).
  These are proved at the sizes that ``make formal`` runs, P = 8 and P = 64,
  and the buffer proof's source is only as general as the gearbox proof at
  the same P.
- The gearbox proof at P = 64 has no cover of its own. Its covers run at
  P = 8 and P = 128 on the same harness.
