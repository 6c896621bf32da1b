// Testbench classes

package bdn_tb_pkg;

  `include "bdn_tb_flip.svh"
  `include "bdn_tb_random.svh"
  `include "bdn_tb_stats.svh"
  `include "bdn_tb_frame.svh"
  `include "bdn_tb_collector.svh"
  `include "bdn_tb_codec.svh"
  `include "bdn_tb_dram.svh"
  `include "bdn_tb_apb.svh"
  `include "bdn_tb_case.svh"
  `include "bdn_tb_env.svh"
  `include "bdn_tb_campaign.svh"

endpackage
