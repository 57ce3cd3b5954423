// Home side of the I/O port testbench, included in tb_iop. It takes the
// port's requests, checks their format and order, applies writes to the
// memory and answers in any order after a random delay.

function automatic int unsigned count_ones(input logic [31:0] bits);
  int unsigned n;
  n = 0;
  for (int i = 0; i < 32; i++) n += int'(bits[i]);
  return n;
endfunction

// Fields that a request or an Unblock leaves zero; the NI fills src and ybit
function automatic void check_zero_fields(input cz_hdr_t hdr, input string what);
  cz_hdr_t rest;
  rest = hdr;
  rest.dst = '0;
  rest.msg = cz_msg_e'('0);
  rest.dunit = cz_unit_e'('0);
  rest.runit = cz_unit_e'('0);
  rest.txn = '0;
  rest.trk = '0;
  rest.line = '0;
  rest.req = '0;
  rest.partial = '0;
  if (rest != '0) error($sformatf("%s carries nonzero fields it does not use: %h", what, rest));
endfunction

// With two sockets a line whose address bit SOCK_BIT differs from our
// socket is served by the proxy home
function automatic bit remote_of(input cz_line_t line);
  logic [PADDR_W-1:0] addr;
  addr = {line, 6'd0};
  return two_sockets && addr[sock_bit] != socket;
endfunction

function automatic cz_node_t home_of(input cz_line_t line);
  if (remote_of(line)) return SOCK_HOME_NODE;
  return cz_node_t'(remap[ref_fold(line)]);
endfunction

function automatic cz_unit_e home_unit_of(input cz_line_t line);
  return remote_of(line) ? UNIT_SOCK_HOME : UNIT_HOME;
endfunction

// The oldest unmatched write of an ID
function automatic line_write_c oldest_of(input logic [AXI_ID_W-1:0] id);
  foreach (expect_writes[i]) begin
    if (expect_writes[i].burst.ax.id == id) return expect_writes[i];
  end
  return null;
endfunction

function automatic void take_read(input cz_hdr_t hdr, input int unsigned flits);
  answer_c answer;
  int unsigned trk;
  if (flits != 1) error($sformatf("ReadOnce of %0d flits", flits));
  if (hdr.partial) error("ReadOnce with partial set");
  if (hdr.txn >= TXN_W'(READ_TXNS)) begin
    error($sformatf("ReadOnce with txn %0d", hdr.txn));
    return;
  end
  if (read_txn_busy[hdr.txn]) error($sformatf("ReadOnce reuses txn %0d in flight", hdr.txn));
  if (!expect_reads.exists(hdr.line) || expect_reads[hdr.line] == 0) begin
    error($sformatf("ReadOnce of line %h beyond one for each read burst over it", hdr.line));
  end else begin
    expect_reads[hdr.line]--;
    if (expect_reads[hdr.line] == 0) expect_reads.delete(hdr.line);
  end
  read_txn_busy[hdr.txn] = 1'b1;
  if (count_ones(32'(read_txn_busy)) > max_reads_home)
    max_reads_home = count_ones(32'(read_txn_busy));
  do trk = rand_range(0, TRACKERS - 1); while (trk_busy[trk]);
  trk_busy[trk] = 1'b1;
  trk_data_sent[trk] = 1'b0;
  trk_line[trk] = hdr.line;
  answer = new();
  answer.data = 1'b1;
  answer.txn = hdr.txn;
  answer.trk = TRK_W'(trk);
  answer.line = hdr.line;
  answer.write = null;
  answer.due = cycle + rand_range(1, lat_max);
  answers.push_back(answer);
endfunction

function automatic void take_write(input cz_flit_t flits[$]);
  cz_hdr_t hdr;
  logic partial;
  line_mask_t mask;
  line_data_t data;
  line_write_c found;
  answer_c answer;
  int unsigned index;
  hdr = cz_hdr_t'(flits[0].payload);
  partial = hdr.msg == MSG_WRITEPARTIAL;
  if (hdr.partial != partial) error("write with the partial bit not matching its type");
  if (flits.size() != (partial ? 6 : 5)) begin
    error($sformatf("write packet of %0d flits", flits.size()));
    return;
  end
  if (hdr.txn < TXN_W'(READ_TXNS) || hdr.txn >= TXN_W'(READ_TXNS + WRITE_TXNS)) begin
    error($sformatf("write with txn %0d", hdr.txn));
    return;
  end
  if (write_txn_busy[hdr.txn-READ_TXNS]) error($sformatf("write reuses txn %0d", hdr.txn));
  mask = '1;
  if (partial) begin
    mask = flits[1].payload[63:0];
    if (flits[1].payload[127:64] != '0) error("mask flit with nonzero upper bits");
    if (mask == '1) error("WritePartial with a full mask");
    cover_partial++;
  end else begin
    cover_full++;
  end
  for (int c = 0; c < BEATS_PER_LINE; c++) begin
    data[c*PAYLOAD_W+:PAYLOAD_W] = flits[flits.size()-BEATS_PER_LINE+c].payload;
  end

  // Find the burst run it carries, preferring the oldest of an ID
  found = null;
  index = 0;
  foreach (expect_writes[i]) begin
    line_write_c run;
    logic same;
    run = expect_writes[i];
    if (run.line != hdr.line || run.mask != mask) continue;
    same = 1'b1;
    for (int k = 0; k < LINE_BYTES; k++) begin
      if (mask[k] && run.data[8*k+:8] != data[8*k+:8]) same = 1'b0;
    end
    if (!same) continue;
    if (found == null || (oldest_of(
            run.burst.ax.id
        ) == run && oldest_of(
            found.burst.ax.id
        ) != found)) begin
      found = run;
      index = i;
    end
  end
  if (found == null) begin
    error($sformatf(
          "%s of line %h mask %h matches no write burst",
          partial ? "WritePartial" : "WriteLine",
          hdr.line,
          mask
          ));
    return;
  end
  if (oldest_of(found.burst.ax.id) != found) begin
    error($sformatf(
          "write of line %h for AWID %0d overtook an older write of its ID",
          hdr.line,
          found.burst.ax.id
          ));
  end
  if (id_at_home[found.burst.ax.id] != 0) begin
    error($sformatf(
          "write of line %h for AWID %0d issued before the previous WriteDone",
          hdr.line,
          found.burst.ax.id
          ));
  end
  expect_writes.delete(index);
  id_at_home[found.burst.ax.id]++;
  write_txn_busy[hdr.txn-READ_TXNS] = 1'b1;
  if (count_ones(32'(write_txn_busy)) > max_writes_home)
    max_writes_home = count_ones(32'(write_txn_busy));
  if (!poisoned(hdr.line, 1'b1)) write_line(hdr.line, mask, data);
  answer = new();
  answer.data = 1'b0;
  answer.txn = hdr.txn;
  answer.trk = '0;
  answer.line = hdr.line;
  answer.write = found;
  // A slow WriteDone keeps the train's writes at home until the port has
  // sent the rest of its round.
  answer.due = cycle +
      (found.burst.train ? rand_range(lat_max / 2, lat_max) : rand_range(1, lat_max));
  answers.push_back(answer);
endfunction

function automatic void take_packet();
  cz_hdr_t hdr;
  hdr = cz_hdr_t'(tx_packet[0].payload);
  last_progress = cycle;
  if (hdr.dunit != home_unit_of(hdr.line)) error($sformatf("request with dunit %0d", hdr.dunit));
  if (hdr.runit != UNIT_IOP) error($sformatf("request with runit %0d", hdr.runit));
  if (hdr.req != NODE) error("request without the port's node in req");
  if (hdr.dst != home_of(hdr.line)) begin
    error($sformatf(
          "request for line %h sent to node %0d, home is %0d", hdr.line, hdr.dst, home_of(hdr.line)
          ));
  end
  check_zero_fields(hdr, "request");
  unique case (hdr.msg)
    MSG_READONCE: take_read(hdr, tx_packet.size());
    MSG_WRITELINE, MSG_WRITEPARTIAL: take_write(tx_packet);
    default: error($sformatf("request stream carries message %0d", hdr.msg));
  endcase
  tx_packet.delete();
endfunction

function automatic void check_unblock();
  cz_hdr_t hdr;
  hdr = cz_hdr_t'(txr_flit.payload);
  last_progress = cycle;
  if (!txr_flit.head || !txr_flit.tail) error("Unblock is not a single flit");
  if (hdr.msg != MSG_UNBLOCK || hdr.dunit != home_unit_of(hdr.line)) begin
    error($sformatf("response stream carries message %0d for unit %0d", hdr.msg, hdr.dunit));
    return;
  end
  if (hdr.dst != home_of(hdr.line))
    error($sformatf("Unblock of line %h to node %0d", hdr.line, hdr.dst));
  check_zero_fields(hdr, "Unblock");
  if (hdr.txn != '0 || hdr.req != '0 || hdr.partial) error("Unblock with txn, req or partial set");
  if (!trk_busy[hdr.trk] || !trk_data_sent[hdr.trk] || trk_line[hdr.trk] != hdr.line) begin
    error($sformatf("Unblock for tracker %0d line %h that waits for none", hdr.trk, hdr.line));
    return;
  end
  trk_busy[hdr.trk] = 1'b0;
  trk_data_sent[hdr.trk] = 1'b0;
endfunction

// An answer has left in full
function automatic void answer_delivered(input answer_c answer);
  last_progress = cycle;
  if (answer == null) return;
  if (answer.data) begin
    trk_data_sent[answer.trk] = 1'b1;
    read_txn_busy[answer.txn] = 1'b0;
    if (!deliveries.exists(answer.line)) deliveries[answer.line] = new();
    deliveries[answer.line].body.push_back(answer.body);
    deliveries[answer.line].delivered.push_back(cycle);
  end else begin
    burst_c burst;
    burst = answer.write.burst;
    write_txn_busy[answer.txn-READ_TXNS] = 1'b0;
    foreach (open_writes[i]) begin
      if (open_writes[i] == answer.write) begin
        open_writes.delete(i);
        break;
      end
    end
    id_at_home[burst.ax.id]--;
    burst.runs_done++;
    if (poisoned(answer.line, 1'b1)) burst.err = 1'b1;
  end
endfunction

// Line writes that may be at home together: among the oldest open ones, the
// oldest of each AWID once W has brought all of its data. We look only at the
// WRITE_TXNS oldest because the port holds that many and takes them in order.
function automatic int unsigned writes_allowed();
  logic [IDS-1:0] seen;
  int unsigned allowed;
  seen = '0;
  allowed = 0;
  for (int i = 0; i < open_writes.size() && i < WRITE_TXNS; i++) begin
    line_write_c run;
    run = open_writes[i];
    if (!seen[run.burst.ax.id] && w_taken > run.last_w) allowed++;
    seen[run.burst.ax.id] = 1'b1;
  end
  return allowed;
endfunction

// Floor of writes at home
// The floor is checked in every window where the traffic allowed that many
// writes at home for write_window_min cycles or more. The default of 56 is
// eight 6-flit WritePartials at one flit a cycle plus 8 cycles through the port.
function automatic void end_write_window();
  if (write_window >= write_window_min) begin
    write_windows++;
    if (!write_window_reached) begin
      error($sformatf(
            "%0d writes were allowed at home for %0d cycles from cycle %0d, but the port sent fewer",
            min_writes_out,
            write_window,
            write_window_start
            ));
    end
  end
  if (write_window > longest_write_window) longest_write_window = write_window;
  write_window = 0;
  write_window_reached = 1'b0;
endfunction

function automatic void watch_write_window();
  if (min_writes_out == 0) return;
  if (writes_allowed() < min_writes_out) begin
    if (write_window != 0) end_write_window();
    return;
  end
  if (write_window == 0) write_window_start = cycle;
  write_window++;
  if (count_ones(32'(write_txn_busy)) >= min_writes_out) write_window_reached = 1'b1;
endfunction

function automatic void observe_home();
  if (rxr_valid) begin
    if (!rxr_ready) begin
      error("receive stream held");
    end else begin
      cz_flit_t flit;
      flit = rx_packet.pop_front();
      if (flit.tail) begin
        answer_delivered(rx_answer);
        rx_answer = null;
      end
    end
  end
  if (txq_valid && txq_ready) begin
    if (txq_flit.head != (tx_packet.size() == 0)) error("request flit with a wrong head bit");
    tx_packet.push_back(txq_flit);
    if (txq_flit.tail) take_packet();
    else if (tx_packet.size() > MAX_PKT_FLITS) error("request packet without a tail");
  end
  if (txr_valid && txr_ready) check_unblock();
endfunction

function automatic cz_flit_t make_flit(input logic head, input logic tail,
                                       input cz_payload_t payload);
  cz_flit_t flit;
  flit.head = head;
  flit.tail = tail;
  flit.payload = payload;
  return flit;
endfunction

// Build the next answer, or now and then a message the port does not expect
function automatic void next_answer();
  cz_hdr_t hdr;
  answer_c answer;
  int unsigned due[$];
  hdr = '0;
  hdr.dst = NODE;
  hdr.src = cz_node_t'($urandom);
  hdr.dunit = UNIT_IOP;
  if (ops_made < num_ops && chance(stray_pct)) begin
    int unsigned body;
    int unsigned kind;
    hdr.line = pages[0][PADDR_W-1:OFFSET_W] | cz_line_t'($urandom % 64);
    hdr.txn = TXN_W'(rand_range(READ_TXNS + WRITE_TXNS, (1 << TXN_W) - 1));
    kind = rand_range(0, 2);
    unique case (kind)
      0: hdr.msg = MSG_DATA;
      1: hdr.msg = MSG_WRITEDONE;
      default: hdr.msg = MSG_GRANT;
    endcase
    body = hdr.msg == MSG_DATA ? BEATS_PER_LINE : 0;
    rx_packet.push_back(make_flit(1'b1, body == 0, cz_payload_t'(hdr)));
    for (int c = 0; c < body; c++) begin
      rx_packet.push_back(make_flit(1'b0, c == body - 1, {$urandom, $urandom, $urandom, $urandom}));
    end
    expect_errors.push_back('{code: ERR_UNEXPECTED, msg: hdr.msg, line: hdr.line});
    rx_answer = null;
    cover_stray++;
    return;
  end
  foreach (answers[i]) if (answers[i].due <= cycle) due.push_back(i);
  if (due.size() == 0) return;
  answer = answers[due[$urandom%due.size()]];
  foreach (answers[i]) begin
    if (answers[i] == answer) begin
      answers.delete(i);
      break;
    end
  end
  rx_answer = answer;
  hdr.txn   = answer.txn;
  hdr.line  = answer.line;
  if (answer.data) begin
    line_data_t data;
    hdr.msg = MSG_DATA;
    hdr.trk = answer.trk;
    hdr.err = poisoned(answer.line, 1'b0);
    data = line_now(answer.line);
    if (hdr.err) begin
      data = {8{$urandom, $urandom}};
      cover_data_err++;
      expect_errors.push_back('{code: ERR_DMA, msg: MSG_DATA, line: answer.line});
    end else if (chance(churn_pct)) begin
      // Another agent stores to the line once the Data has left
      line_data_t store;
      for (int k = 0; k < LINE_BITS / 32; k++) store[k*32+:32] = $urandom;
      write_line(answer.line, '1, store);
      cover_churn++;
    end
    answer.body = data;
    rx_packet.push_back(make_flit(1'b1, 1'b0, cz_payload_t'(hdr)));
    for (int c = 0; c < BEATS_PER_LINE; c++) begin
      rx_packet.push_back(make_flit(1'b0, c == BEATS_PER_LINE - 1, data[c*PAYLOAD_W+:PAYLOAD_W]));
    end
  end else begin
    hdr.msg = MSG_WRITEDONE;
    hdr.src = home_of(answer.line);
    hdr.err = poisoned(answer.line, 1'b1);
    if (hdr.err) begin
      cover_done_err++;
      expect_errors.push_back('{code: ERR_DMA, msg: MSG_WRITEDONE, line: answer.line});
    end
    rx_packet.push_back(make_flit(1'b1, 1'b1, cz_payload_t'(hdr)));
  end
endfunction

function automatic void drive_home();
  txq_ready <= chance(txq_ready_pct);
  txr_ready <= chance(txr_ready_pct);
  if (!rxr_valid || rxr_ready) begin
    rxr_valid <= 1'b0;
    if (rx_packet.size() == 0) next_answer();
    if (rx_packet.size() != 0 && !chance(rx_gap_pct)) begin
      rxr_valid <= 1'b1;
      rxr_flit  <= rx_packet[0];
    end
  end
endfunction
