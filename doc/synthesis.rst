Synthesis and layout
====================

The switch is synthesized at full size (16 ports, 4 planes) for the ASAP7
slow corner, with one 400 MHz clock (2.5 ns) for ports, planes and APB. The
RAM wrapper places every array over 4,096 bits on ``fakeram7_64x256`` macros,
so each port holds 32 macros (16 in the ingress buffer, 8 in the reorder
buffer and 8 in the output queue). The constraints are in
``syn/ins_switch.sdc``. The tool that runs each step, and its version, is
listed in ``tools/README.rst``.

Running synthesis
-----------------

You run synthesis from the repository root with ``make synth``. It reads
``rtl/ins_switch.f`` with ``SYNTHESIS`` and ``INS_RAM_MACROS`` defined, maps
onto the RVT cells of the slow corner and writes the following files to
``build/synth/``.

==================== ==========================================================
File                 Contents
==================== ==========================================================
``synth.log``        Full log, ending in cells, registers, area and slack
``ins_switch.v``     Gate-level netlist with the RAM macros as instances
``paths.rpt``        The 20 worst setup paths in full
``endpoints.rpt``    The 50 worst endpoints, one line each
``path_<unit>.rpt``  The worst path that ends in each unit
``units.rpt``        One line per unit with its worst endpoint and start point
``area.rpt``         Cell count and area by cell
``drv.rpt``          Slew, capacitance and fan-out violations
==================== ==========================================================

The slack is estimated before layout, from wire loads and an ideal clock.
Synthesis builds register arrays of up to 64 Kbit from flops, because the
sequencing unit keeps its per-tag tables in registers. Three environment
variables of the synthesis script help you time part of the design:
``SYNTH_TOP`` names another top module, ``SYNTH_BLACKBOX`` lists modules
that are left as black boxes, and ``SYNTH_EFFORT`` sets the effort from 0
(fastest) to 4 (``low``, which is 1, by default).

Results
-------

No full-size figures exist yet, because no run of the whole design has
written a netlist. The runs below were made on a machine of 8 cores and
23 GB, and their times are wall-clock times.

======================================== ========== ==========================================
Run                                      Size       Outcome
======================================== ========== ==========================================
``make synth``                           16 / 4     stopped by hand after 36 min, still
                                                    building gates, at 10.1 GB
synthesis script, first step of          4 / 2      stopped by hand after 39 min, in gate
``make pnr``                                        mapping, at 17.9 GB
synthesis script,                        16 / 4     stopped by hand after 4 min
``SYNTH_BLACKBOX=ins_seq``
synthesis script, ``SYNTH_TOP=ins_seq``  one port   stopped by hand after 6 min
synthesis script,                        4 / 2      netlist after 11 min at 12 GB, figures
``SYNTH_BLACKBOX=ins_seq``,                         below, per-unit reports cut short
``SYNTH_EFFORT=0``
======================================== ========== ==========================================

The first four runs were stopped to keep the machine, which other jobs
shared, from running out of memory. The last one, with ``ins_seq`` left out,
is the only run that wrote a netlist:

======================= ==================
Figure                  Value
======================= ==================
Cells                   4,990,867
Registers               859,075
Area                    887,974 um2
Worst setup slack       -8,687 ps
Total negative slack    -39,900,915 ps
======================= ==================

These figures are for 4 ports and 2 planes without the sequencing unit, and
they are not the full-size figures that ``make synth`` is meant to give. The
first four runs read the RTL of commit 03dcb1b, with uncommitted edits of the time in
``rtl/cong/ins_cong.sv``, ``rtl/ibuf/ins_ibuf_reader.sv``, ``rtl/tx/ins_tx.sv``
and ``rtl/tx/ins_tx_out.sv``. The last one read the working tree at commit
972adad.

Worst path per unit
-------------------

``make synth`` writes the worst path that ends in each unit to
``build/synth/units.rpt``. Only the run at 4 ports and 2 planes without
``ins_seq`` reached that report, and it was stopped after the units below.
The slack is against the 2.5 ns clock.

========== ========== ======================================= ==========================================
Unit       Slack (ps) Start point                             End point
========== ========== ======================================= ==========================================
ins_rx     -64        ``g_port[0].u_rx.s0_data_r[22]``        ``g_port[0].u_rx.s1_ctl_r[43]``
ins_ibuf   -484       ``g_port[1].u_ibuf.u_write.u_chains.``  ``g_port[1].u_ibuf.u_cells.``
                      ``rd_ptr_r[0]``                         ``free_map_r[3][115]``
ins_reseq  -8,687     ``g_port[0].u_reseq.u_copy.``           address pin 5 of the macro of bank 6 in
                      ``win_head_r[1]``                       ``g_port[0].u_reseq.u_cellbuf``
ins_seq    none       left as a black box
========== ========== ======================================= ==========================================

The ``ins_reseq`` row is the worst path of the whole design, from
``endpoints.rpt``. The run stopped at ``ins_seq``, which it could not
report because that unit was a black box, so ``ins_tx``, ``ins_plane``,
``ins_bal``, ``ins_cfg``, ``ins_cong`` and ``ins_mgmt`` have no measured
slack. The script now passes over black boxes.

The worst path of the design runs through ``ins_reseq_copy.sv``, where the
loop that picks the cells to read walks all window slots in one cycle. The
bank-used mask and the port counter of each slot depend on every slot before
it, so the selection is a chain of about 280 cells (11.1 ns) that ends at the
address pins of the reorder buffer macros. It should be split over pipeline
stages or turned into a parallel priority pick per bank.

Because that path misses the clock by far, synthesis stopped aiming at
2.5 ns for the rest of the design, so the other slacks above can be worse
than the design would give once that path is fixed.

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

The sequencing unit (``ins_seq``) keeps its per-tag tables ``info_r``
(1,024 entries of 52 bits) and ``next_r`` (1,024 entries of 10 bits) in
registers and reads them from many places in every cycle. Each stream reads
``next_r`` twice, to advance its head and its request pointer, and each egress
request slot reads ``info_r``. At 16 ports that is 256 reads of ``next_r`` per
port, every one a 1,024-to-1 multiplexer, and by a rough count of synthesis these
reads make up about half of the gates of the whole switch, and most of the
time and memory of the runs above went to them. The unit should read the next pointer only for
the few streams that pop or send in a cycle, by choosing the stream's tag
first, and should keep the tables behind the RAM wrapper where one read port
a cycle is enough.

Synthesis also finds reads that can run past the end of an array whose size
is not a power of two. Simulation gives X there, while the netlist gives any
value. They are in ``ins_ibuf_ready.sv`` (``list_head``), ``ins_ibuf_reader.sv``
(``drain_r``), ``ins_reseq_resv.sv`` (``i_next_seq``, ``deny_r``, ``claim_r``,
``mask``, ``class_used_r``, ``outstanding_nxt``, ``class_used_nxt``,
``claim_nxt``), ``ins_reseq_order.sv`` (``want``) and ``ins_reseq_copy.sv``
(``next_addr``, ``o_sent``).

The following sign-off steps have not been run: the layout at 4 ports and
2 planes, the equivalence check of the routed netlist, and the top-level test
on the synthesized netlist.
