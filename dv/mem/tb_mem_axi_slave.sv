// AXI4 memory model of the bridge testbench.
module tb_mem_axi_slave
  import cz_pkg::*;
  import tb_mem_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_aw_valid,
    output logic       o_aw_ready,
    input  cz_axi_ax_t i_aw,
    input  logic       i_w_valid,
    output logic       o_w_ready,
    input  cz_axi_w_t  i_w,
    output logic       o_b_valid,
    input  logic       i_b_ready,
    output cz_axi_b_t  o_b,
    input  logic       i_ar_valid,
    output logic       o_ar_ready,
    input  cz_axi_ax_t i_ar,
    output logic       o_r_valid,
    input  logic       i_r_ready,
    output cz_axi_r_t  o_r,
    output logic       o_applied_valid,
    output cz_line_t   o_applied_line,
    output line_data_t o_applied_data,
    output line_mask_t o_applied_mask
);

  typedef struct {
    cz_line_t    line;
    line_data_t  data;
    int unsigned beat;
    longint      due;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    cz_line_t            line;
  } aw_t;

  typedef struct {
    cz_line_t   line;
    line_data_t data;
    line_mask_t mask;
    longint     due;
  } write_t;

  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_pct;
  int unsigned err_pct;

  line_data_t mem[cz_line_t];
  read_t reads[int];
  aw_t aw_q[$];
  cz_axi_w_t w_q[$];
  write_t writes[int];
  int unsigned line_writes[cz_line_t];
  int r_id;
  int b_id;
  longint cycle;

  initial begin
    if (!$value$plusargs("LAT_MIN=%d", lat_min)) lat_min = 2;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("AXI_READY_PCT=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("ERR_PCT=%d", err_pct)) err_pct = 0;
  end

  function automatic line_data_t peek_line(input cz_line_t line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  function automatic logic burst_ok(input cz_axi_ax_t ax);
    return ax.len == 8'd3 && ax.size == 3'd4 && ax.burst == AXI_BURST_INCR
        && ax.addr[OFFSET_W-1:0] == '0 && !ax.lock;
  endfunction

  // Pick a random due entry, or -1
  function automatic int pick_read();
    int due_ids[$];
    foreach (reads[id]) begin
      if (reads[id].due <= cycle) due_ids.push_back(id);
    end
    if (due_ids.size() == 0) return -1;
    return due_ids[$urandom%due_ids.size()];
  endfunction

  function automatic int pick_write();
    int due_ids[$];
    foreach (writes[id]) begin
      if (writes[id].due <= cycle) due_ids.push_back(id);
    end
    if (due_ids.size() == 0) return -1;
    return due_ids[$urandom%due_ids.size()];
  endfunction

  always @(posedge i_clk) begin
    o_applied_valid <= 1'b0;
    if (!i_rst_n) begin
      reads.delete();
      aw_q.delete();
      w_q.delete();
      writes.delete();
      line_writes.delete();
      o_aw_ready <= 1'b0;
      o_w_ready  <= 1'b0;
      o_ar_ready <= 1'b0;
      o_b_valid  <= 1'b0;
      o_r_valid  <= 1'b0;
      r_id = -1;
      b_id = -1;
    end else begin
      cycle++;

      // Read address
      if (i_ar_valid && o_ar_ready) begin
        if (!burst_ok(i_ar)) fail($sformatf("slave: AR burst not a line: %p", i_ar));
        if (reads.exists(int'(i_ar.id)))
          fail($sformatf("slave: AR ID %0d already outstanding", i_ar.id));
        reads[int'(i_ar.id)] = '{
            line: i_ar.addr[PADDR_W-1:OFFSET_W],
            data: peek_line(i_ar.addr[PADDR_W-1:OFFSET_W]),
            beat: 0,
            due: cycle + longint'(rand_range(lat_min, lat_max))
        };
      end

      // Write address and data
      if (i_aw_valid && o_aw_ready) begin
        if (!burst_ok(i_aw)) fail($sformatf("slave: AW burst not a line: %p", i_aw));
        foreach (aw_q[k]) begin
          if (aw_q[k].id == i_aw.id)
            fail($sformatf("slave: AW ID %0d already outstanding", i_aw.id));
        end
        if (writes.exists(int'(i_aw.id)))
          fail($sformatf("slave: AW ID %0d already outstanding", i_aw.id));
        if (line_writes.exists(i_aw.addr[PADDR_W-1:OFFSET_W])) begin
          fail($sformatf(
               "slave: AW to line %h before the B of its earlier write",
               i_aw.addr[PADDR_W-1:OFFSET_W]
               ));
        end
        line_writes[i_aw.addr[PADDR_W-1:OFFSET_W]] = 1;
        aw_q.push_back('{id: i_aw.id, line: i_aw.addr[PADDR_W-1:OFFSET_W]});
      end
      if (i_w_valid && o_w_ready) begin
        w_q.push_back(i_w);
      end
      while (aw_q.size() > 0 && w_q.size() >= BEATS_PER_LINE) begin
        write_t wr;
        aw_t aw;
        aw = aw_q.pop_front();
        wr.line = aw.line;
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          cz_axi_w_t w;
          w = w_q.pop_front();
          if (w.last != (beat == BEATS_PER_LINE - 1))
            fail($sformatf("slave: WLAST on beat %0d", beat));
          wr.data[beat*AXI_DATA_W+:AXI_DATA_W] = w.data;
          wr.mask[beat*AXI_STRB_W+:AXI_STRB_W] = w.strb;
        end
        wr.due = cycle + longint'(rand_range(lat_min, lat_max));
        writes[int'(aw.id)] = wr;
      end

      // Read data, one beat of a random due burst each cycle
      if (o_r_valid && i_r_ready) begin
        reads[r_id].beat++;
        if (reads[r_id].beat == BEATS_PER_LINE) reads.delete(r_id);
      end
      if (!o_r_valid || i_r_ready) begin
        r_id = pick_read();
        if (r_id >= 0) begin
          o_r_valid <= 1'b1;
          o_r.id <= AXI_ID_W'(r_id);
          o_r.data <= reads[r_id].data[reads[r_id].beat*AXI_DATA_W+:AXI_DATA_W];
          o_r.resp <= read_resp(reads[r_id].line, reads[r_id].beat, err_pct);
          o_r.last <= reads[r_id].beat == BEATS_PER_LINE - 1;
        end else begin
          o_r_valid <= 1'b0;
        end
      end

      // Write responses
      // A write lands in memory when its B is first presented, and is
      // reported on o_applied_* for the order check.
      if (o_b_valid && i_b_ready) begin
        line_writes.delete(writes[b_id].line);
        writes.delete(b_id);
      end
      if (!o_b_valid || i_b_ready) begin
        b_id = pick_write();
        if (b_id >= 0) begin
          write_t wr;
          wr = writes[b_id];
          wr.due = 64'h7fff_ffff_ffff_ffff;
          writes[b_id] = wr;
          mem[wr.line] = merge(peek_line(wr.line), wr.data, wr.mask);
          o_applied_valid <= 1'b1;
          o_applied_line <= wr.line;
          o_applied_data <= wr.data;
          o_applied_mask <= wr.mask;
          o_b_valid <= 1'b1;
          o_b.id <= AXI_ID_W'(b_id);
          o_b.resp <= write_resp(wr.line, err_pct);
        end else begin
          o_b_valid <= 1'b0;
        end
      end

      o_aw_ready <= chance(ready_pct);
      o_w_ready  <= chance(ready_pct);
      o_ar_ready <= chance(ready_pct);
    end
  end

endmodule
