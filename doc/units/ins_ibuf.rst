Ingress buffer (ins_ibuf)
=========================

Credit budget for ins_rx
------------------------

The ingress buffer holds 1,024 cells. Of these, ``ins_rx`` may cover at most
**598 cells** with the credits it advertises, summed over both VCs and all
three classes. The other 426 cells are held back: 390 for the bank placement
margin of the cell buffer (see the cell buffer's specification, section Bank
placement margin) and 36 for the cells of dropped TLPs, which ``ins_rx``
credits back itself while the buffer frees them up to two cycles after their
descriptor (two descriptors a cycle, nine cells each).

A TLP with ``d`` data credits occupies at most ``1 + ceil(d/2)`` cells. The
largest TLP of each class occupies:

========= ===== ==============================================================
Class     Cells Largest TLP
========= ===== ==============================================================
Posted    9     4-DW header, 256-byte payload and digest (69 DW)
NP        2     AtomicOp CAS with a 32-byte operand, 4-DW header and digest
CPL       9     3-DW header, 256-byte payload and digest (68 DW)
========= ===== ==============================================================

With ``H`` header and ``D`` data credits of one type, those TLPs occupy at most
``H + ceil((H + D) / 2)`` cells, and at most ``2H`` for NP. The sum over the
six types and two VCs must not exceed 598.
