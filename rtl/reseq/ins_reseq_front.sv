// Posted frontier and class order
module ins_reseq_front
  import ins_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int RELEASES  = 2,
    localparam int IDX_W    = $clog2(NUM_PORTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // In-order releases this cycle, late in the cycle
    input logic i_step_posted[NUM_PORTS][NUM_VCS],
    input logic i_step_class [NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Early releases of the last cycle
    input logic [RELEASES-1:0] i_early_valid,
    input logic [   IDX_W-1:0] i_early_src  [RELEASES],
    input logic [    VC_W-1:0] i_early_vc   [RELEASES],
    input logic [   SEQ_W-1:0] i_early_seq  [RELEASES],

    // Next sequence number to grant per stream
    input logic [SEQ_W-1:0] i_next_grant[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Next numbers to release, and how far each moves this cycle (2 stands for two or more)
    output logic [SEQ_W-1:0] o_frontier [NUM_PORTS][NUM_VCS],
    output logic [SEQ_W-1:0] o_class_seq[NUM_PORTS][NUM_VCS][NUM_CLASSES],
    output logic             o_covered  [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    output logic             o_covered_after[NUM_PORTS][NUM_VCS][NUM_CLASSES],
    output logic [      1:0] o_moved    [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    output logic [SEQ_W-1:0] o_next_seq [NUM_PORTS][NUM_VCS][NUM_CLASSES]
);

  localparam int WIN_W = $clog2(RESV_WINDOW);
  localparam int SKIP = 4;

  // The checkpoint registers keep eight bits. Every number they are compared with lies within
  // 64 of the next number to release, because the reservation window holds grants to 64 past
  // it, so the compares are exact modulo 256.
  localparam int CP_W = 8;

  // Posted frontier and the early-release window, whose bit 0 stands for the frontier
  logic [      SEQ_W-1:0] frontier_r   [NUM_PORTS][NUM_VCS];
  logic [      SEQ_W-1:0] frontier_nxt [NUM_PORTS][NUM_VCS];
  logic [RESV_WINDOW-1:0] window_r     [NUM_PORTS][NUM_VCS];
  logic [RESV_WINDOW-1:0] window_nxt   [NUM_PORTS][NUM_VCS];
  logic [      SEQ_W-1:0] class_seq_r  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [      SEQ_W-1:0] class_seq_nxt[NUM_PORTS][NUM_VCS][NUM_CLASSES];

  // Barrier checkpoint per source and VC. A barrier compare at a list head reads "not met" once
  // F has run far past it, so every TLP granted before a checkpoint is marked met when F
  // reaches the posted grant count taken with it.
  logic [       CP_W-1:0] cp_posted_r  [NUM_PORTS][NUM_VCS];
  logic [       CP_W-1:0] cp_posted_nxt[NUM_PORTS][NUM_VCS];
  logic [       CP_W-1:0] cp_seq_r     [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [       CP_W-1:0] cp_seq_nxt   [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [       CP_W-1:0] met_upto_r   [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [       CP_W-1:0] met_upto_nxt [NUM_PORTS][NUM_VCS][NUM_CLASSES];

  // Barriers of the next two numbers known met, registered so that the commit stage reads
  // them without a compare
  logic                   covered_r    [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic                   covered_nxt  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic                   after_r      [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic                   after_nxt    [NUM_PORTS][NUM_VCS][NUM_CLASSES];

  // Number reached when the count is not behind it, modulo 256
  function automatic logic reached(input logic [CP_W-1:0] count, input logic [CP_W-1:0] number);
    logic [CP_W-1:0] diff;
    diff = count - number;
    return !diff[CP_W-1];
  endfunction

  // Advance the frontier over released posted TLPs. The window is kept relative to the
  // frontier, so the numbers ahead are its lowest bits and a step is a shift. Both outcomes
  // are prepared from registers, and the release, which comes late in the cycle, only selects.
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic                   closed;
        int                     steps_idle;
        int                     steps_rel;
        logic [RESV_WINDOW-1:0] marked;
        logic [RESV_WINDOW-1:0] shift_idle;
        logic [RESV_WINDOW-1:0] shift_rel;
        logic [      SEQ_W-1:0] ahead      [SKIP+1];
        logic [      SEQ_W-1:0] front_idle;
        logic [      SEQ_W-1:0] front_rel;

        // Count the early-released numbers at the frontier
        steps_idle = 0;
        steps_rel  = 1;
        for (int j = 0; j < SKIP; j++) begin
          if (window_r[s][v][j] && steps_idle == j) begin
            steps_idle = j + 1;
          end
          if (j > 0 && window_r[s][v][j] && steps_rel == j) begin
            steps_rel = j + 1;
          end
        end

        // Mark the early releases of the last cycle, which the frontier never passes in the
        // same cycle, because it passes only numbers already marked or released in order
        marked = window_r[s][v];
        for (int j = 0; j < RELEASES; j++) begin
          logic [WIN_W-1:0] offset;
          offset = WIN_W'(i_early_seq[j] - frontier_r[s][v]);
          if (i_early_valid[j] && (i_early_src[j] == IDX_W'(s)) && (i_early_vc[j] == VC_W'(v))) begin
            marked[offset] = 1'b1;
          end
        end
        shift_idle = marked;
        shift_rel  = marked >> 1;
        for (int j = 1; j <= SKIP; j++) begin
          if (steps_idle == j) begin
            shift_idle = marked >> j;
          end
          if (steps_rel == j) begin
            shift_rel = marked >> j;
          end
        end

        // Add every possible step to the frontier, then select
        for (int j = 0; j <= SKIP; j++) begin
          ahead[j] = frontier_r[s][v] + SEQ_W'(j);
        end
        front_idle = ahead[0];
        front_rel  = ahead[1];
        for (int j = 1; j <= SKIP; j++) begin
          if (steps_idle == j) begin
            front_idle = ahead[j];
          end
          if (steps_rel == j) begin
            front_rel = ahead[j];
          end
        end

        window_nxt[s][v] = i_step_posted[s][v] ? shift_rel : shift_idle;
        frontier_nxt[s][v] = i_step_posted[s][v] ? front_rel : front_idle;
        o_moved[s][v][CLS_P] = i_step_posted[s][v] ? ((steps_rel == 1) ? 2'd1 : 2'd2) :
                               ((steps_idle == 0) ? 2'd0 : ((steps_idle == 1) ? 2'd1 : 2'd2));

        // Step non-posted and completion order
        closed = reached(frontier_r[s][v][CP_W-1:0], cp_posted_r[s][v]);
        cp_posted_nxt[s][v] = closed ? i_next_grant[s][v][CLS_P][CP_W-1:0] : cp_posted_r[s][v];
        cp_seq_nxt[s][v] = cp_seq_r[s][v];
        class_seq_nxt[s][v] = class_seq_r[s][v];
        met_upto_nxt[s][v] = met_upto_r[s][v];
        covered_nxt[s][v][CLS_P] = 1'b0;
        after_nxt[s][v][CLS_P] = 1'b0;
        for (int c = 1; c < NUM_CLASSES; c++) begin
          logic             stepped;
          logic [SEQ_W-1:0] seq_inc;
          logic [ CP_W-1:0] seq_low;
          logic [ CP_W-1:0] inc_low;
          logic [ CP_W-1:0] met_idle;
          logic [ CP_W-1:0] met_rel;
          stepped  = i_step_class[s][v][c];
          seq_inc  = class_seq_r[s][v][c] + 1'b1;
          seq_low  = class_seq_r[s][v][c][CP_W-1:0];
          inc_low  = seq_inc[CP_W-1:0];
          met_idle = met_upto_r[s][v][c];
          met_rel  = met_upto_r[s][v][c];

          // Close the checkpoint once F has reached it, and take a new one
          if (closed) begin
            cp_seq_nxt[s][v][c] = i_next_grant[s][v][c][CP_W-1:0];
            met_idle = reached(cp_seq_r[s][v][c], seq_low) ? cp_seq_r[s][v][c] : seq_low;
            met_rel = reached(cp_seq_r[s][v][c], inc_low) ? cp_seq_r[s][v][c] : inc_low;
          end else if (met_upto_r[s][v][c] == seq_low) begin
            met_rel = inc_low;
          end
          class_seq_nxt[s][v][c] = stepped ? seq_inc : class_seq_r[s][v][c];
          o_moved[s][v][c] = stepped ? 2'd1 : 2'd0;
          met_upto_nxt[s][v][c] = stepped ? met_rel : met_idle;

          // Compare both outcomes with the next number and the one after it, then select
          covered_nxt[s][v][c] = stepped ? (met_rel != inc_low) : (met_idle != seq_low);
          after_nxt[s][v][c] = stepped ? ((met_rel != inc_low) && (met_rel != inc_low + 1'b1)) :
              ((met_idle != seq_low) && (met_idle != inc_low));
        end
      end
    end
  end

  // Report the next numbers per stream
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        o_frontier[s][v]          = frontier_r[s][v];
        o_class_seq[s][v]         = class_seq_r[s][v];
        o_covered[s][v]           = covered_r[s][v];
        o_covered_after[s][v]     = after_r[s][v];
        o_next_seq[s][v][CLS_P]   = frontier_r[s][v];
        o_next_seq[s][v][CLS_NP]  = class_seq_r[s][v][CLS_NP];
        o_next_seq[s][v][CLS_CPL] = class_seq_r[s][v][CLS_CPL];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          frontier_r[s][v]  <= '0;
          cp_posted_r[s][v] <= '0;
          window_r[s][v]    <= '0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            class_seq_r[s][v][c] <= '0;
            cp_seq_r[s][v][c]    <= '0;
            met_upto_r[s][v][c]  <= '0;
            covered_r[s][v][c]   <= 1'b0;
            after_r[s][v][c]     <= 1'b0;
          end
        end
      end
    end else begin
      frontier_r  <= frontier_nxt;
      window_r    <= window_nxt;
      class_seq_r <= class_seq_nxt;
      cp_posted_r <= cp_posted_nxt;
      cp_seq_r    <= cp_seq_nxt;
      met_upto_r  <= met_upto_nxt;
      covered_r   <= covered_nxt;
      after_r     <= after_nxt;
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_chk_src
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk_vc
      a_step_not_marked :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_step_posted[s][v] |-> !window_r[s][v][0]);
    end
  end
`endif

endmodule
