// Credit return of one class at the receiving end. Freed buffers add to an
// owed count, and one credit leaves per cycle from a register. The count is
// held at the full figure outside UP, so the initial credits stream out from
// the first cycle of UP. A second count of the credits given out and not yet
// spent lets the receive checks catch a head that has no credit.
module cz_sock_link_ret #(
    parameter int unsigned FULL = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_up,
    input  logic i_free,
    input  logic i_spent,
    output logic o_credit,
    output logic o_given
);

  localparam int unsigned CNT_W = $clog2(FULL + 1);

  logic [CNT_W-1:0] owed_r;
  logic [CNT_W-1:0] given_r;
  logic             credit_nxt;
  logic             credit_r;

  assign credit_nxt = i_up && (owed_r != '0 || i_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r   <= CNT_W'(FULL);
      given_r  <= '0;
      credit_r <= 1'b0;
    end else if (!i_up) begin
      owed_r   <= CNT_W'(FULL);
      given_r  <= '0;
      credit_r <= 1'b0;
    end else begin
      owed_r   <= owed_r + CNT_W'(i_free) - CNT_W'(credit_nxt);
      given_r  <= given_r + CNT_W'(credit_nxt) - CNT_W'(i_spent);
      credit_r <= credit_nxt;
    end
  end

  assign o_credit = credit_r;
  assign o_given  = given_r != '0;

  // Assertions
  a_owed_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r) <= FULL);
  a_given_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(given_r) + 32'(owed_r) <= FULL);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_up && i_free |-> 32'(given_r) + 32'(owed_r) < FULL);
  a_spent_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_up && i_spent |-> given_r != '0);

endmodule
