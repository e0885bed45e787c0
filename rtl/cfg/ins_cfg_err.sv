// Bridge error status and reporting
module ins_cfg_err
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    localparam int IDX_W = $clog2(NUM_PORTS)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_upstream_port,

    // Errors found by every ins_rx
    input rx_err_t i_err[NUM_PORTS][NUM_SEGS],

    // Enables of every bridge
    input logic [          3:0] i_report_en     [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_serr_en,
    input logic [NUM_PORTS-1:0] i_bridge_serr_en,

    // Status bits to set in every bridge
    output logic [          3:0] o_set_dev_status   [NUM_PORTS],
    output logic [NUM_PORTS-1:0] o_set_signaled_serr,
    output logic [NUM_PORTS-1:0] o_set_parity,
    output logic [NUM_PORTS-1:0] o_set_sec_parity,
    output logic [NUM_PORTS-1:0] o_set_sec_serr,

    // Error message requests
    output logic             o_msg_valid,
    output logic [IDX_W-1:0] o_msg_port,
    output logic [      1:0] o_msg_severity,
    input  logic             i_msg_take,

    // Log entries
    output err_log_t o_err_log
);

  localparam int NUM_MSG = 3 * NUM_PORTS;
  localparam int NUM_HOLD = NUM_SEGS * NUM_PORTS;
  localparam int SEV_COR = 0;
  localparam int SEV_NONFATAL = 1;
  localparam int SEV_FATAL = 2;

  // Device Status bits
  localparam int DS_COR = 0;
  localparam int DS_NONFATAL = 1;
  localparam int DS_FATAL = 2;
  localparam int DS_UR = 3;

  // Device Control enable bits
  localparam int EN_COR = 0;
  localparam int EN_NONFATAL = 1;
  localparam int EN_FATAL = 2;
  localparam int EN_UR = 3;

  logic      [NUM_PORTS-1:0] upstream;
  logic      [NUM_PORTS-1:0] own_cor;
  logic      [NUM_PORTS-1:0] own_nonfatal;
  logic      [NUM_PORTS-1:0] own_fatal;
  logic      [NUM_PORTS-1:0] below_uncorrectable;
  logic                      pass_cor;
  logic                      pass_uncorrectable;
  logic      [  NUM_MSG-1:0] pending_r;
  logic      [  NUM_MSG-1:0] pending_set;
  logic      [  NUM_MSG-1:0] msg_grant;
  logic      [NUM_PORTS-1:0] bridge_pending;
  logic                      msg_load;
  logic                      msg_valid_r;
  logic      [    IDX_W-1:0] msg_port;
  logic      [    IDX_W-1:0] msg_port_r;
  logic      [          1:0] msg_severity;
  logic      [          1:0] msg_severity_r;
  logic      [NUM_PORTS-1:0] bridge_grant;
  logic      [NUM_PORTS-1:0] lane_held           [NUM_SEGS];
  logic      [NUM_PORTS-1:0] lane_grant          [NUM_SEGS];
  logic      [ NUM_SEGS-1:0] lane_any;
  // The one-hot grants are used, the indices are not
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    IDX_W-1:0] lane_idx            [NUM_SEGS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ NUM_HOLD-1:0] hold_lost;
  logic                      msg_any;

  logic      [ NUM_HOLD-1:0] hold_valid_r;
  logic      [   PORT_W-1:0] hold_port_r         [NUM_HOLD];
  err_kind_e                 hold_kind_r         [NUM_HOLD];
  logic      [    HDR_W-1:0] hold_hdr_r          [NUM_HOLD];
  logic      [ NUM_HOLD-1:0] hold_grant;
  err_log_t                  log_nxt;
  err_log_t                  log_r;

  // Posted requests are memory writes and messages
  function automatic logic is_posted(input logic with_data, input logic [4:0] tlp_type);
    return (tlp_type[4:3] == 2'b10) || (tlp_type == 5'b00000 && with_data);
  endfunction

  // Classify every error against its own bridge
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic fatal;
      logic nonfatal;
      logic advisory;
      logic poisoned;
      logic unsupported;
      upstream[p] = (i_upstream_port == PORT_W'($unsigned(p)));
      fatal       = 1'b0;
      nonfatal    = 1'b0;
      advisory    = 1'b0;
      poisoned    = 1'b0;
      unsupported = 1'b0;
      for (int s = 0; s < NUM_SEGS; s++) begin
        if (i_err[p][s].valid) begin
          case (i_err[p][s].kind)
            ERR_MALFORMED, ERR_OVERFLOW: fatal = 1'b1;
            ERR_UR: begin
              unsupported = 1'b1;
              if (is_posted(i_err[p][s].hdr[30], i_err[p][s].hdr[28:24])) begin
                nonfatal = 1'b1;
              end else begin
                advisory = 1'b1;
              end
            end
            ERR_UNEXP_CPL: advisory = 1'b1;
            ERR_POISONED: begin
              advisory = 1'b1;
              poisoned = 1'b1;
            end
            ERR_NONE: ;
            default: ;
          endcase
        end
      end

      o_set_dev_status[p][DS_COR] = advisory;
      o_set_dev_status[p][DS_NONFATAL] = advisory || nonfatal;
      o_set_dev_status[p][DS_FATAL] = fatal;
      o_set_dev_status[p][DS_UR] = unsupported;
      o_set_parity[p] = poisoned && upstream[p];
      o_set_sec_parity[p] = poisoned && !upstream[p];

      own_cor[p] = advisory && i_report_en[p][EN_COR];
      own_nonfatal[p] = nonfatal && i_report_en[p][EN_UR] &&
                        (i_report_en[p][EN_NONFATAL] || i_serr_en[p]);
      own_fatal[p] = fatal && (i_report_en[p][EN_FATAL] || i_serr_en[p]);
      o_set_signaled_serr[p] = (own_nonfatal[p] || own_fatal[p]) && i_serr_en[p];
      below_uncorrectable[p] = (own_nonfatal[p] || own_fatal[p]) && !upstream[p];
    end
  end

  // Forward messages of downstream bridges through the upstream bridge
  assign pass_cor           = |(i_bridge_serr_en & upstream);
  assign pass_uncorrectable = pass_cor && |(i_serr_en & upstream);

  always_comb begin
    o_set_sec_serr = upstream & {NUM_PORTS{|below_uncorrectable}};
    for (int p = 0; p < NUM_PORTS; p++) begin
      pending_set[SEV_COR*NUM_PORTS+p] = own_cor[p] && (upstream[p] || pass_cor);
      pending_set[SEV_NONFATAL*NUM_PORTS+p] = own_nonfatal[p] &&
                                              (upstream[p] || pass_uncorrectable);
      pending_set[SEV_FATAL*NUM_PORTS+p] = own_fatal[p] && (upstream[p] || pass_uncorrectable);
    end
  end

  // Hold one message per bridge and severity until it is sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~(msg_load ? msg_grant : '0)) | pending_set;
    end
  end

  // Pick a bridge round-robin, then its most severe pending message
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bridge_pending[p] = pending_r[SEV_COR*NUM_PORTS+p] ||
          pending_r[SEV_NONFATAL*NUM_PORTS+p] || pending_r[SEV_FATAL*NUM_PORTS+p];
    end
  end

  ins_rr_arb #(
      .N(NUM_PORTS)
  ) u_msg_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (bridge_pending),
      .i_advance  (msg_load),
      .o_grant    (bridge_grant),
      .o_grant_idx(msg_port),
      .o_valid    (msg_any)
  );

  always_comb begin
    msg_grant    = '0;
    msg_severity = 2'(SEV_COR);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bridge_grant[p]) begin
        if (pending_r[SEV_FATAL*NUM_PORTS+p]) begin
          msg_grant[SEV_FATAL*NUM_PORTS+p] = 1'b1;
          msg_severity                     = 2'(SEV_FATAL);
        end else if (pending_r[SEV_NONFATAL*NUM_PORTS+p]) begin
          msg_grant[SEV_NONFATAL*NUM_PORTS+p] = 1'b1;
          msg_severity                        = 2'(SEV_NONFATAL);
        end else begin
          msg_grant[SEV_COR*NUM_PORTS+p] = 1'b1;
        end
      end
    end
  end

  // Stage the chosen message so that taking it does not steer the arbiter in the same cycle
  assign msg_load = msg_any && (!msg_valid_r || i_msg_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r <= 1'b0;
    end else if (msg_load) begin
      msg_valid_r <= 1'b1;
    end else if (i_msg_take) begin
      msg_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (msg_load) begin
      msg_port_r     <= msg_port;
      msg_severity_r <= msg_severity;
    end
  end

  assign o_msg_valid    = msg_valid_r;
  assign o_msg_port     = msg_port_r;
  assign o_msg_severity = msg_severity_r;

  // Hold one log entry per port and segment, and count an error that finds its hold full
  for (genvar h = 0; h < NUM_HOLD; h++) begin : g_hold
    localparam int P = h / NUM_SEGS;
    localparam int S = h % NUM_SEGS;

    assign hold_lost[h] = i_err[P][S].valid && hold_valid_r[h] && !hold_grant[h];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_valid_r[h] <= 1'b0;
      end else if (i_err[P][S].valid && (!hold_valid_r[h] || hold_grant[h])) begin
        hold_valid_r[h] <= 1'b1;
      end else if (hold_grant[h]) begin
        hold_valid_r[h] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_err[P][S].valid && (!hold_valid_r[h] || hold_grant[h])) begin
        hold_port_r[h] <= PORT_W'(P);
        hold_kind_r[h] <= i_err[P][S].kind;
        hold_hdr_r[h]  <= i_err[P][S].hdr;
      end
    end
  end

  // Drain one hold per segment lane a cycle, each lane round-robin over the ports
  always_comb begin
    for (int s = 0; s < NUM_SEGS; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        lane_held[s][p]          = hold_valid_r[NUM_SEGS*p+s];
        hold_grant[NUM_SEGS*p+s] = lane_grant[s][p];
      end
    end
  end

  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_lane
    ins_rr_arb #(
        .N(NUM_PORTS)
    ) u_log_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (lane_held[s]),
        .i_advance  (1'b1),
        .o_grant    (lane_grant[s]),
        .o_grant_idx(lane_idx[s]),
        .o_valid    (lane_any[s])
    );
  end

  // Send the drained entries and the count of lost errors
  always_comb begin
    log_nxt      = '0;
    log_nxt.lost = ERR_LOST_W'($countones(hold_lost));
    for (int s = 0; s < NUM_SEGS; s++) begin
      log_nxt.entry[s].valid = lane_any[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lane_grant[s][p]) begin
          log_nxt.entry[s].port = hold_port_r[NUM_SEGS*p+s];
          log_nxt.entry[s].kind = hold_kind_r[NUM_SEGS*p+s];
          log_nxt.entry[s].hdr  = hold_hdr_r[NUM_SEGS*p+s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_r <= '0;
    end else begin
      log_r <= log_nxt;
    end
  end

  assign o_err_log = log_r;

`ifndef SYNTHESIS
  a_msg_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(msg_grant));
  a_take_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_take |-> o_msg_valid);
  a_log_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_grant & ~hold_valid_r) == '0);
`endif

endmodule
