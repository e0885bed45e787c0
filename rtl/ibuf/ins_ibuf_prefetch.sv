// Plane reader prefetch slots
module ins_ibuf_prefetch
  import ins_pkg::*;
#(
    parameter  int PREFETCH   = 5,
    parameter  int SOURCES    = 3,
    localparam int SLOT_IDX_W = $clog2(PREFETCH),
    localparam int COUNT_W    = $clog2(PREFETCH + 1),
    localparam int SOURCE_W   = $clog2(SOURCES),
    localparam int ADDR_W     = IBUF_ADDR_W,
    localparam int CELL_IDX_W = NCELLS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cells offered by every allocation source, and the source chosen late in the cycle
    input logic [           1:0] i_source_count[SOURCES],
    input logic                  i_source_bcast[SOURCES],
    input logic [    ADDR_W-1:0] i_source_addr [SOURCES] [2],
    input logic [  SOURCE_W-1:0] i_alloc_source,
    input logic [           1:0] i_alloc_count,
    input logic                  i_alloc_ctx,
    input logic [CELL_IDX_W-1:0] i_alloc_index,
    input logic [    ADDR_W-1:0] i_alloc_addr  [2],
    input logic                  i_alloc_bcast,

    // Two cell buffer read ports from registers, port 0 always the older cell
    output logic [       1:0] o_rd_valid,
    output logic [ADDR_W-1:0] o_rd_addr      [2],
    input  logic [       1:0] i_rd_grant,
    input  logic [       1:0] i_rd_data_valid,
    input  logic [CELL_W-1:0] i_rd_data      [2],

    // Forwarded cells free as their reads are granted
    output logic [       1:0] o_free_valid,
    output logic [ADDR_W-1:0] o_free_addr [2],

    // Head slot, its data from the slot or straight from the read port
    output logic [   COUNT_W-1:0] o_count,
    output logic                  o_head_ctx,
    output logic [CELL_IDX_W-1:0] o_head_index,
    output logic                  o_head_ready,
    output logic [    CELL_W-1:0] o_head_data,
    input  logic                  i_pop
);

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_WAIT = 2'd1,
    SLOT_FLY  = 2'd2,
    SLOT_FULL = 2'd3
  } slot_state_e;

  // A read request: which slot and cell, or none
  typedef struct packed {
    logic                  valid;
    logic [SLOT_IDX_W-1:0] slot;
    logic                  bcast;
    logic [ADDR_W-1:0]     addr;
  } request_t;

  // Slots, filled in any order and sent in order
  slot_state_e                  slot_state_r     [PREFETCH];
  logic                         slot_ctx_r       [PREFETCH];
  logic        [CELL_IDX_W-1:0] slot_index_r     [PREFETCH];
  logic        [    ADDR_W-1:0] slot_addr_r      [PREFETCH];
  logic                         slot_bcast_r     [PREFETCH];
  logic        [    CELL_W-1:0] slot_data_r      [PREFETCH];
  logic        [SLOT_IDX_W-1:0] slot_head_r;
  logic        [SLOT_IDX_W-1:0] slot_tail_r;
  logic        [   COUNT_W-1:0] slot_count_r;

  // Reads
  logic        [SLOT_IDX_W-1:0] issue;
  logic        [   COUNT_W-1:0] unissued;
  request_t                     request_r        [       2];
  request_t                     request_nxt      [       2];
  request_t                     outcome_request  [ SOURCES] [4][2];
  logic        [   COUNT_W-1:0] outcome_unissued [ SOURCES] [4];
  logic        [SLOT_IDX_W-1:0] outcome_issue    [ SOURCES] [4];
  logic        [SLOT_IDX_W-1:0] issue_option_r   [       4];
  logic        [   COUNT_W-1:0] unissued_option_r[       4];
  logic        [           1:0] read_won;
  logic        [           1:0] read_won_r;
  logic        [           1:0] flight_r;
  logic        [SLOT_IDX_W-1:0] flight_slot_r    [       2];
  logic                         head_full;
  logic                         head_arrive;
  logic                         head_arrive_port;

  function automatic logic [SLOT_IDX_W-1:0] slot_at(input logic [SLOT_IDX_W-1:0] base,
                                                    input logic [SLOT_IDX_W:0] step);
    logic [SLOT_IDX_W:0] sum;
    sum = {1'b0, base} + step;
    if (sum >= (SLOT_IDX_W + 1)'(PREFETCH)) begin
      sum = sum - (SLOT_IDX_W + 1)'(PREFETCH);
    end
    return sum[SLOT_IDX_W-1:0];
  endfunction

  // The issue pointer and count are kept for every outcome of last cycle's bank arbitration,
  // and last cycle's read grants select one here, which keeps the late grants off their adders
  assign issue    = issue_option_r[read_won_r];
  assign unissued = unissued_option_r[read_won_r];

  // Choose next cycle's reads: the ungranted ones, then slots not yet presented, oldest
  // first. The requests are registered so that the bank arbitration starts from flops. Every
  // allocation source and every outcome of the bank arbitration is worked out, and the late
  // grants only select one.
  always_comb begin
    request_t held[2];
    int       offered;
    for (int p = 0; p < 2; p++) begin
      read_won[p] = request_r[p].valid && i_rd_grant[p];
    end
    for (int n = 0; n < 2; n++) begin
      held[n] = '0;
      if (int'(unissued) > n) begin
        held[n].valid = 1'b1;
        held[n].slot  = slot_at(issue, (SLOT_IDX_W + 1)'(n));
        held[n].bcast = slot_bcast_r[slot_at(issue, (SLOT_IDX_W + 1)'(n))];
        held[n].addr  = slot_addr_r[slot_at(issue, (SLOT_IDX_W + 1)'(n))];
      end
    end
    offered = (int'(unissued) > 2) ? 2 : int'(unissued);
    for (int src = 0; src < SOURCES; src++) begin
      request_t candidate[4];
      for (int n = 0; n < 4; n++) begin
        candidate[n] = '0;
      end
      candidate[0] = held[0];
      candidate[1] = held[1];
      for (int n = 0; n < 2; n++) begin
        if (n < int'(i_source_count[src])) begin
          candidate[offered+n].valid = 1'b1;
          candidate[offered+n].slot  = slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n));
          candidate[offered+n].bcast = i_source_bcast[src];
          candidate[offered+n].addr  = i_source_addr[src][n];
        end
      end
      for (int outcome = 0; outcome < 4; outcome++) begin
        request_t next[2];
        int       kept;
        int       taken;
        next[0] = '0;
        next[1] = '0;
        kept    = 0;
        for (int p = 0; p < 2; p++) begin
          if (request_r[p].valid && !outcome[p]) begin
            next[kept] = request_r[p];
            kept = kept + 1;
          end
        end
        taken = 0;
        for (int n = 0; n < 4; n++) begin
          if (candidate[n].valid && (kept + taken < 2)) begin
            next[kept+taken] = candidate[n];
            taken = taken + 1;
          end
        end
        outcome_request[src][outcome][0] = next[0];
        outcome_request[src][outcome][1] = next[1];
        outcome_unissued[src][outcome]   = unissued + COUNT_W'(i_source_count[src]) -
                                           COUNT_W'(taken);
        outcome_issue[src][outcome]      = slot_at(issue, (SLOT_IDX_W + 1)'(taken));
      end
    end
    request_nxt[0] = outcome_request[i_alloc_source][read_won][0];
    request_nxt[1] = outcome_request[i_alloc_source][read_won][1];
    for (int p = 0; p < 2; p++) begin
      o_rd_valid[p]   = request_r[p].valid;
      o_rd_addr[p]    = request_r[p].addr;
      o_free_valid[p] = read_won[p] && !request_r[p].bcast;
      o_free_addr[p]  = request_r[p].addr;
    end
  end

  // Show the head slot, taking data that returns in this cycle straight from its port
  always_comb begin
    head_full        = (slot_state_r[slot_head_r] == SLOT_FULL);
    head_arrive      = 1'b0;
    head_arrive_port = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (flight_r[p] && (flight_slot_r[p] == slot_head_r)) begin
        head_arrive      = 1'b1;
        head_arrive_port = 1'(p);
      end
    end
    o_count      = slot_count_r;
    o_head_ctx   = slot_ctx_r[slot_head_r];
    o_head_index = slot_index_r[slot_head_r];
    o_head_ready = (slot_count_r != '0) && (head_full || head_arrive);
    o_head_data  = head_full ? slot_data_r[slot_head_r] : i_rd_data[head_arrive_port];
  end

  // Track the slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < PREFETCH; q++) begin
        slot_state_r[q] <= SLOT_FREE;
      end
      slot_head_r  <= '0;
      slot_tail_r  <= '0;
      slot_count_r <= '0;
      flight_r     <= '0;
      read_won_r   <= '0;
      for (int outcome = 0; outcome < 4; outcome++) begin
        issue_option_r[outcome]    <= '0;
        unissued_option_r[outcome] <= '0;
      end
      request_r[0] <= '0;
      request_r[1] <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        if (n < int'(i_alloc_count)) begin
          slot_state_r[slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n))] <= SLOT_WAIT;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (read_won[p]) begin
          slot_state_r[request_r[p].slot] <= SLOT_FLY;
        end
        if (flight_r[p]) begin
          slot_state_r[flight_slot_r[p]] <= SLOT_FULL;
        end
      end
      if (i_pop) begin
        slot_state_r[slot_head_r] <= SLOT_FREE;
        slot_head_r <= slot_at(slot_head_r, (SLOT_IDX_W + 1)'(1));
      end
      slot_count_r <= slot_count_r + COUNT_W'(i_alloc_count) - COUNT_W'(i_pop);
      slot_tail_r  <= slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(i_alloc_count));
      flight_r     <= read_won;
      read_won_r   <= read_won;
      for (int outcome = 0; outcome < 4; outcome++) begin
        issue_option_r[outcome]    <= outcome_issue[i_alloc_source][outcome];
        unissued_option_r[outcome] <= outcome_unissued[i_alloc_source][outcome];
      end
      request_r[0] <= request_nxt[0];
      request_r[1] <= request_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < 2; n++) begin
      if (n < int'(i_alloc_count)) begin
        slot_ctx_r[slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n))]   <= i_alloc_ctx;
        slot_index_r[slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n))] <= i_alloc_index +
                                                                    CELL_IDX_W'(n);
        slot_addr_r[slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n))]  <= i_alloc_addr[n];
        slot_bcast_r[slot_at(slot_tail_r, (SLOT_IDX_W + 1)'(n))] <= i_alloc_bcast;
      end
    end
    for (int p = 0; p < 2; p++) begin
      flight_slot_r[p] <= request_r[p].slot;
      if (flight_r[p]) begin
        slot_data_r[flight_slot_r[p]] <= i_rd_data[p];
      end
    end
  end

`ifndef SYNTHESIS
  a_unissued_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(unissued) <= int'(slot_count_r));
  a_request_waits0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_r[0].valid |-> (slot_state_r[request_r[0].slot] == SLOT_WAIT));
  a_request_waits1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_r[1].valid |-> (slot_state_r[request_r[1].slot] == SLOT_WAIT));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(slot_count_r) <= PREFETCH);
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(i_alloc_count) <= PREFETCH - int'(slot_count_r));
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_ready);
  a_data_in_flight0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[0] |-> i_rd_data_valid[0]);
  a_data_in_flight1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[1] |-> i_rd_data_valid[1]);
`endif

endmodule
