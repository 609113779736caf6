module kntb_ingress_decide
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input kntb_lookup_stage4_t lookup_decide_stage,
    input kntb_trk_result_t lookup_decide_trk_head,

    // containment, already registered
    input logic ctn_lookup_fenced,
    input logic [NUM_PORTS-1:0] ctn_lookup_unavail,
    input logic ctn_lookup_blocked,

    // outcome
    output logic decide_lookup_enq,
    output kntb_port_t decide_lookup_dest,
    output kntb_class_e decide_lookup_class,
    output kntb_desc_t decide_lookup_desc,
    output logic decide_lookup_drop,
    output logic decide_lookup_cells_only,
    output kntb_err_code_e decide_lookup_err,
    output logic decide_lookup_peer_order,
    output logic decide_lookup_peer_lookup,
    output logic decide_lookup_fence_drop,
    output logic decide_lookup_block_drop
);

  kntb_lookup_stage4_t stage4;
  // only some tracker result fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_trk_result_t trk_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aperture_pass;

  logic decide_enq;
  kntb_port_t decide_dest;
  kntb_class_e decide_class;
  kntb_desc_t decide_desc;
  logic decide_drop;
  logic decide_cells_only;
  kntb_err_code_e decide_err;
  logic decide_peer_order;
  logic decide_peer_lookup;
  logic decide_fence_drop;
  logic decide_block_drop;

  assign stage4 = lookup_decide_stage;
  assign trk_head = lookup_decide_trk_head;

  // a request that crosses into the next page must start below the limit page
  assign aperture_pass = (stage4.base_high_above ||
      (stage4.base_high_equal && stage4.base_low_reached)) &&
      (stage4.limit_high_below || (stage4.limit_high_equal &&
      (stage4.limit_low_below || (!stage4.base.base.page_cross && stage4.limit_low_equal))));

  always_comb begin
    // stage fields used by earlier stages only
    /* verilator lint_off UNUSEDSIGNAL */
    kntb_lookup_stage2_t info;
    /* verilator lint_on UNUSEDSIGNAL */
    // only some header fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    kntb_tlp_hdr_t hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    kntb_class_e own_class;
    logic rejected;

    info = stage4.base.base;
    hdr = info.entry.hdr;
    own_class = tlp_class(hdr.tlp_type);

    decide_desc = '0;
    decide_desc.tlp_type = hdr.tlp_type;
    decide_desc.addr = hdr.addr[ADDR_W-1:2];
    decide_desc.requester_id = hdr.requester_id;
    decide_desc.tag = hdr.tag;
    decide_desc.length = hdr.length;
    decide_desc.first_be = hdr.first_be;
    decide_desc.last_be = hdr.last_be;
    decide_desc.attr = hdr.attr;
    decide_desc.tc = hdr.tc;
    decide_desc.poisoned = hdr.poisoned;
    decide_desc.cpl_status = hdr.cpl_status;
    decide_desc.byte_count = hdr.byte_count;
    decide_desc.lower_addr = hdr.lower_addr;
    decide_desc.local_kind = LOCAL_NONE;
    decide_desc.cells = info.entry.cells;

    decide_enq = 1'b0;
    decide_dest = PORT_W'(PORT);
    decide_class = LOCAL_QUEUE_CLASS;
    decide_drop = 1'b0;
    decide_cells_only = 1'b0;
    decide_err = ERR_NONE;
    decide_peer_order = 1'b0;
    rejected = 1'b0;


    case (info.route)
      ROUTE_PEER_REQ: begin
        if (!stage4.base.xlate_hit) begin
          decide_err = ERR_XLATE_MISS;
        end else if (!stage4.base.partition_pass) begin
          decide_err = ERR_PARTITION;
        end else if (!aperture_pass) begin
          decide_err = ERR_APERTURE;
        end else if (!info.firewall_pass) begin
          decide_err = ERR_FIREWALL;
        end
        if (decide_err == ERR_NONE) begin
          decide_enq = 1'b1;
          decide_dest = stage4.base.peer;
          decide_class = own_class;
          decide_desc.addr = stage4.base.addr[ADDR_W-1:2];
          decide_desc.peer_valid = 1'b1;
          decide_desc.peer_port = stage4.base.peer;
          decide_peer_order = 1'b1;
        end else begin
          rejected = 1'b1;
          decide_desc.local_kind = LOCAL_REJECT_UR;
        end
      end
      ROUTE_BAR0: begin
        decide_enq = 1'b1;
        decide_desc.local_kind = LOCAL_BAR0;
        decide_desc.cells = '0;
        if (hdr.tlp_type == TLP_MWR) begin
          decide_desc.cells = {8'd0, info.entry.first_data};
          decide_drop = 1'b1;
          decide_cells_only = 1'b1;
        end
      end
      ROUTE_BAR0_BAD: begin
        decide_err = ERR_BAR0_ACCESS;
        rejected = 1'b1;
        decide_desc.local_kind = LOCAL_REJECT_CA;
      end
      ROUTE_CPL: begin
        if (trk_head.action inside {TRK_DO_QUEUE, TRK_DO_HOLD}) begin
          decide_enq = 1'b1;
          decide_dest = trk_head.source;
          decide_class = CLS_CPL;
          decide_desc.requester_id = trk_head.requester_id;
          decide_desc.tag = trk_head.tag;
          decide_desc.byte_count = trk_head.byte_count;
          decide_desc.lower_addr = trk_head.lower_addr;
          decide_desc.trk_entry = trk_head.entry;
          decide_desc.trk_first = trk_head.first;
          decide_desc.order_free = hdr.attr.ro;
          decide_peer_order = 1'b1;
          if (trk_head.malformed) begin
            decide_desc.tlp_type = TLP_CPL;
            decide_desc.cpl_status = CPL_CA;
            decide_desc.length = '0;
            decide_desc.poisoned = 1'b0;
            decide_desc.cells = '0;
            decide_drop = info.entry.num_cells != '0;
            decide_cells_only = 1'b1;
            decide_err = ERR_MALFORMED;
          end
        end else begin
          decide_drop = 1'b1;
          decide_err  = ERR_UNEXPECTED;
        end
      end
      ROUTE_UNSUPPORTED: begin
        decide_err = ERR_UNSUPPORTED;
        rejected = 1'b1;
        decide_desc.local_kind = LOCAL_REJECT_UR;
      end
      default: begin
        decide_drop = 1'b1;
        decide_err  = ERR_MALFORMED;
      end
    endcase

    // rejected requests: non-posted ones wait in the local queue for their
    // completion, posted ones end here
    if (rejected) begin
      if (own_class == CLS_NP) begin
        decide_enq = 1'b1;
        decide_desc.cells = '0;
        decide_drop = info.entry.num_cells != '0;
        decide_cells_only = 1'b1;
      end else begin
        decide_drop = 1'b1;
      end
    end

    // containment: a fenced port keeps only the completions it had received, a blocked
    // host loses its non-posted requests, and nothing is queued toward an unavailable port
    decide_peer_lookup = decide_peer_order;
    decide_fence_drop  = 1'b0;
    decide_block_drop  = 1'b0;
    if (info.entry.discard || (ctn_lookup_fenced && info.route != ROUTE_CPL)) begin
      decide_fence_drop = 1'b1;
    end else if (ctn_lookup_fenced && decide_err == ERR_UNEXPECTED) begin
      // the tracker purge released the entry, so this is not a fault of the host
      decide_fence_drop = 1'b1;
    end else if (ctn_lookup_blocked && own_class == CLS_NP && info.route != ROUTE_CPL) begin
      decide_block_drop = 1'b1;
    end else if (decide_peer_order && ctn_lookup_unavail[decide_dest]) begin
      decide_err = ERR_UNAVAILABLE;
      decide_peer_order = 1'b0;
      if (own_class == CLS_NP) begin
        decide_dest = PORT_W'(PORT);
        decide_class = LOCAL_QUEUE_CLASS;
        decide_desc.addr = hdr.addr[ADDR_W-1:2];
        decide_desc.local_kind = LOCAL_REJECT_CA;
        decide_desc.cells = '0;
        decide_drop = info.entry.num_cells != '0;
        decide_cells_only = 1'b1;
      end else begin
        decide_enq = 1'b0;
        decide_drop = 1'b1;
        decide_cells_only = 1'b0;
      end
    end
    if (decide_fence_drop || decide_block_drop) begin
      decide_enq = 1'b0;
      decide_drop = 1'b1;
      decide_cells_only = 1'b0;
      decide_err = ERR_NONE;
      decide_peer_order = 1'b0;
    end
  end

  assign decide_lookup_enq = decide_enq;
  assign decide_lookup_dest = decide_dest;
  assign decide_lookup_class = decide_class;
  assign decide_lookup_desc = decide_desc;
  assign decide_lookup_drop = decide_drop;
  assign decide_lookup_cells_only = decide_cells_only;
  assign decide_lookup_err = decide_err;
  assign decide_lookup_peer_order = decide_peer_order;
  assign decide_lookup_peer_lookup = decide_peer_lookup;
  assign decide_lookup_fence_drop = decide_fence_drop;
  assign decide_lookup_block_drop = decide_block_drop;

endmodule
