// Network interface of the bridge's node against modelled router ports.
module tb_ni_sock;

  import cz_pkg::*;
  import mesh_tb_pkg::*;

  localparam int NODE_K1 = 7;
  localparam int MAX_CYCLES = 200000;

  // Transmit streams
  localparam int SOURCES = 11;
  localparam int S_AGENT_Q = 0;
  localparam int S_IOP_Q = 1;
  localparam int S_HOME_F = 2;
  localparam int S_AGENT_R = 3;
  localparam int S_HOME_R = 4;
  localparam int S_MEM_R = 5;
  localparam int S_IOP_R = 6;
  localparam int S_SOCK_AGENT_Q = 7;
  localparam int S_SOCK_HOME_F = 8;
  localparam int S_SOCK_AGENT_R = 9;
  localparam int S_SOCK_HOME_R = 10;

  // Consumer streams
  localparam int CONSUMERS = 10;
  localparam int C_HOME_Q = 0;
  localparam int C_SOCK_HOME_Q = 1;
  localparam int C_AGENT_F = 2;
  localparam int C_MEM_F = 3;
  localparam int C_SOCK_AGENT_F = 4;
  localparam int C_AGENT_R = 5;
  localparam int C_HOME_R = 6;
  localparam int C_IOP_R = 7;
  localparam int C_SOCK_AGENT_R = 8;
  localparam int C_SOCK_HOME_R = 9;

  typedef struct {
    cz_hdr_t hdr;
    int      consumer;
    int      flits;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic inject_en = 1'b0;
  cz_node_t node;

  logic tx_valid[SOURCES];
  logic tx_ready[SOURCES];
  cz_flit_t tx_flit[SOURCES];
  logic rx_valid[CONSUMERS];
  logic rx_ready[CONSUMERS];
  cz_flit_t rx_flit[CONSUMERS];
  logic err_valid;
  cz_err_rec_t err;

  cz_link_t req_link;
  cz_credit_t req_credit;
  cz_link_t req_eject_link;
  cz_credit_t req_eject_credit;
  cz_link_t rsp_link;
  cz_credit_t rsp_credit;
  cz_link_t rsp_eject_link;
  cz_credit_t rsp_eject_credit;

  // Test state
  int packets_per_source;
  int ready_pct;
  int next_id;
  int delivered;
  int sent;
  expect_t pending[int];
  cz_flit_t tx_queue[SOURCES][$];
  int rx_id[CONSUMERS];
  int rx_beat[CONSUMERS];
  bit rx_busy[CONSUMERS];
  int seen_consumer[CONSUMERS];
  int seen_vc1;

  always #5 clk = ~clk;

  assign node = cz_node_t'(NODE_K1);

  cz_ni #(
      .SOCK(1'b1)
  ) u_ni (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_node              (node),
      .i_inject_en         (inject_en),
      .i_reach             ('1),
      .i_agent_q_valid     (tx_valid[S_AGENT_Q]),
      .o_agent_q_ready     (tx_ready[S_AGENT_Q]),
      .i_agent_q_flit      (tx_flit[S_AGENT_Q]),
      .i_iop_q_valid       (tx_valid[S_IOP_Q]),
      .o_iop_q_ready       (tx_ready[S_IOP_Q]),
      .i_iop_q_flit        (tx_flit[S_IOP_Q]),
      .i_home_f_valid      (tx_valid[S_HOME_F]),
      .o_home_f_ready      (tx_ready[S_HOME_F]),
      .i_home_f_flit       (tx_flit[S_HOME_F]),
      .i_agent_r_valid     (tx_valid[S_AGENT_R]),
      .o_agent_r_ready     (tx_ready[S_AGENT_R]),
      .i_agent_r_flit      (tx_flit[S_AGENT_R]),
      .i_home_r_valid      (tx_valid[S_HOME_R]),
      .o_home_r_ready      (tx_ready[S_HOME_R]),
      .i_home_r_flit       (tx_flit[S_HOME_R]),
      .i_mem_r_valid       (tx_valid[S_MEM_R]),
      .o_mem_r_ready       (tx_ready[S_MEM_R]),
      .i_mem_r_flit        (tx_flit[S_MEM_R]),
      .i_iop_r_valid       (tx_valid[S_IOP_R]),
      .o_iop_r_ready       (tx_ready[S_IOP_R]),
      .i_iop_r_flit        (tx_flit[S_IOP_R]),
      .i_sock_agent_q_valid(tx_valid[S_SOCK_AGENT_Q]),
      .o_sock_agent_q_ready(tx_ready[S_SOCK_AGENT_Q]),
      .i_sock_agent_q_flit (tx_flit[S_SOCK_AGENT_Q]),
      .i_sock_home_f_valid (tx_valid[S_SOCK_HOME_F]),
      .o_sock_home_f_ready (tx_ready[S_SOCK_HOME_F]),
      .i_sock_home_f_flit  (tx_flit[S_SOCK_HOME_F]),
      .i_sock_agent_r_valid(tx_valid[S_SOCK_AGENT_R]),
      .o_sock_agent_r_ready(tx_ready[S_SOCK_AGENT_R]),
      .i_sock_agent_r_flit (tx_flit[S_SOCK_AGENT_R]),
      .i_sock_home_r_valid (tx_valid[S_SOCK_HOME_R]),
      .o_sock_home_r_ready (tx_ready[S_SOCK_HOME_R]),
      .i_sock_home_r_flit  (tx_flit[S_SOCK_HOME_R]),
      .o_home_q_valid      (rx_valid[C_HOME_Q]),
      .i_home_q_ready      (rx_ready[C_HOME_Q]),
      .o_home_q_flit       (rx_flit[C_HOME_Q]),
      .o_agent_f_valid     (rx_valid[C_AGENT_F]),
      .i_agent_f_ready     (rx_ready[C_AGENT_F]),
      .o_agent_f_flit      (rx_flit[C_AGENT_F]),
      .o_mem_f_valid       (rx_valid[C_MEM_F]),
      .i_mem_f_ready       (rx_ready[C_MEM_F]),
      .o_mem_f_flit        (rx_flit[C_MEM_F]),
      .o_agent_r_valid     (rx_valid[C_AGENT_R]),
      .i_agent_r_ready     (rx_ready[C_AGENT_R]),
      .o_agent_r_flit      (rx_flit[C_AGENT_R]),
      .o_home_r_valid      (rx_valid[C_HOME_R]),
      .i_home_r_ready      (rx_ready[C_HOME_R]),
      .o_home_r_flit       (rx_flit[C_HOME_R]),
      .o_iop_r_valid       (rx_valid[C_IOP_R]),
      .i_iop_r_ready       (rx_ready[C_IOP_R]),
      .o_iop_r_flit        (rx_flit[C_IOP_R]),
      .o_sock_home_q_valid (rx_valid[C_SOCK_HOME_Q]),
      .i_sock_home_q_ready (rx_ready[C_SOCK_HOME_Q]),
      .o_sock_home_q_flit  (rx_flit[C_SOCK_HOME_Q]),
      .o_sock_agent_f_valid(rx_valid[C_SOCK_AGENT_F]),
      .i_sock_agent_f_ready(rx_ready[C_SOCK_AGENT_F]),
      .o_sock_agent_f_flit (rx_flit[C_SOCK_AGENT_F]),
      .o_sock_agent_r_valid(rx_valid[C_SOCK_AGENT_R]),
      .i_sock_agent_r_ready(rx_ready[C_SOCK_AGENT_R]),
      .o_sock_agent_r_flit (rx_flit[C_SOCK_AGENT_R]),
      .o_sock_home_r_valid (rx_valid[C_SOCK_HOME_R]),
      .i_sock_home_r_ready (rx_ready[C_SOCK_HOME_R]),
      .o_sock_home_r_flit  (rx_flit[C_SOCK_HOME_R]),
      .o_req_link          (req_link),
      .i_req_credit        (req_credit),
      .i_req_eject_link    (req_eject_link),
      .o_req_eject_credit  (req_eject_credit),
      .o_rsp_link          (rsp_link),
      .i_rsp_credit        (rsp_credit),
      .i_rsp_eject_link    (rsp_eject_link),
      .o_rsp_eject_credit  (rsp_eject_credit),
      .o_err_valid         (err_valid),
      .o_err               (err)
  );

  ni_loopback #(
      .NUM_VC(REQ_VCS)
  ) u_req_port (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_node        (node),
      .i_link        (req_link),
      .o_credit      (req_credit),
      .o_eject_link  (req_eject_link),
      .i_eject_credit(req_eject_credit)
  );

  ni_loopback #(
      .NUM_VC(RSP_VCS)
  ) u_rsp_port (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_node        (node),
      .i_link        (rsp_link),
      .o_credit      (rsp_credit),
      .o_eject_link  (rsp_eject_link),
      .i_eject_credit(rsp_eject_credit)
  );

  // Consumer of a header, from the decode tables of the NI document
  function automatic int expected_consumer(cz_hdr_t hdr);
    unique case (cz_msg_class(
        hdr.msg
    ))
      CLASS_Q: return hdr.dunit == UNIT_SOCK_HOME ? C_SOCK_HOME_Q : C_HOME_Q;
      CLASS_F: begin
        if (hdr.msg == MSG_MEMREAD || hdr.msg == MSG_MEMWRITE) return C_MEM_F;
        return hdr.dunit == UNIT_SOCK_AGENT ? C_SOCK_AGENT_F : C_AGENT_F;
      end
      default: begin
        unique case (hdr.dunit)
          UNIT_HOME: return C_HOME_R;
          UNIT_IOP: return C_IOP_R;
          UNIT_SOCK_AGENT: return C_SOCK_AGENT_R;
          UNIT_SOCK_HOME: return C_SOCK_HOME_R;
          default: return C_AGENT_R;
        endcase
      end
    endcase
  endfunction

  // Message types and units a source may send
  function automatic cz_hdr_t random_hdr(int source, int id);
    cz_msg_e q_msgs[10] = '{
        MSG_GETS,
        MSG_GETM,
        MSG_UPGRADE,
        MSG_PUTE,
        MSG_PUTM,
        MSG_AMO,
        MSG_READONCE,
        MSG_WRITELINE,
        MSG_WRITEPARTIAL,
        MSG_DOWNGRADE
    };
    cz_msg_e f_msgs[7] = '{
        MSG_FWDGETS,
        MSG_FWDGETM,
        MSG_FWDREADONCE,
        MSG_INV,
        MSG_RECALL,
        MSG_MEMREAD,
        MSG_MEMWRITE
    };
    cz_msg_e r_msgs[12] = '{
        MSG_DATA,
        MSG_GRANT,
        MSG_INVACK,
        MSG_RECALLACK,
        MSG_RECALLDATA,
        MSG_COPYBACK,
        MSG_PUTACK,
        MSG_UNBLOCK,
        MSG_AMORESULT,
        MSG_WRITEDONE,
        MSG_NOCOPY,
        MSG_DATA
    };
    cz_unit_e f_units[4] = '{UNIT_AGENT, UNIT_HOME, UNIT_IOP, UNIT_SOCK_AGENT};
    cz_unit_e r_units[5] = '{UNIT_AGENT, UNIT_HOME, UNIT_IOP, UNIT_SOCK_AGENT, UNIT_SOCK_HOME};
    cz_hdr_t hdr;
    hdr = '0;
    hdr.dst = node;
    hdr.line = cz_line_t'(id);
    hdr.txn = TXN_W'($urandom);
    hdr.trk = TRK_W'($urandom);
    hdr.partial = 1'($urandom);
    unique case (source)
      S_AGENT_Q, S_IOP_Q, S_SOCK_AGENT_Q: begin
        hdr.msg = q_msgs[$urandom_range(9, 0)];
        hdr.dunit = $urandom_range(1, 0) ? UNIT_SOCK_HOME : UNIT_HOME;
        hdr.runit = source == S_AGENT_Q ? UNIT_AGENT : source == S_IOP_Q ? UNIT_IOP :
            UNIT_SOCK_AGENT;
      end
      S_HOME_F, S_SOCK_HOME_F: begin
        hdr.msg = f_msgs[$urandom_range(6, 0)];
        hdr.dunit = f_units[$urandom_range(3, 0)];
        hdr.runit = f_units[$urandom_range(3, 0)];
      end
      default: begin
        hdr.msg = r_msgs[$urandom_range(11, 0)];
        hdr.dunit = r_units[$urandom_range(4, 0)];
      end
    endcase
    return hdr;
  endfunction

  function automatic cz_payload_t beat_of(int id, int beat);
    return {4{32'(id) * 32'h9e37_79b9 ^ 32'(beat + 1) * 32'h85eb_ca6b}};
  endfunction

  // Packets for every source, queued as flits
  task automatic make_packets();
    for (int s = 0; s < SOURCES; s++) begin
      for (int p = 0; p < packets_per_source; p++) begin
        cz_hdr_t hdr;
        int flits;
        hdr = random_hdr(s, next_id);
        flits = 1 + int'(cz_msg_data_flits(hdr.msg, hdr.partial));
        pending[next_id] = '{hdr: hdr, consumer: expected_consumer(hdr), flits: flits};
        for (int f = 0; f < flits; f++) begin
          cz_flit_t flit;
          flit.head = f == 0;
          flit.tail = f == flits - 1;
          flit.payload = f == 0 ? cz_payload_t'(hdr) : beat_of(next_id, f);
          tx_queue[s].push_back(flit);
        end
        next_id++;
      end
    end
  endtask

  // Sources: a flit is held until it moves, with random gaps between packets
  always @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        tx_valid[s] <= 1'b0;
      end else begin
        bit held;
        held = tx_valid[s] && !tx_ready[s];
        if (tx_valid[s] && tx_ready[s]) begin
          if (tx_flit[s].head) sent++;
          void'(tx_queue[s].pop_front());
        end
        if (tx_queue[s].size() != 0 &&
            (held || !tx_queue[s][0].head || $urandom_range(99, 0) < 60)) begin
          tx_valid[s] <= 1'b1;
          tx_flit[s]  <= tx_queue[s][0];
        end else begin
          tx_valid[s] <= 1'b0;
        end
      end
    end
  end

  // Request link: VC 1 belongs to the proxy agent alone
  always @(posedge clk) begin
    if (rst_n && req_link.valid && req_link.flit.head) begin
      cz_hdr_t hdr;
      hdr = cz_hdr_t'(req_link.flit.payload);
      if ((req_link.vc == VC_W'(1)) != (hdr.runit == UNIT_SOCK_AGENT)) begin
        fail($sformatf("%s with runit %0d on request VC %0d", hdr.msg.name(), hdr.runit,
                       req_link.vc));
      end
      if (req_link.vc == VC_W'(1)) seen_vc1++;
    end
  end

  // Consumers: random ready, every flit checked against its packet
  always @(posedge clk) begin
    for (int c = 0; c < CONSUMERS; c++) begin
      if (!rst_n) begin
        rx_ready[c] <= 1'b0;
        rx_busy[c] = 1'b0;
      end else begin
        if (rx_valid[c] && rx_ready[c]) begin
          if (rx_flit[c].head) begin
            cz_hdr_t got;
            cz_hdr_t want;
            got = cz_hdr_t'(rx_flit[c].payload);
            rx_id[c] = int'(got.line);
            if (rx_busy[c]) fail($sformatf("consumer %0d: head inside a packet", c));
            if (!pending.exists(rx_id[c])) begin
              fail($sformatf("consumer %0d: unknown packet %0d", c, rx_id[c]));
            end else begin
              want = pending[rx_id[c]].hdr;
              want.src = node;
              want.ybit = cz_ybit(node.x, want.dst.x);
              if (got != want) fail($sformatf("consumer %0d: header %h, sent %h", c, got, want));
              if (pending[rx_id[c]].consumer != c) begin
                fail($sformatf("%s with dunit %0d reached consumer %0d, expected %0d",
                               want.msg.name(), want.dunit, c, pending[rx_id[c]].consumer));
              end
            end
            rx_busy[c] = 1'b1;
            rx_beat[c] = 0;
          end else if (!rx_busy[c]) begin
            fail($sformatf("consumer %0d: data flit outside a packet", c));
          end else if (rx_flit[c].payload != beat_of(rx_id[c], rx_beat[c])) begin
            fail($sformatf("consumer %0d: packet %0d beat %0d wrong", c, rx_id[c], rx_beat[c]));
          end
          if (rx_busy[c] && pending.exists(rx_id[c])) begin
            if (rx_flit[c].tail != (rx_beat[c] == pending[rx_id[c]].flits - 1)) begin
              fail($sformatf("consumer %0d: packet %0d tail at flit %0d", c, rx_id[c], rx_beat[c]));
            end
            if (rx_flit[c].tail) begin
              pending.delete(rx_id[c]);
              delivered++;
              seen_consumer[c]++;
              rx_busy[c] = 1'b0;
            end
          end
          rx_beat[c]++;
        end
        rx_ready[c] <= $urandom_range(99, 0) < ready_pct;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) fail($sformatf("unexpected drop report %h", err));
  end

  initial begin
    int cycles;
    if (!$value$plusargs("PACKETS=%d", packets_per_source)) packets_per_source = 200;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 70;
    next_id = 1;
    delivered = 0;
    sent = 0;
    seen_vc1 = 0;
    for (int c = 0; c < CONSUMERS; c++) seen_consumer[c] = 0;
    for (int s = 0; s < SOURCES; s++) tx_flit[s] = '0;
    make_packets();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    inject_en <= 1'b1;
    cycles = 0;
    while (pending.size() != 0 && cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    if (pending.size() != 0) fail($sformatf("%0d packets never delivered", pending.size()));
    for (int c = 0; c < CONSUMERS; c++) begin
      if (seen_consumer[c] == 0) fail($sformatf("consumer %0d got no packet", c));
    end
    if (seen_vc1 == 0) fail("no packet on request VC 1");
    $display("%0d packets delivered in %0d cycles, %0d on request VC 1", delivered, cycles,
             seen_vc1);
    if (failures == 0) begin
      $display("TEST PASSED ni_sock");
    end else begin
      $fatal(1, "TEST FAILED ni_sock: %0d errors", failures);
    end
    $finish;
  end

endmodule
