// Run-time knobs shared by every testbench component

class chx_log;
  static int              errors;
  static int              shown;
  static longint unsigned cycle;
  static bit              verbose;

  static function void error(string msg);
    errors++;
    if (shown < 30) begin
      shown++;
      $display("[%0d] ERROR %s", cycle, msg);
    end
  endfunction

  static function void info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction
endclass

class chx_cfg;
  // fabric
  int link_lat        = 2;
  int snp_depth       = 8;
  int mrsp_depth      = 8;
  int mdat_depth      = 8;
  int hold_pct        = 0;  // chance per cycle that a full outbound buffer entry is held
  int snp_hold_pct    = 0;  // same, for the m_snp buffer alone
  bit log_ports       = 0;
  int crd_delay       = 0;  // extra cycles on every credit return, in both directions

  // agents
  int snp_delay_min   = 0;
  int snp_delay_max   = 2;
  int ack_delay_min   = 0;
  int ack_delay_max   = 1;
  int slow_snp_agent  = -1;  // this cluster answers every snoop after slow_snp_cycles
  int slow_snp_cycles = 0;
  int cache_lines     = 8;

  // memory
  int rd_lat          = 120;
  int wr_lat          = 120;
  int lat_jitter      = 0;
  int ready_pct       = 100;  // arready, awready, wready
  int rvalid_pct      = 100;
  int err_pct         = 0;  // random SLVERR on reads
  int first_wr_extra  = 0;  // extra latency of the first write of each slice

  // run control
  int wd_limit        = 3000;
endclass
