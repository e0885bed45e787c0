// Receive cell packing
module ins_rx_pack
  import ins_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One beat's cells after framing
    input logic                      i_beat,
    input logic                      i_close,
    input logic                      i_hold,
    input logic [      NUM_SEGS-1:0] i_start,
    input logic [      NUM_SEGS-1:0] i_rewrite,
    input logic [CELLS_PER_BEAT-1:0] i_cell_wr,
    input logic [CELLS_PER_BEAT-1:0] i_cell_first,
    input logic [CELLS_PER_BEAT-1:0] i_cell_last,
    input logic [        BEAT_W-1:0] i_data,

    // Cells to ins_ibuf
    output rx_cell_t o_cell[CELLS_PER_BEAT]
);

  localparam int CARRY_DEPTH = 2;
  localparam int NUM_SLOTS = CARRY_DEPTH + CELLS_PER_BEAT;

  logic     [   CARRY_DEPTH-1:0] carry_valid_r;
  logic     [   CARRY_DEPTH-1:0] carry_held_r;
  rx_cell_t                      carry_cell_r  [   CARRY_DEPTH];
  logic     [CELLS_PER_BEAT-1:0] cell_valid_r;
  logic     [CELLS_PER_BEAT-1:0] cell_first_r;
  logic     [CELLS_PER_BEAT-1:0] cell_last_r;
  logic     [        CELL_W-1:0] cell_data_r   [CELLS_PER_BEAT];

  for (genvar l = 0; l < CELLS_PER_BEAT; l++) begin : g_cell_out
    assign o_cell[l].valid = cell_valid_r[l];
    assign o_cell[l].first = cell_first_r[l];
    assign o_cell[l].last  = cell_last_r[l];
    assign o_cell[l].data  = cell_data_r[l];
  end

  rx_cell_t                   slot            [     NUM_SLOTS];
  logic     [  NUM_SLOTS-1:0] slot_ready;
  logic     [  NUM_SLOTS-1:0] slot_held;
  logic     [  NUM_SLOTS-1:0] slot_emit;
  logic     [  NUM_SLOTS-1:0] slot_keep;
  logic     [            2:0] slot_pos        [     NUM_SLOTS];
  logic     [            2:0] keep_pos        [     NUM_SLOTS];
  rx_cell_t                   cell_nxt        [CELLS_PER_BEAT];
  logic     [CARRY_DEPTH-1:0] carry_valid_nxt;
  logic     [CARRY_DEPTH-1:0] carry_held_nxt;
  rx_cell_t                   carry_cell_nxt  [   CARRY_DEPTH];
  logic                       release_carry;
  logic     [            2:0] keep_count;

  assign release_carry = i_beat || i_close;

  always_comb begin
    logic [2:0] emitted;
    logic [1:0] ends;

    // Gather waiting cells, then the beat's cells
    for (int k = 0; k < CARRY_DEPTH; k++) begin
      slot[k]       = carry_cell_r[k];
      slot[k].last  = carry_cell_r[k].last || (carry_held_r[k] && i_close);
      slot_held[k]  = carry_valid_r[k] && carry_held_r[k] && !release_carry;
      slot_ready[k] = carry_valid_r[k] && !slot_held[k];
    end
    for (int c = 0; c < CELLS_PER_BEAT; c++) begin
      slot[CARRY_DEPTH+c].valid = 1'b1;
      slot[CARRY_DEPTH+c].first = i_cell_first[c];
      slot[CARRY_DEPTH+c].last  = i_cell_last[c];
      slot[CARRY_DEPTH+c].data  = i_data[CELL_W*c+:CELL_W];
      slot_held[CARRY_DEPTH+c]  = i_cell_wr[c] && (c == CELLS_PER_BEAT - 1) && i_hold;
      slot_ready[CARRY_DEPTH+c] = i_cell_wr[c] && !slot_held[CARRY_DEPTH+c];
    end

    // Apply the Type 1 to Type 0 rewrite to header cells
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (i_start[s] && i_rewrite[s]) begin
        slot[CARRY_DEPTH+2*s].data[24] = 1'b0;
      end
    end

    // Emit the oldest ready cells
    emitted    = '0;
    ends       = '0;
    keep_count = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_pos[i]  = emitted;
      slot_emit[i] = slot_ready[i] && (emitted < 3'd4) && (ends < 2'd2);
      slot_keep[i] = (slot_ready[i] && !slot_emit[i]) || slot_held[i];
      keep_pos[i]  = keep_count;
      emitted      = emitted + 3'(slot_emit[i]);
      ends         = ends + 2'(slot_emit[i] && slot[i].last);
      keep_count   = keep_count + 3'(slot_keep[i]);
    end

    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      cell_nxt[l] = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (slot_emit[i] && slot_pos[i] == 3'(unsigned'(l))) begin
          cell_nxt[l] = slot[i];
        end
      end
    end

    // Keep the rest in order
    for (int k = 0; k < CARRY_DEPTH; k++) begin
      carry_valid_nxt[k] = 1'b0;
      carry_held_nxt[k]  = 1'b0;
      carry_cell_nxt[k]  = carry_cell_r[k];
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (slot_keep[i] && keep_pos[i] == 3'(unsigned'(k))) begin
          carry_valid_nxt[k] = 1'b1;
          carry_held_nxt[k]  = slot_held[i];
          carry_cell_nxt[k]  = slot[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_valid_r <= '0;
      carry_held_r  <= '0;
      cell_valid_r  <= '0;
      cell_first_r  <= '0;
      cell_last_r   <= '0;
    end else begin
      carry_valid_r <= carry_valid_nxt;
      carry_held_r  <= carry_held_nxt;
      for (int l = 0; l < CELLS_PER_BEAT; l++) begin
        cell_valid_r[l] <= cell_nxt[l].valid;
        cell_first_r[l] <= cell_nxt[l].first;
        cell_last_r[l]  <= cell_nxt[l].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CARRY_DEPTH; k++) begin
      carry_cell_r[k] <= carry_cell_nxt[k];
    end
    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      cell_data_r[l] <= cell_nxt[l].data;
    end
  end

`ifndef SYNTHESIS
  logic [2:0] first_count;
  logic [2:0] last_count;
  always_comb begin
    first_count = '0;
    last_count  = '0;
    for (int l = 0; l < CELLS_PER_BEAT; l++) begin
      first_count = first_count + 3'(o_cell[l].valid && o_cell[l].first);
      last_count  = last_count + 3'(o_cell[l].valid && o_cell[l].last);
    end
  end

  // Cell lanes are packed and carry at most two starts and two ends
  for (genvar l = 1; l < CELLS_PER_BEAT; l++) begin : g_chk_pack
    a_cells_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell[l].valid |-> o_cell[l-1].valid);
  end

  a_two_firsts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_count <= 3'd2);

  a_two_lasts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_count <= 3'd2);

  // The cells left over always fit the carry register
  a_carry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_count <= 3'd2);

  // A TLP cut off at the next start always has its cell held back
  a_close_has_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close |-> ((carry_valid_r & carry_held_r) != '0));
`endif

endmodule
