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

  localparam int IDX_W = $clog2(NUM_PORTS);
  localparam int SLOT_W = 128;
  localparam logic [5:0] DEVICE_LIMIT = 6'(NUM_PORTS);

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
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] STATUS_SC = 3'b000;
  localparam logic [2:0] STATUS_UR = 3'b001;
  localparam logic [7:0] CODE_SET_POWER = 8'h50;
  localparam logic [7:0] CODE_VENDOR_1 = 8'h7F;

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

  // Arbitration and decode stage
  logic       [  NUM_PORTS-1:0] slot_busy;
  logic                         reserve_any;
  logic       [      IDX_W-1:0] reserve_dest;
  logic                         s1_valid;
  logic       [            1:0] s1_src;
  logic       [      IDX_W-1:0] s1_port;
  logic       [      IDX_W-1:0] s1_dest;
  logic                         s1_ur;
  tlp_class_e                   s1_cls;
  logic       [     CELL_W-1:0] s1_cell;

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
  logic                         notice_valid;

  // Generated TLPs
  logic       [  NUM_PORTS-1:0] msi_enable;
  logic       [           63:0] msi_addr           [NUM_PORTS];
  logic       [           15:0] msi_data           [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] msi_allowed;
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

  // Choose the next local request
  ins_cfg_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_local_p     (i_local_p),
      .i_local_np    (i_local_np),
      .o_local_p_pop (o_local_p_pop),
      .o_local_np_pop(o_local_np_pop),
      .i_ur          (i_ur),
      .o_ur_ready    (o_ur_ready),
      .i_slot_busy   (slot_busy),
      .o_reserve_any (reserve_any),
      .o_reserve_dest(reserve_dest),
      .o_s1_valid    (s1_valid),
      .o_s1_src      (s1_src),
      .o_s1_port     (s1_port),
      .o_s1_dest     (s1_dest),
      .o_s1_ur       (s1_ur),
      .o_s1_cls      (s1_cls),
      .o_s1_cell     (s1_cell)
  );

  // Split the header
  assign dw0      = s1_cell[31:0];
  assign dw1      = s1_cell[63:32];
  assign dw2      = s1_cell[95:64];
  assign dw3      = s1_cell[127:96];
  assign dw4      = s1_cell[159:128];
  assign req_fmt  = dw0[31:29];
  assign req_type = dw0[28:24];

  // Decode a configuration request
  always_comb begin
    is_cfg0 = (req_type == TYPE_CFG0) && (req_fmt == FMT_3DW || req_fmt == FMT_3DW_DATA);
    is_cfg1 = (req_type == TYPE_CFG1) && (req_fmt == FMT_3DW || req_fmt == FMT_3DW_DATA);
    cfg_target = is_cfg0 ? upstream_idx : dw2[19+:IDX_W];
    cfg_target_ok = (dw2[18:16] == 3'b000) && upstream[s1_port] &&
                    (is_cfg0 || (is_cfg1 && {1'b0, dw2[23:19]} < DEVICE_LIMIT &&
                                 !upstream[cfg_target]));
    if (s1_src == CFG_SRC_P || s1_cls == CLS_CPL) begin
      work = WORK_DROP;
    end else if (s1_ur || !cfg_target_ok) begin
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
      s2_valid_r <= s1_valid && s1_src != CFG_SRC_P;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_slot_r <= s1_src != CFG_SRC_P;
      s2_work_r <= work;
      s2_target_r <= (work == WORK_UR) ? s1_port : cfg_target;
      s2_dest_r <= s1_dest;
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
    power_valid  = 1'b0;
    power_limit  = {dw4[17:16], dw4[31:24]};
    notice_valid = 1'b0;
    if (s1_valid && s1_src == CFG_SRC_P && s1_cls == CLS_P && req_type[4:3] == 2'b10) begin
      if (dw1[7:0] == CODE_SET_POWER && req_fmt[1] && upstream[s1_port]) begin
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
      notice_r.port  <= port_of(s1_port);
      notice_r.data  <= s1_cell;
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

  // Hold generated TLPs until their ports take them
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      msi_allowed[p] = msi_enable[p] && bridge_state[p].bus_master_en;
    end
  end

  ins_cfg_out #(
      .NUM_PORTS(NUM_PORTS)
  ) u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_upstream       (upstream),
      .i_link_up        (i_link_up),
      .i_bridge_id      (bridge_id),
      .i_msi_allowed    (msi_allowed),
      .i_msi_addr       (msi_addr),
      .i_msi_data       (msi_data),
      .i_event_msi      (i_event_msi),
      .i_reserve_any    (reserve_any),
      .i_reserve_dest   (reserve_dest),
      .i_done           (s2_valid_r && s2_slot_r),
      .i_done_dest      (s2_dest_r),
      .i_done_keep      (s2_work_r != WORK_DROP),
      .i_cpl_tlp        (cpl_tlp),
      .i_cpl_dwords     ((s2_work_r == WORK_READ) ? 4'd4 : 4'd3),
      .o_slot_busy      (slot_busy),
      .i_msg_valid      (msg_valid),
      .i_msg_port       (msg_port),
      .i_msg_severity   (msg_severity),
      .o_msg_take       (msg_take),
      .o_local_tlp      (o_local_tlp),
      .i_local_tlp_ready(i_local_tlp_ready)
  );

`ifndef SYNTHESIS
  a_hot_reset_in_core_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> ((o_hot_reset & downstream_role) == downstream_role));
`endif

endmodule
