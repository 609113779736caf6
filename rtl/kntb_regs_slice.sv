module kntb_regs_slice
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,

  // from the register file
  input kntb_cfg_t regs_cfg,
  input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_ing_fw_table,
  input kntb_table_wr_t regs_ing_seg_wr,
  input logic regs_ing_seg_rd_req,
  input logic [SEG_W-1:0] regs_ing_seg_rd_index,
  input logic regs_ing_lookup_commit,

  // to the units of the slice
  output kntb_cfg_t slice_cfg,
  output kntb_fw_entry_t [FW_ENTRIES-1:0] slice_fw_table,
  output kntb_table_wr_t slice_seg_wr,
  output logic slice_seg_rd_req,
  output logic [SEG_W-1:0] slice_seg_rd_index,
  output logic slice_lookup_commit
);

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_regs_slice: PORT %0d out of range", PORT);
  end

  // load programmed values in every cycle, also in reset, so they hold the register file's reset
  // values from the first clock edge of reset on
  logic seg_wr_valid_q;
  logic [SEG_W-1:0] seg_wr_index_q;
  logic [63:0] seg_wr_entry_q;

  always_ff @(posedge clk) begin
    slice_cfg <= regs_cfg;
    slice_fw_table <= regs_ing_fw_table;
    slice_seg_rd_index <= regs_ing_seg_rd_index;
    seg_wr_index_q <= regs_ing_seg_wr.index;
    seg_wr_entry_q <= regs_ing_seg_wr.entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wr_valid_q <= 1'b0;
      slice_seg_rd_req <= 1'b0;
      slice_lookup_commit <= 1'b0;
    end else begin
      seg_wr_valid_q <= regs_ing_seg_wr.valid;
      slice_seg_rd_req <= regs_ing_seg_rd_req;
      slice_lookup_commit <= regs_ing_lookup_commit;
    end
  end

  assign slice_seg_wr = '{valid: seg_wr_valid_q, index: seg_wr_index_q, entry: seg_wr_entry_q};

endmodule
