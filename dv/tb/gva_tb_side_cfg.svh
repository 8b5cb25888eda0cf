// Controller model settings of one side

class gva_tb_side_cfg;
  // Status inputs
  bit link_up = 1;
  bit bus_master_enable = 1;
  bit [15:0] bdf;
  size_code_e max_payload = SIZE_256;
  size_code_e max_read_request = SIZE_512;

  // RX injection
  bit offer_in_reset;
  int rx_gap_pct = 0;
  int completion_first_pct = 50;
  int ph_advertised = 32;
  int pd_advertised = 512;
  int nph_advertised = 16;
  gva_tb_tlp requests[$];
  gva_tb_tlp completions[$];
  longint completion_due[$];

  // TX sink, indexed PH, PD, NPH, NPD, CPLH, CPLD
  int tx_ready_pct = 100;
  int irq_ready_pct = 100;
  bit withhold[6];
  bit infinite[6];
  int window[6] = '{16, 256, 16, 64, 32, 512};
  int own_write_pct = 0;
  bit irq_own_credit;
  int credit_return_delay = 0;

  // Compliant controller: own TLPs of every type, each committed only within the credits, and
  // every credit returned some cycles after the TLP that took it. It replaces the limit updates
  // above, and own_write_pct and irq_own_credit are left at zero with it.
  bit own_within_credit;
  int own_tlp_pct = 0;
  int credit_return_min = 8;
  int credit_return_max = 48;

  // Link as the bridge samples it, kept by the TX sink
  bit port_link_up = 1;
  longint port_fall_cycle = -1000000;

  // Memory responder
  int completion_delay_min = 4;
  int completion_delay_max = 30;
  int rcb = 64;
  bit [63:0] error_base = '1;
  bit [63:0] error_limit = '0;
  bit [2:0] error_status = 3'(CPL_SC);
  bit error_poison;
  bit error_silent;

  // Completions kept back until a test releases them
  bit hold_completions;
  gva_tb_tlp held[$];

  // Measurements
  int tx_nullified;
  int tx_tlps;
  int ph_margin_min = -1;

  function gva_link_status_t status();
    gva_link_status_t value;
    value.link_up = link_up;
    value.bus_master_enable = bus_master_enable;
    value.bdf = bdf;
    value.max_payload = max_payload;
    value.max_read_request = max_read_request;
    return value;
  endfunction

  function int mps_bytes();
    return int'(size_code_bytes(max_payload));
  endfunction

  function int mrrs_bytes();
    return int'(size_code_bytes(max_read_request));
  endfunction

  function void flush();
    requests.delete();
    completions.delete();
    completion_due.delete();
    held.delete();
  endfunction
endclass
