// SECDED check bits of one directory entry: extended Hamming code.
module cz_dir_ecc_enc
  import cz_home_pkg::*;
#(
    parameter int unsigned DATA_W = 60
) (
    input  logic [       DATA_W-1:0] i_data,
    output logic [cz_pkg::ECC_W-1:0] o_check
);

  localparam int unsigned HAM_W = cz_ham_bits(DATA_W);

  typedef logic [HAM_W-1:0][DATA_W-1:0] mask_table_t;

  // Data bits covered by each Hamming bit.
  // It runs only at elaboration, so coverage leaves it out.
  /* verilator coverage_off */
  function automatic mask_table_t check_masks();
    mask_table_t masks;
    masks = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HAM_W; j++) begin
        masks[j][i] = ECC_POS[i][j];
      end
    end
    return masks;
  endfunction
  /* verilator coverage_on */

  localparam mask_table_t MASKS = check_masks();

  logic [HAM_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAM_W; j++) begin
      hamming[j] = ^(i_data & MASKS[j]);
    end
  end

  // Overall parity on top
  assign o_check = {^{i_data, hamming}, hamming};

  if (HAM_W + 1 != cz_pkg::ECC_W || DATA_W > ECC_DATA_MAX) begin : g_width_check
    $error("cz_dir_ecc_enc: entry data width does not fit the check field");
  end

endmodule
