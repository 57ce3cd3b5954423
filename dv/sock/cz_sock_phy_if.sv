// Control and counters of the PHY model, and the socket straps
interface cz_sock_phy_if;
  import cz_pkg::*;
  import cz_sock_pkg::*;

  // Test controls
  logic            strap          [2];
  bit              cut;
  bit              hold           [2];
  int              stall_permille;
  int              extra_delay;
  bit              plant          [2];
  cz_sock_class_e  plant_class    [2];
  cz_flit_t        plant_flit     [2];

  // Counters by direction (0 is socket 0 to socket 1)
  longint unsigned cycle;
  int              rule_errors    [2];
  longint unsigned flits          [2] [4];
  longint unsigned heads          [2] [4];
  longint unsigned credits        [2] [3];
  cz_sock_ctrl_t   last_ctrl      [2];
  longint unsigned downs_sent     [2];
  int              stalls         [2];
  longint unsigned held_cycles    [2];
  longint unsigned rsp_delivered  [2];
  int              backlog        [2];
  int              planted        [2];
  int              max_withheld   [2];
  int              cut_packets    [2];

  // Heads sent by kind, and heads of one watched line as they arrive
  longint unsigned kind_heads     [2] [3] [16];
  bit              watch_on;
  cz_line_t        watch_line;
  int              watch_arrived  [2] [3] [16];
  longint unsigned watch_sent     [2] [3] [16];
  longint unsigned watch_first_in [2] [3] [16];

  // Requests that left a socket while a give-up of their line waited for
  // its RemoteAck, and give-ups still waiting
  int              hold_errors    [2];
  longint unsigned giveups_acked  [2];
  int              giveups_open   [2];

  initial begin
    strap[0] = 1'b0;
    strap[1] = 1'b1;
    cut = 1'b0;
    stall_permille = 0;
    extra_delay = 0;
    watch_on = 1'b0;
    watch_line = '0;
    foreach (hold[d]) hold[d] = 1'b0;
    foreach (plant[d]) plant[d] = 1'b0;
  end
endinterface
