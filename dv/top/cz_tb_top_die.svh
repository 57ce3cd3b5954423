// Included in tb_top. Forces the outputs of routers that the test marks
// dead, and checks every head flit on the mesh links.

for (genvar y = 0; y < K; y++) begin : g_mon_row
  for (genvar x = 0; x < K; x++) begin : g_mon_col
    localparam int unsigned T = y * K + x;
    localparam int unsigned N = 8 * y + x;
    localparam cz_node_t NODE = cz_node_t'(N);

    // Junk, new every cycle, with a few unknown bits
    logic [$bits(cz_link_t)-1:0] junk_link[4][2];
    logic [$bits(cz_credit_t)-1:0] junk_credit[4][2];
    logic [MAX_NODES-1:0] junk_reach;
    logic [31:0] junk_rb;
    logic [3:0] junk_sum;

    function automatic logic [127:0] junk_bits();
      logic [127:0] value;
      logic [127:0] unknown;
      value = {$urandom, $urandom, $urandom, $urandom};
      unknown = {$urandom, $urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom, $urandom};
      for (int i = 0; i < 128; i++) if (unknown[i]) value[i] = 1'bx;
      return value;
    endfunction

    always @(posedge clk) begin
      logic [127:0] bits;
      if (cz_tb_pkg::junk_nodes[N] === 1'b1 || cz_tb_pkg::junk_summary_nodes[N] === 1'b1) begin
        for (int d = 0; d < 4; d++) begin
          for (int n = 0; n < 2; n++) begin
            bits = junk_bits();
            junk_link[d][n] = {junk_bits(), bits[$bits(cz_link_t)-129:0]};
            junk_credit[d][n] = bits[$bits(cz_credit_t)-1:0];
          end
        end
        bits = junk_bits();
        junk_reach = bits[MAX_NODES-1:0];
        junk_rb = bits[95:64];
        junk_sum = bits[99:96];
      end
    end

    for (genvar d = 0; d < 4; d++) begin : g_dir
      initial begin
        do @(posedge clk); while (cz_tb_pkg::junk_nodes[N] !== 1'b1);
        force u_dut.req_link[T][d] = junk_link[d][0];
        force u_dut.rsp_link[T][d] = junk_link[d][1];
        force u_dut.req_credit[T][d] = junk_credit[d][0];
        force u_dut.rsp_credit[T][d] = junk_credit[d][1];
      end
    end

    initial begin
      do @(posedge clk); while (cz_tb_pkg::junk_nodes[N] !== 1'b1);
      force u_dut.reach[T] = junk_reach;
    end

    initial begin
      do @(posedge clk); while (cz_tb_pkg::junk_summary_nodes[N] !== 1'b1);
      force u_dut.rb_data[N] = junk_rb;
      force u_dut.err_sum[N] = junk_sum[0];
      force u_dut.unreach_sum[N] = junk_sum[1];
      force u_dut.wave_done[N] = junk_sum[2];
      force u_dut.err_lost[N] = junk_sum[3];
    end

    // Every hop of a head flit must bring it one step closer to its
    // destination, and it must leave the mesh at that destination
    // The forces take hold: a dead router's links show valid high or unknown
    always @(posedge clk) begin
      if (cz_tb_pkg::junk_nodes[N] === 1'b1 && (u_dut.req_link[T][0].valid !== 1'b0 ||
                                                 u_dut.rsp_link[T][0].valid !== 1'b0)) begin
        cz_tb_pkg::junk_seen++;
      end
    end

    always @(posedge clk) begin
      if (cz_tb_pkg::hop_check_on && rst_n === 1'b1 && cz_tb_pkg::mon_router_dead[N] !== 1'b1) begin
        for (int d = 0; d < 4; d++) begin
          cz_link_t link;
          cz_hdr_t header;
          cz_node_t next;
          bit good;
          next = NODE;
          good = 1'b1;
          case (d)
            DIR_NORTH: begin
              good = y > 0 && !cz_tb_pkg::mon_south_failed[N-8];
              next.y = NODE.y - 1;
            end
            DIR_EAST: begin
              good = x < K - 1 && !cz_tb_pkg::mon_east_failed[N];
              next.x = NODE.x + 1;
            end
            DIR_SOUTH: begin
              good = y < K - 1 && !cz_tb_pkg::mon_south_failed[N];
              next.y = NODE.y + 1;
            end
            default: begin
              good = x > 0 && !cz_tb_pkg::mon_east_failed[N-1];
              next.x = NODE.x - 1;
            end
          endcase
          if (good && cz_tb_pkg::mon_router_dead[next] === 1'b1) good = 1'b0;
          for (int n = 0; n < 2; n++) begin
            link = n == 0 ? u_dut.req_link[T][d] : u_dut.rsp_link[T][d];
            if (link.valid !== 1'b1 || link.flit.head !== 1'b1) continue;
            header = cz_hdr_t'(link.flit.payload);
            if (!good) begin
              cz_tb_pkg::hop_error($sformatf(
                                   "node %0d sent a head flit toward direction %0d, which has no good link",
                                   N,
                                   d
                                   ));
            end else if (cz_tb_pkg::node_distance(next, header.dst) !=
                         cz_tb_pkg::node_distance(NODE, header.dst) - 1) begin
              cz_tb_pkg::hop_error($sformatf(
                                   "%s from node %0d to node %0d: hop from node %0d to node %0d is not productive",
                                   header.msg.name(),
                                   header.src,
                                   header.dst,
                                   N,
                                   next
                                   ));
            end
            cz_tb_pkg::hop_count++;
          end
        end
        for (int n = 0; n < 2; n++) begin
          cz_link_t link;
          cz_hdr_t header;
          link = n == 0 ? u_dut.g_row[y].g_col[x].u_tile.req_out_link[PORT_LOCAL] :
              u_dut.g_row[y].g_col[x].u_tile.rsp_out_link[PORT_LOCAL];
          if (link.valid !== 1'b1 || link.flit.head !== 1'b1) continue;
          header = cz_hdr_t'(link.flit.payload);
          if (header.dst != NODE) begin
            cz_tb_pkg::hop_error($sformatf(
                                 "%s for node %0d left the mesh at node %0d", header.msg.name(), header.dst, N
                                 ));
          end
          cz_tb_pkg::hop_heads++;
          cz_tb_pkg::hop_distance += longint'(cz_tb_pkg::node_distance(header.src, header.dst));
        end
      end
    end
  end
end
