// Single-port RAM wrapper, one read or one write a cycle, read data the next
// cycle and held until the next read, whole-word writes. An array of up to
// FLOP_MAX_BITS stays in flip-flops. A larger one is built from the PDK's
// 256-word single-port macros: columns of fakeram7_256x256, the last
// column in fakeram_256x64 when 64 bits or fewer are left, and a row of
// macros per 256 words.
module cz_ram_sp #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

`ifndef SYNTHESIS
  // Testbench backdoor: flip_bit() inverts one stored bit, wherever the
  // array is kept. Requests go into a log, because several can be made in
  // one time step, and every storage block applies those that name it.
  // Coverage leaves the backdoor out, because it is testbench code.
  /* verilator coverage_off */
  int unsigned flip_addr_log[$];
  int unsigned flip_pos_log[$];
  event flip_event;

  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_pos);
    flip_addr_log.push_back(addr);
    flip_pos_log.push_back(bit_pos);
    ->flip_event;
  endfunction
  /* verilator coverage_on */
`endif

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    // The array is written by a plain always block, because the testbench
    // backdoor below also writes it
    always @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        o_rdata <= mem_r[i_addr];
      end
    end

`ifndef SYNTHESIS
    /* verilator coverage_off */
    initial begin
      int unsigned done;
      done = 0;
      forever begin
        @(flip_event);
        while (done < flip_addr_log.size()) begin
          mem_r[flip_addr_log[done]][flip_pos_log[done]] ^= 1'b1;
          done++;
        end
      end
    end
    /* verilator coverage_on */
`endif
  end else begin : g_macros
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned WIDE_W = 256;
    localparam int unsigned NARROW_W = 64;
    localparam int unsigned FULL_COLS = WIDTH / WIDE_W;
    localparam int unsigned TAIL_W = WIDTH % WIDE_W;
    localparam int unsigned COLS = FULL_COLS + (TAIL_W != 0 ? 1 : 0);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned TAIL_MACRO_W = TAIL_W == 0 ? 0 : TAIL_W <= NARROW_W ? NARROW_W : WIDE_W;
    localparam int unsigned PAD_W = FULL_COLS * WIDE_W + TAIL_MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_pad;

    // Padding bits above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split: word within a macro, then the row of macros. The row
    // of the last read selects the held read data.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_r;

      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign rdata_sel = rdata_pad[read_row_r];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row = '0;
      assign rdata_sel = rdata_pad[0];
    end

    assign wdata_pad = PAD_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = i_en && row == ROW_W'(r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (c == FULL_COLS && TAIL_MACRO_W == NARROW_W) begin : g_narrow
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*WIDE_W+:NARROW_W]),
              .rd_out (rdata_pad[r][c*WIDE_W+:NARROW_W])
          );

`ifndef SYNTHESIS
          /* verilator coverage_off */
          initial begin
            int unsigned done;
            done = 0;
            forever begin
              @(flip_event);
              while (done < flip_addr_log.size()) begin
                if (flip_addr_log[done] / MACRO_DEPTH == r
                    && flip_pos_log[done] / WIDE_W == c) begin
                  u_macro.mem_r[flip_addr_log[done]%MACRO_DEPTH][flip_pos_log[done]%WIDE_W] ^= 1'b1;
                end
                done++;
              end
            end
          end
          /* verilator coverage_on */
`endif
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*WIDE_W+:WIDE_W]),
              .rd_out (rdata_pad[r][c*WIDE_W+:WIDE_W])
          );

`ifndef SYNTHESIS
          /* verilator coverage_off */
          initial begin
            int unsigned done;
            done = 0;
            forever begin
              @(flip_event);
              while (done < flip_addr_log.size()) begin
                if (flip_addr_log[done] / MACRO_DEPTH == r
                    && flip_pos_log[done] / WIDE_W == c) begin
                  u_macro.mem_r[flip_addr_log[done]%MACRO_DEPTH][flip_pos_log[done]%WIDE_W] ^= 1'b1;
                end
                done++;
              end
            end
          end
          /* verilator coverage_on */
`endif
        end
      end
    end

    assign o_rdata = rdata_sel[WIDTH-1:0];

    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
  end

endmodule
