// Send credits of one class. The credit from the PHY is registered first and
// can be spent in the next cycle, before it reaches the count. The count is
// zero outside UP.
module cz_sock_link_credit #(
    parameter int unsigned FULL = 4
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_up,
    input  logic       i_credit,
    input  logic       i_spend,
    output logic       o_ok,
    output logic       o_credit_in,
    output logic [7:0] o_count
);

  localparam int unsigned CNT_W = $clog2(FULL + 1);

  logic             credit_in_r;
  logic [CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_in_r <= 1'b0;
    end else begin
      credit_in_r <= i_credit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_W'(credit_in_r) - CNT_W'(i_spend);
    end
  end

  assign o_ok = i_up && (count_r != '0 || credit_in_r);
  assign o_credit_in = credit_in_r;
  assign o_count = i_up ? 8'(count_r) : '0;

  // Assertions
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= FULL);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_up && credit_in_r |-> 32'(count_r) < FULL || i_spend);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spend |-> o_ok);

endmodule
