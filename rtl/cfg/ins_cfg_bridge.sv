// Virtual bridge configuration space
module ins_cfg_bridge
  import ins_pkg::*;
#(
    parameter logic [15:0] VENDOR_ID = 16'h0000,
    parameter logic [15:0] DEVICE_ID = 16'h0001,
    parameter logic [ 7:0] REVISION  = 8'h00
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [PORT_W-1:0] i_port_id,
    input logic              i_upstream,

    // Link state of the port
    input logic       i_link_up,
    input logic [3:0] i_link_speed,
    input logic [5:0] i_link_width,

    // Configuration access
    input  logic        i_wr_valid,
    input  logic [ 5:0] i_wr_index,
    input  logic [ 3:0] i_wr_be,
    input  logic [31:0] i_wr_data,
    input  logic [ 5:0] i_rd_index,
    output logic [31:0] o_rd_data,

    // Status set by errors and messages
    input logic [3:0] i_set_dev_status,
    input logic       i_set_signaled_serr,
    input logic       i_set_parity,
    input logic       i_set_sec_parity,
    input logic       i_set_sec_serr,
    input logic       i_power_valid,
    input logic [9:0] i_power_limit,

    // Settings
    output bridge_cfg_t        o_bridge,
    output logic        [ 3:0] o_report_en,
    output logic               o_serr_en,
    output logic               o_bridge_serr_en,
    output logic               o_sec_reset,
    output logic               o_link_disable,
    output logic               o_msi_enable,
    output logic        [63:0] o_msi_addr,
    output logic        [15:0] o_msi_data
);

  // Dword indices
  localparam logic [5:0] IDX_ID = 6'd0;
  localparam logic [5:0] IDX_COMMAND = 6'd1;
  localparam logic [5:0] IDX_CLASS = 6'd2;
  localparam logic [5:0] IDX_HEADER = 6'd3;
  localparam logic [5:0] IDX_BUS = 6'd6;
  localparam logic [5:0] IDX_SEC_STATUS = 6'd7;
  localparam logic [5:0] IDX_MEM = 6'd8;
  localparam logic [5:0] IDX_PREF = 6'd9;
  localparam logic [5:0] IDX_PREF_BASE_HI = 6'd10;
  localparam logic [5:0] IDX_PREF_LIMIT_HI = 6'd11;
  localparam logic [5:0] IDX_CAP_PTR = 6'd13;
  localparam logic [5:0] IDX_BRIDGE_CTL = 6'd15;
  localparam logic [5:0] IDX_PCIE_CAP = 6'd16;
  localparam logic [5:0] IDX_DEV_CAP = 6'd17;
  localparam logic [5:0] IDX_DEV_CTL = 6'd18;
  localparam logic [5:0] IDX_LINK_CAP = 6'd19;
  localparam logic [5:0] IDX_LINK_CTL = 6'd20;
  localparam logic [5:0] IDX_LINK_CAP2 = 6'd27;
  localparam logic [5:0] IDX_LINK_CTL2 = 6'd28;
  localparam logic [5:0] IDX_MSI_CTL = 6'd32;
  localparam logic [5:0] IDX_MSI_ADDR = 6'd33;
  localparam logic [5:0] IDX_MSI_ADDR_HI = 6'd34;
  localparam logic [5:0] IDX_MSI_DATA = 6'd35;

  // Capability layout
  localparam logic [7:0] PCIE_CAP_OFFSET = 8'h40;
  localparam logic [7:0] MSI_CAP_OFFSET = 8'h80;
  localparam logic [7:0] CAP_ID_PCIE = 8'h10;
  localparam logic [7:0] CAP_ID_MSI = 8'h05;
  localparam logic [23:0] CLASS_BRIDGE = 24'h060400;
  localparam logic [3:0] PORT_TYPE_UP = 4'h5;
  localparam logic [3:0] PORT_TYPE_DOWN = 4'h6;
  localparam logic [3:0] LINK_SPEED_MAX = 4'h5;
  localparam logic [5:0] LINK_WIDTH_MAX = 6'd16;
  localparam logic [6:0] LINK_SPEEDS = 7'b0011111;
  localparam logic [2:0] MPS_SUPPORTED = 3'b001;
  localparam logic [2:0] MRRS_RESET = 3'b010;

  // Header registers
  logic        mem_en_r;
  logic        bus_master_r;
  logic        parity_resp_r;
  logic        serr_en_r;
  logic        signaled_serr_r;
  logic        parity_r;
  logic [ 7:0] cache_line_r;
  logic [ 7:0] pri_bus_r;
  logic [ 7:0] sec_bus_r;
  logic [ 7:0] sub_bus_r;
  logic        sec_serr_r;
  logic        sec_parity_r;
  logic [11:0] mem_base_r;
  logic [11:0] mem_limit_r;
  logic [11:0] pref_base_r;
  logic [11:0] pref_limit_r;
  logic [31:0] pref_base_hi_r;
  logic [31:0] pref_limit_hi_r;
  logic [ 7:0] int_line_r;
  logic        bridge_parity_r;
  logic        bridge_serr_r;
  logic        sec_reset_r;

  // PCI Express capability registers
  logic [ 3:0] report_en_r;
  logic        relaxed_en_r;
  logic [ 2:0] mps_r;
  logic        no_snoop_en_r;
  logic [ 2:0] mrrs_r;
  logic [ 3:0] dev_status_r;
  logic [ 7:0] power_value_r;
  logic [ 1:0] power_scale_r;
  logic        link_disable_r;
  logic        common_clock_r;
  logic        extended_sync_r;
  logic [ 3:0] target_speed_r;

  // MSI capability registers
  logic        msi_en_r;
  logic [ 2:0] msi_multiple_r;
  logic [29:0] msi_addr_r;
  logic [31:0] msi_addr_hi_r;
  logic [15:0] msi_data_r;

  logic [31:0] wr_mask;
  logic [31:0] wr_bits;
  logic        clear_serr;
  logic        clear_parity;
  logic        clear_sec_serr;
  logic        clear_sec_parity;
  logic [ 3:0] clear_dev_status;
  logic [31:0] rd_command;
  logic [31:0] rd_sec_status;
  logic [31:0] rd_pcie_cap;
  logic [31:0] rd_dev_cap;
  logic [31:0] rd_dev_ctl;
  logic [31:0] rd_link_cap;
  logic [31:0] rd_link_ctl;
  logic [31:0] rd_msi_ctl;
  logic [31:0] rd_bridge_ctl;

  // Expand byte enables
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wr_mask[8*b+:8] = {8{i_wr_be[b]}};
    end
  end

  assign wr_bits          = i_wr_data & wr_mask;

  // Decode write-1-to-clear bits
  assign clear_serr       = i_wr_valid && i_wr_index == IDX_COMMAND && wr_bits[30];
  assign clear_parity     = i_wr_valid && i_wr_index == IDX_COMMAND && wr_bits[31];
  assign clear_sec_serr   = i_wr_valid && i_wr_index == IDX_SEC_STATUS && wr_bits[30];
  assign clear_sec_parity = i_wr_valid && i_wr_index == IDX_SEC_STATUS && wr_bits[31];
  assign clear_dev_status = (i_wr_valid && i_wr_index == IDX_DEV_CTL) ? wr_bits[19:16] : 4'h0;

  // Write the header
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r        <= 1'b0;
      bus_master_r    <= 1'b0;
      parity_resp_r   <= 1'b0;
      serr_en_r       <= 1'b0;
      cache_line_r    <= '0;
      pri_bus_r       <= '0;
      sec_bus_r       <= '0;
      sub_bus_r       <= '0;
      mem_base_r      <= '0;
      mem_limit_r     <= '0;
      pref_base_r     <= '0;
      pref_limit_r    <= '0;
      pref_base_hi_r  <= '0;
      pref_limit_hi_r <= '0;
      int_line_r      <= '0;
      bridge_parity_r <= 1'b0;
      bridge_serr_r   <= 1'b0;
      sec_reset_r     <= 1'b0;
    end else if (i_wr_valid) begin
      case (i_wr_index)
        IDX_COMMAND: begin
          if (i_wr_be[0]) begin
            mem_en_r      <= i_wr_data[1];
            bus_master_r  <= i_wr_data[2];
            parity_resp_r <= i_wr_data[6];
          end
          if (i_wr_be[1]) begin
            serr_en_r <= i_wr_data[8];
          end
        end
        IDX_HEADER: begin
          if (i_wr_be[0]) begin
            cache_line_r <= i_wr_data[7:0];
          end
        end
        IDX_BUS: begin
          if (i_wr_be[0]) begin
            pri_bus_r <= i_wr_data[7:0];
          end
          if (i_wr_be[1]) begin
            sec_bus_r <= i_wr_data[15:8];
          end
          if (i_wr_be[2]) begin
            sub_bus_r <= i_wr_data[23:16];
          end
        end
        IDX_MEM: begin
          mem_base_r <= {
            i_wr_be[1] ? i_wr_data[15:8] : mem_base_r[11:4],
            i_wr_be[0] ? i_wr_data[7:4] : mem_base_r[3:0]
          };
          mem_limit_r <= {
            i_wr_be[3] ? i_wr_data[31:24] : mem_limit_r[11:4],
            i_wr_be[2] ? i_wr_data[23:20] : mem_limit_r[3:0]
          };
        end
        IDX_PREF: begin
          pref_base_r <= {
            i_wr_be[1] ? i_wr_data[15:8] : pref_base_r[11:4],
            i_wr_be[0] ? i_wr_data[7:4] : pref_base_r[3:0]
          };
          pref_limit_r <= {
            i_wr_be[3] ? i_wr_data[31:24] : pref_limit_r[11:4],
            i_wr_be[2] ? i_wr_data[23:20] : pref_limit_r[3:0]
          };
        end
        IDX_PREF_BASE_HI:  pref_base_hi_r <= (pref_base_hi_r & ~wr_mask) | wr_bits;
        IDX_PREF_LIMIT_HI: pref_limit_hi_r <= (pref_limit_hi_r & ~wr_mask) | wr_bits;
        IDX_BRIDGE_CTL: begin
          if (i_wr_be[0]) begin
            int_line_r <= i_wr_data[7:0];
          end
          if (i_wr_be[2]) begin
            bridge_parity_r <= i_wr_data[16];
            bridge_serr_r   <= i_wr_data[17];
            sec_reset_r     <= i_wr_data[22];
          end
        end
        default:           ;
      endcase
    end
  end

  // Write the PCI Express and MSI capabilities
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_en_r     <= '0;
      relaxed_en_r    <= 1'b1;
      mps_r           <= '0;
      no_snoop_en_r   <= 1'b1;
      mrrs_r          <= MRRS_RESET;
      link_disable_r  <= 1'b0;
      common_clock_r  <= 1'b0;
      extended_sync_r <= 1'b0;
      target_speed_r  <= LINK_SPEED_MAX;
      msi_en_r        <= 1'b0;
      msi_multiple_r  <= '0;
      msi_addr_r      <= '0;
      msi_addr_hi_r   <= '0;
      msi_data_r      <= '0;
    end else if (i_wr_valid) begin
      case (i_wr_index)
        IDX_DEV_CTL: begin
          if (i_wr_be[0]) begin
            report_en_r  <= i_wr_data[3:0];
            relaxed_en_r <= i_wr_data[4];
            mps_r        <= i_wr_data[7:5];
          end
          if (i_wr_be[1]) begin
            no_snoop_en_r <= i_wr_data[11];
            mrrs_r        <= i_wr_data[14:12];
          end
        end
        IDX_LINK_CTL: begin
          if (i_wr_be[0]) begin
            link_disable_r  <= i_wr_data[4] && !i_upstream;
            common_clock_r  <= i_wr_data[6];
            extended_sync_r <= i_wr_data[7];
          end
        end
        IDX_LINK_CTL2: begin
          if (i_wr_be[0]) begin
            target_speed_r <= i_wr_data[3:0];
          end
        end
        IDX_MSI_CTL: begin
          if (i_wr_be[2]) begin
            msi_en_r       <= i_wr_data[16];
            msi_multiple_r <= i_wr_data[22:20];
          end
        end
        IDX_MSI_ADDR: msi_addr_r <= (msi_addr_r & ~wr_mask[31:2]) | wr_bits[31:2];
        IDX_MSI_ADDR_HI: msi_addr_hi_r <= (msi_addr_hi_r & ~wr_mask) | wr_bits;
        IDX_MSI_DATA: msi_data_r <= (msi_data_r & ~wr_mask[15:0]) | wr_bits[15:0];
        default: ;
      endcase
    end
  end

  // Set and clear status bits, a set wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      signaled_serr_r <= 1'b0;
      parity_r        <= 1'b0;
      sec_serr_r      <= 1'b0;
      sec_parity_r    <= 1'b0;
      dev_status_r    <= '0;
    end else begin
      signaled_serr_r <= i_set_signaled_serr || (signaled_serr_r && !clear_serr);
      parity_r        <= i_set_parity || (parity_r && !clear_parity);
      sec_serr_r      <= i_set_sec_serr || (sec_serr_r && !clear_sec_serr);
      sec_parity_r    <= i_set_sec_parity || (sec_parity_r && !clear_sec_parity);
      dev_status_r    <= i_set_dev_status | (dev_status_r & ~clear_dev_status);
    end
  end

  // Capture the slot power limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_value_r <= '0;
      power_scale_r <= '0;
    end else if (i_power_valid) begin
      power_value_r <= i_power_limit[7:0];
      power_scale_r <= i_power_limit[9:8];
    end
  end

  // Assemble read values
  always_comb begin
    rd_command         = '0;
    rd_command[1]      = mem_en_r;
    rd_command[2]      = bus_master_r;
    rd_command[6]      = parity_resp_r;
    rd_command[8]      = serr_en_r;
    rd_command[20]     = 1'b1;
    rd_command[30]     = signaled_serr_r;
    rd_command[31]     = parity_r;

    rd_sec_status      = '0;
    rd_sec_status[30]  = sec_serr_r;
    rd_sec_status[31]  = sec_parity_r;

    rd_bridge_ctl      = '0;
    rd_bridge_ctl[7:0] = int_line_r;
    rd_bridge_ctl[16]  = bridge_parity_r;
    rd_bridge_ctl[17]  = bridge_serr_r;
    rd_bridge_ctl[22]  = sec_reset_r;

    rd_pcie_cap        = '0;
    rd_pcie_cap[7:0]   = CAP_ID_PCIE;
    rd_pcie_cap[15:8]  = MSI_CAP_OFFSET;
    rd_pcie_cap[19:16] = 4'h2;
    rd_pcie_cap[23:20] = i_upstream ? PORT_TYPE_UP : PORT_TYPE_DOWN;

    rd_dev_cap         = '0;
    rd_dev_cap[2:0]    = MPS_SUPPORTED;
    rd_dev_cap[15]     = 1'b1;
    rd_dev_cap[25:18]  = i_upstream ? power_value_r : 8'h00;
    rd_dev_cap[27:26]  = i_upstream ? power_scale_r : 2'b00;

    rd_dev_ctl         = '0;
    rd_dev_ctl[3:0]    = report_en_r;
    rd_dev_ctl[4]      = relaxed_en_r;
    rd_dev_ctl[7:5]    = mps_r;
    rd_dev_ctl[11]     = no_snoop_en_r;
    rd_dev_ctl[14:12]  = mrrs_r;
    rd_dev_ctl[19:16]  = dev_status_r;

    rd_link_cap        = '0;
    rd_link_cap[3:0]   = LINK_SPEED_MAX;
    rd_link_cap[9:4]   = LINK_WIDTH_MAX;
    rd_link_cap[20]    = !i_upstream;
    rd_link_cap[22]    = 1'b1;
    rd_link_cap[31:24] = 8'(i_port_id);

    rd_link_ctl        = '0;
    rd_link_ctl[4]     = link_disable_r;
    rd_link_ctl[6]     = common_clock_r;
    rd_link_ctl[7]     = extended_sync_r;
    rd_link_ctl[19:16] = i_link_speed;
    rd_link_ctl[25:20] = i_link_width;
    rd_link_ctl[29]    = i_link_up && !i_upstream;

    rd_msi_ctl         = '0;
    rd_msi_ctl[7:0]    = CAP_ID_MSI;
    rd_msi_ctl[16]     = msi_en_r;
    rd_msi_ctl[22:20]  = msi_multiple_r;
    rd_msi_ctl[23]     = 1'b1;
  end

  // Read one dword
  always_comb begin
    case (i_rd_index)
      IDX_ID: o_rd_data = {DEVICE_ID, VENDOR_ID};
      IDX_COMMAND: o_rd_data = rd_command;
      IDX_CLASS: o_rd_data = {CLASS_BRIDGE, REVISION};
      IDX_HEADER: o_rd_data = {16'h0001, 8'h00, cache_line_r};
      IDX_BUS: o_rd_data = {8'h00, sub_bus_r, sec_bus_r, pri_bus_r};
      IDX_SEC_STATUS: o_rd_data = rd_sec_status;
      IDX_MEM: o_rd_data = {mem_limit_r, 4'h0, mem_base_r, 4'h0};
      IDX_PREF: o_rd_data = {pref_limit_r, 4'h1, pref_base_r, 4'h1};
      IDX_PREF_BASE_HI: o_rd_data = pref_base_hi_r;
      IDX_PREF_LIMIT_HI: o_rd_data = pref_limit_hi_r;
      IDX_CAP_PTR: o_rd_data = {24'h0, PCIE_CAP_OFFSET};
      IDX_BRIDGE_CTL: o_rd_data = rd_bridge_ctl;
      IDX_PCIE_CAP: o_rd_data = rd_pcie_cap;
      IDX_DEV_CAP: o_rd_data = rd_dev_cap;
      IDX_DEV_CTL: o_rd_data = rd_dev_ctl;
      IDX_LINK_CAP: o_rd_data = rd_link_cap;
      IDX_LINK_CTL: o_rd_data = rd_link_ctl;
      IDX_LINK_CAP2: o_rd_data = {24'h0, LINK_SPEEDS, 1'b0};
      IDX_LINK_CTL2: o_rd_data = {28'h0, target_speed_r};
      IDX_MSI_CTL: o_rd_data = rd_msi_ctl;
      IDX_MSI_ADDR: o_rd_data = {msi_addr_r, 2'b00};
      IDX_MSI_ADDR_HI: o_rd_data = msi_addr_hi_r;
      IDX_MSI_DATA: o_rd_data = {16'h0000, msi_data_r};
      default: o_rd_data = '0;
    endcase
  end

  // Drive routing state and enables
  always_comb begin
    o_bridge               = '0;
    o_bridge.pri_bus       = pri_bus_r;
    o_bridge.sec_bus       = sec_bus_r;
    o_bridge.sub_bus       = sub_bus_r;
    o_bridge.mem_base      = mem_base_r;
    o_bridge.mem_limit     = mem_limit_r;
    o_bridge.pref_base     = {pref_base_hi_r, pref_base_r};
    o_bridge.pref_limit    = {pref_limit_hi_r, pref_limit_r};
    o_bridge.mem_en        = mem_en_r;
    o_bridge.bus_master_en = bus_master_r;
    o_bridge.mps           = mps_r;
  end

  assign o_report_en      = report_en_r;
  assign o_serr_en        = serr_en_r;
  assign o_bridge_serr_en = bridge_serr_r;
  assign o_sec_reset      = sec_reset_r;
  assign o_link_disable   = link_disable_r;
  assign o_msi_enable     = msi_en_r;
  assign o_msi_addr       = {msi_addr_hi_r, msi_addr_r, 2'b00};
  assign o_msi_data       = msi_data_r;

endmodule
