module kntb_egress_xmit_reader
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic xmit_reader_push_valid,
    input kntb_read_job_t xmit_reader_push_job,
    output logic reader_xmit_full,
    input kntb_cell_seq_t pack_reader_free_seq,

    output logic reader_cbuf_rd_req,
    output kntb_cell_ptr_t reader_cbuf_rd_ptr,
    output logic [CELL_RD_TAG_W-1:0] reader_cbuf_rd_tag,
    input logic cbuf_reader_rd_gnt,
    output kntb_piece_idx_t reader_xmit_rd_piece,

    output logic reader_cbuf_desc_free_valid,
    output kntb_desc_idx_t reader_cbuf_desc_free_idx
);

  // one cell read
  typedef struct packed {
    kntb_cell_ptr_t ptr;
    logic [CELL_RD_TAG_W-1:0] tag;
    kntb_piece_idx_t piece;
    logic free_desc;
    kntb_desc_idx_t desc_idx;
  } read_slot_t;

  kntb_read_job_t job_mem[JOB_DEPTH];
  logic [JOB_W-1:0] job_wr_ptr;
  logic [JOB_W-1:0] job_rd_ptr;
  logic [JOB_W:0] job_count;
  logic [TLP_CELL_CNT_W-2:0] cell_index;

  kntb_read_job_t head_job;
  logic job_empty;
  logic job_no_cells;
  kntb_cell_seq_t cell_seq;
  kntb_cell_seq_t cell_distance;
  logic cell_slot_free;
  logic cell_last;
  logic job_pop;
  read_slot_t next_slot;
  logic next_ready;
  read_slot_t out_q;
  logic out_valid_q;
  logic out_done;
  logic out_load;
  logic out_free;
  logic bare_pop;
  logic bare_free;
  logic pending_valid_q;
  kntb_desc_idx_t pending_idx_q;

  // head job
  assign head_job = job_mem[job_rd_ptr];
  assign job_empty = job_count == '0;
  assign job_no_cells = head_job.num_cells == '0;
  assign reader_xmit_full = job_count == (JOB_W + 1)'(JOB_DEPTH);

  // a cell is read only once its staging slot has been sent
  assign cell_seq = head_job.base + CELL_SEQ_W'(cell_index);
  assign cell_distance = cell_seq - pack_reader_free_seq;
  assign cell_slot_free = cell_distance < CELL_SEQ_W'(STAGE_CELLS);
  assign cell_last = {1'b0, cell_index} == head_job.num_cells - 1'b1;

  always_comb begin
    next_slot.ptr = head_job.cells[cell_index];
    next_slot.tag = CELL_RD_TAG_W'(cell_seq[STAGE_W-1:0]);
    next_slot.piece = head_job.piece;
    next_slot.free_desc = head_job.free_desc && cell_last;
    next_slot.desc_idx = head_job.desc_idx;
  end

  assign next_ready = !job_empty && !job_no_cells && cell_slot_free;

  // The request leaves from a register so that the buffer's bank steering
  // starts at flops. A grant empties it and the next cell moves in at once.
  // A job without cells frees its descriptor from the head once the cell
  // ahead of it that frees one is granted. When both free in one cycle the
  // later one waits in a pending register, so frees stay in order.
  assign out_done = out_valid_q && cbuf_reader_rd_gnt;
  assign out_load = next_ready && (!out_valid_q || out_done);
  assign out_free = out_done && out_q.free_desc;
  assign bare_pop = !job_empty && job_no_cells &&
      !(out_valid_q && out_q.free_desc && !cbuf_reader_rd_gnt) && !(pending_valid_q && out_free);
  assign bare_free = bare_pop && head_job.free_desc;
  assign job_pop = (out_load && cell_last) || bare_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (out_load || out_done) begin
      out_valid_q <= out_load;
      if (out_load) begin
        out_q <= next_slot;
      end
    end
  end

  assign reader_cbuf_rd_req   = out_valid_q;
  assign reader_cbuf_rd_ptr   = out_q.ptr;
  assign reader_cbuf_rd_tag   = out_q.tag;
  assign reader_xmit_rd_piece = out_q.piece;

  always_ff @(posedge clk) begin
    if (xmit_reader_push_valid) begin
      job_mem[job_wr_ptr] <= xmit_reader_push_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_ptr <= '0;
      job_rd_ptr <= '0;
      job_count  <= '0;
      cell_index <= '0;
    end else begin
      if (xmit_reader_push_valid) begin
        job_wr_ptr <= job_wr_ptr + 1'b1;
      end
      if (job_pop) begin
        job_rd_ptr <= job_rd_ptr + 1'b1;
      end
      if (xmit_reader_push_valid != job_pop) begin
        job_count <= xmit_reader_push_valid ? job_count + 1'b1 : job_count - 1'b1;
      end
      if (job_pop) begin
        cell_index <= '0;
      end else if (out_load) begin
        cell_index <= cell_index + 1'b1;
      end
    end
  end

  // descriptor free, after the last cell of the piece is granted, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_cbuf_desc_free_valid <= 1'b0;
      pending_valid_q <= 1'b0;
      pending_idx_q <= '0;
    end else begin
      reader_cbuf_desc_free_valid <= pending_valid_q || out_free || bare_free;
      if (pending_valid_q) begin
        reader_cbuf_desc_free_idx <= pending_idx_q;
      end else if (out_free) begin
        reader_cbuf_desc_free_idx <= out_q.desc_idx;
      end else if (bare_free) begin
        reader_cbuf_desc_free_idx <= head_job.desc_idx;
      end

      pending_valid_q <= pending_valid_q ? (out_free || bare_free) : (out_free && bare_free);
      if (pending_valid_q && out_free) begin
        pending_idx_q <= out_q.desc_idx;
      end else if (bare_free) begin
        pending_idx_q <= head_job.desc_idx;
      end
    end
  end

endmodule
