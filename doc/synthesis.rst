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
``i_rst_n`` and of those from the reset tree's registers. After printing
these lines, both targets fail when the worst setup slack of the log is
negative or missing.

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
place. The table gives each unit's last run and the commit it ran on. The
RTL of each unit is unchanged since that commit, with two exceptions.
``ins_tx`` changed its cell lists in two later commits (49ca424 and 02e3b50),
which were not synthesized alone. The flop form of the two-port RAM wrapper
reads through a view padded to a power of two since c4b6259, which is later
than every run but that of ``ins_tx``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 11 10 12 39

   * - Unit
     - Commit
     - Cells
     - Flop bits
     - Worst slack
     - Worst endpoint and RAM
   * - ``ins_rx``
     - ba1d8dd
     - not recorded
     - 5,102
     - +99.4 ps
     - Endpoint not recorded. No RAM macro
   * - ``ins_cfg``
     - 8a2ecad
     - 59,080
     - 11,632
     - +225.1 ps
     - ``u_out.post_data_r``, from the MSI pending flags
   * - ``ins_ibuf``
     - fd2d198
     - 144,571
     - 17,422
     - +159.6 ps
     - ``u_cells.order_r`` from ``bank_free_r`` (cell buffer write ranking). RAM: 16 cell banks, 34 ``fakeregfile_128x64``, 32 ``fakeregfile_32x46``, 12 ``fakeregfile_64x64``
   * - ``ins_seq``
     - f3ef959
     - 158,793
     - 21,402
     - +38.6 ps
     - The registered request choice through the request pointers into the first flight stage. RAM: 30 ``fakeregfile_64x64``, 122,880 bits
   * - ``ins_bal``
     - 4cc4bab
     - not recorded
     - 23,570
     - +363.6 ps
     - not recorded
   * - ``ins_plane``
     - a38cf4f
     - not recorded
     - 15,251
     - +213.7 ps
     - not recorded
   * - ``ins_reseq``
     - 0c51bb3
     - 289,717
     - 45,758
     - -128.2 ps
     - ``u_copy.issue_addr_r`` from ``u_copy.unread_r`` (release copy read choice). RAM: 8 cell banks, 16 ``fakeregfile_64x64``, 4 ``fakeregfile_32x46`` (71,424 bits outside the cell banks)
   * - ``ins_reseq_resv``
     - 2b233b8
     - 24,700
     - 4,778
     - +357.7 ps
     - ``cand2_r`` from ``ret_floor``
   * - ``ins_tx``
     - c4b6259
     - not recorded
     - 14,453
     - +179.3 ps
     - Endpoint not recorded. RAM: 8 cell banks, 8 ``fakeregfile_32x46`` (11,776 bits outside the cell banks)
   * - ``ins_cong``
     - 2c22e08
     - not recorded
     - 2,779
     - +434.1 ps
     - not recorded
   * - ``ins_mgmt``
     - ba1d8dd
     - not recorded
     - 7,240
     - +95.0 ps
     - not recorded
   * - ``ins_cellbuf_wait``
     - 4b7f10e
     - 17,800
     - 855
     - +155.5 ps
     - The output ``o_wr_addr``, from ``i_rd_addr``

Only the reorder buffer misses 2.5 ns alone, by 128.2 ps on its release
copy's read choice, which finds the oldest unread cell of every bank in the
copy window, ranks the eight banks by age and drives the four read lanes'
addresses in one cycle. Its slack on that path has ranged from -42.5 ps to
-128.2 ps over runs of nearly the same RTL. Its reservation part
(``ins_reseq_resv``) meets with +201.7 ps inside it. The sequencing unit
meets with only +38.6 ps.

The receive, ingress, sequencing, reorder and transmit units may hold 60,000
flop bits a port together. By the table they hold 104,137. The largest parts
are the reorder buffer's list heads (12,160 bits), copy window (10,368) and
skid FIFOs (5,976), the ingress buffer's plane readers (8,244, of which 5,120
are prefetched cells) and ready lists (3,472), and the sequencing unit's state
per stream and domain (about 13,000) and link slots (6,464).

The whole switch
----------------

The whole switch was last synthesized at full size with ``make synth`` at
commit 8c3b217. The netlist has 12,058,387 cells, 1,775,834 flop bits, 2,688
RAM macros (168 a port, those of the unit table) and 17,682,432 RAM bits,
against the architecture's budgets of 1,124,000 flop bits, 1,552 macros and
4,160 kbit for the whole switch. Its worst setup slack is -198.5 ps, so
``make synth`` fails. The reset paths meet, with +522.1 ps from ``i_rst_n``
and +291.6 ps from the registers of the reset tree.

The failing ends lie in two units:

- The output unit (-198.5 ps, 3,664 ends), from its scheduler's link-credit
  charge (``u_sched.charge_data_r``) into the class queues' heads and the INTx
  wire state.
- The reorder buffer (-68.5 ps, 576 ends), from the release copy's read
  pointer (``u_copy.rd_ptr_r``) into the copy window and from the eligibility
  state (``u_order.u_elig.moved_r``) into the release lanes.

Every other unit meets, the planes with +138.1 ps and the balancer with
+142.7 ps. Each module is built once for the tightest of its places, and the
synthesis tool relaxes its aim for the whole clock when one path misses far,
so a unit's slack in the whole switch lies up to 0.4 ns below its slack
alone. The output unit meets alone with +179.3 ps. A run of the same
reorder buffer RTL before 8c3b217 met by +0.4 ps, so its figure also moves
by about 0.07 ns between runs.

At 4 ports and 2 planes, the whole switch was last synthesized at commit
84ba4b0, on RTL older than that of the full-size run, with ``make synth
SYNTH_THREADS=2 SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2"
SYNTH_DIR=build/synth_4p``. It has 1,839,300 cells, 296,850 flop bits, 840 RAM
macros and 4,890,624 RAM bits, with a worst slack of -119.1 ps inside
``ins_tx`` (``u_write.head_pos_r`` to ``ready_r``) and -40.8 ps inside
``ins_reseq`` (``u_copy.unread_r``). No failing path starts at a port or in
another unit. The management block meets with +304.7 ps and the planes with
+550.6 ps, and the reset paths with +244.7 ps from ``i_rst_n`` and +328.6 ps
from the tree.

These signals between units are still combinational on both sides: a cell's
valid bit from an ingress reader into the plane's connection state, a plane's
grant (an AND-OR of flops of both units) into the ingress buffer, the ingress
buffer's ``o_plane_empty`` and the sequencing unit's ``o_bind_pending`` into
the balancer's drain state. Registering the cell at the plane with two reader
contexts cuts one-cell TLPs of one input from one grant a cycle to two in
three, so it was not kept. The reservations between the sequencing unit and
the reorder buffer, enqueue and ready between the ingress buffer and the
sequencing unit, the cells between the reorder buffer and the output unit,
and the output unit's room, local-queue ready and UR outputs were not checked
against the rule.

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
Both proofs ran on RTL older than the unit table's: the balancer's before its
planner change at d8f975b and the receive unit's before its later changes,
and neither has been run again.
The recipe proves the netlist of its own synthesis run. ``make equiv-routed
UNIT=<module>`` proves the final netlist of ``make pnr-<module>`` instead,
against a reference at the layout parameters, with the stages of a
synthesis at those parameters as hints. Its files go to
``build/equiv_routed/<module>/``.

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

In the one run of this recipe, on the balancer's RTL before its planner
change at d8f975b, every output of ``ins_bal``, ``o_rsp`` included, was known
in the four cycles after reset, and all eight tests of the balancer's unit
test passed on the netlist (seed 1, 11,520 cycles in 903 seconds of
simulation, 15 minutes with the build). Run with the reset released before
the first clock (``NETLIST_RESET_CYCLES=0``), the same check failed on every
output, which shows that it sees unknown values.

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
``syn/ins_switch.sdc``. A block of more than 40,000 cells may be laid out unit
by unit, and at that size the whole switch has about 2.1 million cells, so
``make pnr`` lays out each unit as its own top from the same config and SDC.
``PNR_UNITS`` narrows the list that ``make pnr`` takes (all ten units by
default), and ``make pnr-<module>`` lays out and checks one unit. Each unit is
first synthesized alone with the parameters that ``VERILOG_TOP_PARAMS`` gives
for it, and the netlist is handed to the flow as ``SYNTH_NETLIST_FILES``, so
the flow's own synthesis step is skipped. Everything goes to
``build/pnr/<module>/``. ``PNR_STAGE`` selects the last stage of the flow
(``finish`` by default). With ``grt``, which stops after global routing, the
check that follows fails, because there is no routed layout to judge.

``make pnr-<module>`` runs four steps, and each step runs on whatever the
one before it left, so that every figure of a failing unit is still
reported:

#. Synthesis at the layout size, logged in ``netlist/synth.log``.
#. The flow through ``PNR_STAGE``, logged in ``flow.log``. The unit's results,
   logs and reports of an earlier run are removed first, so that a flow that
   stops early leaves no older layout to be judged.
#. The sign-off check. ``syn/signoff.tcl`` times the routed design in the
   router, from ``6_final.odb`` with the parasitics that the flow extracted
   into ``6_final.spef``, once at WC and once at BC (logs in ``signoff/``).
   Each run links the libraries of its own corner alone, for the reason given
   under known issues. The figures go to ``signoff.rpt``.
#. The equivalence proof of ``6_final.v`` with ``make equiv-routed
   UNIT=<module>``, logged in ``equiv.log``. It runs whenever the flow wrote
   that netlist, and only exit 0 passes.

The target fails unless every line of ``signoff.rpt`` is present and passes:

================ ============================================================
Line             Passes when
================ ============================================================
``layout``       ``6_final.odb``, ``.sdc``, ``.spef`` and ``.v`` exist
``flow``         the flow exited with 0
``cells``        always, when present (cells other than fillers, with tap
                 cells and macros)
``unrouted``     no signal net of two or more pins is without wires, and the
                 router's own check finds the design routed
``drc``          the route metrics count no violation after detailed routing,
                 and ``5_route_drc.rpt`` lists as many as they count
``setup WC``,    the worst slack over every timed endpoint at that corner is
``hold WC``,     zero or more. The line also names the worst endpoint and the
``setup BC``,    number of endpoints timed, and both corners must time as
``hold BC``      many endpoints.
``equivalence``  the proof of the routed netlist exits with 0
``result``       every line above is present and passes
================ ============================================================

A figure that is missing or can't be read fails its line, and so does a
timing run that stops before its last line. ``make signoff UNIT=<module>``
runs the check alone on the finished layout in ``build/pnr/<module>/``,
without the flow and the proof.

``make pnr`` takes every unit of ``PNR_UNITS`` as ``make -k`` would, so that
a failing unit does not stop the others, and starts the longest layouts
first. It then runs the top-level netlist test that ``PNR_NETLIST_CHECK``
names (``netlist-top``), and prints one table with each unit's cells, slacks,
DRC violations, unrouted nets, proof and result. It fails when a unit fails
or lacks a figure, when the netlist test fails, and when no netlist test is
named. ``PNR_JOBS`` units (3) are laid out at once, and they share
``PNR_CORES`` (all cores by default), so each unit gets ``PNR_CORES /
PNR_JOBS`` cores (2 on 8 cores) for its flow, synthesis and proof. Detailed
routing peaked at about 4 GB for a unit of 160,000 cells and 5 GB for one of
600,000 instances, so three units and their proofs fit in 24 GB. Under
``make pnr`` the output of each step goes to its log alone. ``make
pnr-<module>`` takes all ``PNR_CORES`` itself and also shows the flow's and
the synthesis tool's output.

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
``HOLD_SLACK_MARGIN``    0, and 20 ps for ``ins_tx``, 10 ps for ``ins_cfg``
                         and ``ins_seq``
======================== =================================================

A unit's own settings, where it has any, are in ``syn/<module>.mk``, which
``syn/config.mk`` reads last when that unit is the top.

The input and output delays of the SDC have separate minimum (50 ps) and
maximum (500 ps) values on every port but the clock, so the flow checks hold
at the ports as well as setup. The SDC holds no false or multicycle path.
The 50 ps clock uncertainty applies to hold as well as setup, and the
flop-to-flop stages of the wide data pipelines then need hold buffers. The
flow's own hold repair stops at its buffer limit, with up to 183 ps of hold
violation left after the clock tree in ``ins_rx``, so ``syn/post_cts.tcl``
repairs hold again with a higher limit. Both repairs, and the one after
global routing, aim at ``HOLD_SLACK_MARGIN`` above zero. ``ins_tx`` needs
20 ps there because routing the buffers of its last repair takes back part of
the slack that the repair gained, and nothing repairs hold after detailed
routing.

The units were laid out one at a time with ``make pnr-<module> PNR_CORES=2``
on the commits given below, each in 3 to 20 minutes on 2 cores, synthesis
included. ``make pnr`` over all units has not been run on this revision, so
no unit below comes from one run of it. The figures of every unit in the table were
timed at each corner alone, as the sign-off check does, and those of
``ins_cong``, ``ins_mgmt``, ``ins_rx``, ``ins_cfg``, ``ins_seq`` and ``ins_tx``
come from the check's own ``signoff.rpt``. ``ins_tx`` took 385 s in the flow
with ``PNR_CORES=4``.

============= ======= ============ ========== ========= ========== ========= ===== ========
Unit          Commit  Cells after  Setup WC   Hold WC   Setup BC   Hold BC   DRC   Proof
at 4 ports            layout
============= ======= ============ ========== ========= ========== ========= ===== ========
``ins_cong``  ba1d8dd 8,151        +1,194.7   +52.0     +1,407.6   +6.8      0     equal
``ins_mgmt``  ba1d8dd 26,773       +562.3     +69.2     +1,249.2   +5.9      0     equal
``ins_rx``    ba1d8dd 37,068       +404.3     +70.6     +1,227.3   +5.2      0     equal
``ins_cfg``   ba1d8dd 38,457       +843.9     +71.0     +1,164.1   +6.0      0     equal
``ins_seq``   8c3b217 63,983       +785.3     +58.1     +1,383.2   +2.2      0     equal
``ins_plane`` a49f1c6 27,054       +797.3     +62.0     +1,150.1   +4.7      0     equal
``ins_bal``   4cc4bab 144,047      +742.3     +61.3     +1,412.2   +3.5      0     equal
``ins_tx``    16879c9 162,444      +371.3     +83.1     +1,096.5   +14.9     0     equal
============= ======= ============ ========== ========= ========== ========= ===== ========

Slacks are in picoseconds. The cells after layout are standard cells without
fill, most of the growth being hold buffers. Every unit above routed with no
unrouted net and no antenna violation, and its routed netlist was proved
equal to its RTL at the layout size by ``make equiv-routed`` (exit 0, registers
free, without ``dont_care``).

Two units do not pass yet. ``ins_ibuf``, with its macros placed by
``syn/ins_ibuf_macros.tcl`` and the settings of ``syn/ins_ibuf.mk``, routed
with 53 DRC violations (13 shorts, 14 metal spacing, 13 end-of-line spacing,
11 cut spacing and 2 end-of-line keep-out, all on M4 to M5 and their vias near
macro pins), against 2,562 and unrouted nets with the macro placer's
placement. ``ins_reseq`` routed on its current RTL (laid out at b2e8c95, whose
reorder buffer RTL is unchanged since), and ``make signoff UNIT=ins_reseq``
passes it with 233,727 cells, setup +208.5 ps at WC and +1,118.1 ps at BC, hold
+28.5 ps at WC and +0.8 ps at BC, no unrouted net and no DRC violation, but the
proof of its routed netlist (``make equiv-routed UNIT=ins_reseq``) ended with no
answer (exit 2), which fails. The reference holds unknown values from reads
past the end of three-entry arrays in the release lanes and the reservation
part, and the checker found no relation between the registers without the
reset named.
The
top-level netlist test that ``make pnr`` runs last (``netlist-top``) does not
exist yet, so ``make pnr`` fails at that step as well.

Known issues
------------

``make synth`` fails, because the whole switch misses 2.5 ns at full size in
the output unit and the reorder buffer (see The whole switch).

The unit runs above tile the two-port tables onto register-file macros, so
the macros' timing is in the figures, but their area has not been added up.
The tables are large in the ingress buffer, about 375 Kbit laid a
port, with its metadata and ready-list links one bank per push lane. The
sequencing unit lays 122,880 bits, the reorder buffer 71,424 bits and the
output unit 11,776 bits outside their cell banks.

Synthesis also finds reads that can run past the end of an array whose size
is not a power of two. Simulation gives X there, while the netlist gives any
value. The whole-switch log at 8c3b217 shows such reads in the ingress buffer
and the reorder buffer, and none in the planes. The references of
``ins_rx`` and ``ins_cfg`` hold unknown values, and their routed
netlists were proved equal without ``dont_care``.

The flow times both corners in one session, in which every cell is linked to
its WC library and the BC library's timing groups are matched to the groups
of that cell. The BC library of the flow
(``asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120``, a link to the file dated 250407)
gives the ``XOR2`` and ``XNOR2`` cells an unconditional timing group from each
input to ``Y`` beside the two conditional ones, and the WC library has only
the conditional ones. The unconditional groups are dropped at BC, so the
flow's repairs and its own BC figures time these cells through their
conditional groups alone. The sign-off check times each corner in a session
of its own for this reason, and on the baseline layout of ``ins_seq`` it
found hold at BC missed by 0.0004 ps where the flow's figure was +4.7 ps,
which the 10 ps hold margin of ``syn/ins_seq.mk`` mends.

The following sign-off steps have not been run: one ``make pnr`` over every
unit,
the equivalence check of every unit netlist at full size but those of
``ins_bal`` and ``ins_rx``, and a top-level test on a synthesized netlist.
