rtl/ins_pkg.sv
rtl/tx/ins_tx_pkg.sv
rtl/common/ins_fifo.sv
rtl/common/ins_rr_arb.sv
rtl/common/ins_ram_sp.sv
rtl/common/ins_ram_2p.sv
rtl/common/ins_cellbuf.sv
rtl/common/ins_cellbuf_wait_free.sv
rtl/common/ins_cellbuf_wait.sv
rtl/rx/ins_rx_lane.sv
rtl/rx/ins_rx_credit.sv
rtl/rx/ins_rx_pack.sv
rtl/rx/ins_rx.sv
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
rtl/seq/ins_seq_table.sv
rtl/seq/ins_seq_rr.sv
rtl/seq/ins_seq_pick.sv
rtl/seq/ins_seq_met.sv
rtl/seq/ins_seq_flight.sv
rtl/seq/ins_seq_bind.sv
rtl/seq/ins_seq.sv
rtl/reseq/ins_reseq_resv_claim.sv
rtl/reseq/ins_reseq_resv.sv
rtl/reseq/ins_reseq_ram.sv
rtl/reseq/ins_reseq_table.sv
rtl/reseq/ins_reseq_lists.sv
rtl/reseq/ins_reseq_front.sv
rtl/reseq/ins_reseq_elig.sv
rtl/reseq/ins_reseq_lanes.sv
rtl/reseq/ins_reseq_order.sv
rtl/reseq/ins_reseq_copy_pick.sv
rtl/reseq/ins_reseq_copy.sv
rtl/reseq/ins_reseq.sv
rtl/tx/ins_tx_write.sv
rtl/tx/ins_tx_queue.sv
rtl/tx/ins_tx_queues.sv
rtl/tx/ins_tx_msg.sv
rtl/tx/ins_tx_sched.sv
rtl/tx/ins_tx_out.sv
rtl/tx/ins_tx.sv
rtl/plane/ins_plane_match.sv
rtl/plane/ins_plane_claim.sv
rtl/plane/ins_plane_xbar.sv
rtl/plane/ins_plane.sv
rtl/bal/ins_bal_state.sv
rtl/bal/ins_bal_table.sv
rtl/bal/ins_bal_plan.sv
rtl/bal/ins_bal.sv
rtl/cfg/ins_cfg_bridge.sv
rtl/cfg/ins_cfg_err.sv
rtl/cfg/ins_cfg_arb.sv
rtl/cfg/ins_cfg_out.sv
rtl/cfg/ins_cfg.sv
rtl/cong/ins_cong.sv
rtl/mgmt/ins_mgmt_counter.sv
rtl/mgmt/ins_mgmt_log.sv
rtl/mgmt/ins_mgmt.sv
rtl/top/ins_switch.sv
