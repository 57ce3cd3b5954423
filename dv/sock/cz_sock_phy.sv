// Chip-to-chip PHY model between two sockets
module cz_sock_phy #(
    parameter int unsigned LINK_DELAY = 8
) (
    input logic clk,
    input logic rst0_n,
    input logic rst1_n,

    // Socket 0 port
    input  logic                              s0_tx_valid,
    input  cz_sock_pkg::cz_sock_class_e       s0_tx_class,
    input  cz_pkg::cz_flit_t                  s0_tx_flit,
    output logic                        [2:0] s0_tx_credit,
    output logic                              s0_rx_valid,
    output cz_sock_pkg::cz_sock_class_e       s0_rx_class,
    output cz_pkg::cz_flit_t                  s0_rx_flit,
    input  logic                        [2:0] s0_rx_credit,

    // Socket 1 port
    input  logic                              s1_tx_valid,
    input  cz_sock_pkg::cz_sock_class_e       s1_tx_class,
    input  cz_pkg::cz_flit_t                  s1_tx_flit,
    output logic                        [2:0] s1_tx_credit,
    output logic                              s1_rx_valid,
    output cz_sock_pkg::cz_sock_class_e       s1_rx_class,
    output cz_pkg::cz_flit_t                  s1_rx_flit,
    input  logic                        [2:0] s1_rx_credit,

    cz_sock_phy_if ctl
);
  import cz_pkg::*;
  import cz_sock_pkg::*;

  // What one socket sent in one cycle
  typedef struct {
    longint unsigned sent;
    logic            valid;
    cz_sock_class_e  sclass;
    cz_flit_t        flit;
    logic [2:0]      credit;
  } beat_t;

  beat_t           queue       [2] [        $];
  longint unsigned now;
  int              stall_left  [2];
  int              hold_count  [2];
  bit              flit_owed   [2];
  int              flits_queued[2];
  int              withheld    [2];
  bit              was_in_reset[2];

  // Framing of what each socket sends, per class
  bit              open_packet [2] [        4];
  int              flits_left  [2] [        4];

  // Lines of each sender whose give-up waits for its RemoteAck
  bit              giveup_open [2] [cz_line_t];

  // No request for a line may leave a socket while a give-up of that line
  // waits for its RemoteAck. A closing link frees every give-up, so the
  // sender's LinkDown, LinkInit, reset or a cut ends the wait.
  function automatic void hold_check(int dir, cz_sock_class_e sclass, cz_flit_t flit);
    cz_sock_hdr_t  header;
    cz_sock_ctrl_t ctrl;
    if (sclass == SCLASS_CTRL) begin
      ctrl = cz_sock_ctrl_t'(flit.payload);
      if (ctrl.kind != CTRL_IDLE) giveup_open[dir].delete();
      return;
    end
    if (sclass != SCLASS_REQ) return;
    header = cz_sock_hdr_t'(flit.payload);
    if (giveup_open[dir].exists(header.line)) begin
      ctl.hold_errors[dir]++;
      $error(
          "link model: socket %0d sends REQ kind %0d for line %h before the RemoteAck of its give-up",
          dir, header.kind, header.line);
    end
    if (header.kind == REQ_PUTE || header.kind == REQ_PUTM || header.kind == REQ_DOWNGRADE)
      giveup_open[dir][header.line] = 1'b1;
  endfunction

  function automatic void frame_check(int dir, cz_sock_class_e sclass, cz_flit_t flit);
    cz_sock_hdr_t  header;
    cz_sock_ctrl_t ctrl;
    int            cls;
    int            data;
    cls = int'(sclass);

    // An end that leaves UP sends a LinkDown and nothing more of the
    // packets it was sending. The far end is no longer UP and drops their
    // flits, so the next session starts every class afresh.
    if (sclass == SCLASS_CTRL && flit.head) begin
      ctrl = cz_sock_ctrl_t'(flit.payload);
      if (ctrl.kind == CTRL_DOWN) begin
        for (int c = 0; c < 3; c++) begin
          if (open_packet[dir][c]) ctl.cut_packets[dir]++;
          open_packet[dir][c] = 1'b0;
        end
      end
    end

    if (flit.head) begin
      if (open_packet[dir][cls]) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d starts a class %0d packet inside another", dir, cls);
      end
      header = cz_sock_hdr_t'(flit.payload);
      if (!cz_sock_kind_known(sclass, header.kind)) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d sends unknown kind %0d in class %0d", dir, header.kind, cls);
      end
      data = sclass == SCLASS_CTRL ? 0 :
          int'(cz_sock_data_flits(sclass, header.kind, header.dirty));
      if (flit.tail != (data == 0)) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d class %0d kind %0d head with tail %0b", dir, cls,
               header.kind, flit.tail);
      end
      open_packet[dir][cls] = !flit.tail;
      flits_left[dir][cls]  = data;
      if (sclass != SCLASS_CTRL) begin
        ctl.heads[dir][cls]++;
        ctl.kind_heads[dir][cls][int'(header.kind)]++;
        if (ctl.watch_on && header.line == ctl.watch_line &&
            ctl.watch_sent[dir][cls][int'(header.kind)] == 0)
          ctl.watch_sent[dir][cls][int'(header.kind)] = now;
      end
      hold_check(dir, sclass, flit);
    end else begin
      if (!open_packet[dir][cls]) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d sends a class %0d data flit outside a packet", dir, cls);
      end
      flits_left[dir][cls]--;
      if (flit.tail != (flits_left[dir][cls] == 0)) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d class %0d packet with a wrong flit count", dir, cls);
      end
      if (flit.tail) open_packet[dir][cls] = 1'b0;
    end
  endfunction

  // A RemoteAck reaches the socket that gave the line up
  function automatic void acked(int dir, cz_sock_hdr_t header);
    if (header.kind != RSP_ACK) return;
    if (giveup_open[dir].exists(header.line)) ctl.giveups_acked[dir]++;
    giveup_open[dir].delete(header.line);
  endfunction

  // A head of the watched line reaches the other socket
  function automatic void watch(int dir, beat_t beat);
    cz_sock_hdr_t header;
    header = cz_sock_hdr_t'(beat.flit.payload);
    if (header.line != ctl.watch_line) return;
    if (ctl.watch_arrived[dir][int'(beat.sclass)][int'(header.kind)] == 0)
      ctl.watch_first_in[dir][int'(beat.sclass)][int'(header.kind)] = now;
    ctl.watch_arrived[dir][int'(beat.sclass)][int'(header.kind)]++;
  endfunction

  // Sample both senders, then deliver the oldest beat of each direction. A
  // beat sampled at this edge was on the sender's outputs in the cycle
  // before, and the receiver sees it LINK_DELAY cycles after that.
  always @(posedge clk) begin
    beat_t beat;
    logic  sender_rst_n[2];
    now++;
    ctl.cycle = now;
    sender_rst_n[0] = rst0_n;
    sender_rst_n[1] = rst1_n;
    for (int dir = 0; dir < 2; dir++) begin
      beat.sent   = now;
      beat.valid  = dir == 0 ? s0_tx_valid : s1_tx_valid;
      beat.sclass = dir == 0 ? s0_tx_class : s1_tx_class;
      beat.flit   = dir == 0 ? s0_tx_flit : s1_tx_flit;
      beat.credit = dir == 0 ? s0_rx_credit : s1_rx_credit;
      // A registered output may still show its last value in the first
      // cycle of reset, which the PHY carries like any other
      if (sender_rst_n[dir] !== 1'b1) begin
        for (int c = 0; c < 4; c++) open_packet[dir][c] = 1'b0;
        giveup_open[dir].delete();
        if (!was_in_reset[dir]) begin
          was_in_reset[dir] = 1'b1;
          if (!ctl.cut && (beat.valid === 1'b1 || beat.credit != 3'b000)) begin
            queue[dir].push_back(beat);
            if (beat.valid === 1'b1) flits_queued[dir]++;
          end
          continue;
        end
        if (beat.valid === 1'b1 || beat.credit !== 3'b000) begin
          ctl.rule_errors[dir]++;
          $error("link model: socket %0d drives its link outputs in reset", dir);
        end
        continue;
      end
      was_in_reset[dir] = 1'b0;
      if ($isunknown(
              beat.valid
          ) || $isunknown(
              beat.credit
          ) || (beat.valid && $isunknown(
              {beat.sclass, beat.flit.head, beat.flit.tail}
          ))) begin
        ctl.rule_errors[dir]++;
        $error("link model: socket %0d drives unknown link outputs", dir);
        continue;
      end
      if (beat.valid) begin
        frame_check(dir, beat.sclass, beat.flit);
        ctl.flits[dir][int'(beat.sclass)]++;
        if (beat.sclass == SCLASS_CTRL) begin
          ctl.last_ctrl[dir] = cz_sock_ctrl_t'(beat.flit.payload);
          if (ctl.last_ctrl[dir].kind == CTRL_DOWN) ctl.downs_sent[dir]++;
        end
      end
      for (int c = 0; c < 3; c++) if (beat.credit[c]) ctl.credits[dir][c]++;
      if (ctl.cut) continue;
      if (beat.valid || beat.credit != 3'b000) queue[dir].push_back(beat);
      if (beat.valid) flits_queued[dir]++;
    end
    if (ctl.cut) begin
      queue[0].delete();
      queue[1].delete();
      flits_queued[0] = 0;
      flits_queued[1] = 0;
      giveup_open[0].delete();
      giveup_open[1].delete();
    end

    for (int dir = 0; dir < 2; dir++) begin
      bit blocked;
      bit deliver;
      // Random stalls of a whole direction, and holds asked by a test. No
      // stall is longer than the 32 cycles a PHY may take. After a stall,
      // and every 33 cycles of a hold, beats pass until one carries a flit,
      // because beats of credits alone leave the far end's time-out running
      // and two stalls in a row would silence the link past its 64 cycles.
      if (stall_left[dir] > 0) begin
        stall_left[dir]--;
        blocked = 1'b1;
        flit_owed[dir] = 1'b1;
      end else if (ctl.hold[dir]) begin
        hold_count[dir]++;
        if (hold_count[dir] % 33 == 0) flit_owed[dir] = 1'b1;
        blocked = !flit_owed[dir];
      end else begin
        hold_count[dir] = 0;
        blocked = 1'b0;
        if (!flit_owed[dir] && ctl.stall_permille > 0 && $urandom_range(
                999
            ) < ctl.stall_permille) begin
          stall_left[dir] = $urandom_range(32, 1) - 1;
          blocked = 1'b1;
          ctl.stalls[dir]++;
        end
      end
      if (blocked) ctl.held_cycles[dir]++;

      // A flit planted by a test goes ahead of the queue
      if (ctl.plant[dir]) begin
        ctl.plant[dir] = 1'b0;
        deliver = 1'b1;
        beat = '{
            sent: now,
            valid: 1'b1,
            sclass: ctl.plant_class[dir],
            flit: ctl.plant_flit[dir],
            credit: 3'b000
        };
        ctl.planted[dir]++;
      end else begin
        deliver = queue[dir].size() > 0 && !blocked &&
            now + 1 >= queue[dir][0].sent + LINK_DELAY + ctl.extra_delay;
        if (deliver) beat = queue[dir].pop_front();
        else beat = '{sent: 0, valid: 1'b0, sclass: SCLASS_REQ, flit: '0, credit: 3'b000};
        if (deliver && beat.valid) flits_queued[dir]--;
      end

      // Cycles in which a flit waited that could have been delivered
      if (deliver && beat.valid) begin
        flit_owed[dir] = 1'b0;
        withheld[dir]  = 0;
      end else if (flits_queued[dir] > 0 &&
                   now + 1 >= queue[dir][0].sent + LINK_DELAY + ctl.extra_delay) begin
        withheld[dir]++;
        if (withheld[dir] > ctl.max_withheld[dir]) ctl.max_withheld[dir] = withheld[dir];
      end else begin
        withheld[dir] = 0;
      end
      if (dir == 0) begin
        s1_rx_valid  <= beat.valid;
        s1_rx_class  <= beat.valid ? beat.sclass : SCLASS_REQ;
        s1_rx_flit   <= beat.valid ? beat.flit : '0;
        s1_tx_credit <= beat.credit;
      end else begin
        s0_rx_valid  <= beat.valid;
        s0_rx_class  <= beat.valid ? beat.sclass : SCLASS_REQ;
        s0_rx_flit   <= beat.valid ? beat.flit : '0;
        s0_tx_credit <= beat.credit;
      end
      if (deliver && beat.valid && beat.sclass == SCLASS_RSP) begin
        ctl.rsp_delivered[dir]++;
        if (beat.flit.head) acked(1 - dir, cz_sock_hdr_t'(beat.flit.payload));
      end
      if (deliver && beat.valid && beat.flit.head && beat.sclass != SCLASS_CTRL && ctl.watch_on)
        watch(dir, beat);
      ctl.backlog[dir] = queue[dir].size();
      ctl.giveups_open[dir] = giveup_open[dir].size();
    end
  end

  initial begin
    s0_rx_valid  = 1'b0;
    s0_rx_class  = SCLASS_REQ;
    s0_rx_flit   = '0;
    s0_tx_credit = '0;
    s1_rx_valid  = 1'b0;
    s1_rx_class  = SCLASS_REQ;
    s1_rx_flit   = '0;
    s1_tx_credit = '0;
  end
endmodule
