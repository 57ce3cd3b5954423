// Snoop queue of the proxy agent inside its proof: cz_sock_snoop with every
// input free, and counters of the cycles that each job of the queue has
// waited while the path it needs drains.
module cz_sock_snoop_prop_fv
  import cz_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_link_up,
    input  logic         i_f_valid,
    input  logic [129:0] i_f_flit,
    input  logic         i_answer_valid,
    input  logic [129:0] i_answer_flit,
    input  logic         i_snp_ready,
    input  logic         i_r_ready,
    output logic         o_answer_ok,
    output logic [  5:0] o_head_count,
    output logic [  5:0] o_answer_count,
    output logic [  5:0] o_engine_count,
    output logic [  5:0] o_down_count
);

  localparam int unsigned WAIT_W = 6;

  // Outputs of the queue are not checked here.
  // verilator lint_off UNUSEDSIGNAL
  logic              f_ready;
  logic              answer_ready;
  logic              snp_valid;
  cz_flit_t          snp_flit;
  logic              r_valid;
  cz_flit_t          r_flit;
  logic              open;
  logic        [1:0] err_valid;
  cz_err_rec_t       err          [2];
  // verilator lint_on UNUSEDSIGNAL
  cz_flit_t          f_flit;
  cz_flit_t          answer_flit;

  assign f_flit = cz_flit_t'(i_f_flit);
  assign answer_flit = cz_flit_t'(i_answer_flit);

  cz_sock_snoop u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .i_f_valid     (i_f_valid),
      .o_f_ready     (f_ready),
      .i_f_flit      (f_flit),
      .i_answer_valid(i_answer_valid),
      .o_answer_ready(answer_ready),
      .i_answer_flit (answer_flit),
      .o_snp_valid   (snp_valid),
      .i_snp_ready   (i_snp_ready),
      .o_snp_flit    (snp_flit),
      .o_r_valid     (r_valid),
      .i_r_ready     (i_r_ready),
      .o_r_flit      (r_flit),
      .o_open        (open),
      .o_err_valid   (err_valid),
      .o_err         (err)
  );

  logic link_r;
  logic link_steady;

  always_ff @(posedge i_clk) begin
    link_r <= i_link_up;
  end

  assign link_steady = link_r == i_link_up;

  // Waits
  logic              head_wait;
  logic              answer_wait;
  logic              engine_wait;
  logic              down_wait;
  logic [WAIT_W-1:0] head_count_r;
  logic [WAIT_W-1:0] answer_count_r;
  logic [WAIT_W-1:0] engine_count_r;
  logic [WAIT_W-1:0] down_count_r;

  assign head_wait = u_dut.order_valid && !u_dut.order_pop && link_steady && i_snp_ready
      && i_r_ready;
  assign answer_wait = u_dut.capture_full_r && i_r_ready;
  assign engine_wait = u_dut.engine_state_r != 2'd0 && i_r_ready;
  assign down_wait = !i_link_up && link_steady && (u_dut.order_valid || |u_dut.sweep_want)
      && !u_dut.engine_done && i_r_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_count_r   <= '0;
      answer_count_r <= '0;
      engine_count_r <= '0;
      down_count_r   <= '0;
    end else begin
      head_count_r   <= head_wait ? head_count_r + 1'b1 : '0;
      answer_count_r <= answer_wait ? answer_count_r + 1'b1 : '0;
      engine_count_r <= engine_wait ? engine_count_r + 1'b1 : '0;
      down_count_r   <= down_wait ? down_count_r + 1'b1 : '0;
    end
  end

  assign o_head_count = head_count_r;
  assign o_answer_count = answer_count_r;
  assign o_engine_count = engine_count_r;
  assign o_down_count = down_count_r;

  // Answers from the link come as whole packets
  assign o_answer_ok = !i_answer_valid || !i_link_up || answer_flit.head == !u_dut.capture_open_r;

endmodule
