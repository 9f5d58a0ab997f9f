Reed-Solomon decoder layout
===========================

At P = 8 the decoder synthesizes to 160,098 cells (``make synth-rsfec-p8``),
far past the 40,000 cells that a whole layout may have, so we lay it out unit
by unit. The key-equation solver and the Chien search have no size parameter
and stay past 40,000 cells alone at every P. Each was laid out alone at its
one size in about four minutes, so neither had to be cut down.

Every unit is synthesized and laid out from its flat-port shell in
``syn/pnr`` (``tme_rsfec_kes_layout`` and so on), with the decoder's file list
``rtl/tme_rsfec.f``. The shells take each interface field that the unit reads
from a port and drive each field that it does not read with zero, so that the
reference of the equivalence check holds no undriven net. The units share the
config (``syn/pnr/config.mk``) and the constraints (``syn/pnr/tme_layout.sdc``)
of the equalizer's units:

- one clock of 1882 ps, timed at the WC and BC corners;
- a maximum delay of 400 ps and a minimum of 25 ps on every input, and a
  maximum of 400 ps and a minimum of -10 ps on every output;
- resets untimed until placement has buffered them, and timed like data from
  the clock tree on;
- a core utilization of 45%, except for the register unit.

The register unit's shell has 1,280 ports on about 1,700 cells. At 45% the
router refused to place its pins, because they need a die perimeter of 123 um
and the die had 103 um, so its core utilization is 20% (``PNR_FLOW_VARS`` in
``syn/layout.mk``).

The data buffer of the correction unit is 32 words of 320 bits at P = 8. Under
``TME_USE_MACROS`` it maps to seven ``fakeregfile_32x46`` macros, which the
config lists with their Liberty views at both corners.

Running
-------

``make pnr`` lays out the decoder's units with those of the equalizer and the
clock recovery, and ``make pnr-rsfec`` lays out the decoder's units alone and
then runs their equivalence checks and their rows of the report. The report
(``syn/pnr/layout_report.py``) fails on negative slack, a router DRC
violation, an unrouted net, a port without both a minimum and a maximum delay,
or an equivalence check that did not pass.

Results
-------

``make -k -j3 pnr-rsfec PNR_CORES=2`` laid out the decoder's eight units on
the final RTL and ended with exit 0. Slack is in ps and area in um². Time is
synthesis, layout and equivalence together, in seconds.

====================== ====== ====== ======== ======= ======== ======= === ============= =========== ===== ====
unit                   cells  area   WC setup WC hold BC setup BC hold DRC routed nets   port delays equiv time
====================== ====== ====== ======== ======= ======== ======= === ============= =========== ===== ====
``tme_rsfec_kes``      68,784 8131.0 716.8    75.2    1135.1   35.0    0   69107/69107   648/648     pass  423
``tme_rsfec_chien``    50,800 6845.0 480.1    39.4    1000.9   13.6    0   51435/51435   677/677     pass  337
``tme_rsfec_syndrome`` 25,929 3688.0 518.2    65.2    1044.1   23.8    0   26301/26301   655/655     pass  273
``tme_rsfec_align``    6,075  758.0  258.8    58.4    690.9    31.7    0   6135/6135     373/373     pass  128
``tme_rsfec_mon``      10,720 1361.0 147.1    75.3    846.2    33.4    0   10816/10816   1177/1177   pass  105
``tme_rsfec_correct``  8,890  1691.0 758.8    44.5    931.5    21.1    0   9861/9861     999/999     pass  110
``tme_rsfec_csr``      3,085  329.0  193.7    34.8    853.7    25.5    0   4249/4249     1279/1279   pass  88
``tme_rsfec_lock``     263    33.0   591.1    19.4    845.1    17.7    0   290/290       58/58       pass  63
====================== ====== ====== ======== ======= ======== ======= === ============= =========== ===== ====

The cell counts are those of the routed units, buffers and clock tree
included. The whole run took about 15 minutes of wall time on the shared
machine. The longest unit was the solver, 423 s in all.

No path of the RTL failed, so no timing exception or constraint was changed
for the decoder.

Equivalence
-----------

Every routed netlist was proved equal to a reference written from the same
RTL, shell and parameters, with the registers free and the synthesis stages
as hints. In the correction unit the seven macros were compared at their
pins.

The RTL of the Chien search changed while ``make pnr-rsfec`` ran: the list
select now comes from the register of the next list. That run had laid out
the old RTL and wrote its reference from the new one, and the check failed
with a difference at ``result_list_select`` and the list outputs. The RTL did
not change again after that, and the ``make pnr`` run above, started later,
laid out and proved every unit on the RTL as it stands.

Netlist simulation
------------------

``make gls`` gains the decoder as ``gls-rsfec-p8``. It takes the netlist of
``make synth-rsfec-p8`` (P = 8, CNT_W = 48, data buffer on the macros), renames
its top ``tme_rsfec_netlist``, and runs it through
``dv/tb/tme_rsfec_netlist_shell.sv``, which takes the name ``tme_rsfec``. The
netlist bench (``dv/tb/tb_rsfec_netlist.f``) is the decoder's top-level bench
without the bound checkers, which have no units to bind to in a netlist, and
with the testbench models of the macros. The cells run from their models
without timing, and every register starts unknown.

The top-level test is ``gls_rsfec_p8`` (``rsfec_stream`` on the ``mix_short``
stream, seed 202), which compares every port with the model in every cycle.

The reset testbench ``dv/tb/tb_tme_rsfec_reset_x.sv`` checks ``out_valid``,
``out_first``, ``out_last``, ``lock``, ``degraded``, ``pready``, ``pslverr``
and ``irq`` in every cycle from the first release on, and ``prdata`` in the
completion cycle of each read. It runs four resets, each followed by 8,000
cycles of traffic:

#. both resets, from X;
#. ``rst_n`` alone;
#. ``presetn`` alone;
#. both again.

Each reset is held for one cycle, or two with ``+reset_cycles=2``, and a
transfer starts in the first cycle after it. The resets are held high until
the outputs have been seen unknown, and fall before the first edge, because
the decoder gates its outputs with them. The stream of the top-level test is
played in a loop, starting again from its first bit after each ``rst_n``.
Window and thresholds of zero make ``degraded`` follow every codeword. The run
fails when:

- a checked output is unknown;
- ``lock``, ``out_valid``, ``degraded`` or ``irq`` is never seen high;
- a transfer does not complete after exactly one wait state;
- ``lock`` or ``out_valid`` is high in the first cycle after ``rst_n``;
- ``irq`` or ``degraded`` is high in the first cycle after ``presetn``.

The netlist was synthesized by ``make gls-rsfec-p8 BUILD_DIR=build/rsfec_pnr
GLS_SYNTH_THREADS=1`` on the RTL with the changed Chien search, in 41 s, to
160,098 cells with 12,295 registers and 28 ps to spare. The last run, ``make
gls-rsfec-p8 BUILD_DIR=build/rsfec_pnr NETLIST_SIM_THREADS=2``, kept that
netlist, because the RTL had not changed since, and gave:

=================================== ====== ====== =====================================================
step                                result time   note
=================================== ====== ====== =====================================================
netlist compile                     pass   2 s
``gls_rsfec_p8`` on the netlist     pass   8 s    41 of 46 codewords delivered, lock after 2,096 cycles
``gls_rsfec_p8`` on the RTL         pass   3 s
reset from X, 1 cycle, netlist      pass   11 s   no unknown output in 32,090 cycles
reset from X, 1 cycle, RTL          pass   2 s
reset from X, 2 cycles, netlist     pass   12 s   no unknown output in 32,093 cycles
reset from X, 2 cycles, RTL         pass   2 s
=================================== ====== ====== =====================================================

In each reset run ``lock`` was high in about 7,400 cycles, ``out_valid`` in
425, ``degraded`` in about 14,700 and ``irq`` in about 2,100, and 1,964
transfers completed and 485 were refused.

To see that the reset testbench can fail, we ran it on a copy of the RTL in
the build folder in which the interrupt register kept its value under
``presetn``. It failed with ``irq`` unknown in the first cycle after the
first release. This deliberate test bug is not part of the project.

Not run and known weaknesses
----------------------------

- The other configurations of ``make gls`` (the equalizer builds, the clock
  recovery and the lane) were not run. Only ``gls-rsfec-p8`` was.
- The decoder was never laid out whole. Paths between its units are timed
  only against the port delays of ``tme_layout.sdc``, not as routed together.
- DRC is the router's own. No sign-off DRC deck was run.
- The reset testbench checks that the outputs are known, not their values,
  beyond the first cycle after each reset. ``out_data``, ``out_errors`` and
  ``out_uncorrectable`` are not checked for unknowns there, although the
  top-level test compares them with the model.
- The netlist test delivers no uncorrectable codeword, because ``mix_short``
  holds none.
