module kntb_tracker_tail_cap
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned DESCS = NUM_DESCS,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input kntb_cfg_t regs_trk_cfg,
    input logic [NUM_PORTS-1:0] rcb_128,
    output logic [NUM_PORTS-1:0] tail_sources_q,
    output logic [COUNT_W-1:0] tail_cap_q
);

  typedef logic [COUNT_W-1:0] count_t;

  // Cap on the reads that can leave a completion tail: those of a requester with a 128-byte
  // boundary toward this completer when it cuts on 64 bytes. Once the last full piece of its
  // completion has been read, a tail keeps only the one to three cells that hold it, so the cap
  // leaves the completion room of this port's buffer one full completion above the tails it can
  // hold. An idle buffer is still charged for the posted and non-posted
  // credits its host holds, so each of those classes takes the larger of its reserve and that
  // charge, and one more completion needs 32 cells against the grant bound of 28 outstanding
  // completion headers. Zero reserve fields act as the buffer's defaults, and the floor of one
  // keeps such reads moving under any setting.
  localparam int unsigned ROOM_W = 11;
  localparam int unsigned CELL_RESERVE_DEFAULT = 32;
  localparam int unsigned DESC_RESERVE_DEFAULT = 16;
  localparam int unsigned BUILT_DESCS = 16;
  localparam int unsigned HELD_CELLS_P = OUT_CELL_MAX + OUT_HDR_MAX_P;
  localparam int unsigned HELD_CELLS_NP = OUT_CELL_MAX_NP + OUT_HDR_MAX_NP;
  localparam int unsigned HELD_DESCS_P = OUT_HDR_MAX_P;
  localparam int unsigned HELD_DESCS_NP = OUT_HDR_MAX_NP;
  localparam int unsigned COMPLETION_MARGIN_CELLS = 32;
  localparam int unsigned TAIL_KEPT_CELLS = 3;
  // floor(x / 3) as (x * 683) >> 11, exact for x below 2,046
  localparam int unsigned KEPT_SHIFT = 11;
  localparam int unsigned KEPT_FACTOR = ((1 << KEPT_SHIFT) + TAIL_KEPT_CELLS - 1) / TAIL_KEPT_CELLS;
  localparam int unsigned SCALED_W = ROOM_W + KEPT_SHIFT;

  typedef logic signed [ROOM_W-1:0] room_t;

  room_t tail_room_cells_q;
  room_t tail_room_descs_q;

  function automatic room_t class_charge(input int unsigned reserve, input int unsigned fallback,
                                         input int unsigned held);
    int unsigned value;
    value = (reserve == 0) ? fallback : reserve;
    return room_t'((value > held) ? value : held);
  endfunction

  // floor((cells - 32) / 3) tails of three cells, and one descriptor each, leave room for one more
  function automatic room_t tails_by_cells(input room_t cells);
    room_t spare;
    logic [SCALED_W-1:0] scaled;
    spare  = cells - room_t'(COMPLETION_MARGIN_CELLS);
    scaled = SCALED_W'(spare[ROOM_W-2:0]) * SCALED_W'(KEPT_FACTOR);
    return spare[ROOM_W-1] ? spare : room_t'(scaled >> KEPT_SHIFT);
  endfunction

  function automatic count_t tail_cap_from(input room_t by_cells, input room_t descs);
    room_t by_descs;
    room_t cap;
    by_descs = descs - room_t'(1);
    cap = (by_cells < by_descs) ? by_cells : by_descs;
    return (cap < room_t'(1)) ? count_t'(1) : count_t'(cap);
  endfunction

  room_t tail_by_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_sources_q <= '0;
      tail_room_cells_q <= '0;
      tail_room_descs_q <= '0;
      tail_by_cells_q <= '0;
      tail_cap_q <= count_t'(1);
    end else begin
      tail_sources_q <= rcb_128[PORT] ? '0 : rcb_128;
      tail_room_cells_q <= room_t'(NUM_CELLS) - room_t'(regs_trk_cfg.port[PORT].split_pool) -
          class_charge(int'(regs_trk_cfg.port[PORT].cell_reserve[CLS_P]), CELL_RESERVE_DEFAULT,
                       HELD_CELLS_P) -
          class_charge(int'(regs_trk_cfg.port[PORT].cell_reserve[CLS_NP]), CELL_RESERVE_DEFAULT,
                       HELD_CELLS_NP);
      tail_room_descs_q <= room_t'(DESCS - BUILT_DESCS) -
          room_t'(regs_trk_cfg.port[PORT].split_pool) -
          class_charge(int'(regs_trk_cfg.port[PORT].desc_reserve[CLS_P]), DESC_RESERVE_DEFAULT,
                       HELD_DESCS_P) -
          class_charge(int'(regs_trk_cfg.port[PORT].desc_reserve[CLS_NP]), DESC_RESERVE_DEFAULT,
                       HELD_DESCS_NP);
      tail_by_cells_q <= tails_by_cells(tail_room_cells_q);
      tail_cap_q <= tail_cap_from(tail_by_cells_q, tail_room_descs_q);
    end
  end

  // only the reserves and the split-read pool of this port are read
  logic unused_fields;
  assign unused_fields = ^regs_trk_cfg;

endmodule
