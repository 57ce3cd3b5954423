// Router testbench types.
package tb_rtr_pkg;

  // One packet and where it came from
  class tb_rtr_pkt;
    int unsigned      id;
    int unsigned      in_port;
    int unsigned      in_vc;
    int unsigned      seq;
    cz_pkg::cz_node_t dst;
    bit               ybit;
    int unsigned      len;
    cz_pkg::cz_flit_t flits      [$];
    longint           sent_cycle;

    function new(int unsigned id, int unsigned in_port, int unsigned in_vc, int unsigned seq,
                 cz_pkg::cz_node_t src, cz_pkg::cz_node_t dst, bit ybit, int unsigned len);
      cz_pkg::cz_hdr_t  hdr;
      cz_pkg::cz_flit_t flit;
      this.id = id;
      this.in_port = in_port;
      this.in_vc = in_vc;
      this.seq = seq;
      this.dst = dst;
      this.ybit = ybit;
      this.len = len;
      this.sent_cycle = -1;

      // Header with the packet number in the line field, route field zero
      hdr = '0;
      hdr.dst = dst;
      hdr.src = src;
      hdr.msg = cz_pkg::MSG_GETS;
      hdr.ybit = ybit;
      hdr.txn = cz_pkg::TXN_W'($urandom);
      hdr.trk = cz_pkg::TRK_W'($urandom);
      hdr.line = {10'($urandom), id};
      hdr.rsvd = cz_pkg::HDR_RSVD_W'($urandom);
      flit.head = 1'b1;
      flit.tail = len == 1;
      flit.payload = cz_pkg::cz_payload_t'(hdr);
      flits.push_back(flit);

      // Data flits carry the packet number and their index
      for (int unsigned i = 1; i < len; i++) begin
        flit.head = 1'b0;
        flit.tail = i == len - 1;
        flit.payload = {id, 32'(i), 32'($urandom), 32'($urandom)};
        flits.push_back(flit);
      end
    endfunction

    // Packet number carried by a head flit
    static function int unsigned head_id(cz_pkg::cz_flit_t flit);
      cz_pkg::cz_hdr_t hdr;
      hdr = cz_pkg::cz_hdr_t'(flit.payload);
      return hdr.line[31:0];
    endfunction
  endclass

endpackage
