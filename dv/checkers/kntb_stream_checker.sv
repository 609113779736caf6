// beat, credit and size rules of one direction of one controller interface
module kntb_stream_checker
  import kntb_pkg::*;
#(
  parameter string NAME = "stream",
  // the bridge sends on this stream (transmit side), so it fills unused bytes and zeroes unused fields
  parameter bit BRIDGE_SENDS = 1'b1,
  parameter bit CHECK_FILL = 1'b1,
  parameter bit FATAL = 1'b1,
  parameter int unsigned FIRST_CREDIT_LIMIT = 1024
) (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic ready,
  input kntb_beat_t data,
  input logic [NUM_SLOTS-1:0] sop,
  input kntb_tlp_hdr_t [NUM_SLOTS-1:0] hdr,
  input kntb_credit_inc_t [NUM_CLASSES-1:0] credit,
  input kntb_credit_infinite_t [NUM_CLASSES-1:0] credit_infinite,
  input kntb_port_cfg_t port_cfg,
  input logic port_event,
  output int unsigned violations
);

  int unsigned stream_violations;
  int unsigned reset_violations;
  int unsigned remaining;
  longint header_credits[NUM_CLASSES];
  longint data_credits_left[NUM_CLASSES];
  longint cycles_since_reset;
  bit credit_seen;
  bit credit_unknown;
  longint cycle;

  assign violations = stream_violations + reset_violations;

  // a test that sends malformed tlps on purpose lets the controller exceed the max payload size
  bit oversize_allowed;
  initial oversize_allowed = $test$plusargs("RX_OVERSIZE");

  function automatic void flag(string text);
    stream_violations++;
    if (FATAL) begin
      $error("%s, cycle %0d after reset: %s", NAME, cycle, text);
    end else begin
      $display("%s, cycle %0d after reset: flagged %s", NAME, cycle, text);
    end
  endfunction

  // credits, size and unused fields of a tlp that starts in this beat
  function automatic void start_tlp(kntb_tlp_hdr_t start);
    kntb_class_e tlp_class_value;
    int unsigned bytes;
    int unsigned need;

    tlp_class_value = tlp_class(start.tlp_type);
    bytes = tlp_has_data(start.tlp_type) ? ((start.length == 0) ? 4096 : 4 * start.length) : 0;
    need = (bytes + 15) / 16;

    if (!credit_infinite[tlp_class_value].hdr && !credit_unknown) begin
      if (header_credits[tlp_class_value] < 1) begin
        flag($sformatf("%s sent without a header credit", start.tlp_type.name()));
      end
      header_credits[tlp_class_value] -= 1;
    end
    if (need != 0 && !credit_infinite[tlp_class_value].data && !credit_unknown) begin
      if (data_credits_left[tlp_class_value] < need) begin
        flag($sformatf("%s of %0d bytes sent with %0d data credits", start.tlp_type.name(), bytes,
                       data_credits_left[tlp_class_value]));
      end
      data_credits_left[tlp_class_value] -= need;
    end

    if (bytes > max_payload_bytes(port_cfg.max_payload)) begin
      if (!BRIDGE_SENDS && oversize_allowed) begin
        $display("%s, cycle %0d after reset: %s of %0d bytes over the max payload size, sent as malformed", NAME,
                 cycle, start.tlp_type.name(), bytes);
      end else begin
        flag($sformatf("%s of %0d bytes over the max payload size %0d", start.tlp_type.name(), bytes,
                       max_payload_bytes(port_cfg.max_payload)));
      end
    end

    if (BRIDGE_SENDS) begin
      if (start.tlp_type inside {TLP_MRD, TLP_MWR} &&
          (start.completer_id != 0 || start.cpl_status != CPL_SC || start.byte_count != 0 || start.lower_addr != 0)) begin
        flag($sformatf("%s with completion fields set", start.tlp_type.name()));
      end
      if (start.tlp_type inside {TLP_CPL, TLP_CPLD} && (start.addr != 0 || start.first_be != 0 || start.last_be != 0)) begin
        flag($sformatf("%s with request fields set", start.tlp_type.name()));
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int unsigned used_end;
    int unsigned take;
    bit [BEAT_BYTES-1:0] used;

    if (!rst_n) begin
      remaining = 0;
      cycles_since_reset = 0;
      credit_seen = 1'b0;
      credit_unknown = 1'b0;
      cycle = 0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        header_credits[class_index] = 0;
        data_credits_left[class_index] = 0;
      end
    end else begin
      cycle++;
      cycles_since_reset++;

      // the specification leaves credits across a port event to the controller, so they go unchecked after one
      if (port_event) begin
        if (!credit_unknown) begin
          $display("%s, cycle %0d after reset: port event, credits no longer checked", NAME, cycle);
        end
        credit_unknown = 1'b1;
        if (!BRIDGE_SENDS) begin
          remaining = 0;
        end
      end

      // credits granted this cycle count from this cycle on
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        header_credits[class_index] += credit[class_index].hdr;
        data_credits_left[class_index] += credit[class_index].data;
        if (credit[class_index] != '0) begin
          credit_seen = 1'b1;
        end
      end
      if (!BRIDGE_SENDS && !credit_seen && cycles_since_reset == FIRST_CREDIT_LIMIT + 1) begin
        flag($sformatf("no receive credit %0d cycles after reset", FIRST_CREDIT_LIMIT));
      end

      if (valid && ready) begin
        used = '0;
        used_end = 0;

        // payload continuing from earlier beats
        if (remaining > 0) begin
          if (sop[0]) begin
            flag($sformatf("start in slot 0 while %0d payload bytes are due", remaining));
            remaining = 0;
          end else begin
            take = (remaining > BEAT_BYTES) ? BEAT_BYTES : remaining;
            for (int index = 0; index < take; index++) begin
              used[index] = 1'b1;
            end
            used_end = take;
            remaining -= take;
          end
        end

        if (sop[0]) begin
          start_tlp(hdr[0]);
          used_end = SLOT_BYTES;
          if (tlp_has_data(hdr[0].tlp_type)) begin
            remaining = (hdr[0].length == 0) ? 4096 : 4 * hdr[0].length;
            take = (remaining > BEAT_BYTES) ? BEAT_BYTES : remaining;
            for (int index = 0; index < take; index++) begin
              used[index] = 1'b1;
            end
            if (take > used_end) begin
              used_end = take;
            end
            remaining -= take;
          end
        end

        if (sop[1]) begin
          if (used_end > SLOT_BYTES || remaining > 0) begin
            flag($sformatf("start in slot 1 over payload reaching byte %0d", used_end));
            remaining = 0;
          end
          start_tlp(hdr[1]);
          if (tlp_has_data(hdr[1].tlp_type)) begin
            remaining = (hdr[1].length == 0) ? 4096 : 4 * hdr[1].length;
            take = (remaining > SLOT_BYTES) ? SLOT_BYTES : remaining;
            for (int index = 0; index < take; index++) begin
              used[SLOT_BYTES+index] = 1'b1;
            end
            remaining -= take;
          end
        end

        if (sop == '0 && used == '0) begin
          flag("valid beat with neither payload nor a start");
        end
        if (CHECK_FILL) begin
          for (int index = 0; index < BEAT_BYTES; index++) begin
            if (!used[index] && data[8*index+:8] != 8'h00) begin
              flag($sformatf("unused byte %0d is %02h", index, data[8*index+:8]));
              break;
            end
          end
        end
      end
    end
  end

  // quiet while in reset, from the second edge of reset on: flops that start from random values are
  // cleared by the first edge, because a reset held from time zero gives no falling edge
  if (BRIDGE_SENDS) begin : sender_reset
    sends_nothing_in_reset: assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !valid)
      else begin
        reset_violations++;
        if (FATAL) $error("%s: beat sent while in reset", NAME);
      end
    valid_known: assert property (@(posedge clk) rst_n |-> !$isunknown(valid) && (!valid || !$isunknown(sop)))
      else begin
        reset_violations++;
        if (FATAL) $error("%s: valid or sop unknown out of reset", NAME);
      end
  end else begin : granter_reset
    grants_nothing_in_reset: assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> credit == '0)
      else begin
        reset_violations++;
        if (FATAL) $error("%s: credit returned while in reset", NAME);
      end
  end

  initial begin
    stream_violations = 0;
    reset_violations = 0;
  end
endmodule
