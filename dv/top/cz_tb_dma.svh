// DMA master on the I/O port
class cz_tb_dma;
  virtual cz_tb_axi_if #(1'b0) vif;
  cz_tb_ref rm;
  int timeout = 5000;

  function new(virtual cz_tb_axi_if #(1'b0) vif, cz_tb_ref rm);
    this.vif = vif;
    this.rm  = rm;
  endfunction

  function void drive_idle();
    vif.aw_valid <= 1'b0;
    vif.aw <= '0;
    vif.w_valid <= 1'b0;
    vif.w <= '0;
    vif.b_ready <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.ar <= '0;
    vif.r_ready <= 1'b0;
  endfunction

  function cz_axi_ax_t make_ax(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len,
                               logic [1:0] burst);
    cz_axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'd4;
    ax.burst = burst;
    ax.cache = 4'b0011;
    return ax;
  endfunction

  // Read burst, every beat checked against the expected response
  task read(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len, logic [1:0] burst,
            logic [1:0] expect_resp);
    int waited;
    int beat;
    vif.ar_valid <= 1'b1;
    vif.ar <= make_ax(id, addr, len, burst);
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.ar_ready !== 1'b1 && waited < timeout);
    vif.ar_valid <= 1'b0;
    vif.r_ready  <= 1'b1;
    beat   = 0;
    waited = 0;
    while (beat <= len && waited < timeout) begin
      @(posedge vif.clk);
      waited++;
      if (vif.r_valid === 1'b1) begin
        if (vif.r.id != id || vif.r.resp != expect_resp || vif.r.last != (beat == len) ||
            (expect_resp == AXI_RESP_DECERR && vif.r.data != '0)) begin
          rm.error($sformatf(
                   "DMA read beat %0d: id %0d resp %0d last %0b, expected id %0d resp %0d",
                   beat,
                   vif.r.id,
                   vif.r.resp,
                   vif.r.last,
                   id,
                   expect_resp
                   ));
        end
        beat++;
      end
    end
    vif.r_ready <= 1'b0;
    if (beat <= len) rm.error($sformatf("DMA read of %h: %0d of %0d beats", addr, beat, len + 1));
    else rm.hit("dma_read_answered");
  endtask

  // Write burst: AW, then the W beats, then B
  task write(logic [AXI_ID_W-1:0] id, logic [PADDR_W-1:0] addr, int len, logic [1:0] burst,
             logic [1:0] expect_resp);
    int waited;
    cz_axi_w_t w;
    vif.aw_valid <= 1'b1;
    vif.aw <= make_ax(id, addr, len, burst);
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.aw_ready !== 1'b1 && waited < timeout);
    vif.aw_valid <= 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      w.data = {$urandom, $urandom, $urandom, $urandom};
      w.strb = '1;
      w.last = beat == len;
      vif.w_valid <= 1'b1;
      vif.w <= w;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.w_ready !== 1'b1 && waited < timeout);
    end
    vif.w_valid <= 1'b0;
    vif.b_ready <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.b_valid !== 1'b1 && waited < timeout);
    vif.b_ready <= 1'b0;
    if (vif.b_valid !== 1'b1) begin
      rm.error($sformatf("DMA write of %h: no B response", addr));
    end else if (vif.b.id != id || vif.b.resp != expect_resp) begin
      rm.error($sformatf(
               "DMA write B: id %0d resp %0d, expected id %0d resp %0d",
               vif.b.id,
               vif.b.resp,
               id,
               expect_resp
               ));
    end else begin
      rm.hit("dma_write_answered");
    end
  endtask
endclass
