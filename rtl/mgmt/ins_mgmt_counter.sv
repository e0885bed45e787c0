// Statistics counter
module ins_mgmt_counter #(
    parameter bit SATURATE = 1'b0,
    parameter int INC_W    = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_increment,
    output logic [     15:0] o_low,
    output logic [     15:0] o_high,
    output logic             o_carry,
    output logic             o_full
);

  logic [15:0] low_r;
  logic [15:0] high_r;
  logic        carry_r;
  logic        full_r;
  logic [16:0] low_sum;

  // Add into the low half and carry into the high half a cycle later, so that no
  // 32-bit carry chain sits in one cycle; readers add the pending carry themselves
  assign low_sum = {1'b0, low_r} + 17'(i_increment);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= 1'b0;
      full_r  <= 1'b0;
    end else begin
      low_r   <= low_sum[15:0];
      carry_r <= low_sum[16];
      high_r  <= high_r + 16'(carry_r);
      full_r  <= SATURATE && (full_r || (high_r == 16'hFFFF && carry_r));
    end
  end

  assign o_low   = low_r;
  assign o_high  = high_r;
  assign o_carry = carry_r;
  assign o_full  = SATURATE && (full_r || (high_r == 16'hFFFF && carry_r));

endmodule
