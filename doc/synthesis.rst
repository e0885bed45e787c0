Synthesis and layout
====================

The switch is synthesized for the ASAP7 slow corner, with one 400 MHz clock
(2.5 ns) for ports, planes and APB. The constraints are in
``syn/ins_switch.sdc``. Every table with an entry per cell, TLP, tag or slot
sits behind a RAM wrapper, and with ``INS_RAM_MACROS`` defined a table of
more than 4,096 bits is tiled onto the platform's macros (see the storage
rules of the design specification). The cell stores take one
``fakeram7_64x256`` macro per bank, 32 a port (16 in the ingress buffer, 8 in
the reorder buffer and 8 in the output queue), and the two-port tables go
onto the ``fakeregfile`` macros. The tool that runs each step, and its
version, is listed in ``tools/README.rst``.

Running synthesis
-----------------

You synthesize the whole switch at full size with ``make synth``, and one
unit alone at its full-size defaults (16 ports, 4 planes) with
``make synth-unit UNIT=<module>``. Both read ``rtl/ins_switch.f`` with
``SYNTHESIS`` and ``INS_RAM_MACROS`` defined, map onto the RVT cells of the
slow corner and write their files to ``build/synth/`` or
``build/synth_unit/<module>/``.

==================== ==========================================================
File                 Contents
==================== ==========================================================
``synth.log``        Full log, ending in cells, registers, area and slack, a
                     line per unit with its flop bits and worst slack, and the
                     totals
``ins_switch.v``     Gate-level netlist with the RAM macros as instances
``paths.rpt``        The 20 worst setup paths in full
``endpoints.rpt``    The 50 worst endpoints, one line each
``path_<unit>.rpt``  The worst path that ends in each unit
``units.rpt``        One line per unit with its worst endpoint and start point
``area.rpt``         Cell count and area by cell
``drv.rpt``          Slew, capacitance and fan-out violations
==================== ==========================================================

Both targets fail when the log lacks a result line, a unit's line or the
totals. The line of a unit counts the paths that end in its cells. For a
unit synthesized alone, paths into its output ports appear only in the total
line.

The slack is estimated before layout, from wire loads by fan-out and an
ideal clock, before repair. The synthesis tool also gives an estimate with
layout effects, which is quoted beside it below where it was recorded.
Environment variables of the synthesis script help you time part of the
design: ``SYNTH_TOP`` names another top module, ``SYNTH_BLACKBOX`` lists
modules that are left as black boxes, ``SYNTH_EFFORT`` sets the effort from 0
(fastest) to 4 (``low``, which is 1, by default), ``SYNTH_THREADS`` limits the
threads, and ``SYNTH_SAME_POLARITY=1`` keeps registers in the polarity of the
RTL for equivalence checks.

Unit results
------------

Each unit was synthesized alone at full size (16 ports, 4 planes), slow
corner, 2.5 ns, with ``make synth-unit UNIT=<module> SYNTH_THREADS=2`` (1
for ``ins_cfg`` and ``ins_cellbuf_wait``) at commit 8a2ecad, with the RAM
macros in place. ``ins_bal`` and ``ins_cong`` have not changed since their
recorded runs.

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 10 14 36

   * - Unit
     - Commit
     - Cells
     - Flop bits
     - Worst slack
     - Worst endpoint
   * - ``ins_rx``
     - 8a2ecad
     - 22,030
     - 5,066
     - +168.6 ps
     - ``s1_ctl_r``, from the beat register into the framing state
   * - ``ins_ibuf``
     - 8a2ecad
     - 216,351
     - 34,331
     - -150.9 ps
     - ``u_enq.u_pending.front_count_r``, and a plane grant into a reader's ``unissued_r``
   * - ``ins_seq``
     - 8a2ecad
     - 103,499
     - 14,007
     - -19.2 ps
     - A stream's link read address (``u_link.g_find.raddr_r``) from the link data read in the same cycle
   * - ``ins_reseq``
     - 8a2ecad
     - 344,328
     - 55,590
     - -276.3 ps
     - ``u_resv.shared_used_r`` and ``class_used_r``, from the claim registers through the shared-pool picks
   * - ``ins_tx``
     - 8a2ecad
     - 116,670
     - 19,792
     - +101.7 ps
     - ``u_sched.vc_served_r``, from the credit balances
   * - ``ins_plane``
     - 8a2ecad
     - 97,543
     - 14,962
     - +180.1 ps
     - ``u_match.first_match_r``, from the grant map through the early eligibility
   * - ``ins_cfg``
     - 8a2ecad
     - 59,080
     - 11,632
     - +225.1 ps
     - ``u_out.post_data_r``, from the MSI pending flags
   * - ``ins_cellbuf_wait``
     - 8a2ecad
     - 17,800
     - 855
     - +155.5 ps
     - The output ``o_wr_addr``, from ``i_rd_addr``
   * - ``ins_bal``
     - not recorded
     - 110,458
     - 22,970
     - +25.7 ps
     - 
   * - ``ins_cong``
     - 441bd95
     - 13,099
     - 2,139
     - +582.3 ps
     - 

Three units miss 2.5 ns before layout. ``ins_reseq`` misses by 276.3 ps on
its shared-pool decision, where the cells claimed for a waiting source feed
the space left in the pool, the fit of the second pick and the grant. Its
posted frontier with the early window and the commit stage of the release
come next, each by about 0.1 ns. The two-stage release took the unit from
-1,730 ps with the macros mapped. ``ins_ibuf`` misses by 150.9 ps, on the
pending queue's front count and on a plane grant into the reader's issue
registers. ``ins_seq`` misses by 19.2 ps with its macros mapped. Its link
read address depends on link data read in the same cycle when one stream is
chosen two cycles running, which the list split by sequence parity would
remove. ``ins_tx`` meets by 101.7 ps, which is close to the spread of about
0.18 ns seen between runs of nearly the same RTL.

The receive, ingress, sequencing, reorder and transmit units may hold 60,000
flop bits a port together. Their figures above add up to 128,786, more than
twice the budget. The ingress buffer's figure is higher than the 19,585 of
the earlier run because that run left the two-port RAM wrappers as black
boxes, which hid the local queues' four 128 x 26 tables, each under the
wrapper's 4 kbit threshold and so built from flops (about 13,300 bits). The
reorder buffer keeps its list heads, tails and cached head fields in flops,
because the commit stage looks at every list head in the same cycle, and its
copy window holds 8,192 bits of data.

The whole switch
----------------

``make synth`` has not been run on the design as it is now. Before the
storage revision, no run of the whole design wrote a netlist at full size:
``make synth`` was stopped by hand after 36 minutes at 10.1 GB, and a run
at 4 ports and 2 planes with ``ins_seq`` left out, at effort 0, wrote the
only netlist (4,990,867 cells, 859,075 registers, worst slack -8,687 ps in
the reorder buffer's copy window, which has since been rebuilt). The 64 ps
miss of that run in ``ins_rx`` was not reproduced alone, where the same path
has 240 ps of slack even at effort 0. The synthesis tool relaxes its target
for the whole clock when one path misses far, which likely explains it, but
no whole-switch run has checked this.

Equivalence
-----------

You prove a unit's netlist equal to its RTL with ``make equiv
UNIT=<module>``. The recipe synthesizes the unit alone at its full-size
defaults with the same script and settings as ``make synth-unit``, and also
writes the inner stages of synthesis, which guide the proof and do not
change the netlist. It writes a reference of the RTL from the same sources,
with the RAM macros as black boxes, and proves that the netlist, from any
state it can power up in, behaves as the RTL does from some power-up state.
Only a proof passes. A difference, a run that ends without an answer within
its time budget (``EQUIV_WALL_S``, one hour by default) and a refused job all
fail the target. Everything goes to ``build/equiv/<module>/``.

Where the reference holds an unknown value, which a read past the end of an
array or an x constant gives, the recipe lists the findings, and the proof
holds the netlist to every value that the unknown can take. With
``EQUIV_GOLDEN_X=dont_care`` the netlist may take any value there instead,
which proves less. The references of ``ins_bal`` and ``ins_rx`` both hold
such values, and both proofs pass without ``dont_care``.

============ ======= ========== ========= ====== =====================
Unit         Cells   Flop bits  Slack     Proof  Time (synthesis,
                                (ps)             proof, whole recipe)
============ ======= ========== ========= ====== =====================
``ins_bal``  110,418 22,970     +12.2     equal  43 s, 158 s, 203 s
``ins_rx``   22,030  5,066      +168.6    equal  37 s, 87 s, not taken
============ ======= ========== ========= ====== =====================

These are runs of ``make equiv UNIT=ins_bal SYNTH_THREADS=1`` and, at
commit 8a2ecad, ``make equiv UNIT=ins_rx SYNTH_THREADS=1``, each on a loaded
machine. The proofs are made with registers free, from any power-up state,
so they do not pair registers one to one, and they check no clock crossing
(the design has one clock). ``SYNTH_SAME_POLARITY=1`` costs ``ins_bal`` about
0.12 ns (-103.9 ps instead of +12.2 ps), so it is off by default, and both
proofs passed without it. The other units have not been through the recipe.
The recipe proves the netlist of its own synthesis run, not a routed
netlist.

Netlist simulation
------------------

``make netlist-sim UNIT=<module> TEST=<unit test folder>`` runs the unit
test on the netlist that ``make synth-unit UNIT=<module>`` wrote, on the
simulator, from unknown values and without timing checks, with the ASAP7
cell models and the macro models of ``dv/macros``. It does not rebuild the
netlist, so run ``make synth-unit`` first after an RTL change. The netlist
writes each unpacked array port as one vector, so a small module in
``dv/netlist/<module>_netlist_ports.sv`` puts it behind the RTL ports, and
the testbench needs no change. Only ``ins_bal`` has such a module. Before the
unit's tests, a reset check drives every testbench input low, holds reset for
8 cycles, and fails if any output of the netlist is unknown in any of the
4 cycles after reset ends. ``NETLIST_CONTROL`` narrows the outputs it checks
to a list of name patterns, so that data outputs that may stay unknown can
be left out.

For ``ins_bal`` every output, ``o_rsp`` included, is known in the four
cycles after reset, and all eight tests of the balancer's unit test pass on
the netlist (seed 1, 11,520 cycles in 903 seconds of simulation, 15 minutes
with the build). Run with the reset released before the first clock
(``NETLIST_RESET_CYCLES=0``), the same check fails on every output, which
shows that it sees unknown values.

A top-level test on the whole switch's netlist needs a netlist of
``ins_switch`` at 4 ports and 2 planes (the one that ``make pnr`` writes
first), a port module ``dv/netlist/ins_switch_netlist_ports.sv`` for the
switch's array ports, and a testbench run at 4 ports and 2 planes. The call
is then ``make netlist-sim UNIT=ins_switch TEST=top
NETLIST_DUT=u_switch.u_netlist NETLIST_TESTS=tb.test_basic``. None of these
exists yet. The balancer alone (110,000 cells) ran at about 13 cycles a
second on the simulator, so one top-level test on a netlist of millions of
cells can take hours.

Layout
------

The layout runs at 4 ports and 2 planes under the stock OpenROAD flow on the
asap7 platform, with the settings in ``syn/config.mk``. You start it with
``make pnr``. The recipe first synthesizes the design with the parameters
that ``VERILOG_TOP_PARAMS`` gives and hands the netlist to the flow as
``SYNTH_NETLIST_FILES``, so the flow's own synthesis step is skipped. The
flow output goes to ``build/synth/pnr/``. ``PNR_STAGE`` selects the last
stage (``finish`` by default), and ``make pnr PNR_STAGE=grt`` stops after
global routing.

======================== =================================================
Setting                  Value
======================== =================================================
``VERILOG_TOP_PARAMS``   ``NUM_PORTS 4 NUM_PLANES 2``
``ADDITIONAL_LEFS``      LEF of ``fakeram7_64x256`` (128 macros at this size)
``ADDITIONAL_LIBS``      Liberty of ``fakeram7_64x256``
``CORNERS``              ``WC BC``, each with the macro library added
``MACRO_PLACE_HALO``     2 um by 2 um
``GDS_ALLOW_EMPTY``      ``fake.*``, since the macros have no layout
``CORE_UTILIZATION``     30 %
======================== =================================================

The input and output delays of the SDC have separate minimum (50 ps) and
maximum (500 ps) values on every port, so the flow checks hold at the ports
as well as setup.

The layout has not been run. Its synthesis step did not finish in the time
available, so the flow never started. Only the settings were checked, by
printing the flow's resolved variables. If a run cannot finish within
40 minutes on your machine, stop it after global routing (``PNR_STAGE=grt``)
or after placement (``PNR_STAGE=place``).

Known issues
------------

The unit runs above tile the two-port tables onto register-file macros, so
the macros' timing is in the figures, but their area has not been added up.
The tables are large: about 370 Kbit a port in the ingress buffer, 385 Kbit
of link tables in the sequencing unit and about 655 Kbit per egress in the
reorder buffer, which keeps its descriptors and links per plane and per
release lane. The whole switch has not been synthesized with them tiled.

Synthesis also finds reads that can run past the end of an array whose size
is not a power of two. Simulation gives X there, while the netlist gives any
value. The references of ``ins_bal`` and ``ins_rx`` hold such values in the
equivalence proofs, and the lines that cause them were not located.

The following sign-off steps have not been run: the whole switch at full
size, the layout at 4 ports and 2 planes, the equivalence check of the
routed netlist and of every unit but ``ins_bal`` and ``ins_rx``, and a
top-level test on a synthesized netlist.
