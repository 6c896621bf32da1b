// Testbench classes

package bdn_tb_pkg;

  // Set while the DRAM model sends a read beat with no read of its ID
  // outstanding, which the port checker must let through
  bit injected_r_beat;

  typedef class bdn_tb_fill_end;

  `include "bdn_tb_flip.svh"
  `include "bdn_tb_ring_sweep.svh"
  `include "bdn_tb_random.svh"
  `include "bdn_tb_stats.svh"
  `include "bdn_tb_frame.svh"
  `include "bdn_tb_collector.svh"
  `include "bdn_tb_codec.svh"
  `include "bdn_tb_dram.svh"
  `include "bdn_tb_apb.svh"
  `include "bdn_tb_trace.svh"
  `include "bdn_tb_case.svh"
  `include "bdn_tb_fill_end.svh"
  `include "bdn_tb_env.svh"
  `include "bdn_tb_directed.svh"
  `include "bdn_tb_extra.svh"
  `include "bdn_tb_verify_fill.svh"
  `include "bdn_tb_verify_ahead.svh"
  `include "bdn_tb_port_defects.svh"
  `include "bdn_tb_abort_sweep.svh"
  `include "bdn_tb_abort_takeover.svh"
  `include "bdn_tb_abort_armed.svh"
  `include "bdn_tb_campaign.svh"

endpackage
