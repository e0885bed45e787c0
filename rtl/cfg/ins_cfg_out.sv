// Generated TLP slots
module ins_cfg_out
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS = MAX_PORTS,
    localparam int IDX_W     = $clog2(NUM_PORTS),
    localparam int SLOT_W    = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port roles, links and bridges
    input logic [NUM_PORTS-1:0] i_upstream,
    input logic [NUM_PORTS-1:0] i_link_up,
    input logic [         15:0] i_bridge_id  [NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_msi_allowed,
    input logic [         63:0] i_msi_addr   [NUM_PORTS],
    input logic [         15:0] i_msi_data   [NUM_PORTS],
    input logic                 i_event_msi,

    // Completion slots, reserved at arbitration and filled by the access stage
    input  logic                 i_reserve_any,
    input  logic [    IDX_W-1:0] i_reserve_dest,
    input  logic                 i_done,
    input  logic [    IDX_W-1:0] i_done_dest,
    input  logic                 i_done_keep,
    input  logic [   SLOT_W-1:0] i_cpl_tlp,
    input  logic [          3:0] i_cpl_dwords,
    output logic [NUM_PORTS-1:0] o_slot_busy,

    // Messages for the posted slot
    input  logic             i_msg_valid,
    input  logic [IDX_W-1:0] i_msg_port,
    input  logic [      1:0] i_msg_severity,
    output logic             o_msg_take,

    // Generated TLPs to every ins_tx
    output local_tlp_t                 o_local_tlp      [NUM_PORTS],
    input  logic       [NUM_PORTS-1:0] i_local_tlp_ready
);

  localparam int POST_W = 160;
  localparam logic [4:0] TYPE_MSG_ROOT = 5'b10000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [31:0] MSI_DW0_3DW = 32'h4000_0001;
  localparam logic [31:0] MSI_DW0_4DW = 32'h6000_0001;
  localparam logic [7:0] CODE_ERR_COR = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL = 8'h33;

  // Completion slots
  logic [NUM_PORTS-1:0] slot_valid_r;
  logic [NUM_PORTS-1:0] slot_pending_r;
  logic [   SLOT_W-1:0] slot_data_r    [NUM_PORTS];
  logic [          3:0] slot_dwords_r  [NUM_PORTS];
  logic [NUM_PORTS-1:0] slot_taken;

  // Posted slot
  logic                 post_valid_r;
  logic [   POST_W-1:0] post_data_r;
  logic [          3:0] post_dwords_r;
  logic [NUM_PORTS-1:0] link_up_r;
  logic [NUM_PORTS-1:0] msi_pending_r;
  logic [NUM_PORTS-1:0] msi_grant;
  logic                 msi_any;
  logic                 msi_take;
  logic                 msg_take;
  logic [    IDX_W-1:0] msi_port;
  logic [         63:0] msi_target;
  logic [         31:0] msi_payload;
  logic                 post_taken;
  logic                 hold_cpl_r;
  logic [NUM_PORTS-1:0] present_post;

  // Fill the completion slots
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    logic fill;
    logic reserve;
    assign fill = i_done && i_done_dest == IDX_W'($unsigned(p)) && i_done_keep;
    assign reserve = i_reserve_any && i_reserve_dest == IDX_W'($unsigned(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_valid_r[p]   <= 1'b0;
        slot_pending_r[p] <= 1'b0;
      end else begin
        if (reserve) begin
          slot_pending_r[p] <= 1'b1;
        end else if (i_done && i_done_dest == IDX_W'($unsigned(p))) begin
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
        slot_data_r[p]   <= i_cpl_tlp;
        slot_dwords_r[p] <= i_cpl_dwords;
      end
    end
  end

  // Raise MSI for switch events on the upstream bridge and link changes below it
  always_ff @(posedge i_clk) begin
    link_up_r <= i_link_up;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_pending_r <= '0;
    end else begin
      msi_pending_r <= ((msi_pending_r & ~(msi_take ? msi_grant : '0)) |
                        (i_upstream & {NUM_PORTS{i_event_msi}}) |
                        (~i_upstream & (i_link_up ^ link_up_r))) & i_msi_allowed;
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

  assign msi_target = i_msi_addr[msi_port];
  assign msi_payload = {i_msi_data[msi_port][7:0], i_msi_data[msi_port][15:8], 16'h0000};

  // Fill the posted slot with an error message or an MSI, in that order
  assign msg_take = i_msg_valid && !post_valid_r;
  assign msi_take = msi_any && !post_valid_r && !i_msg_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= 1'b0;
    end else if (msg_take || msi_take) begin
      post_valid_r <= 1'b1;
    end else if (post_taken) begin
      post_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (msg_take) begin
      post_dwords_r <= 4'd4;
      post_data_r <= {
        96'h0,
        i_bridge_id[i_msg_port],
        8'h00,
        (i_msg_severity == 2'd2) ? CODE_ERR_FATAL : (i_msg_severity == 2'd1) ? CODE_ERR_NONFATAL :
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
          32'h0, msi_payload, msi_target[31:0], i_bridge_id[msi_port], 16'h000F, MSI_DW0_3DW
        };
      end else begin
        post_dwords_r <= 4'd5;
        post_data_r <= {
          msi_payload,
          msi_target[31:0],
          msi_target[63:32],
          i_bridge_id[msi_port],
          16'h000F,
          MSI_DW0_4DW
        };
      end
    end
  end

  // Present generated TLPs, keeping a presented completion until it is taken
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      present_post[p] = i_upstream[p] && post_valid_r && !(hold_cpl_r && slot_valid_r[p]);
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
      hold_cpl_r <= |(i_upstream & slot_valid_r & ~present_post & ~i_local_tlp_ready);
    end
  end

  assign o_slot_busy = slot_valid_r | slot_pending_r;
  assign o_msg_take  = msg_take;

`ifndef SYNTHESIS
  a_slot_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_done && i_done_keep) |-> !slot_valid_r[i_done_dest]);
  a_post_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (msg_take || msi_take) |-> !post_valid_r);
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
`endif

endmodule
