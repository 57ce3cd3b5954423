// Proof top of the home properties
module cz_home_prop_top #(
    // The cover of the longest Inv sequence, outside the default run
    parameter bit LONG_COVERS = 1'b0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_live,
    input logic        i_q_go,
    input logic        i_q_tile,
    input logic        i_q_line,
    input logic [ 2:0] i_q_kind,
    input logic        i_r_go,
    input logic [ 2:0] i_r_slot,
    input logic        i_dirty,
    input logic        i_drop,
    input logic        i_drop_tile,
    input logic        i_drop_line,
    input logic        i_txf_ready,
    input logic        i_txr_ready,
    input logic [ 5:0] i_start_state,
    input logic [ 7:0] i_start_way,
    input logic [ 1:0] i_start_first,
    input logic [ 7:0] i_start_tile
);

  logic       env_ok;
  logic [4:0] ok;
  logic [5:0] cover_hit;
  // The proof needs one known register to mark its first cycle.
  logic       first_r = 1'b1;

  cz_home_prop_fv u_fv (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_live       (i_live),
      .i_q_go       (i_q_go),
      .i_q_tile     (i_q_tile),
      .i_q_line     (i_q_line),
      .i_q_kind     (i_q_kind),
      .i_r_go       (i_r_go),
      .i_r_slot     (i_r_slot),
      .i_dirty      (i_dirty),
      .i_drop       (i_drop),
      .i_drop_tile  (i_drop_tile),
      .i_drop_line  (i_drop_line),
      .i_txf_ready  (i_txf_ready),
      .i_txr_ready  (i_txr_ready),
      .i_start_state(i_start_state),
      .i_start_way  (i_start_way),
      .i_start_first(i_start_first),
      .i_start_tile (i_start_tile),
      .o_env_ok     (env_ok),
      .o_ok         (ok),
      .o_cover      (cover_hit)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (!first_r) assume (i_rst_n);
    assume (env_ok);
  end

  // Immediate assertions and covers, so that each step checks its own
  // cycle and the depth of a run counts the cycles of its traces
  always_comb begin
    if (i_rst_n) begin
      a_single_writer : assert (ok[0]);
      a_ack_count : assert (ok[1]);
      a_live_target : assert (ok[2]);
      a_env_fits : assert (ok[3]);
      a_no_error : assert (ok[4]);

      c_acks_settled : cover (cover_hit[0]);
      c_owner_moves : cover (cover_hit[1]);
      c_inv_sent : cover (cover_hit[2]);
      c_coarse_dead : cover (cover_hit[3]);
      c_coarse_settled : cover (cover_hit[4]);
    end
  end

  if (LONG_COVERS) begin : g_long_covers
    always_comb begin
      if (i_rst_n) c_three_acks : cover (cover_hit[5]);
    end
  end

endmodule
