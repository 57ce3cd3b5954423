// Flips the bit of a directory entry that a single-error syndrome names.
module cz_dir_ecc_fix
  import cz_home_pkg::*;
#(
    parameter int unsigned DATA_W = 60
) (
    input  logic [       DATA_W-1:0] i_data,
    input  logic [cz_pkg::ECC_W-1:0] i_check,
    input  logic [cz_pkg::ECC_W-1:0] i_syndrome,
    output logic [       DATA_W-1:0] o_data,
    output logic [cz_pkg::ECC_W-1:0] o_check
);

  localparam int unsigned HAM_W = cz_ham_bits(DATA_W);

  logic             parity;
  logic [HAM_W-1:0] position;

  assign parity   = i_syndrome[HAM_W];
  assign position = i_syndrome[HAM_W-1:0];

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      o_data[i] = i_data[i] ^ (parity && position == HAM_W'(ECC_POS[i]));
    end
    for (int unsigned j = 0; j < HAM_W; j++) begin
      o_check[j] = i_check[j] ^ (parity && position == HAM_W'(1 << j));
    end
    o_check[HAM_W] = i_check[HAM_W] ^ (parity && position == '0);
  end

endmodule
