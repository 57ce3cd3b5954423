// Reference model of both sockets: one golden memory, the home socket of
// every line and the error completions the link state calls for. L2 models
// of socket s are tiles s*K*K to s*K*K+K*K-1 of the one-socket model, so its
// single-writer check spans both sockets.
class cz_sock_ref extends cz_tb_ref;
  int unsigned per_socket;
  cz_sock_side side[2];
  cz_tb_memory home_mem[2];
  int sock_bit = SOCK_BIT_RESET;

  // Lines whose only current copy may have died with the link. The next
  // copy seen must be the golden value or what the home socket's memory
  // holds, and the latter means the line was lost.
  bit lost_pending[cz_line_t];
  bit lost_found[cz_line_t];

  // Lines that random traffic leaves alone for now
  bit frozen[cz_line_t];

  // Values a line held between home transactions while an AMO of it was
  // open: each fill's data, and the line before another AMO's answer is
  // placed. An AMO that leaves its line unchanged shows no trace until its
  // answer, which a remote requester gets long after the home performed
  // it, so it may be placed at any of these points after its issue.
  typedef struct {
    longint unsigned cycle;
    line_data_t data;
  } home_point_t;
  home_point_t home_points[cz_line_t][$];

  function new(int unsigned k, cz_tb_cfg cfg, cz_tb_memory initial_values);
    super.new(k, cfg, initial_values);
    per_socket = k * k;
    l2 = new[2 * per_socket];
    tile_live = new[2 * per_socket];
    foreach (tile_live[t]) tile_live[t] = 1'b1;
  endfunction

  // Home socket and remote test, from the committed SOCKET of a socket
  function int home_socket(cz_line_t line);
    return int'(line[sock_bit-OFFSET_W]);
  endfunction

  function bit remote(int s, cz_line_t line);
    return side[s].sockets == 2 && home_socket(line) != s;
  endfunction

  function int socket_of(int tile);
    return tile / int'(per_socket);
  endfunction

  // What a request of socket s for a line, issued in a given cycle, must
  // get: the link state at issue must still hold at its answer
  function cz_sock_expect_e expectation(int s, cz_line_t line, longint unsigned issued);
    if (!remote(s, line)) return EXPECT_OK;
    return side[s].expectation(issued);
  endfunction

  // A copy of a lost candidate resolves it
  virtual function void check_data(int tile, cz_line_t line, line_data_t data, string where);
    line_data_t in_memory;
    // Only a fill shows what the line holds now. A hit or a probe reads an
    // L2's own copy, which the closing link's flush may still drop.
    if (lost_pending.exists(line) && where != "fill" && data === gold(line)) return;
    if (lost_pending.exists(line) && !poisoned.exists(line)) begin
      in_memory = home_mem[home_socket(line)].read(line);
      lost_pending.delete(line);
      if (data === gold(line)) begin
        hit("sock_lost_candidate_kept");
        return;
      end
      if (data === in_memory) begin
        note($sformatf("line %h lost with the link, memory's value %h taken", line, in_memory));
        set_gold(line, data);
        lost_found[line] = 1'b1;
        hit("sock_line_lost");
        return;
      end
      error($sformatf(
            "tile %0d line %h %s after the link went down: data %h, golden %h, memory %h",
            tile,
            line,
            where,
            data,
            gold(
                line
            ),
            in_memory
            ));
      return;
    end
    super.check_data(tile, line, data, where);
    if (where == "fill" && data === gold(line)) add_home_point(line);
  endfunction

  function void add_home_point(cz_line_t line);
    home_point_t point;
    if (!amo_busy(line)) begin
      home_points.delete(line);
      return;
    end
    point.cycle = cycle;
    point.data  = gold(line);
    home_points[line].push_back(point);
    if (home_points[line].size() > 64) void'(home_points[line].pop_front());
  endfunction

  // An AMO answer that fits no later value of the line may belong to an
  // earlier point, but only if the AMO left the line as it found it there.
  // Such an AMO is placed there as already applied, so the answer checks
  // against that point and the golden copy stays as it is.
  function void place_amo_answer(int tile, cz_line_t line, logic [63:0] old_value,
                                 longint unsigned issued);
    int index;
    amo_t amo;
    line_data_t current;
    int pieces;
    index = -1;
    if (!amo_pend.exists(line) || poisoned.exists(line)) return;
    for (int i = 0; i < amo_pend[line].size(); i++) if (amo_pend[line][i].tile == tile) index = i;
    if (index < 0) return;
    amo = amo_pend[line][index];
    if (amo.bad || amo.applied || amo.arrived || cfg.amo_expect_err) return;

    // Placing it now, after some of the line's DMA writes, is the usual case
    current = gold(line);
    pieces  = dma_pend.exists(line) ? dma_pend[line].size() : 0;
    for (int p = 0; p <= pieces; p++) begin
      if (p > 0) current = merge(current, dma_pend[line][p-1].data, dma_pend[line][p-1].strb);
      if (amo_old(current, amo) === old_value) begin
        add_home_point(line);
        return;
      end
    end

    if (home_points.exists(line)) begin
      for (int i = 0; i < home_points[line].size(); i++) begin
        home_point_t point;
        point = home_points[line][i];
        if (point.cycle <= issued) continue;
        if (amo_old(point.data, amo) !== old_value || amo_apply(point.data, amo) !== point.data)
          continue;
        amo_pend[line][index].applied = 1'b1;
        amo_pend[line][index].old = old_value;
        note($sformatf(
             "tile %0d line %h: AMO %s left the line unchanged, placed at cycle %0d",
             tile,
             line,
             amo.op.name(),
             point.cycle
             ));
        hit("sock_amo_unchanged_placed_earlier");
        break;
      end
    end
    add_home_point(line);
  endfunction

  function bit owned_at_home(cz_line_t line);
    cz_sock_side home;
    home = side[home_socket(line)];
    foreach (home.l2[t]) begin
      cz_l2_state_e state;
      state = home.l2[t].state_of(line);
      if (state == L2_STATE_E || state == L2_STATE_M) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A grant in a socket must find no copy there that an error completion
  // gave another tile, because the flush takes every such copy before the
  // link comes up again
  function void check_error_copies(int s, int tile, cz_line_t line, cz_fill_e kind);
    foreach (side[s].l2[t]) begin
      if (t == tile || !side[s].l2[t].holds_error_copy(line)) continue;
      error($sformatf(
            "socket %0d tile %0d line %h: %s granted while tile %0d still holds the %s",
            s,
            tile,
            line,
            kind.name(),
            t,
            side[s].l2[t].error_copy_text(
                line
            )
            ));
    end
  endfunction

  // Each copy is reported once, however often STATE is read
  bit copy_reported[string];

  function void check_no_error_copies(int s, string when);
    foreach (side[s].l2[t]) begin
      foreach (side[s].l2[t].junk[line]) begin
        string key;
        if (!side[s].l2[t].holds_error_copy(line)) continue;
        key = $sformatf("%0d %0d %h %0d", s, t, line, side[s].l2[t].error_fill_cycle[line]);
        if (copy_reported.exists(key)) continue;
        copy_reported[key] = 1'b1;
        error($sformatf(
              "socket %0d tile %0d line %h: %s, the tile still holds the %s, expected it taken back before STATE reads UP",
              s,
              t,
              line,
              when,
              side[s].l2[t].error_copy_text(
                  line
              )
              ));
      end
    end
  endfunction

  // Settle every candidate from memory once nothing can still write it
  function void settle_lost();
    cz_line_t lines[$];
    foreach (lost_pending[line]) lines.push_back(line);
    foreach (lines[i]) begin
      line_data_t in_memory;
      in_memory = home_mem[home_socket(lines[i])].read(lines[i]);
      lost_pending.delete(lines[i]);

      // An E or M copy in the home socket was checked when it was filled
      if (owned_at_home(lines[i])) begin
        hit("sock_lost_candidate_kept");
        continue;
      end
      if (in_memory !== gold(lines[i])) begin
        note($sformatf("line %h lost with the link, memory's value taken", lines[i]));
        set_gold(lines[i], in_memory);
        lost_found[lines[i]] = 1'b1;
        hit("sock_line_lost");
      end
    end
  endfunction

  // A DMA write that the link state fails changes nothing
  virtual function void dma_write_accepted(cz_tb_dma_xfer x);
    if (x.expect_resp == int'(AXI_RESP_SLVERR)) begin
      foreach (x.lines[i]) void'(gold(x.lines[i]));
      return;
    end

    // Writes of two AWIDs to one line may be performed in either order,
    // which the model cannot follow, so the tests must never overlap them
    foreach (x.lines[i]) begin
      cz_line_t line;
      line = x.lines[i];
      if (!dma_pend.exists(line)) continue;
      for (int p = 0; p < dma_pend[line].size(); p++) begin
        if (dma_pend[line][p].id != int'(x.ax.id)) begin
          error($sformatf(
                "DMA %s overlaps a write of AWID %0d on line %h",
                x.describe(),
                dma_pend[line][p].id,
                line
                ));
          break;
        end
      end
    end
    super.dma_write_accepted(x);
  endfunction

  // An AMO answered with a link error leaves the line alone
  function void drop_amo(int tile, cz_line_t line);
    if (!amo_pend.exists(line)) return;
    for (int i = amo_pend[line].size() - 1; i >= 0; i--) begin
      if (amo_pend[line][i].tile == tile) begin
        amo_pend[line].delete(i);
        break;
      end
    end
    if (amo_pend[line].size() == 0) amo_pend.delete(line);
    take_performed(line);
  endfunction

  // Every touched line in the memory of its home socket equals the golden
  // copy. With one socket each socket keeps the lines it homes by A[47].
  function void check_images();
    int checked[2];
    checked[0] = 0;
    checked[1] = 0;
    foreach (touched[line]) begin
      int h;
      if (poisoned.exists(line) || lost_pending.exists(line)) continue;
      h = home_socket(line);
      if (home_mem[h].read(line) !== gold(line)) begin
        error($sformatf(
              "socket %0d memory line %h after flush: %h, golden %h",
              h,
              line,
              home_mem[h].read(
                  line
              ),
              gold(
                  line
              )
              ));
      end
      checked[h]++;
    end
    note($sformatf(
         "memory image: %0d lines of socket 0 and %0d of socket 1 equal the golden memory",
         checked[0],
         checked[1]
         ));
  endfunction

  // Nothing may be left waiting at the end
  function void final_checks();
    super.final_checks();
    foreach (lost_pending[line]) begin
      error($sformatf("line %h: lost candidate never settled", line));
    end
  endfunction
endclass
