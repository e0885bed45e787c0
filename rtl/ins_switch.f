rtl/ins_pkg.sv
rtl/common/ins_fifo.sv
rtl/common/ins_rr_arb.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_cellbuf.sv
rtl/rx/ins_rx.sv
rtl/ibuf/ins_ibuf.sv
rtl/seq/ins_seq.sv
rtl/reseq/ins_reseq.sv
rtl/tx/ins_tx.sv
rtl/plane/ins_plane.sv
rtl/bal/ins_bal.sv
rtl/cfg/ins_cfg.sv
rtl/cong/ins_cong.sv
rtl/mgmt/ins_mgmt.sv
rtl/top/ins_switch.sv
