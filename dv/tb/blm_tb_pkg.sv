// Link monitor testbench classes

package blm_tb_pkg;

  import blm_pkg::*;
  import blm_ref_code_pkg::*;

  `include "blm_tb_types.svh"
  `include "blm_rng.svh"
  `include "blm_tb_cfg.svh"
  `include "blm_txn.svh"
  `include "blm_channel.svh"
  `include "blm_partner.svh"
  `include "blm_pcs_driver.svh"
  `include "blm_cap_record.svh"
  `include "blm_ref_model.svh"
  `include "blm_scoreboard.svh"
  `include "blm_regs.svh"
  `include "blm_trig_model.svh"
  `include "blm_cap_model.svh"
  `include "blm_apb_driver.svh"
  `include "blm_txn_model.svh"
  `include "blm_txn_scoreboard.svh"
  `include "blm_env.svh"

endpackage
