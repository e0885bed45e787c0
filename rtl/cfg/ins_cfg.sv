// Virtual bridges and switch messages
module ins_cfg
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    // Set both to the product's assigned values. The Device ID is not 0 by default
    // because enumeration takes an all-zero ID dword for an empty slot.
    parameter logic [15:0] VENDOR_ID = 16'h0000,
    parameter logic [15:0] DEVICE_ID = 16'h0001
) (
    input logic      i_clk,
    input logic      i_rst_n,
    // Only the roles and the upstream port are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mgmt_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Link state
    input  logic [NUM_PORTS-1:0] i_link_up,
    input  logic [          3:0] i_link_speed  [NUM_PORTS],
    input  logic [          5:0] i_link_width  [NUM_PORTS],
    output logic [NUM_PORTS-1:0] o_link_disable,
    output logic [NUM_PORTS-1:0] o_hot_reset,

    // Routing state to every ins_rx
    output bridge_cfg_t o_bridge[NUM_PORTS],

    // Local queues of every port
    input  local_head_t                 i_local_p     [NUM_PORTS],
    input  local_head_t                 i_local_np    [NUM_PORTS],
    output logic        [NUM_PORTS-1:0] o_local_p_pop,
    output logic        [NUM_PORTS-1:0] o_local_np_pop,

    // Generated TLPs to every ins_tx
    output local_tlp_t                 o_local_tlp      [NUM_PORTS],
    input  logic       [NUM_PORTS-1:0] i_local_tlp_ready,

    // Errors and link-down discards
    input  rx_err_t                 i_err     [NUM_PORTS][NUM_SEGS],
    // The source port field is wider than the port index below 16 ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_ur_t                  i_ur      [NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [NUM_PORTS-1:0] o_ur_ready,

    // Switch events from ins_mgmt
    input  logic                   i_event_msi,

    // Peer notices to ins_cong, log entries to ins_mgmt
    output notice_t  o_notice,
    output err_log_t o_err_log
);

  localparam int NUM_SOURCES = 3 * NUM_PORTS;
  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int SLOT_W = 128;
  localparam int POST_W = 160;
  localparam logic [5:0] DEVICE_LIMIT = 6'(NUM_PORTS);

  // Sources of work
  localparam logic [1:0] SRC_NP = 2'd0;
  localparam logic [1:0] SRC_P = 2'd1;
  localparam logic [1:0] SRC_UR = 2'd2;

  // Work in the access stage
  localparam logic [1:0] WORK_DROP = 2'd0;
  localparam logic [1:0] WORK_UR = 2'd1;
  localparam logic [1:0] WORK_READ = 2'd2;
  localparam logic [1:0] WORK_WRITE = 2'd3;

  // TLP encodings
  localparam logic [4:0] TYPE_MRD = 5'b00000;
  localparam logic [4:0] TYPE_MRDLK = 5'b00001;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_MSG_ROOT = 5'b10000;
  localparam logic [4:0] TYPE_MSG_GATHER = 5'b10101;
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] STATUS_SC = 3'b000;
  localparam logic [2:0] STATUS_UR = 3'b001;
  localparam logic [31:0] MSI_DW0_3DW = 32'h4000_0001;
  localparam logic [31:0] MSI_DW0_4DW = 32'h6000_0001;
  localparam logic [7:0] CODE_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] CODE_SET_POWER = 8'h50;
  localparam logic [7:0] CODE_VENDOR_1 = 8'h7F;
  localparam logic [7:0] CODE_ERR_COR = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL = 8'h33;

  // Port roles
  logic       [      IDX_W-1:0] upstream_idx;
  logic                         in_reset_r;
  logic       [  NUM_PORTS-1:0] upstream;
  logic       [  NUM_PORTS-1:0] downstream_role;
  logic       [  NUM_PORTS-1:0] sec_reset;
  logic                         upstream_sec_reset;
  logic       [  NUM_PORTS-1:0] bridge_rst_n;

  // Bridges
  logic       [  NUM_PORTS-1:0] bridge_wr;
  logic       [            5:0] bridge_index;
  logic       [           31:0] bridge_rd          [NUM_PORTS];
  logic       [            3:0] report_en          [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] serr_en;
  logic       [  NUM_PORTS-1:0] bridge_serr_en;
  logic       [           15:0] bridge_id          [NUM_PORTS];
  bridge_cfg_t                  bridge_state       [NUM_PORTS];
  logic       [            7:0] upstream_sec_bus;
  logic       [            7:0] capture_bus_r;
  logic       [            4:0] capture_dev_r;
  logic                         power_valid;
  logic       [            9:0] power_limit;

  // Error unit
  logic       [            3:0] set_dev_status     [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] set_signaled_serr;
  logic       [  NUM_PORTS-1:0] set_parity;
  logic       [  NUM_PORTS-1:0] set_sec_parity;
  logic       [  NUM_PORTS-1:0] set_sec_serr;
  logic                         msg_valid;
  logic       [      IDX_W-1:0] msg_port;
  logic       [            1:0] msg_severity;
  logic                         msg_take;

  // Arbitration stage
  logic       [NUM_SOURCES-1:0] offer;
  logic       [NUM_SOURCES-1:0] offer_valid;
  logic       [NUM_SOURCES-1:0] offer_r;
  logic       [NUM_SOURCES-1:0] source_grant;
  logic       [  NUM_PORTS-1:0] port_req;
  logic       [  NUM_PORTS-1:0] port_grant;
  logic       [      IDX_W-1:0] ur_dest            [NUM_PORTS];
  logic                         reserve_any;
  logic       [      IDX_W-1:0] reserve_dest;
  logic       [NUM_SOURCES-1:0] take_r;
  logic       [NUM_SOURCES-1:0] take_grant;
  logic                         take_any;
  // The one-hot grants are used, the indices are not
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [2*NUM_PORTS-1:0] source_idx;
  logic       [      IDX_W-1:0] port_idx;
  logic                         port_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [            1:0] grant_src;
  logic       [      IDX_W-1:0] grant_port;
  logic       [      IDX_W-1:0] grant_dest;
  logic                         grant_ur;
  tlp_class_e                   grant_cls;
  logic       [     CELL_W-1:0] grant_cell;

  // Decode stage
  logic                         s1_valid_r;
  logic       [            1:0] s1_src_r;
  logic       [      IDX_W-1:0] s1_port_r;
  logic       [      IDX_W-1:0] s1_dest_r;
  logic                         s1_ur_r;
  tlp_class_e                   s1_cls_r;
  logic       [     CELL_W-1:0] s1_cell_r;

  // Access stage
  logic                         s2_valid_r;
  logic                         s2_slot_r;
  logic       [            1:0] s2_work_r;
  logic       [      IDX_W-1:0] s2_target_r;
  logic       [      IDX_W-1:0] s2_dest_r;
  logic       [            5:0] s2_index_r;
  logic                         s2_extended_r;
  logic       [            3:0] s2_be_r;
  logic       [           31:0] s2_wdata_r;
  logic                         s2_capture_r;
  logic       [            7:0] s2_bus_r;
  logic       [            4:0] s2_dev_r;
  logic       [           31:0] s2_cpl_dw0_r;
  logic       [           15:0] s2_rid_r;
  logic       [            7:0] s2_tag_r;
  logic       [           11:0] s2_byte_count_r;
  logic       [            6:0] s2_lower_addr_r;

  // Decode results, some header fields are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           31:0] dw0;
  logic       [           31:0] dw1;
  logic       [           31:0] dw2;
  logic       [           31:0] dw3;
  logic       [           31:0] dw4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [            2:0] req_fmt;
  logic       [            4:0] req_type;
  logic                         is_cfg0;
  logic                         is_cfg1;
  logic                         cfg_target_ok;
  logic       [      IDX_W-1:0] cfg_target;
  logic       [            1:0] work;
  logic       [           11:0] byte_count;
  logic       [            6:0] lower_addr;
  logic       [  NUM_PORTS-1:0] pme_ack_set;
  logic                         notice_valid;

  // Output slots
  logic       [  NUM_PORTS-1:0] slot_valid_r;
  logic       [  NUM_PORTS-1:0] slot_pending_r;
  logic       [     SLOT_W-1:0] slot_data_r        [NUM_PORTS];
  logic       [            3:0] slot_dwords_r      [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] slot_busy;
  logic       [  NUM_PORTS-1:0] slot_taken;
  logic                         post_valid_r;
  logic       [     POST_W-1:0] post_data_r;
  logic       [            3:0] post_dwords_r;
  logic       [  NUM_PORTS-1:0] msi_enable;
  logic       [           63:0] msi_addr           [NUM_PORTS];
  logic       [           15:0] msi_data           [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] link_up_r;
  logic       [  NUM_PORTS-1:0] msi_allowed;
  logic       [  NUM_PORTS-1:0] msi_pending_r;
  logic       [  NUM_PORTS-1:0] msi_grant;
  logic                         msi_any;
  logic                         msi_take;
  logic       [      IDX_W-1:0] msi_port;
  logic       [           63:0] msi_target;
  logic       [           31:0] msi_payload;
  logic                         post_taken;
  logic                         hold_cpl_r;
  logic       [  NUM_PORTS-1:0] present_post;
  logic       [  NUM_PORTS-1:0] pme_ack_r;
  logic                         pme_send;
  logic       [           31:0] cpl_data;
  logic       [           15:0] completer_id;
  logic       [     SLOT_W-1:0] cpl_tlp;
  notice_t                      notice_r;

  function automatic logic [PORT_W-1:0] port_of(input logic [IDX_W-1:0] index);
    logic [PORT_W-1:0] port;
    port = '0;
    port[IDX_W-1:0] = index;
    return port;
  endfunction

  function automatic logic [31:0] swap_bytes(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Copy the upstream port while the core is in reset and in the cycle after, so that
  // it is a local flop that still catches the last value latched at reset
  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
    if (!i_rst_n || in_reset_r) begin
      upstream_idx <= i_cfg.upstream_port[IDX_W-1:0];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      upstream[p]        = (upstream_idx == IDX_W'($unsigned(p)));
      downstream_role[p] = (i_cfg.role[p] != ROLE_UP);
    end
  end

  // Reset links below the core and below a Secondary Bus Reset
  assign upstream_sec_reset = |(sec_reset & upstream);
  assign bridge_rst_n = {NUM_PORTS{i_rst_n}} & ~(~upstream &{NUM_PORTS{upstream_sec_reset}});
  assign o_hot_reset        = ({NUM_PORTS{!i_rst_n}} & downstream_role) |
                              (~upstream & (sec_reset | {NUM_PORTS{upstream_sec_reset}}));

  // Build the bridges
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bridge
    ins_cfg_bridge #(
        .VENDOR_ID(VENDOR_ID),
        .DEVICE_ID(DEVICE_ID)
    ) u_bridge (
        .i_clk              (i_clk),
        .i_rst_n            (bridge_rst_n[p]),
        .i_port_id          (PORT_W'(p)),
        .i_upstream         (upstream[p]),
        .i_link_up          (i_link_up[p]),
        .i_link_speed       (i_link_speed[p]),
        .i_link_width       (i_link_width[p]),
        .i_wr_valid         (bridge_wr[p]),
        .i_wr_index         (bridge_index),
        .i_wr_be            (s2_be_r),
        .i_wr_data          (s2_wdata_r),
        .i_rd_index         (bridge_index),
        .o_rd_data          (bridge_rd[p]),
        .i_set_dev_status   (set_dev_status[p]),
        .i_set_signaled_serr(set_signaled_serr[p]),
        .i_set_parity       (set_parity[p]),
        .i_set_sec_parity   (set_sec_parity[p]),
        .i_set_sec_serr     (set_sec_serr[p]),
        .i_power_valid      (power_valid && upstream[p]),
        .i_power_limit      (power_limit),
        .o_bridge           (bridge_state[p]),
        .o_report_en        (report_en[p]),
        .o_serr_en          (serr_en[p]),
        .o_bridge_serr_en   (bridge_serr_en[p]),
        .o_sec_reset        (sec_reset[p]),
        .o_link_disable     (o_link_disable[p]),
        .o_msi_enable       (msi_enable[p]),
        .o_msi_addr         (msi_addr[p]),
        .o_msi_data         (msi_data[p])
    );
  end

  // Form bridge IDs
  always_comb begin
    upstream_sec_bus = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (upstream[p]) begin
        upstream_sec_bus = bridge_state[p].sec_bus;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bridge_id[p] = upstream[p] ? {capture_bus_r, capture_dev_r, 3'b000} :
                                   {upstream_sec_bus, 5'($unsigned(p)), 3'b000};
    end
  end

  // Publish each bridge with its ID
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_bridge[p]    = bridge_state[p];
      o_bridge[p].id = bridge_id[p];
    end
  end

  // Collect errors
  ins_cfg_err #(
      .NUM_PORTS(NUM_PORTS)
  ) u_err (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_upstream_port    (port_of(upstream_idx)),
      .i_err              (i_err),
      .i_report_en        (report_en),
      .i_serr_en          (serr_en),
      .i_bridge_serr_en   (bridge_serr_en),
      .o_set_dev_status   (set_dev_status),
      .o_set_signaled_serr(set_signaled_serr),
      .o_set_parity       (set_parity),
      .o_set_sec_parity   (set_sec_parity),
      .o_set_sec_serr     (set_sec_serr),
      .o_msg_valid        (msg_valid),
      .o_msg_port         (msg_port),
      .o_msg_severity     (msg_severity),
      .i_msg_take         (msg_take),
      .o_err_log          (o_err_log)
  );

  // Find the completion slot each source needs
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      slot_busy[p] = slot_valid_r[p] || slot_pending_r[p];
      ur_dest[p]   = i_ur[p].src[IDX_W-1:0];
    end
  end

  // Register the offers, leaving out the winner, and every source that needs a slot
  // in the cycle after a slot is reserved, because the reservation is not yet visible
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_valid[p] = i_local_np[p].valid;
      offer_valid[NUM_PORTS+p] = i_local_p[p].valid;
      offer_valid[2*NUM_PORTS+p] = i_ur[p].valid;
      offer[p] = i_local_np[p].valid && !slot_busy[p] && !reserve_any;
      offer[NUM_PORTS+p] = i_local_p[p].valid;
      offer[2*NUM_PORTS+p] = i_ur[p].valid && !slot_busy[ur_dest[p]] && !reserve_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '0;
    end else begin
      offer_r <= offer & ~source_grant & ~take_r;
    end
  end

  // Choose a source within each port, then a port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_arb
    logic [2:0] local_req;
    logic [2:0] local_grant;
    logic [1:0] local_idx;
    logic       local_any;
    assign local_req = {offer_r[2*NUM_PORTS+p], offer_r[NUM_PORTS+p], offer_r[p]};

    ins_rr_arb #(
        .N(3)
    ) u_source_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (local_req),
        .i_advance  (port_grant[p]),
        .o_grant    (local_grant),
        .o_grant_idx(local_idx),
        .o_valid    (local_any)
    );

    assign port_req[p]                 = local_any;
    assign source_grant[p]             = i_rst_n && port_grant[p] && local_grant[0];
    assign source_grant[NUM_PORTS+p]   = i_rst_n && port_grant[p] && local_grant[1];
    assign source_grant[2*NUM_PORTS+p] = i_rst_n && port_grant[p] && local_grant[2];
    assign source_idx[2*p+:2]          = local_idx;
  end

  ins_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (port_req),
      .i_advance  (1'b1),
      .o_grant    (port_grant),
      .o_grant_idx(port_idx),
      .o_valid    (port_any)
  );

  // Reserve the completion slot of the winner
  always_comb begin
    reserve_any  = 1'b0;
    reserve_dest = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (source_grant[p]) begin
        reserve_any  = 1'b1;
        reserve_dest = IDX_W'($unsigned(p));
      end
      if (source_grant[2*NUM_PORTS+p]) begin
        reserve_any  = 1'b1;
        reserve_dest = ur_dest[p];
      end
    end
  end

  // Pop the winner in the next cycle, its head is still in place
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= source_grant;
    end
  end

  assign take_any   = i_rst_n && (take_r != '0);


  // Pop the taken source and capture its head
  assign take_grant = take_r & {NUM_SOURCES{i_rst_n}};

  always_comb begin
    grant_src  = SRC_NP;
    grant_port = '0;
    grant_dest = '0;
    grant_ur   = 1'b0;
    grant_cls  = CLS_NP;
    grant_cell = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_local_np_pop[p] = take_grant[p];
      o_local_p_pop[p]  = take_grant[NUM_PORTS+p];
      o_ur_ready[p]     = take_grant[2*NUM_PORTS+p];
      if (take_grant[p]) begin
        grant_src  = SRC_NP;
        grant_port = IDX_W'($unsigned(p));
        grant_dest = IDX_W'($unsigned(p));
        grant_ur   = i_local_np[p].ur;
        grant_cls  = i_local_np[p].cls;
        grant_cell = i_local_np[p].data;
      end
      if (take_grant[NUM_PORTS+p]) begin
        grant_src  = SRC_P;
        grant_port = IDX_W'($unsigned(p));
        grant_cls  = i_local_p[p].cls;
        grant_cell = i_local_p[p].data;
      end
      if (take_grant[2*NUM_PORTS+p]) begin
        grant_src  = SRC_UR;
        grant_port = IDX_W'($unsigned(p));
        grant_dest = i_ur[p].src[IDX_W-1:0];
        grant_ur   = 1'b1;
        grant_cls  = CLS_NP;
        grant_cell = i_ur[p].data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= take_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r != '0) begin
      s1_src_r  <= grant_src;
      s1_port_r <= grant_port;
      s1_dest_r <= grant_dest;
      s1_ur_r   <= grant_ur;
      s1_cls_r  <= grant_cls;
      s1_cell_r <= grant_cell;
    end
  end

  // Split the header
  assign dw0      = s1_cell_r[31:0];
  assign dw1      = s1_cell_r[63:32];
  assign dw2      = s1_cell_r[95:64];
  assign dw3      = s1_cell_r[127:96];
  assign dw4      = s1_cell_r[159:128];
  assign req_fmt  = dw0[31:29];
  assign req_type = dw0[28:24];

  // Decode a configuration request
  always_comb begin
    is_cfg0 = (req_type == TYPE_CFG0) && (req_fmt == FMT_3DW || req_fmt == FMT_3DW_DATA);
    is_cfg1 = (req_type == TYPE_CFG1) && (req_fmt == FMT_3DW || req_fmt == FMT_3DW_DATA);
    cfg_target = is_cfg0 ? upstream_idx : dw2[19+:IDX_W];
    cfg_target_ok = (dw2[18:16] == 3'b000) && upstream[s1_port_r] &&
                    (is_cfg0 || (is_cfg1 && {1'b0, dw2[23:19]} < DEVICE_LIMIT &&
                                 !upstream[cfg_target]));
    if (s1_src_r == SRC_P || s1_cls_r == CLS_CPL) begin
      work = WORK_DROP;
    end else if (s1_ur_r || !cfg_target_ok) begin
      work = WORK_UR;
    end else if (req_fmt[1]) begin
      work = WORK_WRITE;
    end else begin
      work = WORK_READ;
    end
  end

  // Work out byte count and lower address of a completion
  always_comb begin
    logic [ 3:0] first_be;
    logic [ 3:1] last_be;
    logic [ 1:0] first_skip;
    logic [ 1:0] first_high;
    logic [ 1:0] last_skip;
    logic [11:0] span;
    logic [ 4:0] address_low;
    first_be = dw1[3:0];
    last_be = dw1[7:5];
    address_low = req_fmt[0] ? dw3[6:2] : dw2[6:2];
    first_skip  = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : first_be[3] ? 2'd3 : 2'd0;
    first_high = first_be[3] ? 2'd3 : first_be[2] ? 2'd2 : first_be[1] ? 2'd1 : 2'd0;
    last_skip = last_be[3] ? 2'd0 : last_be[2] ? 2'd1 : last_be[1] ? 2'd2 : 2'd3;
    if (dw0[9:0] == 10'd1) begin
      span = (first_be == 4'h0) ? 12'd1 : 12'(first_high) - 12'(first_skip) + 12'd1;
    end else begin
      // Length 0 means 1024 dwords, and a count of 4096 bytes is sent as 0
      span = {dw0[9:0], 2'b00} - 12'(first_skip) - 12'(last_skip);
    end
    if ((req_type == TYPE_MRD || req_type == TYPE_MRDLK) && !req_fmt[1]) begin
      byte_count = span;
      lower_addr = {address_low, first_skip};
    end else begin
      byte_count = 12'd4;
      lower_addr = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && s1_src_r != SRC_P;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_slot_r <= s1_src_r != SRC_P;
      s2_work_r <= work;
      s2_target_r <= (work == WORK_UR) ? s1_port_r : cfg_target;
      s2_dest_r <= s1_dest_r;
      s2_index_r <= dw2[7:2];
      s2_extended_r <= dw2[11:8] != 4'h0;
      s2_be_r <= dw1[3:0];
      s2_wdata_r <= swap_bytes(dw3);
      s2_capture_r <= is_cfg0 && (work == WORK_WRITE);
      s2_bus_r <= dw2[31:24];
      s2_dev_r <= dw2[23:19];
      s2_cpl_dw0_r <= {
        (work == WORK_READ) ? FMT_3DW_DATA : FMT_3DW,
        TYPE_CPL,
        dw0[23:18],
        4'b0000,
        dw0[13:12],
        2'b00,
        (work == WORK_READ) ? 10'd1 : 10'd0
      };
      s2_rid_r <= dw1[31:16];
      s2_tag_r <= dw1[15:8];
      s2_byte_count_r <= byte_count;
      s2_lower_addr_r <= lower_addr;
    end
  end

  // Consume posted messages
  always_comb begin
    pme_ack_set  = '0;
    power_valid  = 1'b0;
    power_limit  = {dw4[17:16], dw4[31:24]};
    notice_valid = 1'b0;
    if (s1_valid_r && s1_src_r == SRC_P && s1_cls_r == CLS_P && req_type[4:3] == 2'b10) begin
      if (dw1[7:0] == CODE_PME_TO_ACK && !upstream[s1_port_r]) begin
        pme_ack_set[s1_port_r] = 1'b1;
      end
      if (dw1[7:0] == CODE_SET_POWER && req_fmt[1] && upstream[s1_port_r]) begin
        power_valid = 1'b1;
      end
      if (dw1[7:0] == CODE_VENDOR_1) begin
        notice_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_r <= '0;
    end else begin
      notice_r.valid <= notice_valid;
      notice_r.port  <= port_of(s1_port_r);
      notice_r.data  <= s1_cell_r;
    end
  end

  assign o_notice = notice_r;

  // Access the target bridge
  assign bridge_index = s2_index_r;

  always_comb begin
    bridge_wr = '0;
    if (s2_valid_r && s2_work_r == WORK_WRITE && !s2_extended_r) begin
      bridge_wr[s2_target_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_bus_r <= '0;
      capture_dev_r <= '0;
    end else if (s2_valid_r && s2_capture_r) begin
      capture_bus_r <= s2_bus_r;
      capture_dev_r <= s2_dev_r;
    end
  end

  // Answer a capturing write with the number it carries
  assign completer_id = s2_capture_r ? {s2_bus_r, s2_dev_r, 3'b000} : bridge_id[s2_target_r];

  // Build the completion
  always_comb begin
    cpl_data = s2_extended_r ? '0 : bridge_rd[s2_target_r];
    cpl_tlp = '0;
    cpl_tlp[31:0] = s2_cpl_dw0_r;
    cpl_tlp[63:32] = {
      completer_id, (s2_work_r == WORK_UR) ? STATUS_UR : STATUS_SC, 1'b0, s2_byte_count_r
    };
    cpl_tlp[95:64] = {s2_rid_r, s2_tag_r, 1'b0, s2_lower_addr_r};
    cpl_tlp[127:96] = (s2_work_r == WORK_READ) ? swap_bytes(cpl_data) : '0;
  end

  // Fill the completion slots
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    logic fill;
    logic reserve;
    assign fill = s2_valid_r && s2_slot_r && s2_dest_r == IDX_W'($unsigned(
        p
    )) && s2_work_r != WORK_DROP;
    assign reserve = reserve_any && reserve_dest == IDX_W'($unsigned(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_valid_r[p]   <= 1'b0;
        slot_pending_r[p] <= 1'b0;
      end else begin
        if (reserve) begin
          slot_pending_r[p] <= 1'b1;
        end else if (s2_valid_r && s2_slot_r && s2_dest_r == IDX_W'($unsigned(p))) begin
          slot_pending_r[p] <= 1'b0;
        end
        if (fill) begin
          slot_valid_r[p] <= 1'b1;
        end else if (slot_taken[p]) begin
          slot_valid_r[p] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (fill) begin
        slot_data_r[p]   <= cpl_tlp;
        slot_dwords_r[p] <= (s2_work_r == WORK_READ) ? 4'd4 : 4'd3;
      end
    end
  end

  // Gather PME_TO_Ack from every downstream port whose link is up
  always_comb begin
    logic covered;
    covered = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!upstream[p] && i_link_up[p] && !pme_ack_r[p]) begin
        covered = 1'b0;
      end
    end
    pme_send = covered && (pme_ack_r != '0) && !post_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pme_ack_r <= '0;
    end else begin
      pme_ack_r <= ((pme_send ? '0 : pme_ack_r) & i_link_up) | pme_ack_set;
    end
  end

  // Raise MSI for switch events on the upstream bridge and link changes below it
  always_ff @(posedge i_clk) begin
    link_up_r <= i_link_up;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      msi_allowed[p] = msi_enable[p] && bridge_state[p].bus_master_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_pending_r <= '0;
    end else begin
      msi_pending_r <= ((msi_pending_r & ~(msi_take ? msi_grant : '0)) |
                        (upstream & {NUM_PORTS{i_event_msi}}) |
                        (~upstream & (i_link_up ^ link_up_r))) & msi_allowed;
    end
  end

  ins_rr_arb #(
      .N(NUM_PORTS)
  ) u_msi_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (msi_pending_r),
      .i_advance  (msi_take),
      .o_grant    (msi_grant),
      .o_grant_idx(msi_port),
      .o_valid    (msi_any)
  );

  assign msi_target = msi_addr[msi_port];
  assign msi_payload = swap_bytes({16'h0000, msi_data[msi_port]});

  // Fill the posted slot with PME_TO_Ack, an error message or an MSI, in that order
  assign msg_take = msg_valid && !post_valid_r && !pme_send;
  assign msi_take = msi_any && !post_valid_r && !pme_send && !msg_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= 1'b0;
    end else if (pme_send || msg_take || msi_take) begin
      post_valid_r <= 1'b1;
    end else if (post_taken) begin
      post_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pme_send) begin
      post_dwords_r <= 4'd4;
      post_data_r <= {
        96'h0, bridge_id[upstream_idx], 8'h00, CODE_PME_TO_ACK, FMT_4DW, TYPE_MSG_GATHER, 24'h0
      };
    end else if (msg_take) begin
      post_dwords_r <= 4'd4;
      post_data_r <= {
        96'h0,
        bridge_id[msg_port],
        8'h00,
        (msg_severity == 2'd2) ? CODE_ERR_FATAL : (msg_severity == 2'd1) ? CODE_ERR_NONFATAL :
            CODE_ERR_COR,
        FMT_4DW,
        TYPE_MSG_ROOT,
        24'h0
      };
    end else if (msi_take) begin
      // Use the 4-dword header only for an address above 4 GB
      if (msi_target[63:32] == 32'h0) begin
        post_dwords_r <= 4'd4;
        post_data_r <= {
          32'h0, msi_payload, msi_target[31:0], bridge_id[msi_port], 16'h000F, MSI_DW0_3DW
        };
      end else begin
        post_dwords_r <= 4'd5;
        post_data_r <= {
          msi_payload,
          msi_target[31:0],
          msi_target[63:32],
          bridge_id[msi_port],
          16'h000F,
          MSI_DW0_4DW
        };
      end
    end
  end

  // Present generated TLPs, keeping a presented completion until it is taken
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      present_post[p] = upstream[p] && post_valid_r && !(hold_cpl_r && slot_valid_r[p]);
      o_local_tlp[p] = '0;
      o_local_tlp[p].valid = i_rst_n && (present_post[p] || slot_valid_r[p]);
      o_local_tlp[p].cls = present_post[p] ? CLS_P : CLS_CPL;
      o_local_tlp[p].dwords = present_post[p] ? post_dwords_r : slot_dwords_r[p];
      o_local_tlp[p].data = present_post[p] ? {(CELL_W - POST_W)'(0), post_data_r} :
          {(CELL_W - SLOT_W)'(0), slot_data_r[p]};
    end
  end

  // Take what was presented, in a block of its own so that ready never feeds valid
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      slot_taken[p] = i_rst_n && slot_valid_r[p] && !present_post[p] && i_local_tlp_ready[p];
    end
    post_taken = i_rst_n && |(present_post & i_local_tlp_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_cpl_r <= 1'b0;
    end else begin
      hold_cpl_r <= |(upstream & slot_valid_r & ~present_post & ~i_local_tlp_ready);
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(source_grant));
  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (source_grant & ~offer_r) == '0);
  a_taken_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_r & ~offer_valid) == '0);
  a_slot_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s2_valid_r && s2_slot_r && s2_work_r != WORK_DROP) |-> !slot_valid_r[s2_dest_r]);
  a_post_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pme_send || msg_take || msi_take) |-> !post_valid_r);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_held
    logic              held_valid;
    logic [CELL_W-1:0] held_data;
    logic              waiting_r;
    logic [CELL_W-1:0] waiting_data_r;
    assign held_valid = o_local_tlp[p].valid;
    assign held_data  = o_local_tlp[p].data;

    always_ff @(posedge i_clk) begin
      waiting_r      <= i_rst_n && held_valid && !i_local_tlp_ready[p];
      waiting_data_r <= held_data;
    end

    a_local_tlp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> held_valid && held_data == waiting_data_r);
  end
  a_hot_reset_in_core_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> ((o_hot_reset & downstream_role) == downstream_role));
`endif

endmodule
