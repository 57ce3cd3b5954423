// Flop FIFO with valid/ready on both sides.
module cz_fifo #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned DEPTH    = 2,
    parameter bit          HEAD_REG = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH > 1 ? DEPTH : 2);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign o_ready = count_r != CNT_W'(DEPTH);
  assign o_valid = count_r != '0;
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Head of the queue
  // With HEAD_REG the head comes from a copy of mem_r[rd_ptr_r] that is
  // loaded one cycle ahead, so no read mux stands behind o_data. Both
  // candidates are built from registers and the write alone, which leaves
  // pop as the last select.
  if (HEAD_REG) begin : g_head_reg
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] head_nxt;
    logic [PTR_W-1:0] rd_next;

    assign rd_next = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;

    always_comb begin
      if (!i_rst_n) begin
        head_nxt = (push && wr_ptr_r == '0) ? i_data : mem_r[0];
      end else if (pop) begin
        head_nxt = (push && wr_ptr_r == rd_next) ? i_data : mem_r[rd_next];
      end else begin
        head_nxt = (push && wr_ptr_r == rd_ptr_r) ? i_data : head_r;
      end
    end

    always_ff @(posedge i_clk) begin
      head_r <= head_nxt;
    end

    assign o_data = head_r;

    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r === mem_r[rd_ptr_r]);
  end else begin : g_head_mux
    assign o_data = mem_r[rd_ptr_r];
  end

  // The count can exceed DEPTH only when its width has room above it
  if (DEPTH + 1 < (1 << CNT_W)) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  end
  // The reset term in the antecedent keeps an attempt from starting in a
  // reset cycle; the simulator does not cancel such attempts itself.
  // verilog_format: off
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_data));
  // verilog_format: on

endmodule
