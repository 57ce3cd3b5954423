// Input register of one injection source. A flit is taken whenever the
// register is empty or is being emptied, so a stream passes at one flit a
// cycle. The unit's ready then depends on the NI's own registers and on the
// head bit of the unit's own flit only, and no path runs from one unit's
// valid or flit to another unit's ready. While injection is held no head
// is taken, as without the register.
module cz_ni_stage
  import cz_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_inject_en,
    input  logic     i_valid,
    output logic     o_ready,
    input  cz_flit_t i_flit,
    output logic     o_valid,
    input  logic     i_ready,
    output cz_flit_t o_flit
);

  logic     valid_r;
  cz_flit_t flit_r;

  assign o_ready = i_rst_n && (!valid_r || i_ready) && (i_inject_en || !i_flit.head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_valid && o_ready) begin
      valid_r <= 1'b1;
    end else if (i_ready) begin
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      flit_r <= i_flit;
    end
  end

  assign o_valid = valid_r;
  assign o_flit  = flit_r;

  // A unit is itself in reset while the NI is, so its offers there are not
  // checked
  a_unit_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && !o_ready |=> i_valid);
  a_unit_flit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && !o_ready |=> $stable(
      i_flit
  ));
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_flit
  ));
  a_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready |-> o_valid);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);

endmodule
