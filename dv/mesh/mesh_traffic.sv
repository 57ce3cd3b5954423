// Traffic generators and checking sinks on the unit streams of one tile.
// All streams of the tile run in one process, which keeps large meshes fast.
module mesh_traffic
  import cz_pkg::*;
  import mesh_tb_pkg::*;
#(
    parameter int TILE = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_inject_en,
    output logic        o_tx_valid [TX_STREAMS],
    input  logic        i_tx_ready [TX_STREAMS],
    output cz_flit_t    o_tx_flit  [TX_STREAMS],
    input  logic        i_rx_valid [RX_STREAMS],
    output logic        o_rx_ready [RX_STREAMS],
    input  cz_flit_t    i_rx_flit  [RX_STREAMS],
    input  logic        i_err_valid,
    input  cz_err_rec_t i_err
);

  // Generator state
  logic     tx_valid_r      [TX_STREAMS] = '{default: 1'b0};
  cz_flit_t tx_flit_r       [TX_STREAMS] = '{default: '0};
  bit       tx_busy         [TX_STREAMS] = '{default: 1'b0};
  int       tx_id           [TX_STREAMS];
  int       tx_beat         [TX_STREAMS];
  int       tx_flits        [TX_STREAMS];
  bit       in_reset = 1'b0;

  // Sink state
  logic     rx_ready_r      [RX_STREAMS] = '{default: 1'b0};
  bit       rx_busy         [RX_STREAMS] = '{default: 1'b0};
  int       rx_id           [RX_STREAMS];
  int       rx_beat         [RX_STREAMS];
  int       rx_flits        [RX_STREAMS];
  int       rx_stall        [RX_STREAMS] = '{default: 0};

  assign o_tx_valid = tx_valid_r;
  assign o_tx_flit  = tx_flit_r;
  assign o_rx_ready = rx_ready_r;

  function automatic bit stream_active(int s);
    if (pattern == PAT_DIRECTED) begin
      return 1'b0;
    end
    if (pattern == PAT_UNIFORM_R1) begin
      return s >= TX_AGENT_R;
    end
    return 1'b1;
  endfunction

  // Next packet of stream s, if it has one to send
  function automatic bit start_packet(int s, bit eager, output cz_flit_t head);
    cz_node_t  dst;
    cz_msg_e   msg;
    cz_unit_e  dunit;
    cz_hdr_t   hdr;
    directed_t order;
    int        node;
    node = node_of(TILE);
    if (directed_count != 0 && directed[node][s].size() != 0) begin
      directed_count--;
      order = directed[node][s].pop_front();
      msg   = order.msg;
      dst   = order.dst;
      dunit = order.dunit;
    end else begin
      if (!gen_enable || !stream_active(s) || !eager && $urandom_range(99, 0) >= inject_pct) begin
        return 1'b0;
      end
      if (!pick_dst(TILE, dst)) begin
        return 1'b0;
      end
      msg   = pick_msg(s, pattern == PAT_UNIFORM_R1);
      dunit = pick_unit(msg);
    end
    tx_id[s] = next_id++;
    hdr = make_hdr(tx_id[s], msg, dst, dunit);
    record(TILE, hdr);
    tx_flits[s] = packet_flits(hdr);
    tx_beat[s] = 0;
    head.head = 1'b1;
    head.tail = tx_flits[s] == 1;
    head.payload = cz_payload_t'(hdr);
    return 1'b1;
  endfunction

  // Generators
  task automatic transmit();
    bit first;
    bit entering_reset;
    first = i_rst_n && in_reset;
    entering_reset = !i_rst_n && !in_reset;
    in_reset = !i_rst_n;

    for (int s = 0; s < TX_STREAMS; s++) begin
      bit       moved;
      cz_flit_t next;
      moved = tx_valid_r[s] && i_tx_ready[s];
      next  = tx_flit_r[s];

      if (!i_rst_n) begin
        if (moved) begin
          fail($sformatf("tile %0d tx %0d: flit accepted in reset", TILE, s));
        end
        if (entering_reset) begin
          tx_busy[s] = 1'b0;
          tx_valid_r[s] <= 1'b0;
          if (generate_in_reset && start_packet(s, 1'b1, next)) begin
            tx_busy[s] = 1'b1;
            tx_valid_r[s] <= 1'b1;
          end
        end
      end else begin
        if (moved) begin
          if (tx_beat[s] == 0) begin
            if (!i_inject_en) begin
              fail($sformatf("tile %0d tx %0d: head accepted while injection is held", TILE, s));
            end
            if (first) begin
              first_cycle_accepts++;
            end
            note_injected(TILE, tx_id[s]);
          end
          tx_beat[s]++;
          if (tx_beat[s] == tx_flits[s]) begin
            tx_busy[s] = 1'b0;
          end
        end

        // Next offer
        if (moved || !tx_valid_r[s]) begin
          tx_valid_r[s] <= 1'b0;
          if (tx_busy[s]) begin
            if (gap_pct == 0 || $urandom_range(99, 0) >= gap_pct) begin
              next.head = 1'b0;
              next.tail = tx_beat[s] == tx_flits[s] - 1;
              next.payload = beat_data(tx_id[s], tx_beat[s]);
              tx_valid_r[s] <= 1'b1;
            end
          end else if ((directed_count != 0 || gen_enable && pattern != PAT_DIRECTED) &&
                       start_packet(
                  s, 1'b0, next
              )) begin
            tx_busy[s] = 1'b1;
            tx_valid_r[s] <= 1'b1;
          end
        end
      end
      tx_flit_r[s] <= next;
    end
  endtask

  // Sinks
  task automatic receive();
    for (int r = 0; r < RX_STREAMS; r++) begin
      if (!i_rst_n) begin
        if (i_rx_valid[r]) begin
          fail($sformatf("tile %0d rx %0d: valid in reset", TILE, r));
        end
        rx_busy[r]  = 1'b0;
        rx_stall[r] = 0;
      end else if (i_rx_valid[r] && rx_ready_r[r]) begin
        cz_flit_t flit;
        cz_hdr_t  hdr;
        flit = i_rx_flit[r];
        hdr  = cz_hdr_t'(flit.payload);
        flits_delivered++;
        if (!rx_busy[r]) begin
          if (!flit.head) begin
            fail($sformatf("tile %0d rx %0d: body flit without a head", TILE, r));
          end
          rx_id[r] = head_delivered(TILE, r, hdr);
          rx_flits[r] = packet_flits(hdr);
          rx_beat[r] = 1;
          if (rx_flits[r] == 1) begin
            if (!flit.tail) begin
              fail($sformatf("tile %0d rx %0d: packet %0d lacks its tail", TILE, r, rx_id[r]));
            end
            tail_delivered(rx_id[r]);
          end else begin
            rx_busy[r] = 1'b1;
            if (flit.tail) begin
              fail($sformatf("tile %0d rx %0d: packet %0d ends early", TILE, r, rx_id[r]));
            end
          end
        end else begin
          if (flit.head) begin
            fail($sformatf("tile %0d rx %0d: head inside packet %0d", TILE, r, rx_id[r]));
          end
          if (flit.payload != beat_data(rx_id[r], rx_beat[r])) begin
            fail($sformatf(
                 "tile %0d rx %0d: packet %0d beat %0d corrupt", TILE, r, rx_id[r], rx_beat[r]));
          end
          rx_beat[r]++;
          if (rx_beat[r] == rx_flits[r]) begin
            if (!flit.tail) begin
              fail($sformatf("tile %0d rx %0d: packet %0d lacks its tail", TILE, r, rx_id[r]));
            end
            tail_delivered(rx_id[r]);
            rx_busy[r] = 1'b0;
          end else if (flit.tail) begin
            fail($sformatf("tile %0d rx %0d: packet %0d ends early", TILE, r, rx_id[r]));
          end
        end
      end

      // Backpressure
      if (rx_hold[r]) begin
        rx_ready_r[r] <= 1'b0;
      end else if (stall_pct == 0 && long_stall_pm == 0) begin
        rx_ready_r[r] <= 1'b1;
      end else if (rx_stall[r] > 0) begin
        rx_stall[r]--;
        rx_ready_r[r] <= 1'b0;
      end else if ($urandom_range(999, 0) < long_stall_pm) begin
        rx_stall[r] = $urandom_range(80, 10);
        rx_ready_r[r] <= 1'b0;
      end else begin
        rx_ready_r[r] <= $urandom_range(99, 0) >= stall_pct;
      end
    end
  endtask

  always @(posedge i_clk) begin
    transmit();
    receive();

    // Unreachable reports
    if (i_rst_n && i_err_valid) begin
      drop_reported(TILE, i_err);
    end
  end

endmodule
