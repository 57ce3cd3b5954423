// Packet sink for a home output under random ready, with framing checks.
module tb_home_sink
  import cz_pkg::*;
  import tb_home_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  int       i_ready_pct,
    input  logic     i_valid,
    output logic     o_ready,
    input  cz_flit_t i_flit
);

  msg_c        done[$];
  cz_hdr_t     hdr;
  line_data_t  data;
  logic [63:0] mask;
  int          beat;
  int         expect_beats;
  logic       in_packet;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ready <= 1'b0;
      in_packet <= 1'b0;
      done.delete();
    end else begin
      if (i_valid && o_ready) begin
        if (!in_packet) begin
          if (!i_flit.head) fail("output flit without a head");
          hdr = cz_hdr_t'(i_flit.payload);
          if (hdr.src != '0 || hdr.ybit != 1'b0 || hdr.route != '0) begin
            fail($sformatf("header with src, ybit or route set: %p", hdr));
          end
          expect_beats = int'(cz_msg_data_flits(hdr.msg, hdr.partial));
          beat = 0;
          data = '0;
          if (i_flit.tail != (expect_beats == 0)) fail("head tail bit wrong");
          in_packet = expect_beats != 0;
          if (expect_beats == 0) begin
            msg_c m;
            m = new(hdr, data, 0);
            done.push_back(m);
          end
        end else begin
          if (i_flit.head) fail("head inside a packet");
          // A five-flit packet starts with its byte mask
          if (expect_beats == 5 && beat == 0) begin
            mask = i_flit.payload[63:0];
          end else begin
            data[(beat-(expect_beats == 5 ? 1 : 0))*PAYLOAD_W+:PAYLOAD_W] = i_flit.payload;
          end
          beat++;
          if (i_flit.tail != (beat == expect_beats)) fail("data tail bit wrong");
          if (beat == expect_beats) begin
            msg_c m;
            in_packet = 1'b0;
            m = new(hdr, data, 0);
            m.mask = expect_beats == 5 ? mask : '0;
            done.push_back(m);
          end
        end
      end
      o_ready <= ($urandom % 100) < i_ready_pct;
    end
  end

endmodule
