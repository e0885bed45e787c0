rtl/ins_pkg.sv
rtl/common/ins_fifo.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_ram_2p.sv
rtl/common/ins_cellbuf.sv
rtl/ibuf/ins_ibuf_fifo2.sv
rtl/ibuf/ins_ibuf_rfifo.sv
rtl/ibuf/ins_ibuf_pair_fifo.sv
rtl/ibuf/ins_ibuf_list.sv
rtl/ibuf/ins_ibuf_write.sv
rtl/ibuf/ins_ibuf_enq.sv
rtl/ibuf/ins_ibuf_ready.sv
rtl/ibuf/ins_ibuf_prefetch.sv
rtl/ibuf/ins_ibuf_reader.sv
rtl/ibuf/ins_ibuf_local.sv
rtl/ibuf/ins_ibuf.sv
dv/units/ibuf/tb_ibuf.sv
