// Management registers
module ins_mgmt
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_PLANES = MAX_PLANES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mgmt_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,
    output logic                  o_event_msi,

    // Settings to the core
    output mgmt_cfg_t o_cfg,

    // Status and events from the core
    input plane_state_e                  i_plane_state          [NUM_PLANES],
    input logic         [NUM_PLANES-1:0] i_plane_disabled_event,
    input logic                          i_disable_refused_event,
    input logic         [ NUM_PORTS-1:0] i_notice_event,
    // A terminated peer notice raises its port's event a cycle after it is here; only its
    // payload dword is read
    /* verilator lint_off UNUSEDSIGNAL */
    input notice_t                       i_notice,
    /* verilator lint_on UNUSEDSIGNAL */
    input err_log_t                      i_err_log,
    input stat_t                         i_rx_stat              [ NUM_PORTS],
    input stat_t                         i_tx_stat              [ NUM_PORTS]
);

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROLE_ACTIVE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_UPSTREAM = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_TC_VC = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TC_VC_ACTIVE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_PLANE_ENABLE = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_PLANE_STATE = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_VC_POLICY = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROF_WINDOW = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOLERANCE = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_PAIR_LIMIT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONG_THRESHOLD = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONG_HYSTERESIS = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLAG_THRESHOLD = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLAG_HYSTERESIS = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] ADDR_NOTICE_INTERVAL = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] ADDR_NOTICE_GLOBAL = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] ADDR_NOTICE_VENDOR = 16'h0068;
  localparam logic [APB_ADDR_W-1:0] ADDR_VC_WEIGHT = 16'h006C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVENT_STATUS = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVENT_ENABLE = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVENT_PENDING = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_COUNT = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_OVERFLOW = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_CTRL = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_INFO = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HDR0 = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HDR1 = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HDR2 = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_HDR3 = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATS_CTRL = 16'h00E0;
  localparam logic [3:0] STATS_PAGE = 4'h1;
  localparam logic [8:0] PEER_PAGE = 9'h002;

  localparam logic [31:0] ID_VALUE = 32'h494E_5357;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int ROLE_W = 2 * NUM_PORTS;
  localparam logic [PORT_W:0] PORT_COUNT = (PORT_W + 1)'(NUM_PORTS);
  localparam int LOG_DEPTH = 16;
  localparam int LOG_COUNT_W = 5;
  localparam int OVERFLOW_W = 16;
  localparam int STAT_W = 32;
  localparam int STAT_COUNTERS = 7;
  localparam int PEER_COUNTER = 6;
  localparam logic [2:0] STAT_WORD[STAT_COUNTERS] = '{3'd0, 3'd1, 3'd2, 3'd4, 3'd5, 3'd6, 3'd3};
  localparam logic [2:0] PEER_LAST_WORD = 3'd7;
  localparam int EVENT_PEER_LSB = 16;

  // Event bit positions
  localparam int EV_REFUSED = 4;
  localparam int EV_LOGGED = 5;
  localparam int EV_OVERFLOW = 6;

  // Reset values
  localparam logic [15:0] PROF_WINDOW_RESET = 16'd2048;
  // Eight bytes a cycle, so that a bucket held to one plane port (about 30 bytes a cycle of
  // 9-cell TLPs) for half a window or more is given three planes at the window end, not two
  localparam logic [7:0] TOLERANCE_RESET = 8'd16;
  localparam logic [7:0] PAIR_LIMIT_RESET = 8'd64;
  localparam logic [DEPTH_W-1:0] CONG_THRESHOLD_RESET = DEPTH_W'(256);
  localparam logic [DEPTH_W-1:0] CONG_HYSTERESIS_RESET = DEPTH_W'(64);
  localparam logic [WAIT_W-1:0] FLAG_THRESHOLD_RESET = WAIT_W'(4);
  localparam logic [WAIT_W-1:0] FLAG_HYSTERESIS_RESET = WAIT_W'(2);
  localparam logic [15:0] NOTICE_INTERVAL_RESET = 16'd1024;
  localparam logic [15:0] NOTICE_GLOBAL_RESET = 16'd64;
  localparam logic [7:0] VC_WEIGHT_RESET = 8'h11;

  // Event mask of implemented bits
  function automatic logic [31:0] event_mask();
    logic [31:0] mask;
    mask = '0;
    mask[NUM_PLANES-1:0] = '1;
    mask[EV_REFUSED] = 1'b1;
    mask[EV_LOGGED] = 1'b1;
    mask[EV_OVERFLOW] = 1'b1;
    mask[EVENT_PEER_LSB+:NUM_PORTS] = '1;
    return mask;
  endfunction

  localparam logic [31:0] EVENT_MASK = event_mask();

  // APB transfer state
  logic                   ready_r;
  logic                   slverr_r;
  logic [ APB_DATA_W-1:0] rdata_r;
  logic [APB_ADDR_W-1:0]  paddr_r;
  logic                   pwrite_r;
  logic [APB_DATA_W-1:0]  pwdata_r;
  logic [           3:0]  pstrb_r;
  logic                   access;
  logic                   complete;
  logic                   write_en;
  logic                   read_done;
  logic [ APB_DATA_W-1:0] byte_mask;
  logic [ APB_DATA_W-1:0] read_data;
  logic                   read_hit;
  logic [ APB_DATA_W-1:0] role_wide;
  // Roles fill only part of the word below 16 ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ APB_DATA_W-1:0] role_written;
  /* verilator lint_on UNUSEDSIGNAL */

  // Programmed settings
  logic [     ROLE_W-1:0] role_r;
  logic [    NUM_TCS-1:0] tc_vc_r;
  logic [ NUM_PLANES-1:0] plane_enable_r;
  logic [    NUM_VCS-1:0] vc_policy_r;
  logic [           15:0] prof_window_r;
  logic [            7:0] tolerance_r;
  logic [            7:0] pair_limit_r;
  logic [    DEPTH_W-1:0] cong_threshold_r;
  logic [    DEPTH_W-1:0] cong_hysteresis_r;
  logic [     WAIT_W-1:0] flag_threshold_r;
  logic [     WAIT_W-1:0] flag_hysteresis_r;
  logic [           15:0] notice_interval_r;
  logic [           15:0] notice_global_r;
  logic [           15:0] notice_vendor_r;
  logic [            7:0] vc_weight_r;

  // Active settings, core reset domain
  logic [     ROLE_W-1:0] role_active_r;
  logic [     PORT_W-1:0] upstream_r;
  logic                   up_error_r;
  logic [    NUM_TCS-1:0] tc_vc_active_r;
  logic [     ROLE_W-1:0] role_select;
  logic [     PORT_W-1:0] upstream_select;
  logic                   up_error_select;

  // Events
  logic [           31:0] event_status_r;
  logic [           31:0] event_enable_r;
  logic [           31:0] event_set;
  logic [           31:0] event_clear;
  logic                   irq_r;
  logic                   msi_r;

  // Error log
  logic                   log_push;
  logic                   log_pop;
  logic                   log_empty;
  logic [LOG_COUNT_W-1:0] log_count;
  logic [     PORT_W-1:0] head_port;
  logic [            2:0] head_kind;
  logic [      HDR_W-1:0] head_hdr;
  logic                   log_lost;
  logic                   overflow_clear;
  logic [ OVERFLOW_W-1:0] log_overflow;

  // Statistics
  logic [           15:0] count_low         [NUM_PORTS][STAT_COUNTERS];
  logic [           15:0] count_high        [NUM_PORTS][STAT_COUNTERS];
  logic                   count_carry       [NUM_PORTS][STAT_COUNTERS];
  logic                   count_full        [NUM_PORTS][STAT_COUNTERS];
  logic                   stats_clear;
  logic                   stat_hit;
  logic [           15:0] stat_low;
  logic [           15:0] stat_high;
  logic                   stat_carry;
  logic                   stat_full;
  logic                   stat_read_r;
  logic [           15:0] stat_low_r;
  logic [           15:0] stat_high_r;
  logic                   stat_carry_r;
  logic                   stat_full_r;
  logic [     STAT_W-1:0] stat_value;
  logic [     PORT_W-1:0] stat_port;
  logic [            2:0] stat_word;
  logic                   peer_hit;

  // Peer notices
  logic [           31:0] notice_payload_r;
  logic [           31:0] peer_last_r       [NUM_PORTS];

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Sample the address, direction and write data in every cycle. APB holds them from the
  // setup phase to the end of the access phase, so the first access cycle decodes the values
  // of the cycle before, and no decode starts at a port.
  always_ff @(posedge i_clk) begin
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  // Complete every transfer after one wait state
  assign access    = i_psel && i_penable;
  assign complete  = access && ready_r;
  assign write_en  = complete && pwrite_r && !slverr_r;
  assign read_done = complete && !pwrite_r && !slverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_mgmt_rst_n) begin
      ready_r     <= 1'b0;
      slverr_r    <= 1'b0;
      rdata_r     <= '0;
      stat_read_r <= 1'b0;
    end else begin
      ready_r <= access && !ready_r;
      if (access && !ready_r) begin
        slverr_r    <= !read_hit;
        rdata_r     <= (pwrite_r || !read_hit) ? '0 : read_data;
        stat_read_r <= stat_hit && !pwrite_r;
      end
    end
  end

  // Capture the selected counter, data only
  always_ff @(posedge i_clk) begin
    if (access && !ready_r) begin
      stat_low_r   <= stat_low;
      stat_high_r  <= stat_high;
      stat_carry_r <= stat_carry;
      stat_full_r  <= stat_full;
    end
  end

  // Keep the bus stalled through a management reset
  assign o_pready  = ready_r && i_mgmt_rst_n;
  assign o_pslverr = ready_r && slverr_r;
  assign o_prdata  = !ready_r ? '0 : stat_read_r ? stat_value : rdata_r;

  // Expand byte strobes
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_r[b]}};
    end
  end

  // Locate a statistics word
  // Peer notice words sit apart from the statistics blocks, two per port from 0x0100,
  // and are read through the same registered path
  assign peer_hit  = paddr_r[15:7] == PEER_PAGE;
  assign stat_port = peer_hit ? paddr_r[6:3] : paddr_r[8:5];
  assign stat_word = peer_hit ? (paddr_r[2] ? PEER_LAST_WORD : STAT_WORD[PEER_COUNTER]) :
                                paddr_r[4:2];

  // Decode reads
  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    stat_hit  = 1'b0;
    if (paddr_r[1:0] != 2'b00) begin
      read_hit = 1'b0;
    end else if (paddr_r[15:12] == STATS_PAGE) begin
      read_hit = (paddr_r[11:9] == 3'b000) && ({1'b0, stat_port} < PORT_COUNT) &&
                 (stat_word != STAT_WORD[PEER_COUNTER]) && (stat_word != PEER_LAST_WORD);
      stat_hit = read_hit;
    end else if (peer_hit) begin
      read_hit = {1'b0, stat_port} < PORT_COUNT;
      stat_hit = read_hit;
    end else begin
      case (paddr_r)
        ADDR_ID:              read_data = ID_VALUE;
        ADDR_VERSION:         read_data = VERSION_VALUE;
        ADDR_CONFIG: begin
          read_data[4:0]   = 5'(NUM_PORTS);
          read_data[10:8]  = 3'(NUM_PLANES);
          read_data[17:16] = 2'(NUM_VCS);
        end
        ADDR_ROLE:            read_data[ROLE_W-1:0] = role_r;
        ADDR_ROLE_ACTIVE:     read_data[ROLE_W-1:0] = role_active_r;
        ADDR_UPSTREAM: begin
          read_data[PORT_W-1:0] = upstream_r;
          read_data[8]          = up_error_r;
        end
        ADDR_TC_VC:           read_data[NUM_TCS-1:0] = tc_vc_r;
        ADDR_TC_VC_ACTIVE:    read_data[NUM_TCS-1:0] = tc_vc_active_r;
        ADDR_PLANE_ENABLE:    read_data[NUM_PLANES-1:0] = plane_enable_r;
        ADDR_PLANE_STATE: begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            read_data[2*k+:2] = i_plane_state[k];
          end
        end
        ADDR_VC_POLICY:       read_data[NUM_VCS-1:0] = vc_policy_r;
        ADDR_PROF_WINDOW:     read_data[15:0] = prof_window_r;
        ADDR_TOLERANCE:       read_data[7:0] = tolerance_r;
        ADDR_PAIR_LIMIT:      read_data[7:0] = pair_limit_r;
        ADDR_CONG_THRESHOLD:  read_data[DEPTH_W-1:0] = cong_threshold_r;
        ADDR_CONG_HYSTERESIS: read_data[DEPTH_W-1:0] = cong_hysteresis_r;
        ADDR_FLAG_THRESHOLD:  read_data[WAIT_W-1:0] = flag_threshold_r;
        ADDR_FLAG_HYSTERESIS: read_data[WAIT_W-1:0] = flag_hysteresis_r;
        ADDR_NOTICE_INTERVAL: read_data[15:0] = notice_interval_r;
        ADDR_NOTICE_GLOBAL:   read_data[15:0] = notice_global_r;
        ADDR_NOTICE_VENDOR:   read_data[15:0] = notice_vendor_r;
        ADDR_VC_WEIGHT:       read_data[7:0] = vc_weight_r;
        ADDR_EVENT_STATUS:    read_data = event_status_r;
        ADDR_EVENT_ENABLE:    read_data = event_enable_r;
        ADDR_EVENT_PENDING:   read_data = event_status_r & event_enable_r;
        ADDR_ERRLOG_COUNT:    read_data[LOG_COUNT_W-1:0] = log_count;
        ADDR_ERRLOG_OVERFLOW: read_data[OVERFLOW_W-1:0] = log_overflow;
        ADDR_ERRLOG_CTRL:     read_data = '0;
        ADDR_ERRLOG_INFO: begin
          read_data[0]         = !log_empty;
          read_data[8+:PORT_W] = log_empty ? '0 : head_port;
          read_data[18:16]     = log_empty ? '0 : head_kind;
        end
        ADDR_ERRLOG_HDR0:     read_data = log_empty ? '0 : head_hdr[31:0];
        ADDR_ERRLOG_HDR1:     read_data = log_empty ? '0 : head_hdr[63:32];
        ADDR_ERRLOG_HDR2:     read_data = log_empty ? '0 : head_hdr[95:64];
        ADDR_ERRLOG_HDR3:     read_data = log_empty ? '0 : head_hdr[127:96];
        ADDR_STATS_CTRL:      read_data = '0;
        default:              read_hit = 1'b0;
      endcase
    end
  end

  // Select a statistics counter
  always_comb begin
    stat_low   = '0;
    stat_high  = '0;
    stat_carry = 1'b0;
    stat_full  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < STAT_COUNTERS; c++) begin
        if (stat_port == PORT_W'($unsigned(p)) && stat_word == STAT_WORD[c]) begin
          stat_low   = count_low[p][c];
          stat_high  = count_high[p][c];
          stat_carry = count_carry[p][c];
          stat_full  = count_full[p][c];
        end
      end
      if (stat_port == PORT_W'($unsigned(p)) && stat_word == PEER_LAST_WORD) begin
        stat_low  = peer_last_r[p][15:0];
        stat_high = peer_last_r[p][31:16];
      end
    end
  end

  // Add the pending carry of the counter that was read
  assign stat_value = stat_full_r ? '1 : {stat_high_r + 16'(stat_carry_r), stat_low_r};

  // Merge a role write at any port count
  always_comb begin
    role_wide             = '0;
    role_wide[ROLE_W-1:0] = role_r;
    role_written          = merge(role_wide, pwdata_r, byte_mask);
  end

  // Write programmed settings
  always_ff @(posedge i_clk) begin
    if (!i_mgmt_rst_n) begin
      role_r            <= ROLE_W'(ROLE_UP);
      tc_vc_r           <= '0;
      plane_enable_r    <= '1;
      vc_policy_r       <= '0;
      prof_window_r     <= PROF_WINDOW_RESET;
      tolerance_r       <= TOLERANCE_RESET;
      pair_limit_r      <= PAIR_LIMIT_RESET;
      cong_threshold_r  <= CONG_THRESHOLD_RESET;
      cong_hysteresis_r <= CONG_HYSTERESIS_RESET;
      flag_threshold_r  <= FLAG_THRESHOLD_RESET;
      flag_hysteresis_r <= FLAG_HYSTERESIS_RESET;
      notice_interval_r <= NOTICE_INTERVAL_RESET;
      notice_global_r   <= NOTICE_GLOBAL_RESET;
      notice_vendor_r   <= '0;
      vc_weight_r       <= VC_WEIGHT_RESET;
      event_enable_r    <= '0;
    end else if (write_en) begin
      case (paddr_r)
        ADDR_ROLE: role_r <= role_written[ROLE_W-1:0];
        ADDR_TC_VC: tc_vc_r <= NUM_TCS'(merge(32'(tc_vc_r), pwdata_r, byte_mask));
        ADDR_PLANE_ENABLE:
        plane_enable_r <= NUM_PLANES'(merge(32'(plane_enable_r), pwdata_r, byte_mask));
        ADDR_VC_POLICY: vc_policy_r <= NUM_VCS'(merge(32'(vc_policy_r), pwdata_r, byte_mask));
        ADDR_PROF_WINDOW: prof_window_r <= 16'(merge(32'(prof_window_r), pwdata_r, byte_mask));
        ADDR_TOLERANCE: tolerance_r <= 8'(merge(32'(tolerance_r), pwdata_r, byte_mask));
        ADDR_PAIR_LIMIT: pair_limit_r <= 8'(merge(32'(pair_limit_r), pwdata_r, byte_mask));
        ADDR_CONG_THRESHOLD:
        cong_threshold_r <= DEPTH_W'(merge(32'(cong_threshold_r), pwdata_r, byte_mask));
        ADDR_CONG_HYSTERESIS:
        cong_hysteresis_r <= DEPTH_W'(merge(32'(cong_hysteresis_r), pwdata_r, byte_mask));
        ADDR_FLAG_THRESHOLD:
        flag_threshold_r <= WAIT_W'(merge(32'(flag_threshold_r), pwdata_r, byte_mask));
        ADDR_FLAG_HYSTERESIS:
        flag_hysteresis_r <= WAIT_W'(merge(32'(flag_hysteresis_r), pwdata_r, byte_mask));
        ADDR_NOTICE_INTERVAL:
        notice_interval_r <= 16'(merge(32'(notice_interval_r), pwdata_r, byte_mask));
        ADDR_NOTICE_GLOBAL:
        notice_global_r <= 16'(merge(32'(notice_global_r), pwdata_r, byte_mask));
        ADDR_NOTICE_VENDOR:
        notice_vendor_r <= 16'(merge(32'(notice_vendor_r), pwdata_r, byte_mask));
        ADDR_VC_WEIGHT: vc_weight_r <= 8'(merge(32'(vc_weight_r), pwdata_r, byte_mask));
        ADDR_EVENT_ENABLE:
        event_enable_r <= merge(event_enable_r, pwdata_r, byte_mask) & EVENT_MASK;
        default: ;
      endcase
    end
  end

  // Choose the upstream port from the programmed roles
  always_comb begin
    logic found;
    logic extra;
    found           = 1'b0;
    extra           = 1'b0;
    upstream_select = '0;
    role_select     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (role_r[2*p+:2] == ROLE_ISW) begin
        role_select[2*p+:2] = ROLE_ISW;
      end
      if (role_r[2*p+:2] == ROLE_UP) begin
        extra = extra || found;
        if (!found) begin
          upstream_select = PORT_W'($unsigned(p));
        end
        found = 1'b1;
      end
    end
    role_select[2*upstream_select+:2] = ROLE_UP;
    up_error_select = !found || extra;
  end

  // Follow the programmed roles and map until the core leaves reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_active_r  <= role_select;
      upstream_r     <= upstream_select;
      up_error_r     <= up_error_select;
      tc_vc_active_r <= tc_vc_r;
    end
  end

  // Collect events
  always_comb begin
    event_set                            = '0;
    event_set[NUM_PLANES-1:0]            = i_plane_disabled_event;
    event_set[EV_REFUSED]                = i_disable_refused_event;
    event_set[EV_LOGGED]                 = log_push;
    event_set[EV_OVERFLOW]               = log_lost;
    event_set[EVENT_PEER_LSB+:NUM_PORTS] = i_notice_event;
    event_clear                          = '0;
    if (write_en && paddr_r == ADDR_EVENT_STATUS) begin
      event_clear = pwdata_r & byte_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_mgmt_rst_n) begin
      event_status_r <= '0;
      irq_r          <= 1'b0;
      msi_r          <= 1'b0;
    end else begin
      event_status_r <= ((event_status_r & ~event_clear) | event_set) & EVENT_MASK;
      irq_r          <= |(event_status_r & event_enable_r);
      msi_r          <= |(event_set & EVENT_MASK & event_enable_r & ~event_status_r);
    end
  end

  assign o_irq = irq_r && i_mgmt_rst_n;

  // Ask for one MSI each time an enabled event becomes pending
  assign o_event_msi = msi_r && i_mgmt_rst_n;

  // Queue error log entries and count the lost ones
  assign log_pop = !log_empty &&
                   ((read_done && paddr_r == ADDR_ERRLOG_HDR3) ||
                    (write_en && paddr_r == ADDR_ERRLOG_CTRL && pstrb_r[0] && pwdata_r[0]));
  assign overflow_clear = write_en && paddr_r == ADDR_ERRLOG_CTRL && pstrb_r[0] && pwdata_r[1];

  ins_mgmt_log #(
      .DEPTH     (LOG_DEPTH),
      .COUNT_W   (LOG_COUNT_W),
      .OVERFLOW_W(OVERFLOW_W)
  ) u_log (
      .i_clk           (i_clk),
      .i_rst_n         (i_mgmt_rst_n),
      .i_err_log       (i_err_log),
      .i_pop           (log_pop),
      .i_clear_overflow(overflow_clear),
      .o_empty         (log_empty),
      .o_count         (log_count),
      .o_head_port     (head_port),
      .o_head_kind     (head_kind),
      .o_head_hdr      (head_hdr),
      .o_overflow      (log_overflow),
      .o_logged        (log_push),
      .o_lost          (log_lost)
  );

  // Count traffic per port
  assign stats_clear = write_en && paddr_r == ADDR_STATS_CTRL && pstrb_r[0] && pwdata_r[0];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stats
    stat_t rx_in_r;
    stat_t tx_in_r;

    // Register the counts, which arrive from far across the chip
    always_ff @(posedge i_clk) begin
      if (!i_mgmt_rst_n) begin
        rx_in_r <= '0;
        tx_in_r <= '0;
      end else begin
        rx_in_r <= i_rx_stat[p];
        tx_in_r <= i_tx_stat[p];
      end
    end

    logic [7:0] increment[STAT_COUNTERS];
    assign increment[0] = 8'(rx_in_r.tlps);
    assign increment[1] = rx_in_r.dwords;
    assign increment[2] = 8'(rx_in_r.drops);
    assign increment[3] = 8'(tx_in_r.tlps);
    assign increment[4] = tx_in_r.dwords;
    assign increment[5] = 8'(tx_in_r.drops);
    assign increment[PEER_COUNTER] = 8'(i_notice_event[p]);

    // Saturate the drop counters and let the others wrap
    for (genvar c = 0; c < STAT_COUNTERS; c++) begin : g_counter
      ins_mgmt_counter #(
          .SATURATE(c == 2 || c == 5 || c == PEER_COUNTER),
          .INC_W   (8)
      ) u_counter (
          .i_clk      (i_clk),
          .i_rst_n    (i_mgmt_rst_n),
          .i_clear    (stats_clear),
          .i_increment(increment[c]),
          .o_low      (count_low[p][c]),
          .o_high     (count_high[p][c]),
          .o_carry    (count_carry[p][c]),
          .o_full     (count_full[p][c])
      );
    end
  end

  // Latch dword 3 of the last peer notice of each port
  always_ff @(posedge i_clk) begin
    if (!i_mgmt_rst_n) begin
      notice_payload_r <= '0;
    end else if (i_notice.valid) begin
      notice_payload_r <= i_notice.data[127:96];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_mgmt_rst_n || stats_clear) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        peer_last_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_notice_event[p]) begin
          peer_last_r[p] <= notice_payload_r;
        end
      end
    end
  end

  // Drive settings
  always_comb begin
    o_cfg                              = '0;
    o_cfg.plane_enable[NUM_PLANES-1:0] = plane_enable_r;
    o_cfg.vc_adaptive                  = vc_policy_r;
    o_cfg.prof_window                  = prof_window_r;
    o_cfg.tolerance                    = tolerance_r;
    o_cfg.pair_limit                   = pair_limit_r;
    o_cfg.cong_threshold               = cong_threshold_r;
    o_cfg.cong_hysteresis              = cong_hysteresis_r;
    o_cfg.flag_threshold               = flag_threshold_r;
    o_cfg.flag_hysteresis              = flag_hysteresis_r;
    o_cfg.notice_interval              = notice_interval_r;
    o_cfg.notice_global_interval       = notice_global_r;
    o_cfg.notice_vendor_id             = notice_vendor_r;
    for (int v = 0; v < NUM_VCS; v++) begin
      o_cfg.vc_weight[v] = vc_weight_r[4*v+:4];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_cfg.role[p] = port_role_e'(role_active_r[2*p+:2]);
    end
    o_cfg.upstream_port = upstream_r;
    o_cfg.tc_vc         = tc_vc_active_r;
  end

`ifndef SYNTHESIS
  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_mgmt_rst_n |-> !o_pready);
  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_mgmt_rst_n) o_pready |-> $past(
      i_psel && i_penable && !o_pready
  ));
  a_slverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_mgmt_rst_n) o_pslverr |-> o_pready);
  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_mgmt_rst_n)
    (i_psel && !i_penable) |-> !o_pready);
  a_upstream_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    role_active_r[2*upstream_r+:2] == ROLE_UP);
`endif

endmodule
