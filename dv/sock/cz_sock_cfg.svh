// Knobs of the two-socket tests, each with a plusarg of the same name
class cz_sock_cfg extends cz_tb_cfg;
  int sock_bit = SOCK_BIT_RESET;
  int remote_pct = 50;
  int dma_pct = 0;
  int link_stall = 0;
  int link_extra = 0;
  int rounds = 3;
  longint unsigned up_timeout = 5000;

  // Install a line given with an error completion as the fill grants it and
  // keep it until a probe takes it, instead of dropping it at once
  bit keep_error_fills;

  // Use every line still held, or still filled, once LINK_STATUS.STATE has
  // read UP, an error-completion copy included, and store to it if it is M.
  // The store goes into the golden value, so a recall that drops it shows
  // at the next reader. It keeps error fills as above.
  bit use_error_copies;

  function void load();
    super.load();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($value$plusargs("sock_bit=%d", sock_bit));
    void'($value$plusargs("remote_pct=%d", remote_pct));
    void'($value$plusargs("dma_pct=%d", dma_pct));
    void'($value$plusargs("link_stall=%d", link_stall));
    void'($value$plusargs("link_extra=%d", link_extra));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("up_timeout=%d", up_timeout));
    use_error_copies = $test$plusargs("use_error_copies");
    keep_error_fills = $test$plusargs("keep_error_fills") || use_error_copies;
  endfunction
endclass
