// Both kinds of cz_fifo on the same inputs, read without their assertions
module cz_fifo_pair_fv #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic [          WIDTH-1:0] i_data,
    input  logic                       i_ready,
    output logic                       plain_ready,
    output logic                       plain_valid,
    output logic [          WIDTH-1:0] plain_data,
    output logic [$clog2(DEPTH+1)-1:0] plain_count,
    output logic                       head_ready,
    output logic                       head_valid,
    output logic [          WIDTH-1:0] head_data,
    output logic [$clog2(DEPTH+1)-1:0] head_count
);

  cz_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .HEAD_REG(1'b0)
  ) u_plain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(plain_ready),
      .i_data (i_data),
      .o_valid(plain_valid),
      .i_ready(i_ready),
      .o_data (plain_data),
      .o_count(plain_count)
  );

  cz_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .HEAD_REG(1'b1)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(head_ready),
      .i_data (i_data),
      .o_valid(head_valid),
      .i_ready(i_ready),
      .o_data (head_data),
      .o_count(head_count)
  );

endmodule
