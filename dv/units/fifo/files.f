rtl/common/ins_fifo.sv
