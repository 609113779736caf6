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

  kntb_read_job_t job_mem[JOB_DEPTH];
  logic [JOB_W-1:0] job_wr_ptr;
  logic [JOB_W-1:0] job_rd_ptr;
  logic [JOB_W:0] job_count;
  logic [TLP_CELL_CNT_W-2:0] cell_index;

  kntb_read_job_t head_job;
  logic job_empty;
  kntb_cell_seq_t cell_seq;
  kntb_cell_seq_t cell_distance;
  logic cell_slot_free;
  logic cell_last;
  logic job_pop;

  // head job
  assign head_job = job_mem[job_rd_ptr];
  assign job_empty = job_count == '0;
  assign reader_xmit_full = job_count == (JOB_W + 1)'(JOB_DEPTH);

  // a cell is read only once its staging slot has been sent
  assign cell_seq = head_job.base + CELL_SEQ_W'(cell_index);
  assign cell_distance = cell_seq - pack_reader_free_seq;
  assign cell_slot_free = cell_distance < CELL_SEQ_W'(STAGE_CELLS);
  assign cell_last = {1'b0, cell_index} == head_job.num_cells - 1'b1;

  assign reader_cbuf_rd_req = !job_empty && (head_job.num_cells != '0) && cell_slot_free;
  assign reader_cbuf_rd_ptr = head_job.cells[cell_index];
  assign reader_cbuf_rd_tag = CELL_RD_TAG_W'(cell_seq[STAGE_W-1:0]);
  assign reader_xmit_rd_piece = head_job.piece;

  // jobs without cells only free their descriptor
  assign job_pop = !job_empty && ((head_job.num_cells == '0) || (cbuf_reader_rd_gnt && cell_last));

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
      end else if (cbuf_reader_rd_gnt) begin
        cell_index <= cell_index + 1'b1;
      end
    end
  end

  // descriptor free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_cbuf_desc_free_valid <= 1'b0;
    end else begin
      reader_cbuf_desc_free_valid <= job_pop && head_job.free_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop && head_job.free_desc) begin
      reader_cbuf_desc_free_idx <= head_job.desc_idx;
    end
  end

endmodule
