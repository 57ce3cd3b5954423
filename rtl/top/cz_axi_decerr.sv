// AXI4 slave that answers every transfer with DECERR. It stands in for the
// I/O port in builds without it: a write burst is drained up to WLAST and
// answered on B, and a read burst gets ARLEN+1 beats of zero data.
module cz_axi_decerr (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Only the IDs, lengths and WLAST matter for an error answer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_aw_valid,
    output logic               o_aw_ready,
    input  cz_pkg::cz_axi_ax_t i_aw,
    input  logic               i_w_valid,
    output logic               o_w_ready,
    input  cz_pkg::cz_axi_w_t  i_w,
    output logic               o_b_valid,
    input  logic               i_b_ready,
    output cz_pkg::cz_axi_b_t  o_b,
    input  logic               i_ar_valid,
    output logic               o_ar_ready,
    input  cz_pkg::cz_axi_ax_t i_ar,
    output logic               o_r_valid,
    input  logic               i_r_ready,
    output cz_pkg::cz_axi_r_t  o_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  import cz_pkg::*;

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_DATA = 2'd1,
    WR_RESP = 2'd2
  } wr_state_e;

  wr_state_e wr_state_r;
  wr_state_e wr_state_nxt;
  logic [AXI_ID_W-1:0] wr_id_r;
  logic [AXI_ID_W-1:0] wr_id_nxt;

  logic rd_busy_r;
  logic rd_busy_nxt;
  logic [AXI_ID_W-1:0] rd_id_r;
  logic [AXI_ID_W-1:0] rd_id_nxt;
  logic [7:0] rd_left_r;
  logic [7:0] rd_left_nxt;

  // Write channel
  assign o_aw_ready = i_rst_n && wr_state_r == WR_IDLE;
  assign o_w_ready = i_rst_n && wr_state_r == WR_DATA;
  assign o_b_valid = i_rst_n && wr_state_r == WR_RESP;
  assign o_b.id = wr_id_r;
  assign o_b.resp = AXI_RESP_DECERR;

  always_comb begin
    wr_state_nxt = wr_state_r;
    wr_id_nxt = wr_id_r;
    unique case (wr_state_r)
      WR_IDLE: begin
        if (i_aw_valid) begin
          wr_state_nxt = WR_DATA;
          wr_id_nxt = i_aw.id;
        end
      end
      WR_DATA: begin
        if (i_w_valid && i_w.last) begin
          wr_state_nxt = WR_RESP;
        end
      end
      WR_RESP: begin
        if (i_b_ready) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  // Read channel
  assign o_ar_ready = i_rst_n && !rd_busy_r;
  assign o_r_valid = i_rst_n && rd_busy_r;
  assign o_r.id = rd_id_r;
  assign o_r.data = '0;
  assign o_r.resp = AXI_RESP_DECERR;
  assign o_r.last = rd_left_r == '0;

  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rd_id_nxt   = rd_id_r;
    rd_left_nxt = rd_left_r;
    if (!rd_busy_r && i_ar_valid) begin
      rd_busy_nxt = 1'b1;
      rd_id_nxt   = i_ar.id;
      rd_left_nxt = i_ar.len;
    end else if (rd_busy_r && i_r_ready) begin
      if (rd_left_r == '0) begin
        rd_busy_nxt = 1'b0;
      end else begin
        rd_left_nxt = rd_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      wr_id_r <= '0;
      rd_busy_r <= 1'b0;
      rd_id_r <= '0;
      rd_left_r <= '0;
    end else begin
      wr_state_r <= wr_state_nxt;
      wr_id_r <= wr_id_nxt;
      rd_busy_r <= rd_busy_nxt;
      rd_id_r <= rd_id_nxt;
      rd_left_r <= rd_left_nxt;
    end
  end

  // verilog_format: off
  a_b_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_b_valid && !i_b_ready |=> o_b_valid && $stable(o_b));
  a_r_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_r_valid && !i_r_ready |=> o_r_valid && $stable(o_r));
  // verilog_format: on

endmodule
