// Test knobs, each with a plusarg of the same name
class cz_tb_cfg;
  string test_name = "smoke";
  longint unsigned max_cycles = 200000;
  int req_timeout = 20000;

  // Backpressure and gaps in percent of cycles
  int l2_fill_bp = 0;
  int l2_probe_bp = 0;
  int l2_req_gap = 0;
  int l2_presp_gap = 0;
  int mem_ready_bp = 0;
  int mem_valid_gap = 0;
  int probe_reorder = 0;

  // Memory latency in cycles and injected errors in percent
  int mem_lat_min = 4;
  int mem_lat_max = 12;
  int mem_read_err = 0;
  int mem_write_err = 0;

  // Random traffic
  int ops = 200;
  int lines = 8;
  int store_pct = 35;
  int evict_pct = 15;
  int amo_pct = 0;
  int max_out = 8;
  int active_tiles = 0;

  // A build without the AMO unit answers every AMO with an error completion
`ifdef CZ_NO_AMO
  bit amo_expect_err = 1'b1;
`else
  bit amo_expect_err = 1'b0;
`endif
  bit check_irq = 1'b1;

  // A build without the I/O port answers every DMA request with DECERR.
  // With +dma_err_strict a memory error on a DMA line must reach the DMA
  // response, because no L2 shares those lines.
`ifdef CZ_NO_IOP
  bit dma_expect_decerr = 1'b1;
`else
  bit dma_expect_decerr = 1'b0;
`endif
  bit dma_err_strict = 1'b0;
  // With +dma_line_once the bytes that a read burst returns from one line
  // must all come from one version of it
  bit dma_line_once = 1'b0;
  int dma_gap = 0;
  int dma_bp = 0;

  function void load();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("req_timeout=%d", req_timeout));
    void'($value$plusargs("l2_fill_bp=%d", l2_fill_bp));
    void'($value$plusargs("l2_probe_bp=%d", l2_probe_bp));
    void'($value$plusargs("l2_req_gap=%d", l2_req_gap));
    void'($value$plusargs("l2_presp_gap=%d", l2_presp_gap));
    void'($value$plusargs("mem_ready_bp=%d", mem_ready_bp));
    void'($value$plusargs("mem_valid_gap=%d", mem_valid_gap));
    void'($value$plusargs("probe_reorder=%d", probe_reorder));
    void'($value$plusargs("mem_lat_min=%d", mem_lat_min));
    void'($value$plusargs("mem_lat_max=%d", mem_lat_max));
    void'($value$plusargs("mem_read_err=%d", mem_read_err));
    void'($value$plusargs("mem_write_err=%d", mem_write_err));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("lines=%d", lines));
    void'($value$plusargs("store_pct=%d", store_pct));
    void'($value$plusargs("evict_pct=%d", evict_pct));
    void'($value$plusargs("amo_pct=%d", amo_pct));
    void'($value$plusargs("max_out=%d", max_out));
    void'($value$plusargs("active_tiles=%d", active_tiles));
    if ($test$plusargs("dma_err_strict")) dma_err_strict = 1'b1;
    if ($test$plusargs("dma_line_once")) dma_line_once = 1'b1;
    void'($value$plusargs("dma_gap=%d", dma_gap));
    void'($value$plusargs("dma_bp=%d", dma_bp));
    if ($test$plusargs("bp_all")) begin
      l2_fill_bp = 30;
      l2_probe_bp = 30;
      l2_req_gap = 20;
      l2_presp_gap = 20;
      mem_ready_bp = 30;
      mem_valid_gap = 20;
      probe_reorder = 50;
      dma_gap = 20;
      dma_bp = 30;
    end
    if (mem_lat_max < mem_lat_min) mem_lat_max = mem_lat_min;
  endfunction
endclass
