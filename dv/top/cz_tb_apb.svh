// APB3 master and the register map of the specification
class cz_tb_apb;
  virtual cz_tb_apb_if vif;
  cz_tb_ref rm;

  // Register offsets
  static const logic [11:0] REG_ID = 12'h000;
  static const logic [11:0] REG_CONFIG = 12'h004;
  static const logic [11:0] REG_CONTROL = 12'h008;
  static const logic [11:0] REG_STATUS = 12'h00c;
  static const logic [11:0] REG_IRQ_ENABLE = 12'h010;
  static const logic [11:0] REG_IRQ_STATUS = 12'h014;
  static const logic [11:0] REG_ERR_CLEAR = 12'h018;
  static const logic [11:0] REG_RB_NODE = 12'h01c;
  static const logic [11:0] REG_ERR_INFO = 12'h020;
  static const logic [11:0] REG_ERR_LINE_LO = 12'h024;
  static const logic [11:0] REG_ERR_LINE_HI = 12'h028;
  static const logic [11:0] REG_ERR_CAUSE = 12'h02c;
  static const logic [11:0] REG_SBE_COUNT = 12'h030;
  static const logic [11:0] REG_UNREACH_LO = 12'h034;
  static const logic [11:0] REG_UNREACH_HI = 12'h038;
  static const logic [11:0] REG_ROUTER_ALIVE_LO = 12'h040;
  static const logic [11:0] REG_ROUTER_ALIVE_HI = 12'h044;
  static const logic [11:0] REG_TILE_LIVE_LO = 12'h048;
  static const logic [11:0] REG_TILE_LIVE_HI = 12'h04c;
  static const logic [11:0] REG_LINK_FAULT_H_LO = 12'h050;
  static const logic [11:0] REG_LINK_FAULT_H_HI = 12'h054;
  static const logic [11:0] REG_LINK_FAULT_V_LO = 12'h058;
  static const logic [11:0] REG_LINK_FAULT_V_HI = 12'h05c;
  static const logic [11:0] REG_ERR_PENDING_LO = 12'h060;
  static const logic [11:0] REG_ERR_PENDING_HI = 12'h064;
  static const logic [11:0] REG_REMAP = 12'h100;

  localparam int unsigned STATUS_COMMITTED = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_WAVE_DONE = 2;
  localparam int unsigned STATUS_IRQ = 3;
  localparam int unsigned CAUSE_AXI = 4;
  localparam int unsigned CONFIG_WAVE = 19;

  int timeout   = 2000;
  int accesses;

  function new(virtual cz_tb_apb_if vif, cz_tb_ref rm);
    this.vif = vif;
    this.rm  = rm;
  endfunction

  function void drive_idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
  endfunction

  // One transfer; waits is -1 when the count of wait states is not checked
  task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr, input int waits = -1);
    int seen;
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    seen = 0;
    do begin
      @(posedge vif.clk);
      if (vif.pready !== 1'b1) seen++;
      if (seen > timeout) begin
        rm.error($sformatf("APB %s of %h: no PREADY", write ? "write" : "read", addr));
        break;
      end
    end while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    drive_idle();
    accesses++;
    if (waits >= 0 && seen != waits) begin
      rm.error($sformatf(
               "APB %s of %h took %0d wait states, the specification gives %0d",
               write ? "write" : "read",
               addr,
               seen,
               waits
               ));
    end
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 1'b0,
             input int waits = -1);
    logic [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, rdata, slverr, waits);
    if (slverr != expect_err) begin
      rm.error($sformatf("APB write of %h: PSLVERR %0b, expected %0b", addr, slverr, expect_err));
    end
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0,
            input int waits = -1);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr, waits);
    if (slverr != expect_err) begin
      rm.error($sformatf("APB read of %h: PSLVERR %0b, expected %0b", addr, slverr, expect_err));
    end
    if ($isunknown(data)) rm.error($sformatf("APB read of %h returned unknown bits", addr));
    if (slverr && data !== '0)
      rm.error($sformatf("APB read of %h with PSLVERR returned %h", addr, data));
  endtask

  task read_check(input logic [11:0] addr, input logic [31:0] expect_data,
                  input logic [31:0] mask = '1, input int waits = -1);
    logic [31:0] data;
    read(addr, data, 1'b0, waits);
    if ((data & mask) !== (expect_data & mask)) begin
      rm.error($sformatf("APB read of %h: %h, expected %h (mask %h)", addr, data, expect_data, mask
               ));
    end
  endtask

  // Commit and wait for it to end
  // Commit and wait for it to end; the commit takes K*K + 67 cycles, which
  // the polling brackets to within one read
  task commit(int unsigned tiles, bit wave = 1'b0);
    logic [31:0] status;
    int polls;
    longint unsigned start;
    longint unsigned last_busy;
    write(REG_CONTROL, wave ? 32'h3 : 32'h1);
    start = rm.cycle;
    last_busy = start;
    polls = 0;
    do begin
      read(REG_STATUS, status);
      if (status[STATUS_BUSY]) last_busy = rm.cycle;
      polls++;
    end while (status[STATUS_BUSY] && polls < int'(tiles) + 200);
    if (!status[STATUS_COMMITTED] || status[STATUS_BUSY]) begin
      rm.error($sformatf("commit did not end: STATUS %h", status));
    end
    if (polls == 1 || last_busy - start + 4 < tiles + 67 || rm.cycle - start > tiles + 67 + 8) begin
      rm.error($sformatf(
               "commit busy for %0d to %0d cycles, the specification gives %0d",
               last_busy - start,
               rm.cycle - start,
               tiles + 67
               ));
    end

    // The wave follows the commit and takes 2(K-1) rounds
    if (wave) begin
      polls = 0;
      do begin
        read(REG_STATUS, status);
        polls++;
      end while (!status[STATUS_WAVE_DONE] && polls < 100);
      if (!status[STATUS_WAVE_DONE]) begin
        rm.error($sformatf("the wave did not end: STATUS %h", status));
      end
    end
  endtask
endclass
