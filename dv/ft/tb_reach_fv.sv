// The proof harness of cz_reach run in simulation with random fault maps,
// random wave starts, resets and junk. The harness's own assertions check
// every table against path existence.
module tb_reach_fv #(
    parameter int K = 3
);

  import cz_pkg::*;

  localparam int TILES = K * K;
  localparam int ROUNDS = 2 * (K - 1);

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 wave_start = 1'b0;
  logic [    TILES-1:0] alive;
  logic [    TILES-1:0] fault_h;
  logic [    TILES-1:0] fault_v;
  logic [MAX_NODES-1:0] live;
  logic [MAX_NODES-1:0] junk                 [TILES][4];

  int                   cycle = 0;
  int                   waves_done = 0;
  int                   restarts = 0;
  int                   unreachable_seen = 0;
  int                   maps = 200;
  logic                 running_past = 1'b0;

  always #5 clk = ~clk;

  cz_reach_fv #(
      .K(K)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wave_start(wave_start),
      .i_alive     (alive),
      .i_fault_h   (fault_h),
      .i_fault_v   (fault_v),
      .i_live      (live),
      .i_junk      (junk)
  );

  // Junk and live mask change every cycle
  always @(negedge clk) begin
    for (int t = 0; t < TILES; t++) begin
      for (int dir = 0; dir < 4; dir++) begin
        junk[t][dir] = $urandom_range(3) == 0 ? 'x : {$urandom, $urandom};
      end
    end
    live = {$urandom, $urandom};
  end

  // Completed waves and pairs reported unreachable
  always @(posedge clk) begin
    cycle <= cycle + 1;
    running_past <= u_fv.running;
    if (running_past && u_fv.waved_r && !u_fv.running) begin
      int count;
      count = 0;
      for (int t = 0; t < TILES; t++) begin
        count += $countones(u_fv.unreach[t]);
      end
      waves_done <= waves_done + 1;
      unreachable_seen <= unreachable_seen + count;
    end
    if (cycle > 200 * maps * (ROUNDS + 20)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic start_wave();
    wave_start = 1'b1;
    wait_cycles(1);
    wave_start = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("maps=%d", maps));
    for (int i = 0; i < maps; i++) begin
      int dead_pct;
      int fault_pct;

      // A new map only under reset, because the harness holds it constant
      dead_pct = $urandom_range(30);
      fault_pct = $urandom_range(40);
      rst_n = 1'b0;
      for (int t = 0; t < TILES; t++) begin
        alive[t]   = $urandom_range(99) >= dead_pct;
        fault_h[t] = $urandom_range(99) < fault_pct;
        fault_v[t] = $urandom_range(99) < fault_pct;
      end
      wait_cycles($urandom_range(2, 1));
      rst_n = 1'b1;

      wait_cycles($urandom_range(3));
      start_wave();

      // Sometimes restart a wave or reset in the middle of one
      case ($urandom_range(
          5
      ))
        0: begin
          wait_cycles($urandom_range(ROUNDS - 1));
          start_wave();
          restarts++;
        end
        1: begin
          wait_cycles($urandom_range(ROUNDS - 1));
          rst_n = 1'b0;
          wait_cycles(1);
          rst_n = 1'b1;
          wait_cycles($urandom_range(2));
          start_wave();
        end
        default: ;
      endcase
      wait_cycles(ROUNDS + $urandom_range(4));
      if (u_fv.running) begin
        $error("wave %0d still running after %0d rounds", i, ROUNDS);
      end
      if (!u_fv.settled_ok) begin
        $error("wave %0d settled on a wrong table", i);
      end
    end
    wait_cycles(2);
    $display("%0d maps, %0d waves completed, %0d restarted, %0d unreachable pairs reported", maps,
             waves_done, restarts, unreachable_seen);
    if (waves_done < maps) begin
      $error("only %0d waves completed", waves_done);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
