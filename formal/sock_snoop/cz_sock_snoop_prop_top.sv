// Proof top of the proxy agent's snoop queue. Each bound is asserted on
// its own, so a failure names it.
module cz_sock_snoop_prop_top #(
    // 0 queue head, 1 captured answer, 2 answer engine, 3 entries answered
    // while the link is down
    parameter int unsigned WATCH = 0,
    parameter bit COVERS = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_link_up,
    input logic         i_f_valid,
    input logic [129:0] i_f_flit,
    input logic         i_answer_valid,
    input logic [129:0] i_answer_flit,
    input logic         i_snp_ready,
    input logic         i_r_ready
);

  // Bounds in cycles, each the smallest that holds: with one less, abc pdr
  // finds a trace. The engine reads its entry and sends at most two
  // messages of five flits (Data and CopyBack of a FwdGetS).
  localparam int unsigned ENGINE_BOUND = 12;
  localparam int unsigned ANSWER_BOUND = 14;
  localparam int unsigned HEAD_BOUND = 14;
  localparam int unsigned DOWN_BOUND = 12;

  logic       answer_ok;
  logic [5:0] head_count;
  logic [5:0] answer_count;
  logic [5:0] engine_count;
  logic [5:0] down_count;
  // The proof needs one known register to mark its first cycle
  logic       first_r = 1'b1;

  cz_sock_snoop_prop_fv u_fv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .i_f_valid     (i_f_valid),
      .i_f_flit      (i_f_flit),
      .i_answer_valid(i_answer_valid),
      .i_answer_flit (i_answer_flit),
      .i_snp_ready   (i_snp_ready),
      .i_r_ready     (i_r_ready),
      .o_answer_ok   (answer_ok),
      .o_head_count  (head_count),
      .o_answer_count(answer_count),
      .o_engine_count(engine_count),
      .o_down_count  (down_count)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (answer_ok);
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      if (WATCH == 0) a_head : assert (32'(head_count) < HEAD_BOUND);
      if (WATCH == 1) a_answer : assert (32'(answer_count) < ANSWER_BOUND);
      if (WATCH == 2) a_engine : assert (32'(engine_count) < ENGINE_BOUND);
      if (WATCH == 3) a_down : assert (32'(down_count) < DOWN_BOUND);
    end
  end

  // Each wait reaches a length that only a real job gives: CopyBack and
  // Data of one answer, and a head that waits behind a relay
  always_comb begin
    if (!first_r && i_rst_n && COVERS) begin
      c_engine : cover (32'(engine_count) == ENGINE_BOUND - 1);
      c_answer : cover (32'(answer_count) == ENGINE_BOUND);
      c_head : cover (32'(head_count) >= 3);
      c_down : cover (32'(down_count) >= 3);
    end
  end

endmodule
