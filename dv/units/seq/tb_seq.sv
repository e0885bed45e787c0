// Sequencing unit harness
module tb_seq
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = 4,
    parameter int NUM_PLANES = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [                      PORT_W-1:0] i_port_id,
    input  logic [  NUM_SEGS*$bits(voq_desc_t)-1:0] i_enq_flat,
    output logic [ NUM_PORTS*$bits(resv_req_t)-1:0] o_req_flat,
    input  logic [ NUM_PORTS*$bits(resv_rsp_t)-1:0] i_rsp_flat,
    output logic [   NUM_SEGS*$bits(bal_req_t)-1:0] o_bal_req_flat,
    input  logic [   NUM_SEGS*$bits(bal_rsp_t)-1:0] i_bal_rsp_flat,
    output logic [NUM_SEGS*$bits(ready_push_t)-1:0] o_ready_flat,
    output logic [                  NUM_PLANES-1:0] o_bind_pending
);

  voq_desc_t   enq    [ NUM_SEGS];
  resv_req_t   req    [NUM_PORTS];
  resv_rsp_t   rsp    [NUM_PORTS];
  bal_req_t    bal_req[ NUM_SEGS];
  bal_rsp_t    bal_rsp[ NUM_SEGS];
  ready_push_t ready  [ NUM_SEGS];

  // Flatten the unpacked ports for the testbench
  for (genvar l = 0; l < NUM_SEGS; l++) begin : g_lane
    assign enq[l] = i_enq_flat[l*$bits(voq_desc_t)+:$bits(voq_desc_t)];
    assign bal_rsp[l] = i_bal_rsp_flat[l*$bits(bal_rsp_t)+:$bits(bal_rsp_t)];
    assign o_bal_req_flat[l*$bits(bal_req_t)+:$bits(bal_req_t)] = bal_req[l];
    assign o_ready_flat[l*$bits(ready_push_t)+:$bits(ready_push_t)] = ready[l];
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egress
    assign rsp[e] = i_rsp_flat[e*$bits(resv_rsp_t)+:$bits(resv_rsp_t)];
    assign o_req_flat[e*$bits(resv_req_t)+:$bits(resv_req_t)] = req[e];
  end

  ins_seq #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_id     (i_port_id),
      .i_enq         (enq),
      .o_resv_req    (req),
      .i_resv_rsp    (rsp),
      .o_bal_req     (bal_req),
      .i_bal_rsp     (bal_rsp),
      .o_ready       (ready),
      .o_bind_pending(o_bind_pending)
  );

endmodule
