// Memory bridge testbench with a reference memory.
module tb_mem;
  import cz_pkg::*;
  import tb_mem_pkg::*;

  localparam int unsigned RD_IDS = 32;
  localparam int unsigned WR_IDS = 16;
  localparam longint IDLE_LIMIT = 20000;

  // Settings
  int unsigned num_ops;
  int unsigned num_lines;
  int unsigned read_pct;
  int unsigned burst;
  int unsigned partial_pct;
  int unsigned stray_pct;
  int unsigned gap_pct;
  int unsigned sink_ready_pct;
  int unsigned sink_stall_pct;
  int unsigned num_resets;
  int unsigned err_pct;
  logic expect_full;
  longint max_cycles;

  logic clk;
  logic rst_n;

  logic f_valid;
  logic f_ready;
  cz_flit_t f_flit;
  logic r_valid;
  logic r_ready;
  cz_flit_t r_flit;
  logic aw_valid;
  logic aw_ready;
  cz_axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  cz_axi_w_t w;
  logic b_valid;
  logic b_ready;
  cz_axi_b_t b;
  logic ar_valid;
  logic ar_ready;
  cz_axi_ax_t ar;
  logic axr_valid;
  logic axr_ready;
  cz_axi_r_t axr;
  logic err_valid;
  cz_err_rec_t err;
  logic applied_valid;
  cz_line_t applied_line;
  line_data_t applied_data;
  line_mask_t applied_mask;

  cz_mem u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_node     (cz_node_t'(6'd16)),
      .i_f_valid  (f_valid),
      .o_f_ready  (f_ready),
      .i_f_flit   (f_flit),
      .o_r_valid  (r_valid),
      .i_r_ready  (r_ready),
      .o_r_flit   (r_flit),
      .o_aw_valid (aw_valid),
      .i_aw_ready (aw_ready),
      .o_aw       (aw),
      .o_w_valid  (w_valid),
      .i_w_ready  (w_ready),
      .o_w        (w),
      .i_b_valid  (b_valid),
      .o_b_ready  (b_ready),
      .i_b        (b),
      .o_ar_valid (ar_valid),
      .i_ar_ready (ar_ready),
      .o_ar       (ar),
      .i_axr_valid(axr_valid),
      .o_axr_ready(axr_ready),
      .i_axr      (axr),
      .o_err_valid(err_valid),
      .o_err      (err)
  );

  tb_mem_axi_slave u_slave (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_aw_valid     (aw_valid),
      .o_aw_ready     (aw_ready),
      .i_aw           (aw),
      .i_w_valid      (w_valid),
      .o_w_ready      (w_ready),
      .i_w            (w),
      .o_b_valid      (b_valid),
      .i_b_ready      (b_ready),
      .o_b            (b),
      .i_ar_valid     (ar_valid),
      .o_ar_ready     (ar_ready),
      .i_ar           (ar),
      .o_r_valid      (axr_valid),
      .i_r_ready      (axr_ready),
      .o_r            (axr),
      .o_applied_valid(applied_valid),
      .o_applied_line (applied_line),
      .o_applied_data (applied_data),
      .o_applied_mask (applied_mask)
  );

  // Reference state
  typedef struct {
    cz_line_t   line;
    line_data_t data;
    line_mask_t mask;
  } write_t;

  cz_line_t pool[$];
  line_data_t ref_mem[cz_line_t];
  int unsigned reads_out[cz_line_t];
  int unsigned writes_out[cz_line_t];
  cz_hdr_t expect_data[int];
  cz_hdr_t expect_ack[int];
  write_t expect_apply[$];
  cz_err_rec_t expect_axi_err[$];
  cz_err_rec_t expect_stray_err[$];
  int unsigned read_tag;
  int unsigned write_tag;

  // Statistics
  longint cycle;
  longint last_progress;
  int unsigned ops_made;
  int unsigned data_seen;
  int unsigned acks_seen;
  int unsigned partials;
  int unsigned strays;
  int unsigned errors_seen;
  int unsigned resets_done;
  int unsigned axi_reads_out;
  int unsigned axi_writes_out;
  int unsigned max_reads_out;
  int unsigned max_writes_out;
  int unsigned interleaves;
  int unsigned first_cycle_checks;
  logic [AXI_ID_W-1:0] last_r_id;
  logic r_mid_burst;

  initial begin
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 48;
    if (!$value$plusargs("READ_PCT=%d", read_pct)) read_pct = 50;
    if (!$value$plusargs("BURST=%d", burst)) burst = 0;
    if (!$value$plusargs("PARTIAL_PCT=%d", partial_pct)) partial_pct = 30;
    if (!$value$plusargs("STRAY_PCT=%d", stray_pct)) stray_pct = 0;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("SINK_READY_PCT=%d", sink_ready_pct)) sink_ready_pct = 80;
    if (!$value$plusargs("SINK_STALL_PCT=%d", sink_stall_pct)) sink_stall_pct = 1;
    if (!$value$plusargs("RESETS=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("ERR_PCT=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    expect_full = $test$plusargs("EXPECT_FULL");
    for (int i = 0; i < num_lines; i++) begin
      cz_line_t line;
      logic fresh;
      do begin
        line  = {$urandom, $urandom};
        fresh = 1'b1;
        foreach (pool[k]) if (pool[k] == line) fresh = 1'b0;
      end while (!fresh);
      pool.push_back(line);
      ref_mem[line] = init_line(line);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scoreboard reset
  // Outstanding work is lost in a reset, and memory holds whatever writes
  // had landed, so the reference restarts from the model's contents.
  function automatic void restart_reference();
    foreach (pool[i]) ref_mem[pool[i]] = u_slave.peek_line(pool[i]);
    reads_out.delete();
    writes_out.delete();
    expect_data.delete();
    expect_ack.delete();
    expect_apply.delete();
    expect_axi_err.delete();
    expect_stray_err.delete();
  endfunction

  // Message generation
  function automatic cz_hdr_t random_header();
    cz_hdr_t hdr;
    hdr = {$urandom, $urandom, $urandom, $urandom};
    return hdr;
  endfunction

  function automatic cz_flit_t make_flit(input logic head, input logic tail,
                                         input cz_payload_t payload);
    cz_flit_t flit;
    flit.head = head;
    flit.tail = tail;
    flit.payload = payload;
    return flit;
  endfunction

  function automatic void make_read(input cz_line_t line, ref cz_flit_t pkt[$]);
    cz_hdr_t hdr;
    cz_hdr_t want;
    logic [15:0] tag;
    tag = 16'(read_tag++);
    hdr = random_header();
    hdr.msg = MSG_MEMREAD;
    hdr.line = line;
    hdr.req = tag[15:10];
    hdr.txn = tag[9:5];
    hdr.trk = tag[4:0];
    hdr.dunit =
        cz_unit_e'(rand_range(0, 1) == 0 ? UNIT_AGENT : (chance(50) ? UNIT_HOME : UNIT_IOP));
    hdr.grant = cz_grant_e'(rand_range(0, 2));
    want = '0;
    want.dst = hdr.req;
    want.msg = MSG_DATA;
    want.dunit = hdr.dunit;
    want.txn = hdr.txn;
    want.trk = hdr.trk;
    want.line = line;
    want.grant = hdr.grant;
    want.acks = hdr.acks;
    want.err = line_has_err(line, err_pct);
    if (expect_data.exists(int'(tag))) $fatal(1, "read tag %0d reused", tag);
    expect_data[int'(tag)] = want;
    reads_out[line] = reads_out.exists(line) ? reads_out[line] + 1 : 1;
    pkt.push_back(make_flit(1'b1, 1'b1, cz_payload_t'(hdr)));
  endfunction

  function automatic void make_write(input cz_line_t line, ref cz_flit_t pkt[$]);
    cz_hdr_t hdr;
    cz_hdr_t want;
    logic [10:0] tag;
    line_data_t data;
    line_mask_t mask;
    tag = 11'(write_tag++);
    hdr = random_header();
    hdr.msg = MSG_MEMWRITE;
    hdr.line = line;
    hdr.src = tag[10:5];
    hdr.trk = tag[4:0];
    hdr.partial = chance(partial_pct);
    for (int k = 0; k < LINE_BITS / 32; k++) data[k*32+:32] = $urandom;
    mask = hdr.partial ? {$urandom, $urandom} : '1;
    if (hdr.partial && chance(10)) mask = chance(50) ? '0 : '1;
    want = '0;
    want.dst = hdr.src;
    want.msg = MSG_MEMWRITEACK;
    want.dunit = UNIT_HOME;
    want.trk = hdr.trk;
    want.line = line;
    want.err = line_has_err(line, err_pct);
    if (expect_ack.exists(int'(tag))) $fatal(1, "write tag %0d reused", tag);
    expect_ack[int'(tag)] = want;
    writes_out[line] = writes_out.exists(line) ? writes_out[line] + 1 : 1;
    expect_apply.push_back('{line: line, data: data, mask: mask});
    ref_mem[line] = merge(ref_mem[line], data, mask);
    if (hdr.partial) partials++;
    pkt.push_back(make_flit(1'b1, 1'b0, cz_payload_t'(hdr)));
    if (hdr.partial) pkt.push_back(make_flit(1'b0, 1'b0, {$urandom, $urandom, mask}));
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      pkt.push_back(make_flit(1'b0, beat == BEATS_PER_LINE - 1, data[beat*PAYLOAD_W+:PAYLOAD_W]));
    end
  endfunction

  // A class F message the bridge does not serve, sometimes with a body
  function automatic void make_stray(ref cz_flit_t pkt[$]);
    cz_hdr_t hdr;
    int unsigned body;
    hdr = random_header();
    hdr.msg = chance(50) ? MSG_FWDGETS : MSG_RECALL;
    body = chance(50) ? 0 : rand_range(1, 5);
    expect_stray_err.push_back('{code: ERR_UNEXPECTED, msg: hdr.msg, line: hdr.line});
    pkt.push_back(make_flit(1'b1, body == 0, cz_payload_t'(hdr)));
    for (int k = 0; k < body; k++) begin
      pkt.push_back(make_flit(1'b0, k == body - 1, {$urandom, $urandom, $urandom, $urandom}));
    end
  endfunction

  // Home never has a read and a write to one line at a time, so a line is
  // read only with no write outstanding and written only with no read
  // outstanding. Writes to one line may pile up.
  function automatic logic make_message(input logic want_read, ref cz_flit_t pkt[$]);
    if (chance(stray_pct)) begin
      make_stray(pkt);
      strays++;
      return 1'b1;
    end
    for (int attempt = 0; attempt < 8; attempt++) begin
      cz_line_t line;
      line = pool[$urandom%pool.size()];
      if (want_read && !writes_out.exists(line)) begin
        make_read(line, pkt);
        return 1'b1;
      end
      if (!want_read && !reads_out.exists(line)) begin
        make_write(line, pkt);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Driver and reset control
  cz_flit_t pkt[$];
  int unsigned reset_left;
  int unsigned reset_wait;
  int unsigned next_reset_op;
  logic first_cycle;
  bit in_reset;

  initial begin
    rst_n = 1'b0;
    f_valid = 1'b0;
    f_flit = '0;
    reset_left = 4;
    reset_wait = 0;
    first_cycle = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // The fabric gates the AXI readies and valids with reset at its pins,
      // and the bridge's own AXI valids are low from the first edge in reset
      if (f_ready || r_valid) begin
        fail($sformatf("bridge stream handshake signal asserted in reset"));
      end
      if (in_reset && (aw_valid || w_valid || ar_valid)) begin
        fail($sformatf("bridge AXI valid asserted after the first edge in reset"));
      end
      pkt.delete();
      restart_reference();
      f_valid <= 1'b0;
      if (reset_left > 0) reset_left--;
      if (reset_left == 0) begin
        // Offer a message in the first cycle after reset
        void'(make_message(resets_done % 2 == 0, pkt));
        f_valid <= 1'b1;
        f_flit  <= pkt[0];
        ops_made++;
        first_cycle <= 1'b1;
        rst_n <= 1'b1;
        next_reset_op = resets_done < num_resets ?
            ops_made + rand_range(num_ops / (num_resets + 2), num_ops / (num_resets + 1)) : '1;
        last_progress = cycle;
      end
    end else begin
      if (first_cycle) begin
        if (!f_ready) fail($sformatf("message not taken in the first cycle after reset"));
        first_cycle_checks++;
        first_cycle <= 1'b0;
      end
      if (f_valid && f_ready) begin
        void'(pkt.pop_front());
        last_progress = cycle;
      end
      if (pkt.size() == 0 && ops_made < num_ops) begin
        if (make_message(burst != 0 ? (ops_made / burst) % 2 == 0 : chance(read_pct), pkt)) begin
          ops_made++;
        end
      end
      if (f_valid && !f_ready) begin
        f_valid <= 1'b1;
      end else if (pkt.size() > 0 && !chance(gap_pct)) begin
        f_valid <= 1'b1;
        f_flit  <= pkt[0];
      end else begin
        f_valid <= 1'b0;
        f_flit  <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      end

      // Reset in mid-traffic
      if (ops_made >= next_reset_op && reset_wait == 0) begin
        reset_wait = rand_range(1, 60);
        next_reset_op = '1;
      end
      if (reset_wait > 0) begin
        reset_wait--;
        if (reset_wait == 0) begin
          rst_n   <= 1'b0;
          f_valid <= 1'b0;
          reset_left = rand_range(2, 5);
          resets_done++;
          $display("%0d: reset %0d after %0d messages, %0d reads and %0d writes at AXI", cycle,
                   resets_done, ops_made, axi_reads_out, axi_writes_out);
        end
      end
    end
    in_reset = !rst_n;
  end

  // Output stream sink and checker
  cz_hdr_t rx_hdr;
  int rx_tag;
  int unsigned rx_beat;
  logic rx_in_data;
  int unsigned stall_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_in_data = 1'b0;
      stall_left = 0;
      r_ready <= chance(50);
    end else begin
      if (r_valid && r_ready) begin
        last_progress = cycle;
        if (!rx_in_data) begin
          rx_hdr = cz_hdr_t'(r_flit.payload);
          if (!r_flit.head) fail($sformatf("R stream: data flit where a header was due"));
          if (rx_hdr.msg == MSG_DATA) begin
            rx_tag = int'({rx_hdr.dst, rx_hdr.txn[4:0], rx_hdr.trk[4:0]});
            if (r_flit.tail) fail($sformatf("R stream: Data header with tail set"));
            if (!expect_data.exists(rx_tag)) begin
              fail($sformatf("R stream: unexpected Data %p", rx_hdr));
            end else if (rx_hdr !== expect_data[rx_tag]) begin
              fail($sformatf("R stream: Data header %p, expected %p", rx_hdr, expect_data[rx_tag]));
            end
            rx_in_data = 1'b1;
            rx_beat = 0;
          end else if (rx_hdr.msg == MSG_MEMWRITEACK) begin
            rx_tag = int'({rx_hdr.dst, rx_hdr.trk[4:0]});
            if (!r_flit.tail) fail($sformatf("R stream: MemWriteAck without tail"));
            if (!expect_ack.exists(rx_tag)) begin
              fail($sformatf("R stream: unexpected MemWriteAck %p", rx_hdr));
            end else begin
              if (rx_hdr !== expect_ack[rx_tag]) begin
                fail($sformatf("R stream: MemWriteAck %p, expected %p", rx_hdr, expect_ack[rx_tag]
                     ));
              end
              expect_ack.delete(rx_tag);
            end
            if (writes_out.exists(rx_hdr.line)) begin
              writes_out[rx_hdr.line]--;
              if (writes_out[rx_hdr.line] == 0) writes_out.delete(rx_hdr.line);
            end
            acks_seen++;
          end else begin
            fail($sformatf("R stream: message type %s", rx_hdr.msg.name()));
          end
          if (rx_hdr.err) begin
            expect_axi_err.push_back('{code: ERR_AXI,
                                     msg: rx_hdr.msg == MSG_DATA ? MSG_MEMREAD : MSG_MEMWRITE,
                                     line: rx_hdr.line});
          end
        end else begin
          if (r_flit.head) fail($sformatf("R stream: header inside a Data packet"));
          if (r_flit.tail != (rx_beat == BEATS_PER_LINE - 1))
            fail($sformatf("R stream: tail on beat %0d", rx_beat));
          if (!ref_mem.exists(rx_hdr.line)) begin
            fail($sformatf("R stream: Data for unknown line %h", rx_hdr.line));
          end else if (r_flit.payload !== ref_mem[rx_hdr.line][rx_beat*PAYLOAD_W+:PAYLOAD_W]) begin
            fail($sformatf(
                 "R stream: line %h beat %0d is %h, expected %h",
                 rx_hdr.line,
                 rx_beat,
                 r_flit.payload,
                 ref_mem[rx_hdr.line][rx_beat*PAYLOAD_W+:PAYLOAD_W]
                 ));
          end
          rx_beat++;
          if (rx_beat == BEATS_PER_LINE) begin
            rx_in_data = 1'b0;
            expect_data.delete(rx_tag);
            if (reads_out.exists(rx_hdr.line)) begin
              reads_out[rx_hdr.line]--;
              if (reads_out[rx_hdr.line] == 0) reads_out.delete(rx_hdr.line);
            end
            data_seen++;
          end
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        r_ready <= 1'b0;
      end else if (chance(sink_stall_pct)) begin
        stall_left = rand_range(10, 120);
        r_ready <= 1'b0;
      end else begin
        r_ready <= chance(sink_ready_pct);
      end
    end
  end

  // Error reports and landed writes
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      errors_seen++;
      if (err.code == ERR_UNEXPECTED && expect_stray_err.size() != 0) begin
        cz_err_rec_t want;
        want = expect_stray_err.pop_front();
        if (err !== want) fail($sformatf("error report %p, expected %p", err, want));
      end else if (err.code == ERR_AXI && expect_axi_err.size() != 0) begin
        cz_err_rec_t want;
        want = expect_axi_err.pop_front();
        if (err !== want) fail($sformatf("error report %p, expected %p", err, want));
      end else begin
        fail($sformatf("unexpected error report %p", err));
      end
    end
    // A write that lands just before a reset is reported in the reset cycle,
    // when the reference already holds it.
    if (rst_n && applied_valid) begin
      int found;
      found = -1;
      foreach (expect_apply[k]) begin
        if (found < 0 && expect_apply[k].line == applied_line) found = k;
      end
      if (found < 0) begin
        fail($sformatf("write to line %h landed with none outstanding", applied_line));
      end else begin
        write_t want;
        want = expect_apply[found];
        expect_apply.delete(found);
        if (applied_mask !== want.mask || merge(
                '0, applied_data, applied_mask
            ) !== merge(
                '0, want.data, want.mask
            )) begin
          fail($sformatf("write to line %h landed out of order or corrupted", applied_line));
        end
      end
    end
  end

  // AXI occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_reads_out = 0;
      axi_writes_out = 0;
      r_mid_burst = 1'b0;
    end else begin
      if (ar_valid && ar_ready) axi_reads_out++;
      if (axr_valid && axr_ready) begin
        if (r_mid_burst && axr.id != last_r_id) interleaves++;
        r_mid_burst = !axr.last;
        last_r_id   = axr.id;
        if (axr.last) axi_reads_out--;
      end
      if (aw_valid && aw_ready) axi_writes_out++;
      if (b_valid && b_ready) axi_writes_out--;
      if (axi_reads_out > max_reads_out) max_reads_out = axi_reads_out;
      if (axi_writes_out > max_writes_out) max_writes_out = axi_writes_out;
      if (axi_reads_out > RD_IDS) fail($sformatf("%0d reads outstanding", axi_reads_out));
      if (axi_writes_out > WR_IDS) fail($sformatf("%0d writes outstanding", axi_writes_out));
    end
  end

  // End of test
  always @(posedge clk) begin
    if (cycle > max_cycles || cycle - last_progress > IDLE_LIMIT) begin
      $fatal(1, "watchdog: cycle %0d, %0d of %0d messages, %0d reads and %0d writes open", cycle,
             ops_made, num_ops, expect_data.size(), expect_ack.size());
    end
    if (rst_n && ops_made >= num_ops && pkt.size() == 0 && !f_valid && expect_data.size() == 0
        && expect_ack.size() == 0 && resets_done >= num_resets) begin
      finish_test();
    end
  end

  task automatic finish_test();
    repeat (4) @(posedge clk);
    foreach (pool[i]) begin
      if (u_slave.peek_line(pool[i]) !== ref_mem[pool[i]]) begin
        fail($sformatf("final memory of line %h differs from the reference", pool[i]));
      end
    end
    if (expect_apply.size() != 0) fail($sformatf("%0d writes never landed", expect_apply.size()));
    if (expect_axi_err.size() + expect_stray_err.size() != 0) begin
      fail($sformatf("%0d error reports missing", expect_axi_err.size() + expect_stray_err.size()));
    end
    if (first_cycle_checks != resets_done + 1)
      fail($sformatf("first-cycle check ran %0d times", first_cycle_checks));
    if (expect_full && (max_reads_out != RD_IDS || max_writes_out != WR_IDS)) begin
      fail($sformatf(
           "outstanding peaks %0d reads and %0d writes, expected %0d and %0d",
           max_reads_out,
           max_writes_out,
           RD_IDS,
           WR_IDS
           ));
    end
    if (err_pct != 0 && errors_seen == 0) fail($sformatf("no AXI error was reported"));
    if (stray_pct != 0 && strays == 0) fail($sformatf("no stray message was sent"));
    $display("cycles %0d, messages %0d, Data %0d, MemWriteAck %0d, partial %0d, stray %0d", cycle,
             ops_made, data_seen, acks_seen, partials, strays);
    $display(
        "peak outstanding %0d reads, %0d writes; interleaved beats %0d; errors %0d; resets %0d",
        max_reads_out, max_writes_out, interleaves, errors_seen, resets_done);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
    end
    $finish;
  endtask

endmodule
