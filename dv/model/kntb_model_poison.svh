// predictions for payload cells that the bridge stores with an uncorrectable error: every piece that carries
// bytes of such a cell leaves with the poisoned bit set
class kntb_model_poison;
  localparam int unsigned CELL_BYTES = 64;

  static function bit same_request(kntb_tlp first, kntb_tlp second);
    return first.hdr == second.hdr && first.payload == second.payload;
  endfunction

  // pieces of a posted write of source, as the host sent it, whose payload overlaps cell_index; 0 when the model
  // holds no such write yet
  static function bit posted_cell(kntb_ref_model model, int source, kntb_tlp sent, int unsigned cell_index);
    kntb_model_item item;
    kntb_model_outcome outcome;
    int unsigned offset;
    int unsigned bytes;
    bit found;

    found = 1'b0;
    for (int dest = 0; dest < NUM_PORTS && !found; dest++) begin
      for (int index = 0; index < model.posted[source][dest].size(); index++) begin
        item = model.posted[source][dest][index];
        if (!same_request(item.tlp, sent)) begin
          continue;
        end
        foreach (item.candidates[choice]) begin
          outcome = item.candidates[choice];
          if (outcome.action != ACTION_POSTED) begin
            continue;
          end
          offset = 0;
          foreach (outcome.pieces[piece]) begin
            bytes = outcome.pieces[piece].first().payload.size();
            if (offset < CELL_BYTES * (cell_index + 1) && offset + bytes > CELL_BYTES * cell_index) begin
              foreach (outcome.pieces[piece].choices[form]) begin
                outcome.pieces[piece].choices[form].hdr.poisoned = 1'b1;
              end
            end
            offset += bytes;
          end
        end
        found = 1'b1;
        break;
      end
    end
    return found;
  endfunction

  // bytes of a forwarded read that arrived in a poisoned cell, by offset in the original read; 0 when the
  // model has not yet seen those bytes arrive
  static function bit read_bytes(kntb_ref_model model, int requester, logic [ID_W-1:0] requester_id,
                                 logic [TAG_W-1:0] tag, int unsigned first, int unsigned count);
    kntb_model_item item;
    for (int index = 0; index < model.requests[requester].size(); index++) begin
      item = model.requests[requester][index];
      if (item.tlp.hdr.requester_id != requester_id || item.tlp.hdr.tag != tag) begin
        continue;
      end
      if (item.data_valid.size() < first + count) begin
        return 1'b0;
      end
      for (int unsigned offset = first; offset < first + count; offset++) begin
        if (!item.data_valid[offset]) begin
          return 1'b0;
        end
      end
      for (int unsigned offset = first; offset < first + count; offset++) begin
        item.data_poisoned[offset] = 1'b1;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
