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

    // cell reads
    output logic egr_cbuf_rd_valid,
    output kntb_cell_ptr_t egr_cbuf_rd_ptr,
    output logic [CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    output logic egr_cbuf_rd_keep,
    output kntb_piece_idx_t reader_xmit_rd_piece,
    input logic cbuf_egr_rd_credit,

    // descriptor frees
    output logic egr_cbuf_free_valid,
    output kntb_desc_idx_t egr_cbuf_free_idx,
    output logic egr_cbuf_free_answer,
    output logic egr_cbuf_free_cells,
    output logic [TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead
);

  localparam int unsigned SLOT_CNT_W = $clog2(CBUF_RD_SLOTS + 1);
  localparam int unsigned READ_CNT_W = 6;
  localparam int unsigned FREE_DEPTH = 8;
  localparam int unsigned FREE_PTR_W = $clog2(FREE_DEPTH);
  localparam int unsigned OWED_W = $clog2(PIECE_DEPTH + 1) + 1;

  typedef logic [READ_CNT_W-1:0] read_count_t;

  // A descriptor free waits until the read of its last cell has been taken.
  // With lead set it is a partial free of the cells before a held tail.
  typedef struct packed {
    kntb_desc_idx_t idx;
    logic cells;
    logic [TLP_CELL_CNT_W-1:0] lead;
    read_count_t after;
  } free_entry_t;

  kntb_read_job_t job_mem[JOB_DEPTH];
  logic [JOB_W-1:0] job_wr_ptr;
  logic [JOB_W-1:0] job_rd_ptr;
  logic [JOB_W:0] job_count;
  logic [OWED_W-1:0] owed_q;
  logic owed_full_q;
  logic [TLP_CELL_CNT_W-2:0] cell_index;

  kntb_read_job_t head_job;
  logic job_empty;
  logic job_no_cells;
  kntb_cell_seq_t cell_seq;
  kntb_cell_seq_t cell_distance;
  logic cell_slot_free;
  logic cell_last;
  logic job_pop;
  logic issue;
  logic bare_pop;
  logic [1:0] free_push;
  kntb_desc_idx_t [1:0] free_push_idx;
  logic [1:0] free_push_cells;
  logic [1:0][TLP_CELL_CNT_W-1:0] free_push_lead;
  logic own_free;
  logic [FREE_PTR_W:0] free_need;
  logic [FREE_PTR_W:0] free_push_count;
  read_count_t free_push_after;

  logic [SLOT_CNT_W-1:0] slots_q;
  logic slot_free;
  logic credit_q;
  read_count_t issued_q;
  read_count_t taken_q;

  free_entry_t free_mem[FREE_DEPTH];
  logic [FREE_PTR_W-1:0] free_wr_ptr;
  logic [FREE_PTR_W-1:0] free_rd_ptr;
  logic [FREE_PTR_W:0] free_count;
  logic free_short;
  free_entry_t free_head;
  read_count_t free_lag;
  logic free_release;

  // head job
  assign head_job = job_mem[job_rd_ptr];
  assign job_empty = job_count == '0;
  assign job_no_cells = head_job.num_cells == '0;
  // A job may carry two frees, so a run of joined pieces behind a stalled
  // transmit could leave more frees owed than there are pieces in flight.
  // The reader takes a job only while every free it owes fits in that bound.
  assign reader_xmit_full = (job_count == (JOB_W + 1)'(JOB_DEPTH)) || owed_full_q;

  // read after the slot is sent
  assign cell_seq = head_job.base + CELL_SEQ_W'(cell_index);
  assign cell_distance = cell_seq - pack_reader_free_seq;
  assign cell_slot_free = cell_distance < CELL_SEQ_W'(STAGE_CELLS);
  assign cell_last = {1'b0, cell_index} == head_job.num_cells - 1'b1;

  // read slots held at the buffer
  assign slot_free = (slots_q != '0) || credit_q;

  // room for the joined tail and own descriptor frees, where a partial free counts as the own one
  assign own_free = job_own_free(head_job.free_desc, head_job.lead_cells);
  assign free_need = (FREE_PTR_W + 1)'(own_free) + (FREE_PTR_W + 1)'(head_job.join_free);
  assign free_short = free_count + free_need > (FREE_PTR_W + 1)'(FREE_DEPTH);
  assign issue = !job_empty && !job_no_cells && cell_slot_free && slot_free &&
      !(cell_last && free_short);
  assign bare_pop = !job_empty && job_no_cells && !free_short;
  assign job_pop = (issue && cell_last) || bare_pop;

  // the joined tail is older than the piece's own descriptor, so it goes first
  always_comb begin
    free_push = '0;
    free_push_idx = '0;
    free_push_cells = '0;
    free_push_lead = '0;
    if (job_pop && head_job.join_free) begin
      free_push[0] = 1'b1;
      free_push_idx[0] = head_job.join_desc_idx;
      free_push_cells[0] = head_job.join_free_cells;
      if (own_free) begin
        free_push[1] = 1'b1;
        free_push_idx[1] = head_job.desc_idx;
        free_push_lead[1] = head_job.lead_cells;
      end
    end else if (job_pop && own_free) begin
      free_push[0] = 1'b1;
      free_push_idx[0] = head_job.desc_idx;
      free_push_lead[0] = head_job.lead_cells;
    end
  end

  assign free_push_count = (FREE_PTR_W + 1)'(free_push[0]) + (FREE_PTR_W + 1)'(free_push[1]);
  assign free_push_after = issue ? issued_q + 1'b1 : issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_rd_valid <= 1'b0;
      credit_q <= 1'b0;
      slots_q <= SLOT_CNT_W'(CBUF_RD_SLOTS);
      issued_q <= '0;
      taken_q <= '0;
    end else begin
      egr_cbuf_rd_valid <= issue;
      credit_q <= cbuf_egr_rd_credit;
      if (issue != credit_q) begin
        slots_q <= issue ? slots_q - 1'b1 : slots_q + 1'b1;
      end
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (credit_q) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      egr_cbuf_rd_ptr <= head_job.cells[cell_index];
      egr_cbuf_rd_tag <= CELL_RD_TAG_W'(cell_seq[STAGE_W-1:0]);
      egr_cbuf_rd_keep <= (cell_last && head_job.keep_last) ||
          ({1'b0, cell_index} < head_job.keep_cells);
      reader_xmit_rd_piece <= head_job.piece;
    end
  end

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
      end else if (issue) begin
        cell_index <= cell_index + 1'b1;
      end
    end
  end

  // descriptor frees in job order
  // hold a free until the buffer has given back the read slots of its job, so no free
  // overtakes a read of the same descriptor
  assign free_head = free_mem[free_rd_ptr];
  assign free_lag = free_head.after - taken_q;
  assign free_release = (free_count != '0) && ((free_lag == '0) || free_lag[READ_CNT_W-1]);

  always_ff @(posedge clk) begin
    if (free_push[0]) begin
      free_mem[free_wr_ptr].idx <= free_push_idx[0];
      free_mem[free_wr_ptr].cells <= free_push_cells[0];
      free_mem[free_wr_ptr].lead  <= free_push_lead[0];
      free_mem[free_wr_ptr].after <= free_push_after;
    end
    if (free_push[1]) begin
      free_mem[free_wr_ptr+1'b1].idx <= free_push_idx[1];
      free_mem[free_wr_ptr+1'b1].cells <= free_push_cells[1];
      free_mem[free_wr_ptr+1'b1].lead  <= free_push_lead[1];
      free_mem[free_wr_ptr+1'b1].after <= free_push_after;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wr_ptr <= '0;
      free_rd_ptr <= '0;
      free_count <= '0;
      egr_cbuf_free_valid <= 1'b0;
      egr_cbuf_free_idx <= '0;
      egr_cbuf_free_cells <= 1'b0;
      egr_cbuf_free_lead <= '0;
    end else begin
      free_wr_ptr <= free_wr_ptr + FREE_PTR_W'(free_push_count);
      if (free_release) begin
        free_rd_ptr <= free_rd_ptr + 1'b1;
      end
      free_count <= free_count + free_push_count - (FREE_PTR_W + 1)'(free_release);
      egr_cbuf_free_valid <= free_release;
      egr_cbuf_free_cells <= free_release && free_head.cells;
      egr_cbuf_free_lead <= free_release ? free_head.lead : '0;
      if (free_release) begin
        egr_cbuf_free_idx <= free_head.idx;
      end
    end
  end

  // Frees owed by queued jobs and by the free queue. A job's frees move to
  // the queue when it pops, so the count follows the pushes and the releases
  // alone and never waits for the read of the head job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_full_q <= 1'b0;
    end else begin
      logic [OWED_W-1:0] push_frees;
      logic [OWED_W-1:0] owed;
      push_frees =
          OWED_W'(job_own_free(xmit_reader_push_job.free_desc, xmit_reader_push_job.lead_cells)) +
          OWED_W'(xmit_reader_push_job.join_free);
      owed = owed_q + (xmit_reader_push_valid ? push_frees : '0) - OWED_W'(free_release);
      owed_q <= owed;
      owed_full_q <= owed > OWED_W'(PIECE_DEPTH - 2);
    end
  end

  // descriptors read out are always freed, never answered
  assign egr_cbuf_free_answer = 1'b0;

endmodule
