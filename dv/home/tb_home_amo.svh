// AMO and DMA tests of the home slice testbench.

task automatic amo(input cz_node_t n, input int l, input cz_amo_e op, input logic dw,
                   input logic [5:0] offset, input logic [63:0] operand);
  amo_issue(n, l, op, dw, offset, operand, 1'b0, 1'b0);
  wait_done(n, l, 5000);
endtask

task automatic wait_iop(input int l, input longint limit);
  longint start;
  start = cycle;
  while (iop_pend[l] != IOP_NONE) begin
    @(posedge clk);
    if (cycle - start > limit) $fatal(1, "I/O port request for %h not complete", lines[l]);
  end
endtask

// Reads the line back through a GetS, whose fill is checked against the
// model's last value, then lets the reader drop its copy
task automatic read_back(input cz_node_t n, input int l);
  op(n, l, MSG_GETS);
  if (ag[n][l].val != gold[l]) fail($sformatf("line %h reads version %0d after the change", lines[l], ag[n][l].val));
  if (ag[n][l].copy == COPY_E) op(n, l, MSG_PUTE);
  else ag[n][l].copy = COPY_I;
  wait_quiet(2000);
endtask

function automatic logic [63:0] operand_of(input int unsigned i);
  // Small, large, negative and mixed operands for the signed and unsigned
  // compares
  unique case (i % 5)
    0: return 64'd5;
    1: return 64'hffff_ffff_ffff_fff0;
    2: return 64'h8000_0000_7fff_ffff;
    3: return {$urandom, $urandom};
    default: return 64'h0000_0001_8000_0000;
  endcase
endfunction

function automatic void expect_error(input int unsigned count, input cz_msg_e msg, input int l);
  int unsigned found;
  found = 0;
  foreach (errors_seen[i]) begin
    if (errors_seen[i].code == ERR_UNEXPECTED && errors_seen[i].msg == msg
        && errors_seen[i].line == lines[l]) begin
      found++;
    end
  end
  if (found != count || errors_seen.size() != count) begin
    fail($sformatf("%0d errors logged (%0d for %s on %h), expected %0d", errors_seen.size(), found,
                   msg.name(), lines[l], count));
  end
  errors_seen.delete();
endfunction

// AMO on lines in every directory state, every operation at both sizes
task automatic test_amo();
  int unsigned rc0;
  int unsigned mr0;
  int unsigned mw0;
  int l;
  use_nodes(16);
  use_lines(16, 4);

  // Uncached: memory read, no recall, every operation at both sizes
  l = 0;
  for (int i = 0; i < 18; i++) begin
    logic dw;
    logic [5:0] offset;
    dw = i % 2;
    offset = dw ? 6'(8 * ((i * 3) % 8)) : 6'(4 * ((i * 5) % 16));
    rc0 = sent(MSG_RECALL);
    mr0 = sent(MSG_MEMREAD);
    mw0 = sent(MSG_MEMWRITE);
    amo(cz_node_t'(1 + i % 4), l, cz_amo_e'(i % 9), dw, offset, operand_of(i));
    if (sent(MSG_RECALL) != rc0) fail("AMO on an uncached line sent a Recall");
    if (sent(MSG_MEMREAD) != mr0 + 1 || sent(MSG_MEMWRITE) != mw0 + 1) begin
      fail("AMO on an uncached line did not read and write memory once");
    end
  end
  read_back(5, l);

  // Held in M by another tile: the owner's dirty data is the operand line
  l = 1;
  op(2, l, MSG_GETM);
  store(2, l);
  mr0 = sent(MSG_MEMREAD);
  amo(3, l, AMO_ADD, 1'b1, 6'd56, 64'd1000);
  expect_copy(2, l, COPY_I);
  if (sent(MSG_MEMREAD) != mr0) fail("AMO on an owned line read memory");
  read_back(4, l);

  // Held in E by another tile
  l = 5;
  op(6, l, MSG_GETS);
  amo(7, l, AMO_MAX, 1'b0, 6'd12, 64'hffff_ffff_8000_0000);
  expect_copy(6, l, COPY_I);
  read_back(4, l);

  // Shared by three tiles
  l = 2;
  for (int n = 4; n < 7; n++) op(cz_node_t'(n), l, MSG_GETS);
  rc0 = sent(MSG_RECALL);
  amo(7, l, AMO_SWAP, 1'b0, 6'd4, 64'h1234_5678_9abc_def0);
  if (sent(MSG_RECALL) != rc0 + 3) fail("AMO on a shared line did not recall each sharer");
  for (int n = 4; n < 7; n++) expect_copy(cz_node_t'(n), l, COPY_I);
  read_back(8, l);

  // Held by the requester: in M, in E, and in S beside another sharer
  l = 3;
  op(8, l, MSG_GETM);
  store(8, l);
  amo(8, l, AMO_XOR, 1'b1, 6'd0, 64'h00ff_00ff_00ff_00ff);
  expect_copy(8, l, COPY_I);
  op(8, l, MSG_GETS);
  amo(8, l, AMO_MINU, 1'b0, 6'd60, 64'h7);
  expect_copy(8, l, COPY_I);
  op(8, l, MSG_GETS);
  op(9, l, MSG_GETS);
  rc0 = sent(MSG_RECALL);
  amo(9, l, AMO_OR, 1'b1, 6'd16, 64'h8000_0000_0000_0001);
  if (sent(MSG_RECALL) != rc0 + 2) fail("AMO by a sharer did not recall its own copy");
  read_back(10, l);
  wait_quiet(2000);
  test_amo_coarse();
endtask

// Coarse line with a dead tile in a marked group: the recall skips it
task automatic test_amo_coarse();
  int unsigned rc0;
  int l;
  l = 4;
  // Node 10 is dead, so group 2 (nodes 8 to 11) has three live nodes
  live[10] = 1'b0;
  repeat (2) @(posedge clk);
  for (int n = 0; n < 6; n++) op(cz_node_t'(n), l, MSG_GETS);
  op(8, l, MSG_GETS);
  op(9, l, MSG_GETS);
  rc0 = sent(MSG_RECALL);
  amo(11, l, AMO_AND, 1'b1, 6'd40, 64'hf0f0_f0f0_ffff_0000);
  // Groups 0, 1 and 2 are set: 4 + 4 + 3 live nodes
  if (sent(MSG_RECALL) != rc0 + 11) begin
    fail($sformatf("coarse AMO sent %0d Recalls, expected 11", sent(MSG_RECALL) - rc0));
  end
  read_back(12, l);
  live[10] = 1'b1;
endtask

// AMO errors: rejected before any recall, a memory read error and a memory
// write error
task automatic test_amo_err();
  int unsigned rc0;
  int unsigned mw0;
  int unsigned mr0;
  int l;
  use_nodes(12);
  use_lines(12, 4);

  // An owned line and a shared line that the rejected AMOs must not touch
  op(2, 0, MSG_GETM);
  store(2, 0);
  op(3, 1, MSG_GETS);
  op(4, 1, MSG_GETS);
  wait_quiet(2000);
  rc0 = sent(MSG_RECALL);
  mw0 = sent(MSG_MEMWRITE);
  mr0 = sent(MSG_MEMREAD);
  for (int i = 0; i < 9; i++) begin
    cz_amo_e op_code;
    logic dw;
    logic [5:0] offset;
    l = i % 3;
    op_code = AMO_ADD;
    dw = 1'b0;
    unique case (i / 3)
      0: offset = 6'(4 * i + 2);  // word off by two
      1: begin  // doubleword on a word boundary
        dw = 1'b1;
        offset = 6'(8 * i + 4);
      end
      default: begin  // unknown operation
        op_code = cz_amo_e'(9 + (i * 3) % 7);
        offset = 6'd8;
      end
    endcase
    amo_issue(5, l, op_code, dw, offset, 64'd1, 1'b1, 1'b1);
    wait_done(5, l, 5000);
    expect_error(1, MSG_AMO, l);
  end
  // A word AMO at offset 1 and a doubleword at offset 6
  amo_issue(6, 2, AMO_SWAP, 1'b0, 6'd1, 64'd1, 1'b1, 1'b1);
  wait_done(6, 2, 5000);
  expect_error(1, MSG_AMO, 2);
  amo_issue(6, 2, AMO_SWAP, 1'b1, 6'd6, 64'd1, 1'b1, 1'b1);
  wait_done(6, 2, 5000);
  expect_error(1, MSG_AMO, 2);
  wait_quiet(2000);
  if (sent(MSG_RECALL) != rc0 || sent(MSG_MEMWRITE) != mw0 || sent(MSG_MEMREAD) != mr0) begin
    fail("a rejected AMO touched a cache or memory");
  end
  expect_copy(2, 0, COPY_M);
  expect_copy(3, 1, COPY_S);
  expect_copy(4, 1, COPY_S);
  read_back(7, 0);
  read_back(7, 2);

  // Memory read error on an uncached line: error result, no write
  l = 3;
  mem_rd_err[l] = 1'b1;
  mw0 = sent(MSG_MEMWRITE);
  amo_issue(5, l, AMO_ADD, 1'b1, 6'd8, 64'd3, 1'b1, 1'b0);
  wait_done(5, l, 5000);
  wait_quiet(2000);
  if (sent(MSG_MEMWRITE) != mw0) fail("AMO with a read error wrote memory");
  read_back(6, l);

  // Memory read error on a shared line: every copy is still recalled and
  // the entry ends invalid
  l = 4;
  for (int n = 7; n < 10; n++) op(cz_node_t'(n), l, MSG_GETS);
  mem_rd_err[l] = 1'b1;
  rc0 = sent(MSG_RECALL);
  amo_issue(10, l, AMO_OR, 1'b0, 6'd20, 64'd3, 1'b1, 1'b0);
  wait_done(10, l, 5000);
  wait_quiet(2000);
  if (sent(MSG_RECALL) != rc0 + 3) fail("AMO with a read error did not recall the sharers");
  if (sent(MSG_MEMWRITE) != mw0) fail("AMO with a read error wrote memory");
  mr0 = sent(MSG_MEMREAD);
  op(11, l, MSG_GETS);
  expect_copy(11, l, COPY_E);
  if (sent(MSG_MEMREAD) != mr0 + 1) fail("line not invalid after the AMO read error");

  // Memory write error: the result is good, the bridge logs the error and
  // home logs nothing
  l = 5;
  op(8, l, MSG_GETM);
  store(8, l);
  mem_wr_err[l] = 1'b1;
  amo(9, l, AMO_MAXU, 1'b1, 6'd24, 64'hffff_0000_0000_0000);
  wait_quiet(2000);
  gold[l] = mem[l];
  if (errors_seen.size() != 0) fail("home logged a memory write error");
  read_back(10, l);
endtask

// AMOs to many lines at once, in every directory state
task automatic test_amo_parallel();
  int unsigned most;
  int unsigned busy;
  use_nodes(24);
  use_lines(40, 8);
  for (int round = 0; round < 4; round++) begin
    for (int l = 0; l < 20; l++) begin
      unique case (l % 4)
        0: ;
        1: begin
          op(cz_node_t'(l), l, MSG_GETM);
          store(cz_node_t'(l), l);
        end
        2: for (int n = 0; n < 3; n++) op(cz_node_t'(n + l), l, MSG_GETS);
        default: op(cz_node_t'(l + 1), l, MSG_GETS);
      endcase
    end
    wait_quiet(2000);
    gap_pct = 0;
    most = 0;
    for (int l = 0; l < 20; l++) begin
      amo_issue(cz_node_t'(l + 1), l, cz_amo_e'((l + round) % 9), l % 2, l % 2 ? 6'(8 * (l % 8))
                : 6'(4 * (l % 16)), operand_of(l + round), 1'b0, 1'b0);
    end
    while (outstanding.sum() != 0) begin
      @(posedge clk);
      busy = 0;
      for (int t = 0; t < int'(HOME_TRACKERS); t++) begin
        if (u_dut.u_trk.trk_r[t].state == cz_home_pkg::TRK_BUSY && u_dut.u_trk.trk_r[t].req.msg == MSG_AMO) busy++;
      end
      if (busy > most) most = busy;
    end
    gap_pct = 10;
    $display("AMOs in parallel at most: %0d", most);
    if (most < 4) fail($sformatf("only %0d AMOs ran in parallel", most));
    wait_quiet(5000);
    for (int l = 0; l < 20; l++) foreach (nodes[i]) ag[nodes[i]][l].copy = COPY_I;
    for (int l = 0; l < 20; l += 3) read_back(cz_node_t'(23), l);
  end
endtask

// AMO sequences that bring a line back to the contents of an earlier
// version, each checked by a fill afterwards
task automatic test_amo_revisit();
  use_nodes(8);
  use_lines(8, 4);

  // Uncached, an XOR undone by the same XOR
  amo(1, 0, AMO_XOR, 1'b1, 6'd8, 64'h0f0f_0000_ffff_1234);
  amo(1, 0, AMO_XOR, 1'b1, 6'd8, 64'h0f0f_0000_ffff_1234);
  read_back(2, 0);

  // Filled between AMOs, as in the parallel test
  amo(3, 1, AMO_SWAP, 1'b1, 6'd24, 64'h4a83_2e5e_1b57_c3c0);
  op(4, 1, MSG_GETS);
  amo(3, 1, AMO_XOR, 1'b1, 6'd24, 64'd5);
  op(4, 1, MSG_GETS);
  amo(3, 1, AMO_AND, 1'b1, 6'd24, 64'hffff_ffff_ffff_fff0);
  read_back(4, 1);

  // Version word back to zero
  amo(5, 2, AMO_SWAP, 1'b0, 6'd0, 64'd5);
  read_back(6, 2);
  amo(5, 2, AMO_ADD, 1'b0, 6'd0, 64'hffff_ffff_ffff_fffb);
  read_back(6, 2);

  // Owner in M, the second XOR restores its store
  op(7, 3, MSG_GETM);
  store(7, 3);
  amo(1, 3, AMO_XOR, 1'b1, 6'd16, 64'h8000_0000_0000_0001);
  op(7, 3, MSG_GETM);
  amo(1, 3, AMO_XOR, 1'b1, 6'd16, 64'h8000_0000_0000_0001);
  read_back(2, 3);
endtask

// ReadOnce with and without an owner, and a memory read error
task automatic test_dma_read();
  int unsigned fr0;
  int unsigned mr0;
  int l;
  use_nodes(12);
  use_lines(12, 4);

  // Uncached: memory through home
  l = 0;
  fr0 = sent(MSG_FWDREADONCE);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  if (sent(MSG_FWDREADONCE) != fr0) fail("ReadOnce of an uncached line was forwarded");

  // Owner in E and in M keeps its state
  l = 1;
  op(2, l, MSG_GETS);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  expect_copy(2, l, COPY_E);
  store(2, l);
  mr0 = sent(MSG_MEMREAD);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  expect_copy(2, l, COPY_M);
  if (sent(MSG_FWDREADONCE) != fr0 + 2 || sent(MSG_MEMREAD) != mr0) begin
    fail("ReadOnce of an owned line not forwarded");
  end
  // The entry is unchanged: a GetS is still forwarded to the owner
  fr0 = sent(MSG_FWDGETS);
  op(3, l, MSG_GETS);
  if (sent(MSG_FWDGETS) != fr0 + 1) fail("ReadOnce changed the owner's entry");

  // Owner on the I/O port's own node
  l = 2;
  op(0, l, MSG_GETM);
  store(0, l);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  expect_copy(0, l, COPY_M);

  // Shared and coarse: memory, the copies stay
  l = 3;
  op(4, l, MSG_GETS);
  op(5, l, MSG_GETS);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  expect_copy(4, l, COPY_S);
  expect_copy(5, l, COPY_S);
  l = 4;
  for (int n = 1; n < 8; n++) op(cz_node_t'(n), l, MSG_GETS);
  iop_read(l, 1'b0);
  wait_iop(l, 5000);
  expect_copy(7, l, COPY_S);

  // Memory read errors, uncached and shared
  l = 5;
  mem_rd_err[l] = 1'b1;
  iop_read(l, 1'b1);
  wait_iop(l, 5000);
  mem_rd_err[3] = 1'b1;
  iop_read(3, 1'b1);
  wait_iop(3, 5000);
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("home logged a memory read error");
endtask

// WriteLine and WritePartial on every kind of line, and memory errors
task automatic test_dma_write();
  int unsigned pw0;
  int unsigned mw0;
  int l;
  use_nodes(16);
  use_lines(24, 4);

  // WriteLine: owned in M (dirty data discarded), in E, shared, coarse,
  // uncached
  l = 0;
  op(1, l, MSG_GETM);
  store(1, l);
  iop_write(l, '1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 1;
  op(3, l, MSG_GETS);
  iop_write(l, '1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 2;
  op(3, l, MSG_GETS);
  op(4, l, MSG_GETS);
  iop_write(l, '1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 3;
  for (int n = 0; n < 9; n++) op(cz_node_t'(n), l, MSG_GETS);
  iop_write(l, '1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 4;
  iop_write(l, '1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);

  // WritePartial with a dirty owner: merged and written whole
  l = 5;
  op(6, l, MSG_GETM);
  store(6, l);
  mw0 = sent(MSG_MEMWRITE);
  pw0 = partial_writes;
  iop_write(l, 64'h0f00_00ff_f0f0_0001, 1'b0);
  wait_iop(l, 5000);
  if (sent(MSG_MEMWRITE) != mw0 + 1 || partial_writes != pw0) fail("dirty merge not written whole");
  read_back(2, l);

  // WritePartial without dirty data: a clean owner, sharers, coarse and
  // uncached lines go to memory with the byte mask
  l = 6;
  op(7, l, MSG_GETS);
  pw0 = partial_writes;
  iop_write(l, 64'h8000_0000_0000_ff00, 1'b0);
  wait_iop(l, 5000);
  expect_copy(7, l, COPY_I);
  read_back(2, l);
  l = 7;
  op(7, l, MSG_GETS);
  op(8, l, MSG_GETS);
  iop_write(l, 64'h0000_ffff_0000_0000, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 8;
  for (int n = 0; n < 9; n++) op(cz_node_t'(n), l, MSG_GETS);
  iop_write(l, {$urandom, $urandom}, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  l = 9;
  iop_write(l, 64'h1, 1'b0);
  wait_iop(l, 5000);
  read_back(2, l);
  if (partial_writes != pw0 + 4) fail("WritePartial without dirty data not written with its mask");

  // Memory write errors: WriteLine and WritePartial, cached and not
  for (int i = 0; i < 4; i++) begin
    l = 10 + i;
    if (i % 2) begin
      op(cz_node_t'(9 + i), l, MSG_GETM);
      store(cz_node_t'(9 + i), l);
    end
    mem_wr_err[l] = 1'b1;
    iop_write(l, i < 2 ? '1 : 64'hffff, 1'b1);
    wait_iop(l, 5000);
    read_back(2, l);
  end
  wait_quiet(2000);
  if (errors_seen.size() != 0) fail("home logged a memory write error");
endtask

// Design review case: a partial DMA write and AMOs while every line buffer
// is bound, by PutMs, CopyBacks and DMA writes with slow memory
task automatic test_dma_amo_buffers();
  int unsigned least;
  use_nodes(16);
  use_lines(40, 8);
  for (int l = 0; l < 16; l++) begin
    op(cz_node_t'(l), l, MSG_GETM);
    store(cz_node_t'(l), l);
  end
  for (int l = 16; l < 24; l++) op(cz_node_t'(l - 16), l, MSG_GETS);
  for (int l = 24; l < 30; l++) begin
    op(cz_node_t'(l - 16), l, MSG_GETM);
    store(cz_node_t'(l - 16), l);
  end
  wait_quiet(2000);
  for (int rep = 0; rep < 3; rep++) begin
    delay_max = 150;
    least = HOME_LINE_BUFS;
    for (int l = 0; l < 16; l++) begin
      if (l % 2 == 0) issue(cz_node_t'(l), l, MSG_PUTM);
      else issue(cz_node_t'((l + 1) % 16), l, MSG_GETS);
    end
    repeat (20) @(posedge clk);
    // Partial writes to a dirty line, a line whose owner is evicting, a
    // shared line; AMOs to a shared line, a dirty line, an uncached one.
    // No other request of these lines is in flight, so the model knows the
    // value each one starts from.
    iop_write(24 + rep, 64'h00ff_0000_0000_ff00 << rep, 1'b0);
    iop_write(2, 64'hffff_0000_0000_0000 >> rep, 1'b0);
    iop_write(16 + rep, 64'h0000_0000_f0f0_0000, 1'b0);
    amo_issue(15, 20 + rep, AMO_ADD, 1'b1, 6'd8, 64'd77, 1'b0, 1'b0);
    amo_issue(14, 27 + rep, AMO_SWAP, 1'b0, 6'(rep * 4), 64'd9, 1'b0, 1'b0);
    amo_issue(13, 30 + rep, AMO_MIN, 1'b0, 6'd60, 64'hffff_ffff_ffff_ff00, 1'b0, 1'b0);
    while (ops_issued != ops_done) begin
      @(posedge clk);
      if (u_dut.u_lbuf.o_free_count < least) least = u_dut.u_lbuf.o_free_count;
    end
    delay_max = 20;
    wait_quiet(20000);
    $display("line buffers free at least: %0d", least);
    if (least != 0) fail("the line buffers were never all bound");
    // Dirty owners again for the next round
    for (int l = 0; l < 16; l++) begin
      foreach (nodes[i]) if (ag[nodes[i]][l].copy == COPY_S) ag[nodes[i]][l].copy = COPY_I;
      if (ag[cz_node_t'(l)][l].copy == COPY_I) begin
        op(cz_node_t'(l), l, MSG_GETM);
        store(cz_node_t'(l), l);
      end
    end
    wait_quiet(2000);
  end
  for (int l = 16; l < 33; l++) begin
    foreach (nodes[i]) if (ag[nodes[i]][l].copy == COPY_S) ag[nodes[i]][l].copy = COPY_I;
    if (ag[15][l].copy == COPY_I) read_back(15, l);
  end
endtask

// AMO and DMA requests that miss in a set with a retired way are answered
// with err and touch no memory, while a hit in that set is served
task automatic test_dbe_dma();
  int unsigned mr0;
  int unsigned mw0;
  use_nodes(8);
  use_lines(24, 2);
  for (int l = 0; l < 8; l += 2) op(cz_node_t'(l), l, MSG_GETS);
  wait_quiet(2000);
  flip(0, 3, 1);
  flip(0, 3, 9);
  op(1, 10, MSG_GETS);
  if (errors_seen.size() == 0 || errors_seen[0].code != ERR_DIR_DBE) fail("double error not logged");
  errors_seen.delete();
  wait_quiet(2000);
  mr0 = sent(MSG_MEMREAD);
  mw0 = sent(MSG_MEMWRITE);
  amo_issue(2, 12, AMO_ADD, 1'b1, 6'd0, 64'd1, 1'b1, 1'b1);
  wait_done(2, 12, 5000);
  iop_write(14, '1, 1'b1);
  wait_iop(14, 5000);
  iop_write(16, 64'hff00, 1'b1);
  wait_iop(16, 5000);
  iop_read(18, 1'b1);
  wait_iop(18, 5000);
  wait_quiet(2000);
  if (sent(MSG_MEMREAD) != mr0 || sent(MSG_MEMWRITE) != mw0) begin
    fail("a request that missed beside a retired way reached memory");
  end
  if (errors_seen.size() != 0) fail("error answers beside a retired way were logged again");
  amo(3, 0, AMO_ADD, 1'b1, 6'd8, 64'd5);
  expect_copy(0, 0, COPY_I);
  read_back(4, 0);
endtask

// An owner that answers its Recall without data, which the agent rules
// exclude: an AMO then reads memory, a WritePartial writes its bytes with
// the mask, and a WriteLine writes its line
task automatic test_owner_ack();
  int unsigned mr0;
  int unsigned pw0;
  use_nodes(8);
  use_lines(8, 4);
  for (int l = 0; l < 3; l++) begin
    op(cz_node_t'(l + 1), l, MSG_GETM);
    store(cz_node_t'(l + 1), l);
    ag[l+1][l].copy = COPY_I;
    gold[l] = mem[l];
    lost_ok[l] = 1'b1;
  end
  mr0 = sent(MSG_MEMREAD);
  amo(5, 0, AMO_ADD, 1'b1, 6'd16, 64'd12345);
  if (sent(MSG_MEMREAD) != mr0 + 1) fail("AMO did not read memory after an owner answered without data");
  pw0 = partial_writes;
  iop_write(1, 64'h00f0_0000_0000_0f0f, 1'b0);
  wait_iop(1, 5000);
  if (partial_writes != pw0 + 1) fail("WritePartial not written with its mask after an owner answered without data");
  iop_write(2, '1, 1'b0);
  wait_iop(2, 5000);
  for (int l = 0; l < 3; l++) begin
    lost_ok[l] = 1'b0;
    read_back(6, l);
  end
endtask

// Several tiles' AMOs on one line at once, each at its own offset, so that
// every old value is known whatever order home takes them in
task automatic test_amo_same_line();
  use_nodes(8);
  use_lines(12, 4);
  loose_mem = 1'b1;
  gap_pct = 0;
  for (int l = 0; l < 12; l++) begin
    fork
      begin
        for (int k = 0; k < 4; k++) begin
          fork
            automatic int node = k;
            begin
              for (int j = 0; j < 4; j++) begin
                int slot;
                slot = j * 4 + node;
                amo_issue(cz_node_t'(node), l, cz_amo_e'((slot + l) % 9), 1'b0, 6'(slot * 4),
                          operand_of(slot + l), 1'b0, 1'b0);
                wait_done(cz_node_t'(node), l, 20000);
              end
            end
          join_none
        end
        wait fork;
      end
    join
  end
  wait_quiet(5000);
  for (int l = 0; l < 12; l++) begin
    if (line_value(l, mem[l]) != line_value(l, gold[l])) fail($sformatf("line %h ends with the wrong data", lines[l]));
  end
  loose_mem = 1'b0;
endtask
