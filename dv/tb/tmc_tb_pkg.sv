// Class library of the top-level testbench
package tmc_tb_pkg;
  import tmc_pkg::*;
  import tmc_reg_pkg::*;
  import tmc_tb_types_pkg::*;

  typedef class tmc_tb_scoreboard;
  typedef class tmc_tb_coverage;

  `include "tmc_tb_log.svh"
  `include "tmc_tb_config.svh"
  `include "tmc_tb_ecc.svh"
  `include "tmc_tb_axi_txn.svh"
  `include "tmc_tb_apb_op.svh"
  `include "tmc_tb_apb_driver.svh"
  `include "tmc_tb_burst.svh"
  `include "tmc_tb_write_record.svh"
  `include "tmc_tb_ref_model.svh"
  `include "tmc_tb_coverage.svh"
  `include "tmc_tb_scoreboard.svh"
  `include "tmc_tb_axi_master.svh"
  `include "tmc_tb_ddr5_device.svh"
  `include "tmc_tb_phy_model.svh"
  `include "tmc_tb_seq_park.svh"
  `include "tmc_tb_cmd_stats.svh"
  `include "tmc_tb_env.svh"
  `include "tmc_tb_test.svh"
  `include "tmc_tb_test_maint.svh"
  `include "tmc_tb_test_power.svh"
  `include "tmc_tb_test_sweep.svh"
  `include "tmc_tb_test_seq.svh"
  `include "tmc_tb_test_reset.svh"
  `include "tmc_tb_test_raa.svh"
  `include "tmc_tb_test_rules.svh"
  `include "tmc_tb_test_window.svh"
  `include "tmc_tb_test_abo.svh"
  `include "tmc_tb_test_scrub.svh"
endpackage
