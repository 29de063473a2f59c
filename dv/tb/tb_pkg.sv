package tb_pkg;
  import pls_pkg::*;

  typedef class tb_env;
  typedef class tb_ref;
  typedef class tb_relay_ref;
  typedef class tb_test;

  `include "tb_amo.svh"
  `include "tb_cfg.svh"
  `include "tb_delay_q.svh"
  `include "tb_link.svh"
  `include "tb_memory.svh"
  `include "tb_far_ref.svh"
  `include "tb_cluster.svh"
  `include "tb_device.svh"
  `include "tb_home.svh"
  `include "tb_regs.svh"
  `include "tb_ref.svh"
  `include "tb_relay_ref.svh"
  `include "tb_fcov.svh"
  `include "tb_env.svh"
  `include "tb_test_far.svh"
  `include "tb_test_recovery.svh"
  `include "tb_test_resync.svh"
  `include "tb_test_initphase.svh"
  `include "tb_test_crossing.svh"
  `include "tb_apb.svh"
  `include "tb_test_regs.svh"
  `include "tb_test_status.svh"
  `include "tb_test_corner.svh"
  `include "tb_test_group.svh"
  `include "tb_test_group_cex.svh"
  `include "tb_test_epoch_end.svh"
  `include "tb_test_group_links.svh"
  `include "tb_test_group_replay.svh"
  `include "tb_test.svh"
endpackage
