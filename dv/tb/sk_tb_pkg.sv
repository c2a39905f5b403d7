// Egress testbench package

package sk_tb_pkg;

  `include "sk_defs.vh"
  `include "sk_model_dpi.svh"
  `include "sk_tb_util.svh"
  `include "sk_tb_packet.svh"
  `include "sk_tb_context.svh"
  `include "sk_tb_mem.svh"
  `include "sk_tb_axil.svh"
  `include "sk_tb_stream.svh"
  `include "sk_tb_scoreboard.svh"
  `include "sk_tb_env.svh"
  `include "sk_tb_tests.svh"
  `include "sk_tb_stress.svh"
  `include "sk_tb_recovery.svh"
  `include "sk_tb_counters.svh"
  `include "sk_tb_cbc.svh"
  `include "sk_tb_cover.svh"
  `include "sk_tb_corner.svh"
  `include "sk_tb_fence.svh"
  `include "sk_tb_renew.svh"
  `include "sk_tb_flushrenew.svh"
  `include "sk_tb_irq.svh"
  `include "sk_tb_wbfault.svh"
  `include "sk_tb_faultsrc.svh"

endpackage
