// I/O port testbench: a random AXI master, a model of the homes behind the
// request stream, and a memory with every value each 16-byte chunk has held.
module tb_iop;
  import cz_pkg::*;
  import tb_iop_pkg::*;

  localparam cz_node_t NODE = '0;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned TRACKERS = 32;
  localparam int unsigned READ_TXNS = 8;
  localparam int unsigned WRITE_TXNS = 8;
  localparam longint IDLE_LIMIT = 20000;
  localparam int unsigned TRAIN_ROUNDS = 4;

  // Bursts as the master tracks them
  class burst_c;
    int unsigned serial;
    logic        write;
    cz_axi_ax_t  ax;
    logic        bad;
    logic        train;
    beat_t       beats     [$];
    cz_axi_w_t   wbeats    [$];
    int unsigned runs;
    int unsigned runs_done;
    logic        err;
    int unsigned next_beat;
    longint      accepted;
    chunk_data_t got       [$];
  endclass

  class line_write_c;
    burst_c      burst;
    int unsigned run;
    cz_line_t    line;
    line_mask_t  mask;
    line_data_t  data;
    logic        matched;
    int unsigned last_w;
  endclass

  class history_c;
    version_t versions[$];
  endclass

  // Data answers of one line as they left the home model
  class line_reads_c;
    line_data_t body     [$];
    longint     delivered[$];
  endclass

  // Answers the home model owes the port
  class answer_c;
    logic                    data;
    logic        [TXN_W-1:0] txn;
    logic        [TRK_W-1:0] trk;
    cz_line_t                line;
    line_write_c             write;
    longint                  due;
    line_data_t              body;
  endclass

  // Settings
  int unsigned num_ops;
  int unsigned num_ids;
  int unsigned read_pct;
  int unsigned wrap_pct;
  int unsigned bad_pct;
  int unsigned narrow_pct;
  int unsigned long_pct;
  int unsigned strb_pct;
  int unsigned err_pct;
  int unsigned stray_pct;
  int unsigned gap_pct;
  int unsigned rx_gap_pct;
  int unsigned b_ready_pct;
  int unsigned r_ready_pct;
  int unsigned txq_ready_pct;
  int unsigned txr_ready_pct;
  int unsigned lat_max;
  int unsigned num_resets;
  int unsigned num_pages;
  int unsigned num_lines;
  int unsigned aw_lag_pct;
  int unsigned aw_lag;
  int unsigned min_reads_out;
  int unsigned min_writes_out;
  int unsigned write_window_min;
  int unsigned min_both_full;
  int unsigned wrap_beats;
  int unsigned mid_line_pct;
  int unsigned churn_pct;
  int unsigned min_read_split;
  longint max_cycles;
  int seed;

  // Ports
  logic clk;
  logic rst_n;
  logic [MAX_NODES-1:0][5:0] remap;

  // Socket settings; the mask is what a tile's configuration receiver
  // decodes from SOCK_BIT
  localparam cz_node_t SOCK_HOME_NODE = 6'd7;
  bit two_sockets;
  int unsigned sock_bit;
  logic socket;
  cz_line_t sock_mask;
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
  logic r_valid;
  logic r_ready;
  cz_axi_r_t r;
  logic txq_valid;
  logic txq_ready;
  cz_flit_t txq_flit;
  logic txr_valid;
  logic txr_ready;
  cz_flit_t txr_flit;
  logic rxr_valid;
  logic rxr_ready;
  cz_flit_t rxr_flit;
  logic err_valid;
  cz_err_rec_t err;

  cz_iop u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_node     (NODE),
      .i_remap    (remap),
      .i_sock_mask(sock_mask),
      .i_socket   (socket),
      .i_sock_node(SOCK_HOME_NODE),
      .i_aw_valid (aw_valid),
      .o_aw_ready (aw_ready),
      .i_aw       (aw),
      .i_w_valid  (w_valid),
      .o_w_ready  (w_ready),
      .i_w        (w),
      .o_b_valid  (b_valid),
      .i_b_ready  (b_ready),
      .o_b        (b),
      .i_ar_valid (ar_valid),
      .o_ar_ready (ar_ready),
      .i_ar       (ar),
      .o_r_valid  (r_valid),
      .i_r_ready  (r_ready),
      .o_r        (r),
      .o_txq_valid(txq_valid),
      .i_txq_ready(txq_ready),
      .o_txq_flit (txq_flit),
      .o_txr_valid(txr_valid),
      .i_txr_ready(txr_ready),
      .o_txr_flit (txr_flit),
      .i_rxr_valid(rxr_valid),
      .o_rxr_ready(rxr_ready),
      .i_rxr_flit (rxr_flit),
      .o_err_valid(err_valid),
      .o_err      (err)
  );

  // Memory and address space
  history_c memory[longint unsigned];
  logic [PADDR_W-1:0] pages[$];

  // Master state
  burst_c ar_queue[$];
  burst_c aw_queue[$];
  cz_axi_w_t w_queue[$];
  burst_c reads_out[IDS][$];
  burst_c writes_out[IDS][$];

  // Home model state
  line_write_c expect_writes[$];
  line_write_c open_writes[$];
  int unsigned w_offered;
  int unsigned w_taken;
  int unsigned expect_reads[cz_line_t];
  line_reads_c deliveries[cz_line_t];
  answer_c answers[$];
  cz_flit_t rx_packet[$];
  answer_c rx_answer;
  cz_flit_t tx_packet[$];
  logic [READ_TXNS-1:0] read_txn_busy;
  logic [WRITE_TXNS-1:0] write_txn_busy;
  int unsigned id_at_home[IDS];
  logic [TRACKERS-1:0] trk_busy;
  logic [TRACKERS-1:0] trk_data_sent;
  cz_line_t trk_line[TRACKERS];
  cz_err_rec_t expect_errors[$];

  // Progress and coverage
  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned serial;
  int unsigned ops_made;
  int unsigned resets_done;
  int unsigned reset_left;
  longint reset_at[$];
  logic first_cycle;
  bit in_reset;
  int unsigned first_cycle_accepts;
  int unsigned cover_wrap;
  int unsigned cover_wrap_lines;
  int unsigned cover_wrap_split;
  int unsigned cover_read_split;
  int unsigned cover_churn;
  int unsigned cover_narrow;
  int unsigned cover_unaligned;
  int unsigned cover_long;
  int unsigned cover_bad_read;
  int unsigned cover_bad_write;
  int unsigned cover_exclusive;
  int unsigned cover_partial;
  int unsigned cover_full;
  int unsigned cover_data_err;
  int unsigned cover_done_err;
  int unsigned cover_stray;
  int unsigned cover_r_interleave;
  int unsigned cover_w_before_aw;
  int unsigned cover_both_full;
  int unsigned max_reads_home;
  int unsigned max_writes_home;
  longint write_window;
  longint write_window_start;
  logic write_window_reached;
  int unsigned write_windows;
  logic train_due;
  int unsigned cover_write_train;
  longint longest_write_window;
  int unsigned beats_read;
  int unsigned beats_written;
  logic [AXI_ID_W-1:0] last_r_id;
  logic r_mid_burst;

  function automatic void error(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  `include "tb_iop_home.svh"
  `include "tb_iop_master.svh"

  initial begin
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 400;
    if (!$value$plusargs("IDS=%d", num_ids)) num_ids = 4;
    if (!$value$plusargs("READ_PCT=%d", read_pct)) read_pct = 50;
    if (!$value$plusargs("WRAP_PCT=%d", wrap_pct)) wrap_pct = 20;
    if (!$value$plusargs("BAD_PCT=%d", bad_pct)) bad_pct = 5;
    if (!$value$plusargs("NARROW_PCT=%d", narrow_pct)) narrow_pct = 30;
    if (!$value$plusargs("LONG_PCT=%d", long_pct)) long_pct = 10;
    if (!$value$plusargs("STRB_PCT=%d", strb_pct)) strb_pct = 30;
    if (!$value$plusargs("ERR_PCT=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("STRAY_PCT=%d", stray_pct)) stray_pct = 0;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("RX_GAP_PCT=%d", rx_gap_pct)) rx_gap_pct = 10;
    if (!$value$plusargs("B_READY_PCT=%d", b_ready_pct)) b_ready_pct = 70;
    if (!$value$plusargs("R_READY_PCT=%d", r_ready_pct)) r_ready_pct = 70;
    if (!$value$plusargs("TXQ_READY_PCT=%d", txq_ready_pct)) txq_ready_pct = 70;
    if (!$value$plusargs("TXR_READY_PCT=%d", txr_ready_pct)) txr_ready_pct = 70;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("RESETS=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("PAGES=%d", num_pages)) num_pages = 2;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 64;
    if (!$value$plusargs("AW_LAG_PCT=%d", aw_lag_pct)) aw_lag_pct = 10;
    if (!$value$plusargs("MIN_READS_OUT=%d", min_reads_out)) min_reads_out = 0;
    if (!$value$plusargs("MIN_WRITES_OUT=%d", min_writes_out)) min_writes_out = 0;
    if (!$value$plusargs("WRITE_WINDOW=%d", write_window_min)) write_window_min = 56;
    if (!$value$plusargs("MIN_BOTH_FULL=%d", min_both_full)) min_both_full = 0;
    if (!$value$plusargs("WRAP_BEATS=%d", wrap_beats)) wrap_beats = 0;
    if (!$value$plusargs("MID_LINE_PCT=%d", mid_line_pct)) mid_line_pct = 0;
    if (!$value$plusargs("CHURN_PCT=%d", churn_pct)) churn_pct = 0;
    if (!$value$plusargs("MIN_READ_SPLIT=%d", min_read_split)) min_read_split = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    train_due = min_writes_out != 0 && num_ids >= min_writes_out;
    for (int i = 0; i < MAX_NODES; i++) begin
      remap[i] = 6'($urandom);
    end
    two_sockets = $value$plusargs("SOCK_BIT=%d", sock_bit);
    if (!two_sockets) sock_bit = 47;
    if (!$value$plusargs("SOCKET=%d", socket)) socket = 1'b0;
    sock_mask = '0;
    if (two_sockets) sock_mask[sock_bit-6] = 1'b1;
    for (int i = 0; i < num_pages; i++) begin
      pages.push_back({$urandom, $urandom} & ~48'hfff);
    end
    for (int i = 1; i <= num_resets; i++) begin
      reset_at.push_back(longint'(i) * longint'(num_ops) / longint'(num_resets + 1));
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset
  // Everything in flight is lost with a reset; memory keeps what the home
  // model has written.
  function automatic void drop_state();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int i = 0; i < IDS; i++) begin
      reads_out[i].delete();
      writes_out[i].delete();
      id_at_home[i] = 0;
    end
    expect_writes.delete();
    open_writes.delete();
    w_offered = 0;
    w_taken = 0;
    write_window = 0;
    write_window_reached = 1'b0;
    expect_reads.delete();
    deliveries.delete();
    answers.delete();
    rx_packet.delete();
    rx_answer = null;
    tx_packet.delete();
    read_txn_busy = '0;
    write_txn_busy = '0;
    trk_busy = '0;
    trk_data_sent = '0;
    expect_errors.delete();
    r_mid_burst = 1'b0;
    aw_lag = 0;
  endfunction

  // The fabric gates the AXI readies and valids with reset at its pins. The
  // port's own B and R valids and W ready are low from the first edge in
  // reset, and its streams to the NI in every reset cycle.
  function automatic void check_reset_quiet(input bit after_edge);
    if (rxr_ready !== 1'b0 || txq_valid !== 1'b0 || txr_valid !== 1'b0 || err_valid !== 1'b0) begin
      error("a stream ready or valid is high in a reset cycle");
    end
    if (after_edge && (w_ready !== 1'b0 || b_valid !== 1'b0 || r_valid !== 1'b0)) begin
      error("an AXI valid or WREADY is high after the first edge in reset");
    end
  endfunction

  function automatic logic quiet();
    if (ar_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) return 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (reads_out[i].size() != 0 || writes_out[i].size() != 0) return 1'b0;
    end
    return answers.size() == 0 && rx_packet.size() == 0 && trk_busy == '0
        && expect_errors.size() == 0 && !err_valid && !txq_valid && !txr_valid;
  endfunction

  // Cycle loop
  initial begin
    rst_n = 1'b0;
    aw_valid = 1'b0;
    aw = '0;
    w_valid = 1'b0;
    w = '0;
    b_ready = 1'b0;
    ar_valid = 1'b0;
    ar = '0;
    r_ready = 1'b0;
    txq_ready = 1'b0;
    txr_ready = 1'b0;
    rxr_valid = 1'b0;
    rxr_flit = '0;
    cycle = 0;
    last_progress = 0;
    reset_left = 3;
    first_cycle = 1'b0;
    drop_state();
  end

  always @(posedge clk) begin
    logic start_reset;
    cycle++;
    if (!rst_n) begin
      check_reset_quiet(in_reset);
    end else begin
      if (first_cycle) begin
        if (ar_valid && ar_ready && aw_valid && aw_ready) first_cycle_accepts++;
        else error("AR and AW were not accepted in the first cycle after reset");
      end
      observe_master();
      observe_home();
      watch_write_window();
    end
    first_cycle = 1'b0;
    in_reset = !rst_n;

    // Reset control
    start_reset = reset_at.size() != 0 && ops_made >= reset_at[0] && rst_n && chance(5);
    if (start_reset) begin
      void'(reset_at.pop_front());
      reset_left = rand_range(1, 4);
      resets_done++;
      drop_state();
      rst_n <= 1'b0;
    end else if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        first_cycle = 1'b1;
      end
    end

    if (start_reset || (reset_left != 0)) begin
      aw_valid  <= 1'b0;
      w_valid   <= 1'b0;
      ar_valid  <= 1'b0;
      b_ready   <= 1'b0;
      r_ready   <= 1'b0;
      txq_ready <= 1'b0;
      txr_ready <= 1'b0;
      rxr_valid <= 1'b0;
    end else begin
      generate_traffic();
      drive_master();
      drive_home();
    end

    if (cycle - last_progress > IDLE_LIMIT) begin
      $fatal(1, "no progress for %0d cycles", IDLE_LIMIT);
    end
    if (cycle > max_cycles) $fatal(1, "cycle limit reached");
  end

  // End of test
  initial begin
    // Poll rather than wait: the condition reads queues and classes
    do
    @(posedge clk);
    while (cycle < 10 || ops_made < num_ops || reset_at.size() != 0 || !rst_n || reset_left != 0 ||
           !quiet());
    repeat (50) @(posedge clk);
    if (!quiet()) error("traffic after the port had drained");
    foreach (expect_reads[line]) begin
      error($sformatf("%0d ReadOnce of line %h never sent", expect_reads[line], line));
    end
    if (resets_done != num_resets) error("not every reset was applied");
    if (first_cycle_accepts != resets_done + 1) error("a first-cycle transfer was missed");
    if (max_reads_home < min_reads_out)
      error($sformatf("reads at home peaked at %0d", max_reads_home));
    if (cover_both_full < min_both_full)
      error($sformatf("both sides were full for %0d cycles", cover_both_full));
    end_write_window();
    if (train_due) error("the write train was never sent");
    if (min_writes_out != 0 && write_windows == 0) begin
      error($sformatf(
            "the port never held %0d writes of distinct AWIDs with their data for %0d cycles",
            min_writes_out,
            write_window_min
            ));
    end
    if (cover_read_split < min_read_split)
      error($sformatf("%0d WRAP reads came back to their first line", cover_read_split));
    $display("bursts %0d, beats read %0d, beats written %0d, cycles %0d, resets %0d", ops_made,
             beats_read, beats_written, cycle, resets_done);
    $display("cover wrap %0d wrap_lines %0d wrap_split %0d read_split %0d churn %0d", cover_wrap,
             cover_wrap_lines, cover_wrap_split, cover_read_split, cover_churn);
    $display("cover narrow %0d unaligned %0d long %0d", cover_narrow, cover_unaligned, cover_long);
    $display("cover exclusive %0d", cover_exclusive);
    $display("cover bad_read %0d bad_write %0d partial %0d full %0d data_err %0d done_err %0d",
             cover_bad_read, cover_bad_write, cover_partial, cover_full, cover_data_err,
             cover_done_err);
    $display("cover stray %0d r_interleave %0d w_before_aw %0d both_full %0d first_cycle %0d",
             cover_stray, cover_r_interleave, cover_w_before_aw, cover_both_full,
             first_cycle_accepts);
    $display("peak at home: reads %0d writes %0d", max_reads_home, max_writes_home);
    $display("windows of %0d writes allowed at home for %0d cycles or more: %0d, longest %0d",
             min_writes_out, write_window_min, write_windows, longest_write_window);
    $display("cover write_train %0d", cover_write_train);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

