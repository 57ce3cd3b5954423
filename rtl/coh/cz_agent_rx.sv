// Class R intake of the agent. It never holds the stream: every flit is
// registered, the header is decoded in the next cycle, and the data flits of
// an accepted message are written straight into the owning tracker's slot of
// the miss data RAM. A message whose header is refused has its data flits
// dropped.
module cz_agent_rx
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_rxr_valid,
    output logic        o_rxr_ready,
    input  cz_flit_t    i_rxr_flit,
    // Header of the message in the decode stage
    output logic        o_head_valid,
    output cz_hdr_t     o_head,
    input  logic        i_head_keep_data,
    // Last flit of a message in the decode stage
    output logic        o_tail_valid,
    output cz_hdr_t     o_tail_hdr,
    // Miss data RAM write port
    output logic        o_ram_we,
    output miss_addr_t  o_ram_waddr,
    output cz_payload_t o_ram_wdata
);

  logic           flit_valid_r;
  cz_flit_t       flit_r;
  logic           in_packet_r;
  cz_hdr_t        hdr_r;
  logic           keep_r;
  logic     [2:0] beat_r;
  cz_hdr_t        head;

  // Intake register
  assign o_rxr_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flit_valid_r <= 1'b0;
    end else begin
      flit_valid_r <= i_rxr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rxr_valid) begin
      flit_r <= i_rxr_flit;
    end
  end

  // Decode
  assign head = cz_hdr_t'(flit_r.payload);
  assign o_head_valid = flit_valid_r && flit_r.head;
  assign o_head = head;
  assign o_tail_valid = flit_valid_r && flit_r.tail;
  assign o_tail_hdr = flit_r.head ? head : hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      keep_r      <= 1'b0;
      beat_r      <= '0;
    end else if (flit_valid_r) begin
      in_packet_r <= !flit_r.tail;
      if (flit_r.head) begin
        keep_r <= i_head_keep_data;
        beat_r <= '0;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_head_valid) begin
      hdr_r <= head;
    end
  end

  // Data flits
  assign o_ram_we = flit_valid_r && !flit_r.head && keep_r;
  assign o_ram_waddr = miss_addr(mshr_id_t'(hdr_r.txn), beat_t'(beat_r));
  assign o_ram_wdata = flit_r.payload;

  // Framing
  a_head_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flit_valid_r |-> flit_r.head == !in_packet_r);
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flit_valid_r && !flit_r.head |-> beat_r < cz_msg_data_flits(
      hdr_r.msg, hdr_r.partial
  ) && flit_r.tail == (beat_r + 3'd1 == cz_msg_data_flits(
      hdr_r.msg, hdr_r.partial
  )));
  a_head_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid |-> flit_r.tail == (cz_msg_data_flits(
      head.msg, head.partial
  ) == 3'd0));

endmodule
