// SECDED syndrome of one directory entry, with its error class.
module cz_dir_ecc_chk
  import cz_home_pkg::*;
#(
    parameter int unsigned DATA_W = 60
) (
    input  logic [       DATA_W-1:0] i_data,
    input  logic [cz_pkg::ECC_W-1:0] i_check,
    output logic [cz_pkg::ECC_W-1:0] o_syndrome,
    output logic                     o_single,
    output logic                     o_double
);

  localparam int unsigned HAM_W = cz_ham_bits(DATA_W);
  localparam int unsigned CODE_MAX = DATA_W + HAM_W;

  logic [cz_pkg::ECC_W-1:0] fresh;
  logic [        HAM_W-1:0] position;
  logic                     parity;

  cz_dir_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(fresh)
  );

  // The top syndrome bit is the parity of the whole stored word. The fresh
  // parity bit covers the fresh Hamming bits, so the position folds in.
  assign position = fresh[HAM_W-1:0] ^ i_check[HAM_W-1:0];
  assign parity = fresh[HAM_W] ^ i_check[HAM_W] ^ (^position);
  assign o_syndrome = {parity, position};

  // Odd parity names one flipped bit, unless the position is past the word
  assign o_single = parity && 32'(position) <= CODE_MAX;
  assign o_double = parity ? 32'(position) > CODE_MAX : position != '0;

endmodule
