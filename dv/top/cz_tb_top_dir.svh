// Included in tb_top. Keeps the rows written to every slice's directory
// banks while a test watches them, and hands the test's bit flips to the
// RAM backdoor of their bank.

for (genvar y = 0; y < K; y++) begin : g_dir_row
  for (genvar x = 0; x < K; x++) begin : g_dir_col
    localparam int unsigned T = y * K + x;

    // Set s is row s/2 of bank s%2
    for (genvar b = 0; b < 2; b++) begin : g_bank
      // Sampled on the falling edge, where the write of the next rising
      // edge is settled
      always @(negedge clk) begin
        if (cz_tb_pkg::dir_watch && rst_n === 1'b1 &&
            u_dut.g_row[y].g_col[x].u_tile.u_home.u_pipe.u_dir.g_bank[b].u_ram.i_en === 1'b1 &&
            u_dut.g_row[y].g_col[x].u_tile.u_home.u_pipe.u_dir.g_bank[b].u_ram.i_we === 1'b1) begin
          cz_tb_pkg::dir_rows[cz_tb_pkg::dir_row_key(
              T, 2 * int'(u_dut.g_row[y].g_col[x].u_tile.u_home.u_pipe.u_dir.g_bank[b].u_ram.i_addr) + b
          )] = cz_tb_pkg::dir_row_t'(
              u_dut.g_row[y].g_col[x].u_tile.u_home.u_pipe.u_dir.g_bank[b].u_ram.i_wdata);
        end
      end

      always @(negedge clk) begin
        for (int i = cz_tb_pkg::dir_flips.size() - 1; i >= 0; i--) begin
          if (cz_tb_pkg::dir_flips[i].tile == T && cz_tb_pkg::dir_flips[i].set % 2 == b) begin
            u_dut.g_row[y].g_col[x].u_tile.u_home.u_pipe.u_dir.g_bank[b].u_ram.flip_bit(
                cz_tb_pkg::dir_flips[i].set / 2, cz_tb_pkg::dir_flips[i].bit_pos);
            cz_tb_pkg::dir_flips.delete(i);
          end
        end
      end
    end
  end
end
