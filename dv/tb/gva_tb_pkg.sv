// Top-level testbench classes

package gva_tb_pkg;
  import gva_pkg::*;

  `include "gva_tb_tlp.svh"
  `include "gva_tb_tx_credit.svh"
  `include "gva_tb_regs.svh"
  `include "gva_tb_reg_order.svh"
  `include "gva_tb_scoreboard.svh"
  `include "gva_tb_gcm.svh"
  `include "gva_tb_side_cfg.svh"
  `include "gva_tb_model.svh"
  `include "gva_tb_sealed.svh"
  `include "gva_tb_inbound.svh"
  `include "gva_tb_sealed_read.svh"
  `include "gva_tb_copy.svh"
  `include "gva_tb_fate.svh"
  `include "gva_tb_env.svh"
endpackage
