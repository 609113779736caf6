package kntb_tb_pkg;
  import kntb_pkg::*;

  `include "kntb_report.svh"
  `include "kntb_defs.svh"
  `include "kntb_tlp.svh"
  `include "kntb_host_if.svh"
  `include "kntb_model_files.svh"
  `include "kntb_beat_monitor.svh"
  `include "kntb_controller.svh"
  `include "kntb_host.svh"
  `include "kntb_mgmt.svh"
  `include "kntb_env.svh"
endpackage
