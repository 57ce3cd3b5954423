// Proof top: both kinds of cz_fifo see the same inputs from reset on
module cz_fifo_head_fv_top #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             plain_ready;
  logic             plain_valid;
  logic [WIDTH-1:0] plain_data;
  logic [CNT_W-1:0] plain_count;
  logic             head_ready;
  logic             head_valid;
  logic [WIDTH-1:0] head_data;
  logic [CNT_W-1:0] head_count;

  // The proof needs one known register to mark its first cycle.
  /* verilator lint_off PROCASSINIT */
  logic             first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // The pair was read with its own default widths, which these match
  cz_fifo_pair_fv u_pair (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_data     (i_data),
      .i_ready    (i_ready),
      .plain_ready(plain_ready),
      .plain_valid(plain_valid),
      .plain_data (plain_data),
      .plain_count(plain_count),
      .head_ready (head_ready),
      .head_valid (head_valid),
      .head_data  (head_data),
      .head_count (head_count)
  );

  // The slots hold no reset value, and each copy starts with its own, so
  // the flit is compared while it is offered
  always_comb begin
    if (!first_r) begin
      assert (head_ready == plain_ready);
      assert (head_valid == plain_valid);
      assert (head_count == plain_count);
      assert (!plain_valid || head_data == plain_data);
      cover (plain_count == CNT_W'(DEPTH) && i_ready && i_valid);
    end
  end

endmodule
