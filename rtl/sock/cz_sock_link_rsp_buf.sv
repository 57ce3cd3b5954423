// RSP receive buffer. Each slot holds one flit and the part it goes to, and
// the oldest flit is offered to that part alone. A slot frees as its flit
// leaves. The buffer empties when the link leaves UP.
module cz_sock_link_rsp_buf
  import cz_pkg::*;
#(
    parameter int unsigned SLOTS = 21
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_up,
    input  logic     i_write,
    input  logic     i_home,
    input  cz_flit_t i_flit,
    output logic     o_home_valid,
    input  logic     i_home_ready,
    output logic     o_agent_valid,
    input  logic     i_agent_ready,
    output cz_flit_t o_flit,
    output logic     o_free
);

  localparam int unsigned PTR_W = $clog2(SLOTS);
  localparam int unsigned CNT_W = $clog2(SLOTS + 1);

  cz_flit_t             flit_r   [SLOTS];
  logic     [SLOTS-1:0] home_r;
  logic     [PTR_W-1:0] wr_ptr_r;
  logic     [PTR_W-1:0] rd_ptr_r;
  logic     [CNT_W-1:0] count_r;
  logic                 any;
  logic                 pop;

  assign any = i_up && count_r != '0;
  assign o_home_valid = any && home_r[rd_ptr_r];
  assign o_agent_valid = any && !home_r[rd_ptr_r];
  assign o_flit = flit_r[rd_ptr_r];
  assign pop = o_home_valid && i_home_ready || o_agent_valid && i_agent_ready;
  assign o_free = pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_write) begin
        wr_ptr_r <= wr_ptr_r == PTR_W'(SLOTS - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r == PTR_W'(SLOTS - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_write) - CNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      flit_r[wr_ptr_r] <= i_flit;
      home_r[wr_ptr_r] <= i_home;
    end
  end

  // Assertions
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SLOTS);
  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> 32'(count_r) < SLOTS);
  a_write_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_up);
  // verilog_format: off
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_up && (o_home_valid && !i_home_ready || o_agent_valid && !i_agent_ready)
      |=> !i_up || (o_home_valid == $past(o_home_valid) && $stable(o_flit)));
  // verilog_format: on

endmodule
