RAM wrappers and the waiting cell buffer
========================================

Every table of the switch is held in one of two RAM wrappers: ``ins_ram_sp``
with one port, or ``ins_ram_2p`` with one read port and one write port. A
wrapper hides whether the table is built from flops or from the ASAP7 RAM
macros, so you write the same RTL for both. The banked buffers of the reorder
buffer and the output queue sit on top of ``ins_ram_sp`` in
``ins_cellbuf_wait``, described in the second half of this page.

RAM wrappers
------------

Both wrappers take a ``DEPTH`` in words and a ``WIDTH`` in bits. Neither has
a write mask, so a write always replaces the whole word.

.. list-table:: ``ins_ram_sp`` ports
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Meaning
   * - ``i_ce``
     - in
     - Access this cycle
   * - ``i_we``
     - in
     - With ``i_ce``, the access is a write; otherwise a read
   * - ``i_addr``
     - in
     - Word address, below ``DEPTH``
   * - ``i_wdata``
     - in
     - Word written
   * - ``o_rdata``
     - out
     - Word read, in the cycle after the read

.. list-table:: ``ins_ram_2p`` ports
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Meaning
   * - ``i_re``, ``i_raddr``
     - in
     - Read the word at ``i_raddr``
   * - ``o_rdata``
     - out
     - Word read, in the cycle after the read
   * - ``i_we``, ``i_waddr``, ``i_wdata``
     - in
     - Write ``i_wdata`` at ``i_waddr``

Read data appears in the cycle after the read and holds until the next read,
also across writes. In ``ins_ram_2p`` a read and a write of the same word in
one cycle return the old word. An address at or above ``DEPTH`` is caught by
an assertion.

Mapping onto macros
~~~~~~~~~~~~~~~~~~~

When ``INS_RAM_MACROS`` is defined (synthesis and layout define it) and the
table holds more than 4,096 bits, the wrapper tiles it onto macros. Below that
size, or without the define, it is a behavioural array that synthesis builds
from flops.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Wrapper
     - Macros it chooses from
     - Pins
   * - ``ins_ram_sp``
     - ``fakeram7_64x256``, ``fakeram7_256x32``, ``fakeram7_256x34``,
       ``fakeram7_2048x39``, ``fakeram7_128x64``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
   * - ``ins_ram_2p``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``
     - ``rclk``, ``wclk``, ``ren_in``, ``wen_in``, ``raddr_in``, ``waddr_in``,
       ``wdata_in``, ``wmask_in`` (tied high), ``rdata_out``

The wrapper picks the macro kind that lays down the fewest bits for the table,
counting the padding of the last row and column of macros, and among equals
the one that needs the fewest macros. The table is then a grid of macros:
columns side by side for the width, rows for the depth. The upper address bits
select the row, and a register remembers the row of the last read to choose
the output. Some examples:

=========================== ================================
Table (depth x width)       Macros
=========================== ================================
One port, 64 x 256          1 x ``fakeram7_64x256``
One port, 200 x 70          3 x ``fakeram7_256x32``
One port, 4096 x 39         2 x ``fakeram7_2048x39``
One port, 130 x 300         9 x ``fakeram7_256x34``
Two ports, 100 x 100        2 x ``fakeregfile_128x64``
Two ports, 96 x 46          3 x ``fakeregfile_32x46``
=========================== ================================

``syn/config.mk`` lists all eight macros in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``, and the synthesis script reads all their Liberty files.
The macros have a 218 ps clock-to-output delay and a 50 ps setup time at
every input, so a path into a macro has 2.45 ns less the clock uncertainty.

Simulation models of the eight macros, with the platform's module and pin
names, are in ``dv/macros/``. A test that defines ``INS_RAM_MACROS`` must
list them in its file list. The models define the behaviour the wrappers rely
on, which the platform's views do not state: a fakeram word is either written
or read in a cycle, ``rd_out`` holds between reads, and a fakeregfile read at
the edge of a write to the same word returns the old word.

Waiting cell buffer
-------------------

``ins_cellbuf_wait`` stores cells in ``BANKS`` single-port banks of
``BANK_DEPTH`` words, one ``ins_ram_sp`` each. Unlike ``ins_cellbuf`` it holds
no margin back: a write that finds no bank waits until one is free, which
suits writers that can stall (the plane outputs into the reorder buffer, and
the release copy into the output queue). An address is ``{bank, index}``, with
the bank in the upper ``$clog2(BANKS)`` bits. The free bitmaps, the lowest
free cells, the bank order and the free count are kept in
``ins_cellbuf_wait_free``, and the placement, the read grants and the banks in
``ins_cellbuf_wait``.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``BANKS``
     - 8
     - Number of banks, a power of two
   * - ``BANK_DEPTH``
     - 64
     - Words per bank, a power of two
   * - ``WRITES``
     - 4
     - Write lanes
   * - ``READS``
     - 4
     - Read lanes
   * - ``FREES``
     - 4
     - Free lanes
   * - ``DATA_W``
     - 256
     - Word width

.. list-table:: Ports
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``i_wr_valid[w]``, ``i_wr_data[w]``
     - in
     - Lane ``w`` offers a cell. The offer must be held, with the same data,
       until it is taken.
   * - ``o_wr_taken[w]``
     - out
     - The cell of lane ``w`` is written this cycle
   * - ``o_wr_addr[w]``
     - out
     - Its address, valid with ``o_wr_taken[w]``
   * - ``i_rd_valid[r]``, ``i_rd_addr[r]``
     - in
     - Reader ``r`` asks for a cell
   * - ``o_rd_grant[r]``
     - out
     - The read is performed this cycle
   * - ``o_rd_data_valid[r]``, ``o_rd_data[r]``
     - out
     - Data of the read granted in the previous cycle
   * - ``i_free_valid[f]``, ``i_free_addr[f]``
     - in
     - Return a cell. It can be written again from the next cycle on.
   * - ``o_free_cells``
     - out
     - Free cells, exact in every cycle

Bank rules
~~~~~~~~~~

Each bank does one access a cycle. A write goes to the lowest free word of a
bank that has one, and one write goes to a bank per cycle. Reads go first: a
write is placed only on a bank that no reader asks for in that cycle. A write
that has waited two cycles is urgent and takes a bank with a free cell ahead
of the readers, so a reader of that bank is refused for the cycle. Neither
side starves. Among readers of one bank, the priority rotates by one reader
every cycle.

Free banks are taken in order of their free-cell count (the fullest last),
from counts two cycles old. Urgent writes take the first free banks in that
order, from a lane priority that rotates by one lane every cycle. The other
writes take the remaining free banks that no reader asks for, in lane order.
Whenever a write waits, every free bank that no reader asks for is written that
cycle. Whenever an urgent write waits, every bank with a free cell is written
by an urgent write.

While the buffer holds a free cell, a write waits at most ``WRITES + 2``
cycles. With no free cell, writes wait until a cell is freed. The read
timing is the same as in ``ins_cellbuf``, so you can swap the two.

Assertions
~~~~~~~~~~

The RTL checks that an offered write is held until taken, that no cell is
written twice without a free between, that no free cell is freed or read,
that two free lanes never return one cell in a cycle, that writes of one cycle
go to different banks, that a granted read never meets a write of its bank,
and that a write waits no longer than the bound above while a cell is free.

Timing and size
~~~~~~~~~~~~~~~

The choice of banks is made in the cycle of the request, without a pipeline
stage. No array is searched in sequence. Each bank keeps the two lowest free
cells of its next bitmap in registers (``lowest_r`` and ``second_r``), found by
a tree priority encoder a cycle ahead, so the write address needs no search:
it is ``second_r`` if the cell written in the last cycle was ``lowest_r``, and
``lowest_r`` otherwise (``a_first_free_lowest``). The banks for all lanes are
chosen in parallel with thermometer counts over the eight banks. Three registers keep the placement
short. A flag per bank says whether it has a free cell, so no wide OR sits in
front of the choice. The bit of a cell that was written is cleared in the
next cycle from a registered index, so the placement does not drive the
bitmap flops. The free count takes the previous cycle's writes off at the
output, so no adder follows the placement.

At the default parameters the buffer holds eight ``fakeram7_64x256`` macros
and 838 flop bits in the netlist of the reorder buffer
(``make synth-unit UNIT=ins_reseq``), of which 512 are the free bitmaps and 96
the two lowest free cells of each bank. Alone
(``make synth-unit UNIT=ins_cellbuf_wait``) it holds 855 flop bits and meets
2.5 ns at the slow corner, with 292.3 ps to spare between registers and
155.5 ps on the path from a read address to a write address, which passes
through the unit within the port budgets. In the reorder
buffer's netlist no endpoint of the buffer is among its 3,000 worst.
