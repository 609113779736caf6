module kntb_tracker
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_cfg_t regs_trk_cfg,

  // egress allocation
  output logic [NUM_PORTS-1:0] trk_egr_avail,
  output kntb_trk_tag_t trk_egr_free_tag,
  input logic egr_trk_alloc_valid,
  input kntb_trk_entry_t egr_trk_alloc_entry,

  // ingress completion lookup
  input logic ing_trk_lookup_valid,
  output logic trk_ing_lookup_ready,
  input kntb_tlp_hdr_t ing_trk_lookup_hdr,
  output logic trk_ing_result_valid,
  output kntb_trk_result_t trk_ing_result,

  output kntb_err_event_t trk_regs_err
);
endmodule
