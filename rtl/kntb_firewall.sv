module kntb_firewall
  import kntb_pkg::*;
(
    input logic regs_fw_enable,
    input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_fw_table,
    input logic [ID_W-1:0] lookup_fw_requester_id,
    output logic fw_lookup_pass
);

  logic [FW_ENTRIES-1:0] entry_match;
  logic [7:0] requester_bus;

  assign requester_bus = lookup_fw_requester_id[ID_W-1:8];

  always_comb begin
    for (int entry = 0; entry < FW_ENTRIES; entry++) begin
      case (regs_fw_table[entry].mode)
        FW_ID: entry_match[entry] = regs_fw_table[entry].id == lookup_fw_requester_id;
        FW_BUS:
        entry_match[entry] = (requester_bus >= regs_fw_table[entry].id[ID_W-1:8]) &&
            (requester_bus <= regs_fw_table[entry].bus_last);
        default: entry_match[entry] = 1'b0;
      endcase
    end
  end

  assign fw_lookup_pass = !regs_fw_enable || (|entry_match);

endmodule
