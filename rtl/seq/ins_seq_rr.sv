// Two round-robin picks by priority trees
module ins_seq_rr #(
    parameter  int N = 16,
    localparam int W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [N-1:0] i_req,
    input  logic [W-1:0] i_ptr,
    output logic         o_any,
    output logic         o_two,
    output logic [W-1:0] o_up,
    output logic [W-1:0] o_down
);

  localparam int P = 1 << W;

  // Lowest set bit, or the highest, as a tree of two-way choices
  function automatic logic [W:0] lowest(input logic [P-1:0] req);
    logic [P-1:0] any;
    logic [W-1:0] idx [P];
    for (int i = 0; i < P; i++) begin
      any[i] = req[i];
      idx[i] = W'(i);
    end
    for (int width = P / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        idx[n] = any[2*n] ? idx[2*n] : idx[2*n+1];
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return {any[0], idx[0]};
  endfunction

  function automatic logic [W:0] highest(input logic [P-1:0] req);
    logic [P-1:0] any;
    logic [W-1:0] idx [P];
    for (int i = 0; i < P; i++) begin
      any[i] = req[i];
      idx[i] = W'(i);
    end
    for (int width = P / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        idx[n] = any[2*n+1] ? idx[2*n+1] : idx[2*n];
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return {any[0], idx[0]};
  endfunction

  // More than one bit set
  function automatic logic two_or_more(input logic [P-1:0] req);
    logic [P-1:0] any;
    logic [P-1:0] two;
    any = req;
    two = '0;
    for (int width = P / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        two[n] = two[2*n] || two[2*n+1] || (any[2*n] && any[2*n+1]);
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return two[0];
  endfunction

  logic [P-1:0] padded;
  logic [P-1:0] upper;
  logic [P-1:0] lower;
  logic [  W:0] up_hit;
  logic [  W:0] up_any;
  logic [  W:0] down_hit;
  // The found bit of the wrap-round pick repeats up_any
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  W:0] down_any;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the requests at the pointer
  always_comb begin
    padded = P'(i_req);
    for (int i = 0; i < P; i++) begin
      upper[i] = padded[i] && (W'(i) >= i_ptr);
      lower[i] = padded[i] && (W'(i) < i_ptr);
    end
  end

  // Take the first above the pointer, else wrap round
  always_comb begin
    up_hit   = lowest(upper);
    up_any   = lowest(padded);
    down_hit = highest(lower);
    down_any = highest(padded);
    o_any    = up_any[W];
    o_two    = two_or_more(padded);
    o_up     = up_hit[W] ? up_hit[W-1:0] : up_any[W-1:0];
    o_down   = down_hit[W] ? down_hit[W-1:0] : down_any[W-1:0];
  end

endmodule
