// Directory pipeline of the home slice. A request issued in cycle 1 reads
// its row (cycle 2), compares tags and checks SECDED on all 16 ways (3),
// picks the hit or a victim and decides its step (4), then encodes the new
// entry and builds its messages (5); the row is written back in cycle 6.
// Younger requests to a set that an older one is still updating see the
// update through patches of their row registers, and a row with a bit
// error is corrected, written back and replayed from the corrected copy.
module cz_home_pipe
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned K = 8,
    // The slice's own size hides the package's default on purpose.
    // verilator lint_off VARHIDDEN
    parameter int unsigned DIR_SETS = 512,
    // verilator lint_on VARHIDDEN
    parameter bit INIT_SWEEP = 1'b1,
    // Proxy home of the multi-socket bridge
    parameter bit PROXY = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  node_mask_t                        i_live,
    // Committed socket count, SOCK_BIT and this socket's number
    input  logic                              i_two_sockets,
    input  logic       [                 5:0] i_sock_bit,
    input  logic                              i_socket,
    input  logic                              i_link_up,
    input  cz_line_t                          i_buf_line        [HOME_LINE_BUFS],
    input  buf_mask_t                         i_giveup,
    input  buf_mask_t                         i_giveup_data,
    input  logic                              i_snoop_buf_avail,
    output logic                              o_s4_valid,
    output cz_line_t                          o_s4_line,
    output trk_idx_t                          o_s4_trk,
    input  logic                              i_s4_running,
    input  logic                              i_s4_snoop_running,
    output logic                              o_ready,
    // Issue (cycle 1)
    input  logic                              i_issue_valid,
    input  pipe_req_t                         i_issue_req,
    output logic                              o_issue_own,
    output logic                              o_s2_valid,
    output logic       [$clog2(DIR_SETS)-1:0] o_s2_set,
    output logic                              o_wr_valid,
    output logic                              o_wr_bank,
    output logic                              o_fix_block,
    output logic       [$clog2(DIR_SETS)-1:0] o_fix_set,
    // Tracker view (cycles 3 and 4)
    output logic       [$clog2(DIR_SETS)-1:0] o_s3_set,
    input  way_mask_t                         i_s3_busy,
    input  logic                              i_victim_avail,
    input  logic                              i_buf_avail,
    input  trk_idx_t                          i_victim_idx,
    input  logic                              i_remote_busy,
    output logic                              o_s4_reserve,
    output logic                              o_victim_seen,
    // Result (cycle 5)
    output logic                              o_s5_valid,
    output pipe_req_t                         o_s5_req,
    output act_t                              o_s5_act,
    output logic       [           ACK_W-1:0] o_s5_acks,
    output logic       [           ACK_W-1:0] o_s5_recalls,
    output logic                              o_s5_behind_victim,
    output trk_idx_t                          o_s5_victim_pred,
    // Errors
    output logic                              o_sbe,
    output logic                              o_dbe,
    output cz_line_t                          o_err_line
);

  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned DATA_W = TAG_W + ENTRY_BODY_W;
  localparam int unsigned ENTRY_W = DATA_W + ECC_W;
  localparam int unsigned ROW_W = DIR_WAYS * ENTRY_W;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [DIR_WAYS-1:0][ENTRY_W-1:0] row_t;

  // Stage registers
  logic                                  s2_valid_r;
  pipe_req_t                             s2_req_r;
  logic                                  s2_read_r;
  logic                                  s2_behind_r;
  trk_idx_t                              s2_pred_r;
  logic                                  s3_valid_r;
  pipe_req_t                             s3_req_r;
  row_t                                  s3_row_r;
  logic                                  s3_behind_r;
  trk_idx_t                              s3_pred_r;
  logic                                  s4_valid_r;
  pipe_req_t                             s4_req_r;
  row_t                                  s4_row_r;
  logic                                  s4_behind_r;
  trk_idx_t                              s4_pred_r;
  way_mask_t                             s4_hit_r;
  way_mask_t                             s4_invalid_r;
  way_mask_t                             s4_retired_r;
  way_mask_t                             s4_single_r;
  way_mask_t                             s4_double_r;
  way_mask_t                             s4_busy_r;
  logic      [DIR_WAYS-1:0][  ECC_W-1:0] s4_syndrome_r;
  logic      [DIR_WAYS-1:0][COUNT_W-1:0] s4_targets_r;
  way_mask_t                             s4_remote_r;
  logic                                  s5_valid_r;
  pipe_req_t                             s5_req_r;
  act_t                                  s5_act_r;
  row_t                                  s5_row_r;
  tag_t                                  s5_tag_r;
  way_mask_t                             s5_mask_r;
  logic                                  s5_behind_r;
  trk_idx_t                              s5_pred_r;
  logic                                  s5_sbe_r;
  logic                                  s5_dbe_r;
  logic                                  s6_valid_r;
  set_t                                  s6_set_r;
  row_t                                  s6_row_r;
  way_mask_t                             s6_mask_r;

  // Group live counts for recall targets
  logic      [COARSE_W-1:0][        2:0] group_live_r;

  // Socket configuration
  logic                                  two_sockets_r;
  logic                                  socket_r;
  tag_t                                  sock_mask_r;

  way_t                                  victim_ptr_r;

  // Issue into cycle 2
  // A fix replay owns the issue slot two cycles after its row error was
  // seen. It reads no RAM, since every way of its row comes from the fix.
  logic                                  replay;
  logic                                  issue_valid;
  pipe_req_t                             issue_req;
  logic                                  issue_read;
  logic                                  ram_ready;
  row_t                                  ram_row;

  assign replay = s5_valid_r && s5_act_r.kind == ACT_FIX;
  assign o_issue_own = replay;
  assign issue_valid = replay || i_issue_valid;
  assign issue_req = replay ? s5_req_r : i_issue_req;
  assign issue_read = i_issue_valid && !replay;

  cz_dir #(
      .DIR_SETS  (DIR_SETS),
      .ROW_W     (ROW_W),
      .INIT_SWEEP(INIT_SWEEP)
  ) u_dir (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_ready   (ram_ready),
      .i_rd_valid(issue_read),
      .i_rd_set  (issue_req.line[SET_W-1:0]),
      .o_rd_row  (ram_row),
      .i_wr_valid(s6_valid_r),
      .i_wr_set  (s6_set_r),
      .i_wr_row  (s6_row_r)
  );

  assign o_ready = ram_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) begin
      s2_req_r <= issue_req;
      s2_read_r <= issue_read;
      s2_behind_r <= replay && s5_behind_r;
      s2_pred_r <= s5_pred_r;
    end
  end

  assign o_s2_valid = s2_valid_r;
  assign o_s2_set = s2_req_r.line[SET_W-1:0];
  assign o_wr_valid = s6_valid_r;
  assign o_wr_bank = s6_set_r[0];
  assign o_fix_block = s4_valid_r && (|s4_single_r || |s4_double_r);
  assign o_fix_set = s4_req_r.line[SET_W-1:0];

  // Update patches
  // The entry that cycle 5 writes, and the row that cycle 6 writes, replace
  // the ways they change in every younger row register of the same set.
  logic      s5_write;
  set_t      s5_set;
  row_t      s5_final;
  way_mask_t patch2_s5;
  way_mask_t patch2_s6;
  way_mask_t patch3;
  row_t      s3_row_nxt;
  row_t      s3_cmp;
  row_t      s4_row_nxt;
  logic      s2_victim_match;
  logic      s3_victim_match;

  assign s5_write = s5_valid_r && (s5_act_r.kind == ACT_FIX || (s5_act_r.kind == ACT_DO
      && s5_act_r.write));
  assign s5_set = s5_req_r.line[SET_W-1:0];

  // Cycle 3 and cycle 5 hold the requests that were in cycles 2 and 4 a
  // cycle before, so their sets are compared then. This keeps the compare
  // off the path into the row's error check.
  logic s3_s5_set_r;

  always_ff @(posedge i_clk) begin
    s3_s5_set_r <= s2_req_r.line[SET_W-1:0] == s4_req_r.line[SET_W-1:0];
  end

  always_comb begin
    for (int unsigned w = 0; w < DIR_WAYS; w++) begin
      patch2_s5[w] = s5_write && s5_set == s2_req_r.line[SET_W-1:0] && s5_mask_r[w];
      patch2_s6[w] = s6_valid_r && s6_set_r == s2_req_r.line[SET_W-1:0] && s6_mask_r[w];
      patch3[w] = s5_write && s3_s5_set_r && s5_mask_r[w];
      s3_row_nxt[w] = patch2_s5[w] ? s5_final[w] : patch2_s6[w] ? s6_row_r[w] : ram_row[w];
      s3_cmp[w] = patch3[w] ? s5_row_r[w] : s3_row_r[w];
      s4_row_nxt[w] = patch3[w] ? s5_final[w] : s3_row_r[w];
    end
  end

  // Victims chosen by older requests
  // A request in cycles 2 and 3 has passed its tracker match before the
  // victim tracker existed, so it is compared here and sleeps behind it.
  // A flush pass names a set, not a line, so it matches no victim.
  assign s2_victim_match = s5_valid_r && s5_act_r.kind == ACT_DO && s5_act_r.victim
      && s5_act_r.victim_line == s2_req_r.line && !s2_req_r.remote.flush;
  assign s3_victim_match = s5_valid_r && s5_act_r.kind == ACT_DO && s5_act_r.victim
      && s5_act_r.victim_line == s3_req_r.line && !s3_req_r.remote.flush;

  assign o_victim_seen = (s2_valid_r && s2_victim_match) || (s3_valid_r && s3_victim_match);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_req_r <= s2_req_r;
      s3_row_r <= s3_row_nxt;
      s3_behind_r <= s2_behind_r || s2_victim_match;
      s3_pred_r <= s2_victim_match ? i_victim_idx : s2_pred_r;
    end
  end

  // Compare (cycle 3)
  way_mask_t                             hit3;
  way_mask_t                             invalid3;
  way_mask_t                             retired3;
  way_mask_t                             single3;
  way_mask_t                             double3;
  logic      [DIR_WAYS-1:0][  ECC_W-1:0] syndrome3;
  logic      [DIR_WAYS-1:0][COUNT_W-1:0] targets3;
  way_mask_t                             busy3;
  way_mask_t                             sock_tag3;
  way_mask_t                             remote3;

  cz_dir_match #(
      .TAG_W(TAG_W)
  ) u_match (
      .i_row       (s3_cmp),
      .i_clean     (patch3),
      .i_tag       (s3_req_r.line[LINE_W-1:SET_W]),
      .i_tag_mask  (sock_mask_r),
      .i_group_live(group_live_r),
      .o_hit       (hit3),
      .o_invalid   (invalid3),
      .o_retired   (retired3),
      .o_single    (single3),
      .o_double    (double3),
      .o_sock_tag  (sock_tag3),
      .o_syndrome  (syndrome3),
      .o_targets   (targets3)
  );

  // Remote-socket bit of each way: its tag bit differs from this socket
  assign remote3 = two_sockets_r ? sock_tag3 ^ {DIR_WAYS{socket_r}} : '0;

  // The way that cycle 5 claims in this set is busy from now on
  assign o_s3_set = s3_req_r.line[SET_W-1:0];
  assign busy3 = i_s3_busy | ((s5_valid_r && s5_act_r.kind != ACT_FIX && s5_act_r.hold_way
      && s3_s5_set_r) ? way_mask_t'(1) << s5_act_r.way : '0);

  // Proxy home: the line against every bound buffer, so that cycle 4 sees
  // a give-up started as late as the cycle before
  buf_mask_t bound3;
  buf_mask_t s4_bound_r;

  always_comb begin
    for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
      bound3[b] = PROXY && i_buf_line[b] == s3_req_r.line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_bound_r <= bound3;
    end
  end

  // The give-up of the line, whose buffer a snoop answers from
  buf_idx_t giveup_buf4;

  always_comb begin
    giveup_buf4 = '0;
    for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
      if (s4_bound_r[b] && i_giveup[b]) begin
        giveup_buf4 = buf_idx_t'(b);
      end
    end
  end

  assign o_s4_valid = s4_valid_r;
  assign o_s4_line  = s4_req_r.line;
  assign o_s4_trk   = s4_req_r.trk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_req_r <= s3_req_r;
      s4_row_r <= s4_row_nxt;
      s4_behind_r <= s3_behind_r || s3_victim_match;
      s4_pred_r <= s3_victim_match ? i_victim_idx : s3_pred_r;
      s4_hit_r <= hit3;
      s4_invalid_r <= invalid3;
      s4_retired_r <= retired3;
      s4_single_r <= single3;
      s4_double_r <= double3;
      s4_syndrome_r <= syndrome3;
      s4_targets_r <= targets3;
      s4_busy_r <= busy3;
      s4_remote_r <= remote3;
    end
  end

  // Hit and victim (cycle 4)
  logic                  fix4;
  logic                  hit4;
  way_t                  hit_way4;
  // The entries selected in cycle 4 are read without their check bits.
  // verilator lint_off UNUSEDSIGNAL
  entry_t                hit_entry4;
  logic                  victim_valid4;
  way_t                  victim_way4;
  logic                  victim_invalid4;
  entry_t                victim_entry4;
  // verilator lint_on UNUSEDSIGNAL
  logic                  hit_remote4;
  logic                  victim_remote4;
  tag_t                  victim_tag4;
  tag_t                  new_tag4;
  logic                  remote_busy4;
  act_t                  act4;
  row_t                  fix_row4;
  row_t                  s5_row_nxt;
  way_mask_t             s5_mask_nxt;
  entry_t                retired_entry;
  logic      [ECC_W-1:0] retired_check;

  assign fix4 = |s4_single_r || |s4_double_r;
  assign hit4 = |s4_hit_r;

  always_comb begin
    hit_way4 = '0;
    for (int unsigned w = 0; w < DIR_WAYS; w++) begin
      if (s4_hit_r[w]) begin
        hit_way4 = way_t'(w);
      end
    end
  end

  assign hit_entry4 = s4_row_r[hit_way4];

  cz_dir_victim u_victim (
      .i_eligible(~s4_busy_r & ~s4_retired_r),
      .i_invalid (s4_invalid_r),
      .i_targets (s4_targets_r),
      .i_pointer (victim_ptr_r),
      .o_valid   (victim_valid4),
      .o_way     (victim_way4),
      .o_invalid (victim_invalid4)
  );

  assign victim_entry4 = s4_row_r[victim_way4];

  // Other socket
  // The victim's line has this socket's number at SOCK_BIT, whatever its
  // tag holds there. The one open F message to the other socket may be
  // claimed by cycle 5 right now.
  assign hit_remote4 = |(s4_hit_r & s4_remote_r);
  assign victim_remote4 = s4_remote_r[victim_way4];
  assign victim_tag4 = (victim_entry4[DATA_W-1:ENTRY_BODY_W] & ~sock_mask_r)
      | (sock_mask_r & {TAG_W{socket_r}});
  assign new_tag4 = (s4_req_r.line[LINE_W-1:SET_W] & ~sock_mask_r)
      | (sock_mask_r & {TAG_W{socket_r ^ act4.entry_remote}});
  assign remote_busy4 = i_remote_busy || (s5_valid_r && s5_act_r.kind == ACT_DO
      && s5_act_r.remote_claim);

  if (PROXY) begin : g_proxy
    // A proxy home keeps no remote-socket bit, so the other socket's
    // signals are not read here
    logic unused_remote;

    assign unused_remote = hit_remote4 || victim_remote4 || remote_busy4 || (^victim_tag4);

    // A flush takes the lowest valid way that no tracker holds
    logic      flush4;
    way_mask_t flush_ways;
    way_t      flush_way4;
    logic      flush_any4;
    logic      flush_more4;
    // The check bits of the chosen entry are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    entry_t    flush_entry4;
    // verilator lint_on UNUSEDSIGNAL

    assign flush4 = s4_req_r.remote.flush;
    assign flush_ways = ~s4_invalid_r & ~s4_busy_r & ~s4_retired_r;

    always_comb begin
      flush_way4 = '0;
      for (int w = DIR_WAYS - 1; w >= 0; w--) begin
        if (flush_ways[w]) begin
          flush_way4 = way_t'(w);
        end
      end
    end

    assign flush_any4   = flush_ways != '0;
    assign flush_more4  = $countones(flush_ways) > 1 || (~s4_invalid_r & s4_busy_r) != '0;
    assign flush_entry4 = s4_row_r[flush_way4];

    cz_home_proxy_action #(
        .TAG_W(TAG_W)
    ) u_action (
        .i_req(s4_req_r),
        .i_fix(fix4),
        .i_behind_victim(s4_behind_r),
        .i_hit(hit4 && !flush4),
        .i_hit_way(hit_way4),
        .i_hit_rec(dir_rec_t'(hit_entry4[ENTRY_BODY_W-1:0])),
        .i_victim_valid(flush4 ? flush_any4 : victim_valid4),
        .i_victim_way(flush4 ? flush_way4 : victim_way4),
        .i_victim_invalid(flush4 ? 1'b0 : victim_invalid4),
        .i_victim_tag     (flush4 ? flush_entry4[DATA_W-1:ENTRY_BODY_W] : victim_entry4[DATA_W-1:ENTRY_BODY_W]),
        .i_victim_rec     (dir_rec_t'(flush4 ? flush_entry4[ENTRY_BODY_W-1:0] : victim_entry4[ENTRY_BODY_W-1:0])),
        .i_retired_any(|s4_retired_r),
        .i_victim_avail(s4_req_r.resv || i_victim_avail),
        .i_buf_avail(i_buf_avail),
        .i_link_up(i_link_up),
        .i_giveup_hit(|(s4_bound_r & i_giveup)),
        .i_giveup_buf(giveup_buf4),
        .i_giveup_data(|(s4_bound_r & i_giveup & i_giveup_data)),
        .i_snoop_buf_avail(i_snoop_buf_avail),
        .i_snoop_running(i_s4_running),
        .i_snoop_on_line(i_s4_snoop_running),
        .i_flush_more(flush_more4),
        .o_act(act4)
    );
  end else begin : g_slice
    // The link exists only in proxy mode.
    logic unused_link;

    assign unused_link = i_link_up || (|s4_bound_r) || (|i_giveup) || (|i_giveup_data)
        || i_snoop_buf_avail || i_s4_running || i_s4_snoop_running || (|giveup_buf4);

    cz_home_action #(
        .K    (K),
        .TAG_W(TAG_W)
    ) u_action (
        .i_req           (s4_req_r),
        .i_fix           (fix4),
        .i_behind_victim (s4_behind_r),
        .i_hit           (hit4),
        .i_hit_way       (hit_way4),
        .i_hit_rec       (dir_rec_t'(hit_entry4[ENTRY_BODY_W-1:0])),
        .i_hit_remote    (hit_remote4),
        .i_victim_valid  (victim_valid4),
        .i_victim_way    (victim_way4),
        .i_victim_invalid(victim_invalid4),
        .i_victim_tag    (victim_tag4),
        .i_victim_rec    (dir_rec_t'(victim_entry4[ENTRY_BODY_W-1:0])),
        .i_victim_remote (victim_remote4),
        .i_remote_busy   (remote_busy4),
        .i_retired_any   (|s4_retired_r),
        .i_victim_avail  (s4_req_r.resv || i_victim_avail),
        .i_buf_avail     (i_buf_avail),
        .o_act           (act4)
    );
  end

  assign o_s4_reserve = s4_valid_r && !fix4 && act4.kind == ACT_DO && act4.victim && !s4_req_r.resv;

  // Corrected row: single errors flipped, double errors retire the way
  cz_dir_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_retired_enc (
      .i_data ({tag_t'(0), DIR_X, SHARER_W'(0)}),
      .o_check(retired_check)
  );

  assign retired_entry = {retired_check, tag_t'(0), DIR_X, SHARER_W'(0)};

  for (genvar w = 0; w < DIR_WAYS; w++) begin : g_fix
    logic [DATA_W-1:0] fixed_data;
    logic [ ECC_W-1:0] fixed_check;

    cz_dir_ecc_fix #(
        .DATA_W(DATA_W)
    ) u_fix (
        .i_data    (s4_row_r[w][DATA_W-1:0]),
        .i_check   (s4_row_r[w][DATA_W+:ECC_W]),
        .i_syndrome(s4_syndrome_r[w]),
        .o_data    (fixed_data),
        .o_check   (fixed_check)
    );

    assign fix_row4[w] = s4_double_r[w] ? retired_entry : {fixed_check, fixed_data};
  end

  // Row handed to cycle 5: the new entry goes in without check bits yet
  always_comb begin
    s5_row_nxt  = s4_row_r;
    s5_mask_nxt = '0;
    if (fix4) begin
      s5_row_nxt  = fix_row4;
      s5_mask_nxt = '1;
    end else if (act4.kind == ACT_DO && act4.write) begin
      s5_row_nxt[act4.way][DATA_W-1:0] = {new_tag4, act4.entry};
      s5_mask_nxt = way_mask_t'(1) << act4.way;
    end
  end

  // Victim pointer moves past every valid way taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_ptr_r <= '0;
    end else if (s4_valid_r && !fix4 && act4.kind == ACT_DO && act4.victim) begin
      victim_ptr_r <= victim_way4 + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_req_r <= s4_req_r;
      s5_act_r <= act4;
      s5_row_r <= s5_row_nxt;
      s5_tag_r <= new_tag4;
      s5_mask_r <= s5_mask_nxt;
      s5_behind_r <= s4_behind_r;
      s5_pred_r <= s4_pred_r;
      s5_sbe_r <= |s4_single_r;
      s5_dbe_r <= |s4_double_r;
    end
  end

  // Encode and write (cycle 5)
  logic       [ECC_W-1:0] new_check;
  node_mask_t             inv_targets;
  node_mask_t             recall_targets;

  cz_dir_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data ({s5_tag_r, s5_act_r.entry}),
      .o_check(new_check)
  );

  always_comb begin
    s5_final = s5_row_r;
    if (s5_act_r.kind == ACT_DO) begin
      s5_final[s5_act_r.way][DATA_W+:ECC_W] = new_check;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_write) begin
      s6_set_r  <= s5_set;
      s6_row_r  <= s5_final;
      s6_mask_r <= s5_mask_r;
    end
  end

  // Exact counts: every live node the entry names, less the requester for
  // an invalidation. A request's own recall counts the requester too. The
  // other socket counts as one, and a request from it never excludes tile
  // K-1's own agent.
  assign inv_targets = cz_agent_nodes(
      s5_act_r.inv_rec.state, s5_act_r.inv_rec.sharers, s5_act_r.inv_remote
  ) & i_live & ~((s5_act_r.recall || s5_req_r.from_sock) ? '0 : node_mask_t'(1) << s5_req_r.req);
  assign recall_targets = cz_agent_nodes(
      s5_act_r.victim_rec.state, s5_act_r.victim_rec.sharers, s5_act_r.victim_remote
  ) & i_live;

  always_comb begin
    o_s5_acks = ACK_W'(s5_act_r.inv_remote);
    o_s5_recalls = ACK_W'(s5_act_r.victim_remote);
    for (int unsigned n = 0; n < MAX_NODES; n++) begin
      o_s5_acks += ACK_W'(inv_targets[n]);
      o_s5_recalls += ACK_W'(recall_targets[n]);
    end
  end

  assign o_s5_valid = s5_valid_r;
  assign o_s5_req = s5_req_r;
  assign o_s5_act = s5_act_r;
  assign o_s5_behind_victim = s5_behind_r;
  assign o_s5_victim_pred = s5_pred_r;

  // Error reports
  assign o_sbe = s5_valid_r && s5_act_r.kind == ACT_FIX && s5_sbe_r;
  assign o_dbe = s5_valid_r && s5_act_r.kind == ACT_FIX && s5_dbe_r;
  assign o_err_line = s5_req_r.line;

  // Live nodes per coarse group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_live_r <= '0;
    end else begin
      for (int unsigned g = 0; g < COARSE_W; g++) begin
        group_live_r[g] <= 3'(i_live[g*COARSE_GROUP]) + 3'(i_live[g*COARSE_GROUP+1])
            + 3'(i_live[g*COARSE_GROUP+2]) + 3'(i_live[g*COARSE_GROUP+3]);
      end
    end
  end

  // Socket configuration, with SOCK_BIT decoded into a tag mask so that the
  // compare of cycle 3 only adds one gate. A bit below the tag cannot occur
  // (SOCK_BIT is 15 or more) and leaves the mask empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      two_sockets_r <= 1'b0;
      socket_r <= 1'b0;
      sock_mask_r <= '0;
    end else begin
      two_sockets_r <= i_two_sockets;
      socket_r <= i_socket;
      for (int unsigned t = 0; t < TAG_W; t++) begin
        sock_mask_r[t] <= i_two_sockets && 32'(i_sock_bit) == t + SET_W + OFFSET_W;
      end
    end
  end

  // Pipeline rules
  a_replay_patched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_read_r |-> (patch2_s5 | patch2_s6) == '1);
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r && !fix4 |-> $onehot0(
      s4_hit_r
  ));
  a_no_busy_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && !fix4 && act4.kind == ACT_DO && act4.victim |-> !s4_busy_r[act4.way]
          && !s4_retired_r[act4.way]);
  a_same_set_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s3_valid_r |-> s2_req_r.line[SET_W-1:0] != s3_req_r.line[SET_W-1:0]);
  a_issue_with_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay |-> !i_issue_valid);
  a_one_sock_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sock_mask_r));
  a_remote_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && !fix4 && act4.kind == ACT_DO && act4.remote_claim |-> !remote_busy4);
  a_remote_owner_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && !fix4 && act4.kind == ACT_DO && act4.write && act4.entry.state == DIR_O
      && act4.entry_remote |-> act4.entry.sharers == '0);
  a_s3_s5_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s5_valid_r |-> s3_s5_set_r == (s5_set == s3_req_r.line[SET_W-1:0]));
  a_fix_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && patch3 == '1 |-> !(|single3) && !(|double3));

  // Round trip of the entry written in cycle 5
  logic [ECC_W-1:0] check_syndrome;
  logic             check_single;
  logic             check_double;

  cz_dir_ecc_chk #(
      .DATA_W(DATA_W)
  ) u_round_trip (
      .i_data    (s5_final[s5_act_r.way][DATA_W-1:0]),
      .i_check   (s5_final[s5_act_r.way][DATA_W+:ECC_W]),
      .o_syndrome(check_syndrome),
      .o_single  (check_single),
      .o_double  (check_double)
  );

  a_ecc_round_trip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_write && s5_act_r.kind == ACT_DO |-> check_syndrome == '0 && !check_single
          && !check_double);

endmodule
