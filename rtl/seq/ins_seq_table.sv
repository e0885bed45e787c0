// Tag table in two banks by tag parity
module ins_seq_table #(
    parameter  int WIDTH      = 32,
    parameter  int RAM_W      = WIDTH,
    parameter  int TAGS       = 384,
    parameter  int TAG_W      = 9,
    parameter  int COPIES     = 1,
    parameter  int SLOTS      = 0,
    localparam int SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int BANK_DEPTH = (TAGS + 1) / 2,
    localparam int INDEX_W    = TAG_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes, landing a cycle after they are written. The two writes of a cycle must name
    // different banks. With slots, lane l writes only on bank i_wbank[l] and holds a write
    // that lies on the other bank in its slot until the slot's next turn.
    input logic [      1:0] i_we,
    input logic [TAG_W-1:0] i_waddr[2],
    input logic [WIDTH-1:0] i_wdata[2],
    input logic [      1:0] i_wturn,
    input logic [SLOT_W-1:0] i_wslot[2],
    input logic [      1:0] i_wbank,

    // Held writes that are no longer needed
    input logic [       1:0] i_drop,
    input logic [SLOT_W-1:0] i_drop_slot[2],
    input logic [ TAG_W-1:0] i_drop_addr[2],

    // Reads, data one cycle later. With one copy the two reads must name different banks.
    input  logic [       1:0] i_re,
    input  logic [ TAG_W-1:0] i_raddr[2],
    input  logic [SLOT_W-1:0] i_rslot[2],
    output logic [ WIDTH-1:0] o_rdata[2]
);

  localparam bit HOLD = SLOTS > 0;
  localparam int HOLD_SLOTS = HOLD ? SLOTS : 1;
  localparam int SLOT_SPAN = 1 << SLOT_W;

  // Read j uses copy j when there are two
  function automatic int copy_of(input int j);
    return (COPIES > 1) ? j : 0;
  endfunction

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    logic [WIDTH-1:0]   data;
  } stage_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] addr;
    logic [WIDTH-1:0] data;
  } held_t;

  stage_t                     stage_r     [2];
  logic     [      RAM_W-1:0] ram_rdata   [COPIES] [2];
  logic     [            1:0] bank_re     [COPIES];
  logic     [    INDEX_W-1:0] bank_raddr  [COPIES] [2];
  logic     [            1:0] rd_bank_r;
  logic     [            1:0] fwd_hit_r;
  logic     [      WIDTH-1:0] fwd_data_r  [2];
  logic     [            1:0] fwd_hit;
  logic     [      WIDTH-1:0] fwd_data    [2];

  held_t                      held_r      [HOLD_SLOTS];
  held_t                      held_at     [SLOT_SPAN];
  // A table without slots uses none of these but in its assertions
  /* verilator lint_off UNUSEDSIGNAL */
  held_t                      lane_held   [2];
  logic     [            1:0] drop_hit;
  logic     [            1:0] keep_old;
  /* verilator lint_on UNUSEDSIGNAL */
  held_t                      lane_keep   [2];
  logic     [            1:0] lane_we;
  logic     [      TAG_W-1:0] lane_waddr  [2];
  logic     [      WIDTH-1:0] lane_wdata  [2];
  logic     [            1:0] held_hit;
  logic     [            1:0] held_hit_r;
  logic     [      WIDTH-1:0] held_data_r [2];

  logic [1:0] wbank;
  logic [1:0] rbank;
  logic [INDEX_W-1:0] windex[2];
  logic [INDEX_W-1:0] rindex[2];

  // Read the slots through a power-of-two span, whose spare entries are empty
  always_comb begin
    for (int s = 0; s < SLOT_SPAN; s++) begin
      held_at[s] = (HOLD && s < SLOTS) ? held_r[HOLD ? s % HOLD_SLOTS : 0] : '0;
    end
  end

  // Find held writes that their stream no longer needs
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [SLOT_W-1:0] slot;
      slot        = HOLD ? i_drop_slot[k] : '0;
      drop_hit[k] = HOLD && i_drop[k] && held_at[slot].valid && (held_at[slot].addr == i_drop_addr[k]);
    end
  end

  // Write, on the lane's own bank, whichever of the held write and the new one lies there, and
  // hold the other. A drop of this cycle is left out, which keeps it off this path: a dropped
  // write may still be written, because its tag is not yet free, and is cleared if held.
  function automatic void resolve(input logic l, input held_t held, output logic we,
                                  output logic [TAG_W-1:0] addr, output logic [WIDTH-1:0] data,
                                  output held_t keep, output logic keep_held);
    held_t incoming;
    incoming = '{valid: i_we[l], addr: i_waddr[l], data: i_wdata[l]};
    if (!HOLD) begin
      we   = i_we[l];
      addr = i_waddr[l];
      data = i_wdata[l];
      keep = '0;
      keep_held = 1'b0;
    end else if (held.valid && held.addr[0] == i_wbank[l]) begin
      we   = i_wturn[l];
      addr = held.addr;
      data = held.data;
      keep = incoming;
      keep_held = 1'b0;
    end else begin
      we   = i_wturn[l] && incoming.valid && incoming.addr[0] == i_wbank[l];
      addr = incoming.addr;
      data = incoming.data;
      keep_held = !(incoming.valid && incoming.addr[0] != i_wbank[l]);
      keep = keep_held ? held : incoming;
    end
  endfunction

  // Resolve lane 0 first, because lane 1 of the same slot takes what lane 0 left held
  always_comb begin
    logic chain;
    logic keep_held[2];
    chain        = i_wturn[0] && i_wslot[0] == i_wslot[1];
    lane_held[0] = held_at[HOLD ? i_wslot[0] : '0];
    resolve(1'b0, lane_held[0], lane_we[0], lane_waddr[0], lane_wdata[0], lane_keep[0],
            keep_held[0]);
    keep_old[0]  = keep_held[0];
    lane_held[1] = chain ? lane_keep[0] : held_at[HOLD ? i_wslot[1] : '0];
    resolve(1'b1, lane_held[1], lane_we[1], lane_waddr[1], lane_wdata[1], lane_keep[1],
            keep_held[1]);
    keep_old[1]  = keep_held[1] && (!chain || keep_old[0]);
  end

  if (HOLD) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int s = 0; s < SLOTS; s++) begin
          held_r[s].valid <= 1'b0;
        end
      end else begin
        for (int s = 0; s < SLOTS; s++) begin
          logic dropped;
          dropped = 1'b0;
          for (int k = 0; k < 2; k++) begin
            if (drop_hit[k] && i_drop_slot[k] == SLOT_W'(s)) begin
              dropped = 1'b1;
            end
          end
          if (dropped) begin
            held_r[s].valid <= 1'b0;
          end
          for (int l = 0; l < 2; l++) begin
            if (i_wturn[l] && i_wslot[l] == SLOT_W'(s)) begin
              held_r[s]       <= lane_keep[l];
              held_r[s].valid <= lane_keep[l].valid && !(dropped && keep_old[l]);
            end
          end
        end
      end
    end
  end else begin : g_no_hold
    assign held_r[0] = '0;
  end

  // Split each tag into its bank and its word in the bank
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      wbank[l]  = lane_waddr[l][0];
      windex[l] = lane_waddr[l][TAG_W-1:1];
      rbank[l]  = i_raddr[l][0];
      rindex[l] = i_raddr[l][TAG_W-1:1];
    end
  end

  // Register each write in the stage of its bank, from which it lands in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        stage_r[b].valid <= 1'b0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        stage_r[b].valid <= 1'b0;
        for (int l = 0; l < 2; l++) begin
          if (lane_we[l] && wbank[l] == 1'(b)) begin
            stage_r[b] <= '{valid: 1'b1, index: windex[l], data: lane_wdata[l]};
          end
        end
      end
    end
  end

  // Route each read to its bank, on its own copy when there are two
  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      bank_re[c] = '0;
      for (int b = 0; b < 2; b++) begin
        bank_raddr[c][b] = '0;
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (i_re[j]) begin
        bank_re[copy_of(j)][rbank[j]]    = 1'b1;
        bank_raddr[copy_of(j)][rbank[j]] = rindex[j];
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic [RAM_W-1:0] ram_wdata;
      assign ram_wdata = RAM_W'(stage_r[b].data);
      ins_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(RAM_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (bank_re[c][b]),
          .i_raddr(bank_raddr[c][b]),
          .o_rdata(ram_rdata[c][b]),
          .i_we   (stage_r[b].valid),
          .i_waddr(stage_r[b].index),
          .i_wdata(ram_wdata)
      );
    end
  end

  // Take a read forward from the write stage of its bank, because the RAM holds the word
  // only once the write has landed, and from the write held in the reader's own slot. Each
  // is a single compare.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic              b;
      logic [SLOT_W-1:0] slot;
      b           = rbank[j];
      fwd_hit[j]  = stage_r[b].valid && stage_r[b].index == rindex[j];
      fwd_data[j] = stage_r[b].data;
      slot        = HOLD ? i_rslot[j] : '0;
      held_hit[j] = HOLD && held_at[slot].valid && (held_at[slot].addr == i_raddr[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 2; j++) begin
      if (i_re[j]) begin
        rd_bank_r[j]   <= rbank[j];
        fwd_hit_r[j]   <= fwd_hit[j];
        fwd_data_r[j]  <= fwd_data[j];
        held_hit_r[j]  <= held_hit[j];
        held_data_r[j] <= held_at[HOLD ? i_rslot[j] : '0].data;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      if (held_hit_r[j]) begin
        o_rdata[j] = held_data_r[j];
      end else if (fwd_hit_r[j]) begin
        o_rdata[j] = fwd_data_r[j];
      end else begin
        o_rdata[j] = WIDTH'(ram_rdata[copy_of(j)][rd_bank_r[j]]);
      end
    end
  end

`ifndef SYNTHESIS
  a_one_write_a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_we[0] && lane_we[1]) |-> (wbank[0] != wbank[1]));
  a_lanes_distinct_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_we[0] && lane_we[1]) |-> (lane_waddr[0] != lane_waddr[1]));
  if (COPIES == 1) begin : g_one_copy
    a_reads_distinct_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_re[0] && i_re[1]) |-> (rbank[0] != rbank[1]));
  end
  a_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((!lane_we[0] || int'(lane_waddr[0]) < TAGS) && (!lane_we[1] || int'(lane_waddr[1]) < TAGS) &&
     (!i_re[0] || int'(i_raddr[0]) < TAGS) && (!i_re[1] || int'(i_raddr[1]) < TAGS)));
  if (HOLD) begin : g_hold_check
    // A held write and a new one of the same slot always lie on different banks, so one of
    // them is written and the other held, and no held write is ever replaced unwritten
    for (genvar l = 0; l < 2; l++) begin : g_lane
      a_held_not_overwritten :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_wturn[l] && i_we[l] && lane_held[l].valid) |->
        (lane_held[l].addr[0] != i_waddr[l][0]));
      a_new_write_has_turn :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we[l] |-> i_wturn[l]);
      a_slot_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_wturn[l] || int'(i_wslot[l]) < SLOTS) && (!i_re[l] || int'(i_rslot[l]) < SLOTS) &&
        (!i_drop[l] || int'(i_drop_slot[l]) < SLOTS));
    end
    a_turn_banks_differ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wturn[0] && i_wturn[1]) |-> (i_wbank[0] != i_wbank[1]));
  end
`endif

endmodule
