// Ingress cell chaining and descriptor pairing
module ins_ibuf_write
  import ins_pkg::*;
#(
    parameter  int CHAIN_DEPTH = 12,
    localparam int ADDR_W      = IBUF_ADDR_W,
    localparam int PAIR_FREES  = NUM_SEGS * MAX_TLP_CELLS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cells and descriptors from ins_rx
    input rx_cell_t i_cell[CELLS_PER_BEAT],
    input rx_desc_t i_desc[      NUM_SEGS],

    // Addresses allocated by the cell buffer
    input logic [ADDR_W-1:0] i_wr_addr[CELLS_PER_BEAT],

    // Paired TLPs, lane 0 first
    output logic     [NUM_SEGS-1:0] o_pair_valid,
    output rx_desc_t                o_pair_desc [NUM_SEGS],
    output logic     [  ADDR_W-1:0] o_pair_id   [NUM_SEGS],
    output logic     [MAX_TLP_CELLS-1:0][ADDR_W-1:0] o_pair_cells[NUM_SEGS],

    // Cells freed at pairing: all of a dropped TLP, all but the first of a local one
    output logic [PAIR_FREES-1:0] o_free_valid,
    output logic [ADDR_W-1:0] o_free_addr[PAIR_FREES]
);

  localparam int COUNT_W = NCELLS_W;
  localparam int CHAIN_W = MAX_TLP_CELLS * ADDR_W + COUNT_W;
  localparam int CHAIN_CNT_W = $clog2(CHAIN_DEPTH + 1);

  typedef struct packed {
    logic [COUNT_W-1:0]                   count;
    logic [MAX_TLP_CELLS-1:0][ADDR_W-1:0] cells;
  } chain_t;

  // Cells written last cycle: flags and addresses
  logic     [CELLS_PER_BEAT-1:0] seen_valid_r;
  logic     [CELLS_PER_BEAT-1:0] seen_first_r;
  logic     [CELLS_PER_BEAT-1:0] seen_last_r;
  logic     [     ADDR_W-1:0] seen_addr_r     [CELLS_PER_BEAT];

  // Place of each lane's cell, decoded as the cells are written
  localparam int POS_W = 4;
  logic     [          POS_W-1:0] lane_pos_nxt    [CELLS_PER_BEAT];
  logic     [CELLS_PER_BEAT-1:0] lane_cont_nxt;
  logic     [          1:0] lane_ends_nxt   [CELLS_PER_BEAT];
  logic     [CELLS_PER_BEAT-1:0] lane_closed_nxt;
  logic     [CELLS_PER_BEAT-1:0] lane_open_nxt;
  logic     [          POS_W-1:0] lane_pos        [CELLS_PER_BEAT];
  logic     [CELLS_PER_BEAT-1:0] lane_cont;
  logic     [          1:0] lane_ends       [CELLS_PER_BEAT];
  logic     [CELLS_PER_BEAT-1:0] lane_closed;
  logic     [CELLS_PER_BEAT-1:0] lane_open;

  // TLP being written
  logic                       open_r;
  logic                       open_nxt;
  chain_t                     build_r;
  chain_t                     build_nxt;

  // Finished chains waiting for their descriptors
  logic     [            1:0] chain_done;
  logic     [            1:0] chain_push;
  logic     [            1:0] fifo_pops;
  logic     [            1:0] new_pops;
  logic     [    CHAIN_W-1:0] chain_in        [       2];
  logic     [    CHAIN_W-1:0] chain_out       [       2];
  logic     [            1:0] chain_pop_count;
  logic     [CHAIN_CNT_W-1:0] chain_count;
  chain_t                     chain_head      [       2];

  // Descriptors, one cycle late
  rx_desc_t                   desc_r          [NUM_SEGS];
  rx_desc_t                   desc_pack       [NUM_SEGS];
  logic     [   NUM_SEGS-1:0] desc_valid;

  // Register the cells written this cycle. Chains are built a cycle later, off the port,
  // and a chain that its descriptor is waiting for is taken straight from the builder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_valid_r <= '0;
    end else begin
      for (int w = 0; w < CELLS_PER_BEAT; w++) begin
        seen_valid_r[w] <= i_cell[w].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      seen_first_r[w] <= i_cell[w].first;
      seen_last_r[w]  <= i_cell[w].last;
      seen_addr_r[w]  <= i_wr_addr[w];
    end
  end

  // Work out each lane's place as the cells are written, from their flags and the TLP left
  // open by the beat before: its position in its TLP, whether that TLP was open before the
  // beat, and which chain it closes, if any. The chains are then closed next cycle by
  // address muxes alone, because the addresses arrive late. A first cell without a last
  // before it starts a new group, and the older cells are dropped.
  always_comb begin
    logic [2:0] lane_group[CELLS_PER_BEAT];
    logic [2:0] open_group;
    int         run;
    int         ends;
    int         group;
    logic       cont;
    logic       fresh;
    run   = int'(build_nxt.count);
    cont  = open_nxt;
    ends  = 0;
    group = 0;
    fresh = 1'b0;
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      lane_pos_nxt[w]  = '0;
      lane_cont_nxt[w] = 1'b0;
      lane_ends_nxt[w] = 2'(ends);
      lane_group[w]    = 3'(group);
      if (i_cell[w].valid) begin
        if (i_cell[w].first) begin
          run  = 0;
          cont = 1'b0;
          if (!fresh) begin
            group = group + 1;
          end
        end
        fresh            = 1'b0;
        lane_pos_nxt[w]  = POS_W'(run);
        lane_cont_nxt[w] = cont;
        lane_group[w]    = 3'(group);
        run = run + 1;
        if (i_cell[w].last) begin
          run   = 0;
          cont  = 1'b0;
          ends  = ends + 1;
          group = group + 1;
          fresh = 1'b1;
        end
      end
    end
    open_group = 3'(group);
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      lane_closed_nxt[w] = 1'b0;
      for (int x = w; x < CELLS_PER_BEAT; x++) begin
        if (i_cell[x].valid && i_cell[x].last && (lane_group[x] == lane_group[w])) begin
          lane_closed_nxt[w] = 1'b1;
        end
      end
      lane_open_nxt[w] = i_cell[w].valid && (lane_group[w] == open_group);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < CELLS_PER_BEAT; w++) begin
        lane_pos[w]  <= '0;
        lane_ends[w] <= '0;
      end
      lane_cont   <= '0;
      lane_closed <= '0;
      lane_open   <= '0;
    end else begin
      lane_pos    <= lane_pos_nxt;
      lane_ends   <= lane_ends_nxt;
      lane_cont   <= lane_cont_nxt;
      lane_closed <= lane_closed_nxt;
      lane_open   <= lane_open_nxt;
    end
  end

  // Close up to two chains and carry the open one, each cell address picked by position
  always_comb begin
    logic [1:0] closed_cont;
    logic       open_cont;
    chain_done  = '0;
    closed_cont = '0;
    open_cont   = open_r;
    chain_in[0] = '0;
    chain_in[1] = '0;
    build_nxt   = '0;
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      if (seen_valid_r[w] && lane_closed[w] && (lane_ends[w] < 2'd2)) begin
        if (seen_last_r[w]) begin
          chain_done[lane_ends[w][0]] = 1'b1;
        end
        if (lane_cont[w]) begin
          closed_cont[lane_ends[w][0]] = 1'b1;
        end
      end
      if (seen_valid_r[w] && (seen_first_r[w] || seen_last_r[w])) begin
        open_cont = 1'b0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      chain_t chain;
      chain = closed_cont[k] ? build_r : '0;
      for (int w = 0; w < CELLS_PER_BEAT; w++) begin
        if (seen_valid_r[w] && lane_closed[w] && (lane_ends[w] == 2'(k))) begin
          if (int'(lane_pos[w]) < MAX_TLP_CELLS) begin
            chain.cells[lane_pos[w]] = seen_addr_r[w];
          end
          if (seen_last_r[w]) begin
            chain.count = (int'(lane_pos[w]) < MAX_TLP_CELLS) ? COUNT_W'(lane_pos[w] + 1'b1) :
                          COUNT_W'(MAX_TLP_CELLS);
          end
        end
      end
      chain_in[k] = chain;
    end
    build_nxt = open_cont ? build_r : '0;
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      if (lane_open[w]) begin
        if (int'(lane_pos[w]) < MAX_TLP_CELLS) begin
          build_nxt.cells[lane_pos[w]] = seen_addr_r[w];
          build_nxt.count              = COUNT_W'(lane_pos[w] + 1'b1);
        end else begin
          build_nxt.count = COUNT_W'(MAX_TLP_CELLS);
        end
      end
    end
    open_nxt = open_r;
    for (int w = 0; w < CELLS_PER_BEAT; w++) begin
      if (seen_valid_r[w]) begin
        open_nxt = !seen_last_r[w];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      build_r <= '0;
    end else begin
      open_r  <= open_nxt;
      build_r <= build_nxt;
    end
  end

  ins_ibuf_fifo2 #(
      .WIDTH(CHAIN_W),
      .DEPTH(CHAIN_DEPTH)
  ) u_chains (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (chain_push),
      .i_data     (chain_in),
      .i_pop_count(fifo_pops),
      .o_data     (chain_out),
      .o_count    (chain_count)
  );

  // Take chains from the FIFO first, then the ones finished this cycle
  always_comb begin
    int stored;
    stored        = (int'(chain_count) > 2) ? 2 : int'(chain_count);
    fifo_pops     = (int'(chain_pop_count) > stored) ? 2'(stored) : chain_pop_count;
    new_pops      = chain_pop_count - fifo_pops;
    chain_head[0] = (stored >= 1) ? chain_t'(chain_out[0]) : chain_t'(chain_in[0]);
    chain_head[1] = (stored >= 2) ? chain_t'(chain_out[1]) :
                    (stored == 1) ? chain_t'(chain_in[0]) : chain_t'(chain_in[1]);
    for (int i = 0; i < 2; i++) begin
      chain_push[i] = chain_done[i] && (i >= int'(new_pops));
    end
  end

  // Register descriptors so that their chains are always built first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NUM_SEGS; d++) begin
        desc_r[d] <= '0;
      end
    end else begin
      desc_r <= i_desc;
    end
  end

  // Pack descriptors from lane 0
  always_comb begin
    desc_pack[0] = desc_r[0].valid ? desc_r[0] : desc_r[1];
    desc_pack[1] = desc_r[1];
    desc_valid = {desc_r[0].valid && desc_r[1].valid, desc_r[0].valid || desc_r[1].valid};
    chain_pop_count = 2'(desc_valid[0]) + 2'(desc_valid[1]);
  end

  // Pair descriptors with chains and free what is not kept
  always_comb begin
    o_free_valid = '0;
    for (int p = 0; p < NUM_SEGS; p++) begin
      o_pair_valid[p] = desc_valid[p];
      o_pair_desc[p]  = desc_pack[p];
      o_pair_id[p]    = chain_head[p].cells[0];
      o_pair_cells[p] = chain_head[p].cells;
      for (int c = 0; c < MAX_TLP_CELLS; c++) begin
        o_free_addr[p*MAX_TLP_CELLS+c] = chain_head[p].cells[c];
        if (desc_valid[p] && (c < int'(chain_head[p].count))) begin
          if (desc_pack[p].action == ACT_DROP) begin
            o_free_valid[p*MAX_TLP_CELLS+c] = 1'b1;
          end else if ((desc_pack[p].action == ACT_LOCAL || desc_pack[p].action == ACT_UR) && c > 0) begin
            o_free_valid[p*MAX_TLP_CELLS+c] = 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Cell stream
  a_at_most_two_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {i_cell[0].valid && i_cell[0].last, i_cell[1].valid && i_cell[1].last,
                i_cell[2].valid && i_cell[2].last, i_cell[3].valid && i_cell[3].last}
  ) <= 2);
  for (genvar w = 0; w < CELLS_PER_BEAT; w++) begin : g_cell_checks
    a_continuation_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (seen_valid_r[w] && !seen_first_r[w] && (w == 0)) |-> open_r);
  end

  // Pairing. A dropped TLP may have been cut short, and its chain decides what is freed.
  a_chain_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(chain_pop_count) <= int'(chain_count) + int'(chain_done[0]) + int'(chain_done[1]));
  a_ncells_match0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (desc_valid[0] && desc_pack[0].action != ACT_DROP) |->
        (desc_pack[0].ncells == chain_head[0].count));
  a_ncells_match1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (desc_valid[1] && desc_pack[1].action != ACT_DROP) |->
        (desc_pack[1].ncells == chain_head[1].count));
`endif

endmodule
