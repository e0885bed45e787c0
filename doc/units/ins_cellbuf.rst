Banked cell buffer (ins_cellbuf)
================================

``ins_cellbuf`` stores cells in ``BANKS`` single-port banks of ``BANK_DEPTH``
words, each behind the ``ins_ram_sp`` wrapper. It allocates an address for
every write in the cycle of the write, serves reads on the banks that are not
being written, and keeps a free list per bank. The ingress buffer uses it with
16 banks of 64, four write lanes, nine read lanes and ``LANE_BANKS`` set.

An address is ``{bank, index}``, with the bank in the upper ``$clog2(BANKS)``
bits.

Parameters
----------

============== ======= =====================================================
Parameter      Default Meaning
============== ======= =====================================================
``BANKS``      8       Number of banks
``BANK_DEPTH`` 128     Words per bank
``WRITES``     4       Write lanes, at most ``BANKS``
``READS``      4       Read lanes
``FREES``      4       Free lanes
``DATA_W``     256     Word width
``LANE_BANKS`` 0       Lane ``w`` takes the bank ranked ``w``
``MARGIN``     390     Local parameter: free cells the caller must hold back
============== ======= =====================================================

Ports
-----

====================== ====== ===============================================
Port                   Dir    Meaning
====================== ====== ===============================================
``i_wr_valid[w]``      in     Write lane ``w`` carries a cell
``i_wr_data[w]``       in     Cell to write
``o_wr_addr[w]``       out    Address allocated to lane ``w``, same cycle
``i_rd_valid[r]``      in     Reader ``r`` requests ``i_rd_addr[r]``
``o_rd_grant[r]``      out    The read is performed this cycle
``o_rd_data_valid[r]`` out    Data of a read granted in the previous cycle
``o_rd_data[r]``       out    That data
``i_free_valid[f]``    in     Free lane ``f`` returns ``i_free_addr[f]``
``o_free_cells``       out    Free cells at the start of the cycle
====================== ====== ===============================================

Writes
------

Writes never stall. The n-th valid write lane of a cycle, counted from lane 0,
goes to the bank ranked n-th by free count, ties going to the lower bank
number. With ``LANE_BANKS`` set, lane ``w`` goes to the bank ranked ``w``
whether or not the lanes before it are valid, so that ``o_wr_addr`` depends on
registers only. Each bank then also keeps the lane that is to write it in a
register, so a lane's valid bit reaches the bank's enable and address select
through one gate and no ranking. The margin below holds in both modes, because every one of
the ``WRITES`` ranked banks has a free cell. The ranking is registered: the ranking used in cycle t is computed
from the counts at the start of cycle t-1. Within the chosen bank the lowest
free index is taken. The ranking names ``WRITES`` distinct banks, so a bank
takes at most one write a cycle.

Reads
-----

A bank serves one access a cycle. A read is granted when its bank is not
written in that cycle and no reader of higher priority asks for the same bank.
The reader of each bank is chosen first, from the read requests alone, and a
write then takes the bank from it, so the write valids never pass through the
read arbitration on their way to the bank address.
Reader priority rotates by one position every cycle, starting with reader 0 in
the first cycle after reset, so every reader is first in line once every
``READS`` cycles. A read that is not granted is not queued. The caller must
present it again. Data appears on ``o_rd_data`` in the cycle after the grant,
with ``o_rd_data_valid`` set.

Frees
-----

Each bank keeps a bitmap of free cells and a free count. Any number of the
free lanes may hit one bank in one cycle. A freed cell can be allocated from
the next cycle on. A cell may be freed in the cycle in which its read is
granted, because the read completes at the end of that cycle. Freeing a free
cell, or one cell on two lanes, is an error caught by assertions.

Bank placement margin
---------------------

The caller must keep ``o_free_cells`` at or above

.. math::

   M = (W - 1)\,D + B - W + 2

in every cycle, where ``B`` is ``BANKS``, ``D`` is ``BANK_DEPTH`` and ``W`` is
``WRITES``. The module exports it as the local parameter ``MARGIN``. It does
not depend on ``READS``, because writes always win their bank. Callers size
their credit or reservation accounting to ``B * D - M`` cells.

========================= ====== ====== ==== =====
Use                       BANKS  DEPTH  W    M
========================= ====== ====== ==== =====
Ingress buffer            16     64     4    206
8 banks of 128, 4 writes  8      128    4    390
8 banks of 64, 4 writes   8      64     4    198
16 banks of 32, 4 writes  16     32     4    110
========================= ====== ====== ==== =====

Claim: if the free count at the start of every cycle is at least M, every
valid write in every cycle finds a free cell in the bank it is given.

Proof. Take the writes of cycle t. Their banks are the first ones of the
ranking of the counts ``s[b]`` at the start of cycle t-1, whose sum is at
least M. Suppose fewer than W banks had ``s[b] >= 2``. Then at most W-1 banks
hold at most D free cells each and every other bank holds at most one, so the
sum is at most (W-1)D + (B-W+1) = M-1, which is a contradiction. So at least W
banks have ``s[b] >= 2``, and the W banks ranked first are among them. During
cycle t-1 a bank loses at most one cell, because it takes at most one write,
and frees only add cells. Every chosen bank therefore has at least one free
cell at the start of cycle t.

The term (W-1)D cannot be avoided by any placement when frees can come in any
order. Suppose a caller holds every cell written to a set of B-W+1 banks and
frees every other cell at once. Every cycle of W writes must use at least one
of the held banks, so they fill up, and the free cells end in the other W-1
banks. A caller that holds back fewer than about (W-1)D cells can reach that
state, and the next cycle of W writes has no bank for one of them. To reduce
the margin, use more and shallower banks, since M grows with the bank depth.

Assertions
----------

================== ==========================================================
Label              Property
================== ==========================================================
a_write_finds_bank A valid write lane is given a bank with a free cell
a_order_distinct   The ranking names distinct banks
a_lane_hit_order   Each bank's registered write lane matches the ranking
a_margin_held      ``o_free_cells`` is at least ``MARGIN``
a_free_is_used     A freed cell is in use
a_free_once        Two free lanes never carry the same address
a_count_in_range   The free count never exceeds the capacity
================== ==========================================================

Verification
------------

The unit test is in ``dv/units/cellbuf`` and runs at the default parameters.
Its model computes the placement, the read grants, the read data and the free
count from this description, independently of the RTL, and the test compares
every output in every cycle. ``make test`` runs it on both simulators.

==================== ========================================================
Test                 What it drives
==================== ========================================================
``random_traffic``   Random writes, reads and frees with packed and sparse
                     write lanes, a reset in mid-traffic and more traffic
``near_full``        Four writes a cycle whenever the margin allows, so the
                     free count sits at exactly ``MARGIN``
``bank_imbalance``   Cells are freed only from three banks while the other
                     five are held, for three choices of banks. The free count
                     reaches 393, with 381 free cells in three banks, and
                     every write still finds its bank
``forced_conflicts`` Reads aimed at banks written in the same cycle and
                     several readers on one bank
==================== ========================================================

All four pass on the simulator and on Verilator at seed 1. Because the
simulator does not end a cocotb test on a failed concurrent assertion, each
test also fails if the simulator log reports one.

Bounded proof
-------------

``dv/units/cellbuf/fv_cellbuf.sv`` wraps the buffer at ``BANKS`` = 4,
``BANK_DEPTH`` = 4 and ``WRITES`` = 2, where M is 8 of 16 cells. It tracks the
used cells from the outside and assumes that the caller frees only used cells
and keeps the free count at M or more. It asserts that every write gets a
free cell, that the writes of one cycle use distinct banks, and that
``o_free_cells`` is exact. ``make formal`` runs both tasks, ``packed`` and
``lanes`` (``LANE_BANKS`` set), with their work folders under
``build/formal``. The ``packed``
task passes as a bounded proof of depth 16, which took 6 to 21 minutes, and
the ``lanes`` task passes at the same depth. With each bank's write lane taken
from a register, the ``lanes`` task was run again and passed in about 15
minutes on a loaded machine. The ``packed`` task was not run again, because
that change leaves packed placement alone. With the assumed
margin lowered to (W-1)D - 1 = 3 in a copy of the harness, the same run finds
a write without a free cell at step 8. An unbounded attempt with PDR did not
converge within five minutes and is not part of the project.
