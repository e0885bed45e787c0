rtl/ins_pkg.sv
rtl/common/ins_fifo.sv
rtl/common/ins_rr_arb.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_ram_2p.sv
rtl/common/ins_cellbuf_wait_free.sv
rtl/common/ins_cellbuf_wait.sv
rtl/tx/ins_tx_pkg.sv
rtl/tx/ins_tx_write.sv
rtl/tx/ins_tx_queue.sv
rtl/tx/ins_tx_queues.sv
rtl/tx/ins_tx_msg.sv
rtl/tx/ins_tx_sched.sv
rtl/tx/ins_tx_out.sv
rtl/tx/ins_tx.sv
dv/units/tx/tb_tx.sv
