// Eligible list heads
module ins_reseq_elig
  import ins_pkg::*;
#(
    parameter  int NUM_PORTS   = MAX_PORTS,
    parameter  int NUM_PLANES  = MAX_PLANES,
    parameter  int RELEASES    = 2,
    localparam int PLANE_IDX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    localparam int IDX_W       = $clog2(NUM_PORTS),
    localparam int KINDS       = 4,
    localparam int KIND_W      = 2,
    localparam int SEQ_LOW_W   = 6,
    localparam int HEAD_W      = SEQ_LOW_W + 8 + 2 + NCELLS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // List heads, as registered and as they will be
    input logic [NUM_PLANES-1:0] i_valid_nxt[NUM_PORTS][NUM_VCS][KINDS],
    input logic [    HEAD_W-1:0] i_head     [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],
    input logic [    HEAD_W-1:0] i_head_nxt [NUM_PORTS][NUM_VCS][KINDS][NUM_PLANES],

    // Pops decided this cycle
    input logic [   RELEASES-1:0] i_pop_valid,
    input logic [      IDX_W-1:0] i_pop_src  [RELEASES],
    input logic [       VC_W-1:0] i_pop_vc   [RELEASES],
    input logic [     KIND_W-1:0] i_pop_kind [RELEASES],
    input logic [PLANE_IDX_W-1:0] i_pop_plane[RELEASES],

    // Next numbers to release, their moves this cycle and the barriers covered
    input logic [SEQ_W-1:0] i_frontier     [NUM_PORTS][NUM_VCS],
    input logic [SEQ_W-1:0] i_class_seq    [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    input logic [      1:0] i_moved        [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    input logic             i_covered      [NUM_PORTS][NUM_VCS][NUM_CLASSES],
    input logic             i_covered_after[NUM_PORTS][NUM_VCS][NUM_CLASSES],

    // Commits of the next cycle, which may leave in it
    input logic                   i_commit_good [NUM_VCS][NUM_CLASSES],
    input logic [      IDX_W-1:0] i_commit_src  [NUM_VCS][NUM_CLASSES],
    input logic [     KIND_W-1:0] i_commit_kind [NUM_VCS][NUM_CLASSES],
    input logic [PLANE_IDX_W-1:0] i_commit_plane[NUM_VCS][NUM_CLASSES],

    // Heads eligible as they stand, and for the next commit
    output logic [NUM_PLANES-1:0] o_eligible     [NUM_PORTS][NUM_VCS][KINDS],
    output logic [NUM_PLANES-1:0] o_eligible_next[NUM_PORTS][NUM_VCS][KINDS]
);

  localparam int KIND_EARLY = 3;

  // Head fields that the release decision compares
  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq;
    logic [7:0]           barrier;
    logic                 ro;
    logic                 met;
    logic [NCELLS_W-1:0]  ncells;
  } head_t;

  // Head numbers compared a cycle ahead, and how far each next number moved since
  logic [NUM_PLANES-1:0] match_now    [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] match_after  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] match_two    [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] match_now_r  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] match_after_r[NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] match_two_r  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [           1:0] moved_r      [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] at_next      [NUM_PORTS][NUM_VCS][KINDS];
  logic [NUM_PLANES-1:0] at_after     [NUM_PORTS][NUM_VCS][KINDS];

  // Lists with a head next cycle that is not being popped
  logic [NUM_PLANES-1:0] offer_nxt    [NUM_PORTS][NUM_VCS][KINDS];
  logic [NUM_PLANES-1:0] offer_r      [NUM_PORTS][NUM_VCS][KINDS];

  // Streams and early lists that hold a commit, decoded a cycle ahead
  logic                  follows_r    [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  logic [NUM_PLANES-1:0] held_r       [NUM_PORTS][NUM_VCS];

  // Decode the next commits, so that the stream compare is off the commit path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          held_r[s][v] <= '0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            follows_r[s][v][c] <= 1'b0;
          end
        end
      end
    end else begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            follows_r[s][v][c] <= i_commit_good[v][c] && (i_commit_src[v][c] == IDX_W'(s)) &&
                                  (i_commit_kind[v][c] == KIND_W'(c));
          end
          for (int k = 0; k < NUM_PLANES; k++) begin
            held_r[s][v][k] <= i_commit_good[v][CLS_P] && (i_commit_src[v][CLS_P] == IDX_W'(s)) &&
                               (i_commit_kind[v][CLS_P] == KIND_W'(KIND_EARLY)) &&
                               (i_commit_plane[v][CLS_P] == PLANE_IDX_W'(k));
          end
        end
      end
    end
  end

  // Compare each next head's number with the next number to release and the two after it,
  // a cycle ahead. The release decision then only says how far the number moved: a head
  // is at the next number if it matched with no step or matched the one after with one
  // step. A posted frontier that moves two or more finds its head a cycle later. A list
  // that is popped next cycle is left out here, so its old head is not offered twice.
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic popped;
            popped = 1'b0;
            for (int j = 0; j < RELEASES; j++) begin
              if (i_pop_valid[j] && (i_pop_src[j] == IDX_W'(s)) &&
                  (i_pop_vc[j] == VC_W'(v)) && (i_pop_kind[j] == KIND_W'(kd)) &&
                  (i_pop_plane[j] == PLANE_IDX_W'(k))) begin
                popped = 1'b1;
              end
            end
            offer_nxt[s][v][kd][k] = i_valid_nxt[s][v][kd][k] && !popped;
          end
        end
        for (int kd = 0; kd < NUM_CLASSES; kd++) begin
          logic [SEQ_LOW_W-1:0] next;
          next = (kd == int'(CLS_P)) ? i_frontier[s][v][SEQ_LOW_W-1:0] :
              i_class_seq[s][v][kd][SEQ_LOW_W-1:0];
          for (int k = 0; k < NUM_PLANES; k++) begin
            // Only the number is compared here
            /* verilator lint_off UNUSEDSIGNAL */
            head_t head;
            /* verilator lint_on UNUSEDSIGNAL */
            head                     = i_head_nxt[s][v][kd][k];
            match_now[s][v][kd][k]   = (head.seq == next);
            match_after[s][v][kd][k] = (head.seq == next + 1'b1);
            match_two[s][v][kd][k]   = (head.seq == next + SEQ_LOW_W'(2));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int kd = 0; kd < NUM_CLASSES; kd++) begin
            match_now_r[s][v][kd]   <= '0;
            match_after_r[s][v][kd] <= '0;
            match_two_r[s][v][kd]   <= '0;
            moved_r[s][v][kd]       <= 2'd0;
          end
          for (int kd = 0; kd < KINDS; kd++) begin
            offer_r[s][v][kd] <= '0;
          end
        end
      end
    end else begin
      match_now_r   <= match_now;
      match_after_r <= match_after;
      match_two_r   <= match_two;
      moved_r       <= i_moved;
      offer_r       <= offer_nxt;
    end
  end

  // A stream whose committed TLP may leave this cycle is looked at one number further on, so
  // that its next TLP can be committed while the current one is released
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          for (int k = 0; k < NUM_PLANES; k++) begin
            at_next[s][v][kd][k]  = 1'b1;
            at_after[s][v][kd][k] = 1'b1;
            if (kd < NUM_CLASSES) begin
              at_next[s][v][kd][k] =
                  (match_now_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd0)) ||
                  (match_after_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd1));
              at_after[s][v][kd][k] =
                  (match_after_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd0)) ||
                  (match_two_r[s][v][kd][k] && (moved_r[s][v][kd] == 2'd1));
            end
          end
        end
      end
    end
  end

  // Find eligible list heads, as they stand and for the next commit
  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int kd = 0; kd < KINDS; kd++) begin
          logic follows;
          logic covered;
          logic covered_after;
          follows = 1'b0;
          covered = 1'b0;
          covered_after = 1'b0;
          if (kd < NUM_CLASSES) begin
            follows = follows_r[s][v][kd];
          end
          if (kd == int'(CLS_NP) || kd == int'(CLS_CPL)) begin
            covered = i_covered[s][v][kd];
            covered_after = i_covered_after[s][v][kd];
          end
          for (int k = 0; k < NUM_PLANES; k++) begin
            logic ok;
            logic ok_next;
            logic  exempt;
            logic  held;
            // Only the barrier result and RO are used here
            /* verilator lint_off UNUSEDSIGNAL */
            head_t head;
            /* verilator lint_on UNUSEDSIGNAL */
            head   = i_head[s][v][kd][k];
            exempt = head.met || ((kd == int'(CLS_CPL)) && head.ro);
            case (kd)
              int'(CLS_P): begin
                ok      = at_next[s][v][kd][k];
                ok_next = follows ? at_after[s][v][kd][k] : at_next[s][v][kd][k];
              end
              int'(CLS_NP), int'(CLS_CPL): begin
                ok = at_next[s][v][kd][k] && (exempt || covered);
                ok_next = follows ? (at_after[s][v][kd][k] && (exempt || covered_after)) : ok;
              end
              default: begin
                ok      = 1'b1;
                ok_next = 1'b1;
              end
            endcase

            // Leave out the committed early list, which may be popped this cycle
            held = (kd == KIND_EARLY) && held_r[s][v][k];
            o_eligible[s][v][kd][k] = offer_r[s][v][kd][k] && ok;
            o_eligible_next[s][v][kd][k] = offer_r[s][v][kd][k] && ok_next && !held;
          end
        end
      end
    end
  end

endmodule
