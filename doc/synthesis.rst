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

You synthesize the whole switch at full size with ``make synth``. Each unit
module is built once and instanced in every place (sixteen ports, four
planes), with nothing optimized across its ports, and the whole netlist is
then timed as one design, so the paths between units are timed as well. A
flat build of sixteen copies of every port unit does not fit on one machine.
``SYNTH_KEEP`` lists the modules that are built once (the ten units by
default), and ``SYNTH_PARAMS`` gives other sizes, as in
``make synth SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2" SYNTH_DIR=build/synth_4p``.
You synthesize one unit alone at its full-size defaults (16 ports, 4 planes)
with ``make synth-unit UNIT=<module>``. Both read ``rtl/ins_switch.f`` with
``SYNTHESIS`` and ``INS_RAM_MACROS`` defined, map onto the RVT cells of the
slow corner and write their files to ``build/synth/`` or
``build/synth_unit/<module>/``.

==================== ==========================================================
File                 Contents
==================== ==========================================================
``synth.log``        Full log, ending in cells, registers, area and slack, a
                     line per unit with its flop bits, worst slack, RAM macros
                     and RAM bits, and the totals
``ins_switch.v``     Gate-level netlist with the RAM macros as instances
``paths.rpt``        The 20 worst setup paths in full
``endpoints.rpt``    The 50 worst endpoints, one line each
``path_<unit>.rpt``  The worst path that ends in each unit
                     (``make synth-unit`` only)
``units.rpt``        One line per unit and the totals, as at the end of the log
``modules.rpt``      Cells by module, and for the whole design
``failing.rpt``      Every failing endpoint with the start of its worst path
                     (``make synth`` only)
``between.rpt``      The worst failing path of each unit that starts in another
                     unit (``make synth`` only)
``end_<unit>.rpt``   The worst endpoint of each unit
``reset_pin.rpt``    The worst paths from ``i_rst_n`` (``make synth`` only)
``reset_tree.rpt``   The worst paths from the registers of the reset tree
                     (``make synth`` only)
``area.rpt``         Cell count and area by cell
``drv.rpt``          Slew, capacitance and fan-out violations
==================== ==========================================================

A unit's line gives its RAM macros by kind (``fakeram7_64x256 8``), their
sum, and the RAM bits, which are the words times the width of each macro,
added over its macros. The total line gives the same figures for the whole
design. Both targets fail when the log lacks a result line, or ``units.rpt``
lacks a unit's line or the totals with these figures. ``make synth`` also
fails without the line that gives the worst slack of the paths from
``i_rst_n`` and of those from the reset tree's registers.

In ``make synth`` a timing report limited to the cells of one unit took
about three minutes at full size, so the worst slack of each unit is
read from the slack of its register and macro input pins instead, and paths
into the switch's output ports appear only in the total line. The flop bits,
RAM macros and RAM bits of a unit in that log are those of one copy, so that
you can compare them with the budget a port. The line also gives the copies, the cells a copy,
the failing endpoints of all copies, and how many of them have their worst
path start at a top-level port or in another unit. An endpoint whose worst
path lies inside its unit counts as inside even when a path from another
unit also fails, so these two counts are lower bounds. The line of a unit counts the paths that end in its cells. For a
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
corner, 2.5 ns, with ``make synth-unit UNIT=<module>`` and the RAM macros in
place, at the commit given in the table. The last changes to the ingress
buffer, the sequencing unit, the reorder buffer and the plane were each
synthesized on a commit that holds that unit's own change only, before the
changes were joined. The reorder buffer has three such figures, one for each
of its changes. The rows marked current design were run at d383551, the RTL
of the current design. The other units have not been synthesized since the
changes were joined. ``ins_rx``, ``ins_tx``, ``ins_cfg``,
``ins_bal`` and ``ins_cong`` did not change, and keep their earlier runs.

.. list-table::
   :header-rows: 1
   :widths: 24 10 11 10 12 33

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
   * - ``ins_ibuf``, current design
     - d383551
     - 165,631
     - 20,058
     - -1.7 ps
     - ``i_cell``, with the 500 ps input delay, through the cell buffer's write placement to a bank macro's address
   * - ``ins_ibuf``
     - 95d8cca
     - 165,557
     - 20,058
     - -19.2 ps
     - ``i_cell`` to the bank address inside ``ins_cellbuf``. The best run of the same changes met by +46.1 ps
   * - ``ins_seq``
     - e117059
     - 132,341
     - 17,893
     - +209.8 ps
     - The answered flight register through the go-back into ``req_ptr_r``
   * - ``ins_reseq``, slot table and dynamic pool joined
     - c7df216
     - 358,848
     - 56,379
     - -65.5 ps
     - ``u_resv.next_grant_r`` from ``u_resv.taken_r``. RAM: the 8 cell banks and 16 ``fakeregfile_64x64`` (65,536 bits outside the cell banks, against 655,360 before)
   * - ``ins_reseq``
     - d383551
     - 354,091
     - 54,591
     - -49.5 ps
     - not recorded
   * - ``ins_reseq``, reservation change
     - 65be07e
     - 343,847
     - 56,883
     - -131.3 ps
     - ``u_order.match_after_r`` from ``u_order.link_wr_r``. Worst in ``u_resv``: ``deny_r`` from ``taken_r``, -100.4 ps
   * - ``ins_reseq``, release change
     - 91d780f
     - 362,523
     - 56,988
     - -172.2 ps
     - ``u_resv.class_used_r`` and ``shared_used_r`` from ``req_r``. Worst in ``u_order``: ``read_addr_r``, -12.0 ps
   * - ``ins_reseq``, five plane credits and copy choice
     - c8b9223
     - 326,856
     - 51,901
     - -387.1 ps
     - ``u_order.window_r`` from ``u_order.frontier_r``. Copy choice paths up to -105 ps
   * - ``ins_tx``, current design
     - d383551
     - not recorded
     - 19,792
     - +45.7 ps
     - not recorded
   * - ``ins_tx``
     - 8a2ecad
     - 116,670
     - 19,792
     - +101.7 ps
     - ``u_sched.vc_served_r``, from the credit balances
   * - ``ins_plane``
     - 16d6889
     - 99,958
     - 15,026
     - +107.3 ps
     - ``u_match.grant_map_r`` to ``u_match.grant_r`` (matcher loop)
   * - ``ins_cfg``
     - 8a2ecad
     - 59,080
     - 11,632
     - +225.1 ps
     - ``u_out.post_data_r``, from the MSI pending flags
   * - ``ins_cellbuf_wait``
     - c8b9223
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

Two units miss 2.5 ns alone. The joined reorder buffer misses by 49.5 ps
(``make synth-unit UNIT=ins_reseq SYNTH_THREADS=2``), and its worst path was
not recorded. In the runs of its separate changes, the reservation part
missed by about 100 ps on a path from the register of the picks' cells
(``taken_r``, fan-out 35) through the shift of the free-space vector, the fit
of the second pick and the grant into the deny state, the release part by
12 ps at its registered RAM read addresses, and the copy's read choice by up
to 105 ps. The worst slack of the whole unit moves by up to 0.2 ns between
runs on paths that a change did not touch, so these figures differ by more
than the changes explain. The ingress buffer misses by 1.7 ps on the current
design, from its cell input through the cell buffer's write placement, as it
missed by 19.2 ps inside the cell buffer before, and its best run of the same
changes met by +46.1 ps. ``ins_tx`` meets by 45.7 ps on the current design,
against 101.7 ps in its earlier run, before the fix of its output stage's
UR queue. ``ins_seq`` now meets with 209.8 ps, but a
one-line change moved it by 35 ps and earlier versions by up to 250 ps, so
the margin is not robust. ``ins_plane`` meets by 107.3 ps, less than the
180.1 ps of its earlier run, on a matcher path that its last change did not
touch.

The receive, ingress, sequencing, reorder and transmit units may hold 60,000
flop bits a port together. With the figures above, and the joined reorder
buffer's 54,591, they hold 117,400, about twice the budget. The ingress buffer fell from 34,331 to 20,058, because each local
queue now sits in one two-port RAM of 256 x 53 bits on register-file macros
instead of four 128 x 26 tables built from flops. Five plane credits took
3,689 bits off the reorder buffer's skid FIFOs (55,590 with eight). The
sequencing unit rose from 14,007 to 17,893 with its second request list per
stream. The largest parts left are the reorder buffer's list heads, tails and
cached head fields (about 20,000 bits), which the commit stage looks at in
the same cycle, its copy window and queue (about 11,500 bits), the ingress
buffer's prefetch slot data (5,120 bits) and ready-list registers
(2,560 bits), and the sequencing unit's state per stream.

The whole switch
----------------

The whole switch was synthesized at full size with
``make synth SYNTH_THREADS=2`` at commit 9f12eb0, on the RTL before the last
unit changes (the figures of the unit table above are not in it). The run
took 23 minutes (1,300 s of CPU time) and at most 7.9 GB of memory, of which
synthesis took 11 minutes and 5.3 GB, and the timing reports the rest. A
``ulimit -v`` below about 10 GB stops it.

The netlist has 13,473,159 cells, 2,164,334 flop bits and 11,776 RAM macros,
and an area of 4,053,451 um² without the macros. Its worst setup slack is
-301.3 ps, and the total negative slack is -9,472,765 ps. The estimate with
layout effects misses the clock by 33 ps, but that estimate does not know the
slack of paths across the borders of the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Cells a copy
     - Flop bits a copy
     - Worst slack
     - Failing endpoints (from a port, from another unit)
   * - ``ins_rx``
     - 16
     - 22,536
     - 5,066
     - -81.9 ps
     - 144 (0, 0)
   * - ``ins_ibuf``
     - 16
     - 216,940
     - 34,331
     - -208.4 ps
     - 39,870 (2,809, 821)
   * - ``ins_seq``
     - 16
     - 104,848
     - 14,007
     - -169.5 ps
     - 736 (0, 0)
   * - ``ins_reseq``
     - 16
     - 343,456
     - 55,589
     - -301.3 ps
     - 49,680 (0, 0)
   * - ``ins_tx``
     - 16
     - 116,185
     - 19,792
     - +10.7 ps
     - 0
   * - ``ins_plane``
     - 4
     - 98,446
     - 14,962
     - -176.0 ps
     - 24 (0, 24)
   * - ``ins_bal``
     - 1
     - 111,072
     - 22,970
     - +61.9 ps
     - 0
   * - ``ins_cfg``
     - 1
     - 60,737
     - 11,630
     - +253.4 ps
     - 0
   * - ``ins_cong``
     - 1
     - 13,057
     - 2,139
     - +649.7 ps
     - 0
   * - ``ins_mgmt``
     - 1
     - 31,067
     - 7,187
     - +102.0 ps
     - 0

The five port units held 128,785 flop bits a port in this run, against a
budget of 60,000.

Two paths between units fail. A plane's grant map (``u_match.grant_map_r``)
reaches the issue registers of an ingress buffer's reader
(``u_reader.issue_r``) with -188.5 ps, and a reader's slot head
(``u_reader.slot_head_r``) reaches the plane's ``out_connected`` with
-176.0 ps. Each unit meets its own 500 ps port budget alone, so the request
and grant between the ingress buffer and the plane need a register on one
side. The plane's last change shortens its part of the second path by about
200 ps, measured on the plane alone with its cell inputs arriving at
1,300 ps (+190.7 ps against -8.0 ps before), which has not been confirmed in
the whole switch. The synchronous core reset also fails from its port:
``i_rst_n``, with the 500 ps input delay of the SDC, reaches about 2.1
million flop bits in one cycle and misses by up to 208.4 ps at the ingress
buffer's issue registers. A registered reset tree in ``ins_switch`` would
remove these paths.

Inside the units, the worst paths are the reorder buffer's shared-pool
decision (``u_resv.req_r`` to ``u_resv.deny_r``, -301.3 ps), the sequencing
unit's link read address (``u_link.g_find.raddr_r``, -169.5 ps) and the
receive unit's window hit (``s0_data_r`` to ``u_lane.win_hit_r``, -81.9 ps).
Each module is built once for the tightest of its places, and the synthesis
tool relaxes its aim for the whole clock when one path misses far, so the
figures of a unit in the whole switch are lower than those of the unit alone
(``ins_rx`` met by +168.6 ps alone, ``ins_plane`` by +180.1 ps). Mend the far
misses first and compare again.

At 4 ports and 2 planes the whole switch has 2,074,976 cells and 357,190 flop
bits, with a worst slack of -300.9 ps in ``ins_reseq``
(``make synth SYNTH_THREADS=1 SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2"
SYNTH_DIR=build/synth_4p``, 7 minutes, 1.77 GB). There ``ins_mgmt`` misses by
115.0 ps from ``i_paddr``, and ``ins_ibuf``, ``ins_seq`` and ``ins_tx`` by
81.3, 44.9 and 2.3 ps.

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
asap7 platform, with the settings in ``syn/config.mk`` and the constraints in
``syn/ins_switch.sdc``. At that size the whole switch has about 2.1 million
cells, far more than one layout run can take, so ``make pnr`` lays out each
unit as its own top from the same config and SDC. ``make pnr-<module>`` lays
out one unit, and ``PNR_UNITS`` narrows the list that ``make pnr`` takes (all
ten units by default). Each unit is first synthesized alone with the
parameters that ``VERILOG_TOP_PARAMS`` gives for it, and the netlist is
handed to the flow as ``SYNTH_NETLIST_FILES``, so the flow's own synthesis
step is skipped. Everything goes to ``build/pnr/<module>/``. ``PNR_STAGE``
selects the last stage (``finish`` by default, ``grt`` stops after global
routing), and ``PNR_CORES`` the cores (2 by default).

======================== =================================================
Setting                  Value
======================== =================================================
``DESIGN_NAME``          ``PNR_TOP``, a unit or ``ins_switch``
``VERILOG_TOP_PARAMS``   ``NUM_PORTS 4``, and ``NUM_PLANES 2`` where the
                         module has that parameter
``ADDITIONAL_LEFS``      LEF of every RAM macro the wrappers can choose
``ADDITIONAL_LIBS``      Liberty of the same macros
``CORNERS``              ``WC BC``, each with the macro libraries added
``MACRO_PLACE_HALO``     2 um by 2 um
``GDS_ALLOW_EMPTY``      ``fake.*``, since the macros have no layout
``CORE_UTILIZATION``     30 %
``PLACE_DENSITY``        0.55
``PLACE_PINS_ARGS``      Pins on every track, because a unit as top has
                         thousands of ports (2,415 for ``ins_cong``)
``POST_CTS_TCL``         ``syn/post_cts.tcl``, a second hold repair that
                         may add buffers up to 60 % of the cells
======================== =================================================

The input and output delays of the SDC have separate minimum (50 ps) and
maximum (500 ps) values on every port but the clock, so the flow checks hold
at the ports as well as setup. The SDC holds no false or multicycle path.
The 50 ps clock uncertainty applies to hold as well as setup, and the
flop-to-flop stages of the wide data pipelines then need hold buffers. The
flow's own hold repair stops at its buffer limit, with up to 183 ps of hold
violation left after the clock tree in ``ins_rx``, so ``syn/post_cts.tcl``
repairs hold again with a higher limit.

The five smallest units were laid out through ``finish`` with
``make pnr PNR_UNITS="ins_cong ins_plane ins_mgmt ins_cfg" PNR_CORES=2`` and
``make pnr-ins_rx PNR_CORES=2`` at commit 421e1de (16 minutes and 5 minutes
on 2 cores), on the RTL before the last unit changes.

============= ========== ============ ========== ========= ========= =======
Unit          Synthesis  Cells after  Setup      Hold      Router    GDS
at 4 ports    cells      layout       slack      slack     DRC
============= ========== ============ ========== ========= ========= =======
``ins_cong``  4,231      6,876        +1,174.1   +5.9      0         written
``ins_plane`` 11,383     27,239       +856.4     +7.8      0         written
``ins_mgmt``  14,907     26,096       +452.2     +5.5      0         written
``ins_cfg``   16,293     36,889       +823.2     +0.1      0         written
``ins_rx``    17,684     36,950       +389.8     +4.2      0         written
============= ========== ============ ========== ========= ========= =======

Slacks are in picoseconds, the worst over the WC and BC corners in the flow's
final report after detailed routing. The cells after layout are standard
cells without fill, most of the growth being hold buffers (13,730 in
``ins_rx``). Every unit routed with no DRC violation and no antenna
violation. ``ins_cfg`` holds hold by only 0.1 ps.

``ins_seq`` (34,463 cells, synthesized alone at this size with -213.9 ps)
was taken to global routing with
``make pnr-ins_seq PNR_STAGE=grt PNR_CORES=2`` at 421e1de (11 minutes
23 seconds). After global routing it shows +618.2 ps of setup and +0.8 ps of
hold slack on estimated wires, but the global router left an overflow of 468
tracks (2,565 before its last passes), so its layout is congested and has not
been routed in detail. The flow's hold repair also stopped at its buffer
limit after the clock tree (13,441 buffers, -468.8 ps left) before the second
repair. The other units have not been laid out: ``ins_bal`` (96,721 cells at
this size), ``ins_tx`` (115,520), ``ins_reseq`` (151,611) and ``ins_ibuf``
(160,458). The routed netlists have not been through the equivalence check,
and no top-level test has run on a synthesized netlist.

Known issues
------------

The whole switch misses 2.5 ns by 301 ps at full size, on the reorder
buffer's shared-pool decision, two paths between the ingress buffer and the
planes, and the core reset's fan-out from its port. It has not been
synthesized since the last unit changes.

The unit runs above tile the two-port tables onto register-file macros, so
the macros' timing is in the figures, but their area has not been added up.
The tables are large: about 370 Kbit a port in the ingress buffer, 385 Kbit
of link tables in the sequencing unit and about 655 Kbit per egress in the
reorder buffer, which keeps its descriptors and links per plane and per
release lane.

Synthesis also finds reads that can run past the end of an array whose size
is not a power of two. Simulation gives X there, while the netlist gives any
value. The references of ``ins_bal`` and ``ins_rx`` hold such values in the
equivalence proofs, and the lines that cause them were not located.

The following sign-off steps have not been run: the layout of ``ins_seq``
past global routing and of ``ins_bal``, ``ins_tx``, ``ins_reseq`` and
``ins_ibuf`` at all, the equivalence check of any routed netlist and of
every unit but ``ins_bal`` and ``ins_rx``, and a top-level test on a
synthesized netlist.
