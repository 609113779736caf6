module kntb_cellbuf_pending
  import kntb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // client frees registered on entry, walked reads and index takes
    input logic [NUM_PORTS-1:0] free_answer_f1,
    input logic [NUM_PORTS-1:0] free_cells_f1,
    input logic [NUM_PORTS-1:0] free_part_f1,
    input logic [NUM_PORTS-1:0] free_bare_f1,
    input kntb_desc_idx_t [NUM_PORTS-1:0] free_idx_f1,
    input logic walk_answer,
    input kntb_desc_idx_t walk_answer_idx,
    input logic take,
    input kntb_desc_idx_t take_idx,

    // relinks into the local queue, or frees while it is closed
    input logic local_closed,
    output logic relink_fire,
    output kntb_desc_idx_t relink_idx,
    output logic answer_found,
    output logic [NUM_DESCS-1:0] reject,

    // cell list reads of client frees with cells
    input logic cells_read,
    output logic cells_valid,
    output kntb_desc_idx_t cells_idx,
    output logic cells_part,
    output logic cells_bare,
    input logic p1_part,
    input kntb_desc_idx_t p1_idx,
    output logic [NUM_DESCS-1:0] part_open,
    output logic drop_busy
);

  localparam int unsigned ANSWER_GROUPS = 16;
  localparam int unsigned ANSWER_GROUP_SIZE = NUM_DESCS / ANSWER_GROUPS;
  localparam int unsigned ANSWER_GROUP_W = $clog2(ANSWER_GROUPS);
  localparam int unsigned ANSWER_MEMBER_W = $clog2(ANSWER_GROUP_SIZE);

  // answered descriptors wait here until the link port is free
  logic [NUM_DESCS-1:0] answer_pending_q;
  logic [NUM_DESCS-1:0] reject_q;
  logic relink_valid_q;
  kntb_desc_idx_t relink_idx_q;
  logic relink_load;
  kntb_desc_idx_t answer_idx;
  logic drop_found;
  logic drop_held;

  // first set bit of a descriptor vector, found by group and then within the
  // group
  function automatic logic [DESC_W:0] first_pending(input logic [NUM_DESCS-1:0] pending);
    logic [ANSWER_GROUPS-1:0] group_any;
    logic [ANSWER_GROUP_W-1:0] group;
    logic [ANSWER_MEMBER_W-1:0] member;
    logic [ANSWER_GROUP_SIZE-1:0] group_bits;
    for (int index = 0; index < ANSWER_GROUPS; index++) begin
      group_any[index] = |pending[index*ANSWER_GROUP_SIZE+:ANSWER_GROUP_SIZE];
    end
    group = '0;
    for (int index = ANSWER_GROUPS - 1; index >= 0; index--) begin
      if (group_any[index]) begin
        group = ANSWER_GROUP_W'(index);
      end
    end
    group_bits = pending[group*ANSWER_GROUP_SIZE+:ANSWER_GROUP_SIZE];
    member = '0;
    for (int index = ANSWER_GROUP_SIZE - 1; index >= 0; index--) begin
      if (group_bits[index]) begin
        member = ANSWER_MEMBER_W'(index);
      end
    end
    return {|group_any, group, member};
  endfunction

  assign {answer_found, answer_idx} = first_pending(answer_pending_q);

  // Once the fence purge of this port has detached the local queue, a waiting
  // answer is freed as a client free with cells instead, because its requester
  // has been reset and the walk would not see a later link.
  assign relink_load = answer_found && !local_closed && (!relink_valid_q || relink_fire);
  assign drop_found = answer_found && local_closed;
  assign drop_held = relink_valid_q && local_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_pending_q <= '0;
      reject_q <= '0;
      relink_valid_q <= 1'b0;
    end else begin
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (free_answer_f1[client]) begin
          answer_pending_q[free_idx_f1[client]] <= 1'b1;
          reject_q[free_idx_f1[client]] <= 1'b1;
        end
      end
      if (walk_answer) begin
        answer_pending_q[walk_answer_idx] <= 1'b1;
        reject_q[walk_answer_idx] <= 1'b1;
      end
      if (relink_load || drop_found) begin
        answer_pending_q[answer_idx] <= 1'b0;
      end
      if (take) begin
        reject_q[take_idx] <= 1'b0;
      end
      if (relink_load) begin
        relink_valid_q <= 1'b1;
      end else if (relink_fire || drop_held) begin
        relink_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (relink_load) begin
      relink_idx_q <= answer_idx;
    end
  end

  // Client frees with cells and partial frees wait here for a read of their
  // cell list. Partial frees go first, because the free of a descriptor can
  // arrive while its partial free still waits. A free without cells of a
  // descriptor whose partial free is open waits here too, behind it, and
  // takes the read port only to keep that order.
  logic [NUM_DESCS-1:0] cells_pending_q;
  logic [NUM_DESCS-1:0] part_pending_q;
  logic [NUM_DESCS-1:0] part_open_q;
  logic [NUM_DESCS-1:0] bare_pending_q;
  logic bare_found;
  kntb_desc_idx_t bare_next;
  logic cells_bare_q;
  logic cells_found;
  kntb_desc_idx_t cells_next;
  logic part_found;
  kntb_desc_idx_t part_next;
  kntb_desc_idx_t load_idx;
  logic cells_valid_q;
  kntb_desc_idx_t cells_idx_q;
  logic cells_part_q;
  logic cells_load;
  logic [NUM_DESCS-1:0] dropped_q;
  logic cells_dropped_q;

  assign {cells_found, cells_next} = first_pending(cells_pending_q);
  assign {part_found, part_next} = first_pending(part_pending_q);
  assign {bare_found, bare_next} = first_pending(bare_pending_q & ~part_open_q);
  assign load_idx = part_found ? part_next : cells_found ? cells_next : bare_next;
  assign cells_load = (part_found || cells_found || bare_found) && (!cells_valid_q || cells_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_pending_q <= '0;
      part_pending_q  <= '0;
      part_open_q     <= '0;
      bare_pending_q  <= '0;
      cells_valid_q   <= 1'b0;
      cells_part_q    <= 1'b0;
      cells_bare_q    <= 1'b0;
      dropped_q       <= '0;
      cells_dropped_q <= 1'b0;
    end else begin
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (free_cells_f1[client]) begin
          cells_pending_q[free_idx_f1[client]] <= 1'b1;
        end
        if (free_part_f1[client]) begin
          part_pending_q[free_idx_f1[client]] <= 1'b1;
          part_open_q[free_idx_f1[client]] <= 1'b1;
        end
        if (free_bare_f1[client]) begin
          bare_pending_q[free_idx_f1[client]] <= 1'b1;
        end
      end
      if (p1_part) begin
        part_open_q[p1_idx] <= 1'b0;
      end
      if (drop_found) begin
        cells_pending_q[answer_idx] <= 1'b1;
        dropped_q[answer_idx] <= 1'b1;
      end
      if (drop_held) begin
        cells_pending_q[relink_idx_q] <= 1'b1;
        dropped_q[relink_idx_q] <= 1'b1;
      end
      if (cells_load && part_found) begin
        part_pending_q[part_next] <= 1'b0;
        cells_valid_q <= 1'b1;
        cells_part_q <= 1'b1;
        cells_bare_q <= 1'b0;
        cells_dropped_q <= 1'b0;
      end else if (cells_load && cells_found) begin
        cells_pending_q[cells_next] <= 1'b0;
        dropped_q[cells_next] <= 1'b0;
        cells_valid_q <= 1'b1;
        cells_part_q <= 1'b0;
        cells_bare_q <= 1'b0;
        cells_dropped_q <= dropped_q[cells_next];
      end else if (cells_load) begin
        bare_pending_q[bare_next] <= 1'b0;
        cells_valid_q <= 1'b1;
        cells_part_q <= 1'b0;
        cells_bare_q <= 1'b1;
        cells_dropped_q <= 1'b0;
      end else if (cells_read) begin
        cells_valid_q   <= 1'b0;
        cells_part_q    <= 1'b0;
        cells_bare_q    <= 1'b0;
        cells_dropped_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cells_load) begin
      cells_idx_q <= load_idx;
    end
  end

  assign relink_fire = relink_valid_q && !local_closed;
  assign relink_idx = relink_idx_q;
  assign reject = reject_q;
  assign cells_valid = cells_valid_q;
  assign cells_idx = cells_idx_q;
  assign cells_part = cells_part_q;
  assign cells_bare = cells_bare_q;
  assign part_open = part_open_q;
  assign drop_busy = dropped_q != '0 || cells_dropped_q;

endmodule
