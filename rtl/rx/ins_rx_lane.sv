// Receive header lane
module ins_rx_lane
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic              i_clk,
    input logic [PORT_W-1:0] i_port_id,

    // Header dwords 0 to 3 of a TLP starting in this segment
    input logic [HDR_W-1:0] i_hdr,

    // Windows and bus ranges. The enables and MPS arrive registered below, so those
    // fields are left unused here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bridge_cfg_t i_bridge[NUM_PORTS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Registered settings
    input logic [   PORT_W-1:0] i_up_port,
    input logic                 i_is_up_port,
    input logic                 i_own_is_isw,
    input logic [          2:0] i_mps,
    input logic [  NUM_TCS-1:0] i_tc_vc,
    input logic [          7:0] i_up_pri_bus,
    input logic [NUM_PORTS-1:0] i_mem_en,
    input logic [NUM_PORTS-1:0] i_bus_master_en,
    input logic [NUM_PORTS-1:0] i_ports_up,

    // Header decode, same cycle
    output tlp_class_e                o_cls,
    output logic       [    VC_W-1:0] o_vc,
    output logic       [         8:0] o_data_credits,
    output logic       [NCELLS_W-1:0] o_allowance,

    // Rewrite, one cycle later
    output logic o_rewrite,

    // Route, two cycles later
    output route_action_e              o_action,
    output err_kind_e                  o_route_err,
    output logic          [PORT_W-1:0] o_egress,
    output logic                       o_hdr_bad_q,
    output logic          [ HDR_W-1:0] o_hdr_q
);

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LK = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LK = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;

  localparam logic [2:0] MSG_TO_ROOT = 3'b000;
  localparam logic [2:0] MSG_BY_ADDR = 3'b001;
  localparam logic [2:0] MSG_BY_ID = 3'b010;
  localparam logic [2:0] MSG_BCAST = 3'b011;
  localparam logic [2:0] MSG_LOCAL = 3'b100;
  localparam logic [2:0] MSG_GATHER = 3'b101;

  localparam logic [7:0] CODE_VENDOR_1 = 8'h7F;
  localparam int IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Route kinds carried to the second stage
  typedef enum logic [2:0] {
    KIND_MEM,
    KIND_ADDR_MSG,
    KIND_ID,
    KIND_CFG0,
    KIND_CFG1,
    KIND_IO,
    KIND_MSG_IMPLICIT
  } route_kind_e;

  // Header fields
  logic [      2:0] fmt;
  logic [      4:0] tlp_type;
  logic [      2:0] tc;
  logic [      9:0] length;
  logic [     10:0] length_dw;
  logic [     31:0] dw2;
  logic [      7:0] msg_code;
  logic [      7:0] bus;
  logic [      4:0] dev;
  logic             func_zero;
  logic [     43:0] address_mb;
  logic             hdr_bad;
  logic             has_data;
  logic             is_up_port;
  logic             is_msg;
  logic             is_intx;
  logic             legal;
  logic             length_bad;
  logic             too_big;
  logic [      6:0] mps_dwords;
  logic [IDX_W-1:0] own_idx;
  logic [IDX_W-1:0] up_idx;

  assign own_idx    = i_port_id[IDX_W-1:0];
  assign up_idx     = i_up_port[IDX_W-1:0];
  assign fmt        = i_hdr[31:29];
  assign tlp_type   = i_hdr[28:24];
  assign tc         = i_hdr[22:20];
  assign length     = i_hdr[9:0];
  assign msg_code   = i_hdr[39:32];
  assign dw2        = i_hdr[95:64];
  assign bus        = dw2[31:24];
  assign dev        = dw2[23:19];
  assign func_zero  = (dw2[18:16] == 3'd0);
  assign has_data   = fmt[1];
  assign length_dw  = (length == '0) ? 11'd1024 : {1'b0, length};
  assign address_mb = fmt[0] ? {dw2, i_hdr[127:116]} : {32'h0, dw2[31:20]};
  assign is_up_port = i_is_up_port;
  assign is_msg     = (tlp_type[4:3] == 2'b10);
  assign is_intx    = is_msg && (tlp_type[2:0] == MSG_LOCAL) && (msg_code[7:3] == 5'b00100);

  // Check Fmt and Type
  always_comb begin
    legal = 1'b0;
    if (!fmt[2]) begin
      casez (tlp_type)
        TYPE_MEM:                                             legal = 1'b1;
        TYPE_MEM_LK:                                          legal = !fmt[1];
        TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_CPL, TYPE_CPL_LK: legal = !fmt[0];
        TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS:                  legal = fmt[1];
        5'b10???:                                             legal = fmt[0];
        default:                                              legal = 1'b0;
      endcase
    end
  end

  // Check Length and payload size
  assign mps_dwords = (i_mps == 3'd0) ? 7'd32 : 7'd64;
  assign length_bad = ((tlp_type == TYPE_IO) || (tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1))
                      && (length != 10'd1);
  assign too_big = has_data && (length_dw > {4'b0, mps_dwords});

  assign hdr_bad = !legal || length_bad || too_big || (is_intx && is_up_port);

  // Class of a TLP from Fmt bit 1 and Type
  function automatic tlp_class_e class_of(input logic with_data, input logic [4:0] fmt_type);
    if (fmt_type[4:1] == TYPE_CPL[4:1]) begin
      return CLS_CPL;
    end else if ((fmt_type[4:3] == 2'b10) || ((fmt_type == TYPE_MEM) && with_data)) begin
      return CLS_P;
    end
    return CLS_NP;
  endfunction

  // Classify and charge
  assign o_cls = class_of(has_data, tlp_type);

  assign o_vc = i_tc_vc[tc];
  assign o_data_credits = has_data ? 9'((length_dw + 11'd3) >> 2) : 9'd0;

  // Cells a TLP of this charge can fill, at most the largest TLP
  always_comb begin
    logic [8:0] fill;
    fill = ((o_data_credits + 9'd1) >> 1) + 9'd1;
    if (hdr_bad || fill > 9'd9) begin
      o_allowance = hdr_bad ? 4'd1 : 4'd9;
    end else begin
      o_allowance = NCELLS_W'(fill);
    end
  end

  // Stage one: window and bus compares
  logic        [NUM_PORTS-1:0] win_hit_nxt;
  logic        [NUM_PORTS-1:0] bus_in_nxt;
  logic        [NUM_PORTS-1:0] bus_sec_nxt;
  logic                        up_id_nxt;
  route_kind_e                 kind_nxt;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic mem_hit;
      logic pref_hit;
      mem_hit = (address_mb[43:12] == '0)
                && (address_mb[11:0] >= i_bridge[p].mem_base)
                && (address_mb[11:0] <= i_bridge[p].mem_limit);
      pref_hit = (address_mb >= i_bridge[p].pref_base) && (address_mb <= i_bridge[p].pref_limit);
      win_hit_nxt[p] = mem_hit || pref_hit;
      bus_in_nxt[p] = (bus >= i_bridge[p].sec_bus) && (bus <= i_bridge[p].sub_bus);
      bus_sec_nxt[p] = (bus == i_bridge[p].sec_bus);
    end
    up_id_nxt = (bus == i_up_pri_bus) && (dev == 5'd0) && func_zero;
  end

  always_comb begin
    if (is_msg) begin
      case (tlp_type[2:0])
        MSG_BY_ADDR: kind_nxt = KIND_ADDR_MSG;
        MSG_BY_ID:   kind_nxt = KIND_ID;
        default:     kind_nxt = KIND_MSG_IMPLICIT;
      endcase
    end else if (tlp_type[4:1] == TYPE_CPL[4:1]) begin
      kind_nxt = KIND_ID;
    end else if (tlp_type == TYPE_CFG0) begin
      kind_nxt = KIND_CFG0;
    end else if (tlp_type == TYPE_CFG1) begin
      kind_nxt = KIND_CFG1;
    end else if (tlp_type == TYPE_IO) begin
      kind_nxt = KIND_IO;
    end else begin
      kind_nxt = KIND_MEM;
    end
  end

  // Stage one registers
  logic        [NUM_PORTS-1:0] win_hit_r;
  logic        [NUM_PORTS-1:0] bus_in_r;
  logic        [NUM_PORTS-1:0] bus_sec_r;
  logic                        up_id_r;
  route_kind_e                 kind_r;
  logic        [          2:0] msg_route_r;
  logic        [          7:0] msg_code_r;
  logic        [          4:0] dev_r;
  logic                        func_zero_r;
  logic                        poisoned_r;
  logic                        hdr_bad_r;
  logic        [    HDR_W-1:0] hdr_r;

  always_ff @(posedge i_clk) begin
    win_hit_r   <= win_hit_nxt;
    bus_in_r    <= bus_in_nxt;
    bus_sec_r   <= bus_sec_nxt;
    up_id_r     <= up_id_nxt;
    kind_r      <= kind_nxt;
    msg_route_r <= tlp_type[2:0];
    msg_code_r  <= msg_code;
    dev_r       <= dev;
    func_zero_r <= func_zero;
    poisoned_r  <= i_hdr[14];
    hdr_bad_r   <= hdr_bad;
    hdr_r       <= i_hdr;
  end

  // Stage two: pick the route
  logic [   PORT_W-1:0] up_port;
  logic [NUM_PORTS-1:0] down_ports;
  logic [NUM_PORTS-1:0] own_bit;
  logic [NUM_PORTS-1:0] up_bit;
  logic                 own_is_isw;
  logic                 dev_is_bridge;
  logic                 id_is_bridge;

  assign up_port       = i_up_port;
  assign up_bit        = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << up_idx;
  assign own_bit       = {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << own_idx;
  assign down_ports    = ~up_bit;
  assign own_is_isw    = i_own_is_isw;
  assign dev_is_bridge = (dev_r < 5'(unsigned'(NUM_PORTS))) && (dev_r[PORT_W-1:0] != up_port);

  // Match a bridge ID with function 0 only. Configuration requests to other functions
  // still go to the bridges, which answer them with UR.
  assign id_is_bridge  = dev_is_bridge && func_zero_r;

  function automatic logic [PORT_W-1:0] lowest(input logic [NUM_PORTS-1:0] hits);
    lowest = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (hits[p]) begin
        lowest = PORT_W'(unsigned'(p));
      end
    end
  endfunction

  route_action_e                 action_nxt;
  err_kind_e                     err_nxt;
  logic          [   PORT_W-1:0] egress_nxt;
  logic          [MAX_PORTS-1:0] mask_nxt;
  logic                          rewrite_nxt;

  always_comb begin
    logic                 no_route;
    logic                 fwd;
    logic                 check_enables;
    logic [   PORT_W-1:0] dest;
    logic [NUM_PORTS-1:0] win_down;
    logic [NUM_PORTS-1:0] bus_down;
    logic [NUM_PORTS-1:0] sec_down;
    logic                 ingress_en;
    logic                 egress_en;

    no_route      = 1'b0;
    fwd           = 1'b0;
    check_enables = 1'b0;
    dest          = i_port_id;
    action_nxt    = ACT_LOCAL;
    err_nxt       = ERR_NONE;
    mask_nxt      = '0;
    rewrite_nxt   = 1'b0;
    win_down      = win_hit_r & down_ports;
    bus_down      = bus_in_r & down_ports;
    sec_down      = bus_sec_r & down_ports;

    case (kind_r)
      // Address routing
      KIND_MEM, KIND_ADDR_MSG: begin
        check_enables = (kind_r == KIND_MEM);
        if (is_up_port) begin
          if (win_hit_r[up_idx] && (win_down != '0)) begin
            fwd  = 1'b1;
            dest = lowest(win_down);
          end else begin
            no_route = 1'b1;
          end
        end else if (win_hit_r[own_idx]) begin
          no_route = 1'b1;
        end else if ((win_down & ~own_bit) != '0) begin
          fwd  = 1'b1;
          dest = lowest(win_down & ~own_bit);
        end else if (win_hit_r[up_idx]) begin
          no_route = 1'b1;
        end else begin
          fwd  = 1'b1;
          dest = up_port;
        end
      end

      // ID routing
      KIND_ID: begin
        if (up_id_r || (bus_sec_r[up_idx] && id_is_bridge)) begin
          action_nxt = ACT_LOCAL;
        end else if (bus_sec_r[up_idx]) begin
          no_route = 1'b1;
        end else if (!bus_in_r[up_idx]) begin
          // Check the switch's own range first, because a bridge that software has not
          // numbered yet holds bus 0 and would claim the root's completions
          if (is_up_port) begin
            no_route = 1'b1;
          end else begin
            fwd  = 1'b1;
            dest = up_port;
          end
        end else if (bus_down != '0) begin
          fwd  = 1'b1;
          dest = lowest(bus_down);
        end else begin
          no_route = 1'b1;
        end
      end

      // Configuration
      KIND_CFG0: begin
        if (is_up_port) begin
          action_nxt = ACT_LOCAL;
        end else begin
          no_route = 1'b1;
        end
      end

      KIND_CFG1: begin
        if (!is_up_port || !bus_in_r[up_idx]) begin
          no_route = 1'b1;
        end else if (bus_sec_r[up_idx]) begin
          if (dev_is_bridge) begin
            action_nxt = ACT_LOCAL;
          end else begin
            no_route = 1'b1;
          end
        end else if (sec_down != '0) begin
          // Only device 0 sits on a downstream link, so other devices get UR
          if (dev_r != 5'd0) begin
            no_route = 1'b1;
          end else begin
            fwd         = 1'b1;
            dest        = lowest(sec_down);
            rewrite_nxt = 1'b1;
          end
        end else if (bus_down != '0) begin
          fwd  = 1'b1;
          dest = lowest(bus_down);
        end else begin
          no_route = 1'b1;
        end
      end

      KIND_IO: begin
        no_route = 1'b1;
      end

      // Implicit routing
      KIND_MSG_IMPLICIT: begin
        case (msg_route_r)
          MSG_TO_ROOT, MSG_GATHER: begin
            if (is_up_port) begin
              no_route = 1'b1;
            end else begin
              fwd  = 1'b1;
              dest = up_port;
            end
          end
          MSG_BCAST: begin
            if (is_up_port) begin
              mask_nxt = '0;
              mask_nxt[NUM_PORTS-1:0] = i_ports_up & down_ports;
              if (mask_nxt != '0) begin
                action_nxt = ACT_BCAST;
              end else begin
                action_nxt = ACT_DROP;
              end
            end else begin
              no_route = 1'b1;
            end
          end
          MSG_LOCAL: begin
            if (msg_code_r[7:3] == 5'b00100) begin
              fwd  = 1'b1;
              dest = up_port;
            end else if (msg_code_r == CODE_VENDOR_1 && !own_is_isw) begin
              action_nxt = ACT_DROP;
            end else begin
              action_nxt = ACT_LOCAL;
            end
          end
          default: begin
            action_nxt = ACT_LOCAL;
          end
        endcase
      end

      default: begin
        no_route = 1'b1;
      end
    endcase

    // Apply link state and enables
    ingress_en = is_up_port ? i_mem_en[up_idx] : i_bus_master_en[own_idx];
    egress_en  = (dest == up_port) ? i_bus_master_en[up_idx] : i_mem_en[dest[IDX_W-1:0]];
    if (fwd) begin
      if ((dest == i_port_id) || !i_ports_up[dest[IDX_W-1:0]] || (check_enables && !(ingress_en && egress_en))) begin
        no_route    = 1'b1;
        rewrite_nxt = 1'b0;
      end else begin
        action_nxt = ACT_FWD;
      end
    end

    // Resolve no route by class
    if (no_route) begin
      rewrite_nxt = 1'b0;
      case (class_of(
          hdr_r[30], hdr_r[28:24]
      ))
        CLS_P: begin
          action_nxt = ACT_DROP;
          err_nxt    = ERR_UR;
        end
        CLS_NP: begin
          action_nxt = ACT_UR;
          err_nxt    = ERR_UR;
        end
        CLS_CPL: begin
          action_nxt = ACT_DROP;
          err_nxt    = ERR_UNEXP_CPL;
        end
        default: begin
          action_nxt = ACT_DROP;
          err_nxt    = ERR_UR;
        end
      endcase
    end else if (poisoned_r && (action_nxt != ACT_DROP)) begin
      err_nxt = ERR_POISONED;
    end

    egress_nxt = (action_nxt == ACT_FWD) ? dest : i_port_id;
  end

  // Rewrite the header cell in the cycle before the route settles
  assign o_rewrite = rewrite_nxt;

  // Stage two registers
  always_ff @(posedge i_clk) begin
    o_action    <= action_nxt;
    o_route_err <= err_nxt;
    o_egress    <= egress_nxt;
    o_hdr_bad_q <= hdr_bad_r;
    o_hdr_q     <= hdr_r;
  end

endmodule
