package kntb_model_selftest_pkg;
  import kntb_pkg::*;

  `include "kntb_tlp.svh"
  `include "kntb_host_if.svh"
  `include "kntb_model_files.svh"
endpackage
