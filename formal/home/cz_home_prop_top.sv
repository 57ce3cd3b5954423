// Proof top of the home properties
module cz_home_prop_top (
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
    input logic        i_txr_ready
);

  logic       env_ok;
  logic [4:0] ok;
  logic [3:0] cover_hit;
  // The proof needs one known register to mark its first cycle.
  logic       first_r = 1'b1;

  cz_home_prop_fv u_fv (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_live     (i_live),
      .i_q_go     (i_q_go),
      .i_q_tile   (i_q_tile),
      .i_q_line   (i_q_line),
      .i_q_kind   (i_q_kind),
      .i_r_go     (i_r_go),
      .i_r_slot   (i_r_slot),
      .i_dirty    (i_dirty),
      .i_drop     (i_drop),
      .i_drop_tile(i_drop_tile),
      .i_drop_line(i_drop_line),
      .i_txf_ready(i_txf_ready),
      .i_txr_ready(i_txr_ready),
      .o_env_ok   (env_ok),
      .o_ok       (ok),
      .o_cover    (cover_hit)
  );

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (!first_r) assume (i_rst_n);
    assume (env_ok);
  end

  a_single_writer : assert property (@(posedge i_clk) !i_rst_n || ok[0]);
  a_ack_count : assert property (@(posedge i_clk) !i_rst_n || ok[1]);
  a_live_target : assert property (@(posedge i_clk) !i_rst_n || ok[2]);
  a_env_fits : assert property (@(posedge i_clk) !i_rst_n || ok[3]);
  a_no_error : assert property (@(posedge i_clk) !i_rst_n || ok[4]);

  c_acks_settled : cover property (@(posedge i_clk) i_rst_n && cover_hit[0]);
  c_owner_moves : cover property (@(posedge i_clk) i_rst_n && cover_hit[1]);
  c_inv_sent : cover property (@(posedge i_clk) i_rst_n && cover_hit[2]);
  c_coarse_dead : cover property (@(posedge i_clk) i_rst_n && cover_hit[3]);

endmodule
