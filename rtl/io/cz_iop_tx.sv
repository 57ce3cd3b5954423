// Request stream of the I/O port. ReadOnce headers and write packets share
// the class Q stream to the NI; the two sides alternate at packet boundaries
// when both wait. A write packet is its header, the mask flit for a
// WritePartial, and the four data flits read from the write entry's buffer.
module cz_iop_tx
  import cz_pkg::*;
  import cz_iop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ReadOnce
    input  logic    i_read_valid,
    output logic    o_read_take,
    input  cz_hdr_t i_read_hdr,

    // Write packets
    input  logic               i_write_valid,
    output logic               o_write_take,
    input  cz_hdr_t            i_write_hdr,
    input  iop_idx_t           i_write_idx,
    output iop_idx_t           o_data_idx,
    output chunk_t             o_data_chunk,
    input  cz_payload_t        i_data,
    input  logic        [63:0] i_mask,

    // NI class Q stream
    output logic     o_txq_valid,
    input  logic     i_txq_ready,
    output cz_flit_t o_txq_flit
);

  localparam int unsigned BODY_W = $clog2(BEATS_PER_LINE + 1);

  typedef logic [BODY_W-1:0] body_t;

  logic     out_valid_r;
  cz_flit_t out_flit_r;
  logic     load;
  logic     body_r;
  iop_idx_t idx_r;
  body_t    beat_r;
  logic     prefer_write_r;
  logic     pick_read;
  logic     pick_write;
  logic     body_tail;

  assign load = !out_valid_r || i_txq_ready;

  // Packet-boundary choice
  always_comb begin
    pick_read  = 1'b0;
    pick_write = 1'b0;
    if (load && !body_r) begin
      if (i_write_valid && (prefer_write_r || !i_read_valid)) begin
        pick_write = 1'b1;
      end else if (i_read_valid) begin
        pick_read = 1'b1;
      end
    end
  end

  assign o_read_take = pick_read;
  assign o_write_take = pick_write;

  // Beat 0 of the body is the mask flit and beats 1 to 4 the data
  assign o_data_idx = idx_r;
  assign o_data_chunk = chunk_t'(beat_r - 1'b1);
  assign body_tail = beat_r == body_t'(BEATS_PER_LINE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      body_r <= 1'b0;
      prefer_write_r <= 1'b0;
      beat_r <= '0;
      idx_r <= '0;
    end else if (load) begin
      out_valid_r <= body_r || pick_read || pick_write;
      if (body_r) begin
        beat_r <= beat_r + 1'b1;
        body_r <= !body_tail;
      end else if (pick_write) begin
        body_r <= 1'b1;
        idx_r  <= i_write_idx;
        beat_r <= i_write_hdr.partial ? '0 : body_t'(1);
      end
      if (pick_read || pick_write) begin
        prefer_write_r <= pick_read;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      if (body_r) begin
        out_flit_r.head <= 1'b0;
        out_flit_r.tail <= body_tail;
        out_flit_r.payload <= beat_r == '0 ? cz_payload_t'(i_mask) : i_data;
      end else if (pick_write) begin
        out_flit_r <= '{head: 1'b1, tail: 1'b0, payload: cz_payload_t'(i_write_hdr)};
      end else if (pick_read) begin
        out_flit_r <= '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(i_read_hdr)};
      end
    end
  end

  assign o_txq_valid = i_rst_n && out_valid_r;
  assign o_txq_flit  = out_flit_r;

  // Assertions
  a_txq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txq_valid && !i_txq_ready |=> o_txq_valid && $stable(
      o_txq_flit
  ));
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !(pick_read && pick_write));
  a_body_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && body_r |-> 32'(beat_r) <= BEATS_PER_LINE);

endmodule
