// Error completions still open when the link comes back up

// Each tile of the list stores its own byte of the line, the i-th tile byte i
function void own_bytes(int s, int list[$]);
  foreach (list[i]) begin
    env.side[s].l2[list[i]].store_byte   = i;
    env.side[s].l2[list[i]].bytes_stored = 0;
  end
endfunction

// The reader's copy must hold the byte of every tile of the list that
// stored one. Those that got only an error completion before STATE read UP
// stored nothing.
function void expect_bytes(int s, int reader, cz_line_t line, int list[$], string step);
  line_data_t data;
  data = env.side[s].l2[reader].dat[line];
  foreach (list[i]) begin
    cz_sock_l2 l2;
    l2 = env.side[s].l2[list[i]];
    if (l2.bytes_stored == 0) continue;
    if (data[i*8+:8] !== l2.byte_value) begin
      rm.error($sformatf(
               "%s: socket %0d tile %0d line %h in cycle %0d: byte %0d is %h, expected %h stored by tile %0d in cycle %0d",
               step,
               s,
               reader,
               line,
               env.cycle,
               i,
               data[i*8+:8],
               l2.byte_value,
               list[i],
               l2.byte_cycle
               ));
    end else begin
      rm.hit("sock_stored_byte_read");
    end
  end
endfunction

// Sixteen tiles (three at K = 2) take one remote line in M as for a lock,
// and each stores its own byte at once. The first GetM crosses the link,
// and socket 1 disables its end with it in the PHY, resets and boots again.
// The others wait behind it at the proxy home and complete with errors
// during the close or over the link after it. Once STATE reads UP, the
// tiles that have not stored try again, as a lock would, and one more tile
// reads every byte.
task t_err_copy_lock();
  int lockers[$];
  int reader;
  cz_line_t x;
  cz_tb_op ops[$];
  cz_tb_op retries[$];
  cz_tb_op read;
  int errors;
  if (k == 8) begin
    for (int t = 0; t < 16; t++) lockers.push_back(t);
    reader = 40;
  end else begin
    lockers = '{0, 1, 2};
    reader  = tiles - 1;
  end
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  x = new_line(1);
  clear_all_errors();
  own_bytes(0, lockers);

  note_requests(0);
  foreach (lockers[i]) ops.push_back(start(0, lockers[i], OP_STORE, x));
  drop_behind(0, '{int'(REQ_GETM)});
  env.side[1].reset_left = 20;
  env.wait_cycles(2);
  env.side[1].rebase_home_lines();
  env.side[1].wait_reset_done();
  env.side[1].configure(2);

  // Requests still cross the link, so the credits are not all back yet
  env.link_up(1'b0);
  wait_all(ops, 40000);

  errors = 0;
  foreach (ops[i]) if (ops[i].fill_err) errors++;
  rm.note($sformatf(
          "%0d of %0d GetMs completed with err, %0d after STATE read UP",
          errors,
          ops.size(),
          errors - error_fills_before_up(
              0, ops
          )
          ));
  retries = '{};
  foreach (lockers[i]) begin
    if (env.side[0].l2[lockers[i]].bytes_stored == 0)
      retries.push_back(start(0, lockers[i], OP_STORE, x));
  end
  wait_all(retries, 40000);
  read = start(0, reader, OP_LOAD, x);
  env.wait_op(read);
  expect_bytes(0, reader, x, lockers, "GetS after the lock");
  rm.hit("sock_err_copy_lock_round");
  env.finish();
endtask

// Error completions among the operations that came before socket s last
// read UP
function int error_fills_before_up(int s, cz_tb_op ops[$]);
  int count;
  count = 0;
  foreach (ops[i]) begin
    if (ops[i].fill_err && ops[i].done_cycle <= env.side[s].up_read_cycle) count++;
  end
  return count;
endfunction

// A GetS whose L2 holds its fill 800 cycles, with a GetM of another tile
// right behind it, when socket 1 leaves and comes back at once. A third
// tile reads the line after both and must see the GetM's store.
task t_err_copy_held_fill();
  int sharer;
  int writer;
  int reader;
  cz_line_t x;
  cz_tb_op get_s;
  cz_tb_op get_m;
  cz_tb_op read;
  int list[$];
  sharer = k == 8 ? 41 : 0;
  writer = k == 8 ? 62 : 2;
  reader = k == 8 ? 9 : 3;
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  x = new_line(1);
  clear_all_errors();
  list = '{writer};
  own_bytes(0, list);

  // The GetM leaves as the RemoteGetS does, so that it reaches the proxy
  // home behind the GetS from any tile
  note_requests(0);
  get_s = start(0, sharer, OP_LOAD, x);
  env.side[0].l2[sharer].fill_hold_until = env.cycle + 800;
  fork
    begin
      int waited;
      waited = 0;
      while (requests_since(
          0, int'(REQ_GETS)
      ) == 0 && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      get_m = start(0, writer, OP_STORE, x);
    end
    drop_behind(0, '{int'(REQ_GETS)});
  join
  env.side[1].enable_link(1'b1);
  env.link_up(1'b0);
  env.wait_op(get_s, 40000);
  env.wait_op(get_m, 40000);

  // A GetM that met the closed link before UP stored nothing, so it stores
  // again now
  if (env.side[0].l2[writer].bytes_stored == 0) begin
    rm.note($sformatf(
            "tile %0d GetM completed with err in cycle %0d, stored again", writer, get_m.done_cycle
            ));
    store(0, writer, x);
  end
  read = start(0, reader, OP_LOAD, x);
  env.wait_op(read);
  expect_bytes(0, reader, x, list, "GetS after the held fill");
  rm.hit("sock_err_copy_held_fill_round");
  env.finish();
endtask

// STATE of socket 0 as the test polls it, with the cycles of each read
typedef struct {
  longint unsigned start;
  longint unsigned done;
  cz_link_state_e  state;
} link_read_t;

// A GetM issued while socket 0 trains alone gets its error completion, and
// its L2 holds that fill. The other end then trains at once, so the link
// comes up inside the bridge while the completion is open. STATE must read
// TRAINING with no credits until the copy's PROBE_INV has been answered.
// A remote GetS of another tile meanwhile may be served over the link.
task t_status_settle();
  int holder;
  int other;
  cz_line_t x;
  cz_line_t y;
  cz_tb_op get_m;
  cz_tb_op get_s;
  cz_sock_l2 l2;
  cz_link_state_e state;
  logic [31:0] word;
  bit ok;
  longint unsigned answered;
  link_read_t reads[$];
  int training_reads;
  int err_compl;
  holder = 0;
  other  = k == 8 ? 45 : tiles - 1;
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  x  = new_line(1);
  y  = new_line(1);
  l2 = env.side[0].l2[holder];
  clear_all_errors();

  // Socket 1 disables its end. Socket 0 closes and, having got the
  // LinkDown, trains with nobody to answer.
  link_off(1, 1'b0);
  env.side[0].wait_state(4'b0100, 2000, ok, word);
  if (!ok) rm.error($sformatf("socket 0 LINK_STATUS %h, expected TRAINING after the close", word));

  get_m = start(0, holder, OP_STORE, x);
  l2.fill_hold_until = env.cycle + 600;
  while (!l2.fill_seen && env.cycle < get_m.issue_cycle + 2000) env.wait_cycles(1);
  if (!l2.fill_seen) rm.error($sformatf("tile %0d got no fill for its GetM of line %h", holder, x));

  // The far end trains at once and reaches UP, the near one must not
  foreach (env.side[s]) env.side[s].set_phase(PHASE_MOVING);
  env.side[1].enable_link(1'b1);
  env.side[1].wait_state(4'b1000, 2000, ok, word);
  if (!ok) rm.error($sformatf("socket 1 LINK_STATUS %h, expected UP", word));
  env.wait_cycles(30);
  get_s = start(0, other, OP_LOAD, y);

  // Poll socket 0 until UP, and watch for the answer to the copy's probe
  answered = 0;
  training_reads = 0;
  fork
    begin
      longint unsigned limit;
      limit = env.cycle + 5000;
      while (!(l2.probes_seen(
          x, PROBE_INV
      ) > 0 && l2.presp_q.size() == 0) && env.cycle < limit)
      env.wait_cycles(1);
      if (env.cycle < limit) answered = env.cycle;
    end
    begin
      longint unsigned first;
      first = env.cycle;
      do begin
        link_read_t read;
        read.start = env.cycle;
        env.side[0].read_link(state, word);
        read.done  = env.cycle;
        read.state = state;
        reads.push_back(read);
      end while (state != LINK_UP && env.cycle - first < 5000);
    end
  join

  foreach (reads[i]) begin
    if (reads[i].state == LINK_UP) begin
      if (answered == 0 || answered > reads[i].done) begin
        rm.error($sformatf(
                 "socket 0 LINK_STATUS.STATE read UP in cycles %0d to %0d while tile %0d still held the copy of its error completion (probe answered in cycle %0d)",
                 reads[i].start,
                 reads[i].done,
                 holder,
                 answered
                 ));
      end
    end else if (reads[i].state != LINK_TRAINING) begin
      rm.error($sformatf(
               "socket 0 LINK_STATUS.STATE read %s in cycles %0d to %0d, expected TRAINING",
               reads[i].state.name(),
               reads[i].start,
               reads[i].done
               ));
    end else if (answered == 0 || reads[i].done < answered) begin
      training_reads++;
    end
  end
  if (state != LINK_UP) rm.error("socket 0 LINK_STATUS.STATE never read UP after the far end did");
  rm.note($sformatf(
          "socket 0: %0d reads of TRAINING while the copy was out, probe answered in cycle %0d, UP read in cycle %0d",
          training_reads,
          answered,
          reads[$].done
          ));
  if (training_reads > 0) rm.hit("sock_training_while_copy_out");

  env.wait_op(get_m);
  env.wait_op(get_s);
  expect_error_fill(0, holder, get_m, FILL_M, "GetM issued in TRAINING");
  expect_flushed(0, holder, x, "after STATE read UP");
  rm.hit(get_s.fill_err ? "sock_training_request_err" : "sock_training_request_served");
  err_compl = get_s.fill_err ? 2 : 1;
  env.link_up();
  expect_link_err(0, 1, 0, err_compl, 0, "after the link came up");

  // The line of the error completion is free for the next owner
  store(0, other, x, FILL_M);
  load(1, 0, x);
  rm.hit("sock_status_settle_round");
  env.finish();
endtask
