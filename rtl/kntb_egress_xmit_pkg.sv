package kntb_egress_xmit_pkg;
  import kntb_pkg::*;

  // staging buffer
  localparam int unsigned STAGE_CELLS = 2 * MAX_TLP_CELLS;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned HALF_CNT_W = 5;
  localparam int unsigned HALF_DWS = HALF_W / 32;

  // cell sequence numbers run over four staging buffers so that the
  // reservation distance below stays unambiguous
  localparam int unsigned CELL_SEQ_W = STAGE_W + 2;
  localparam int unsigned RESERVE_LIMIT = 2 * STAGE_CELLS;

  // piece queue and read jobs
  localparam int unsigned PIECE_DEPTH = 16;
  localparam int unsigned PIECE_W = 4;
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned JOB_W = 3;

  // dw placement of returned cells
  localparam int unsigned CELL_DWS = BEAT_DWS;
  localparam int unsigned DW_POS_W = 4;

  typedef logic [CELL_SEQ_W-1:0] kntb_cell_seq_t;
  typedef logic [PIECE_W-1:0] kntb_piece_idx_t;

  // cell reads of one piece toward one source buffer
  typedef struct packed {
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells;
    logic [TLP_CELL_CNT_W-1:0] num_cells;
    kntb_cell_seq_t base;
    kntb_piece_idx_t piece;
    logic keep_last;
    logic [TLP_CELL_CNT_W-1:0] keep_cells;
    logic free_desc;
    kntb_desc_idx_t desc_idx;
    logic join_free;
    logic join_free_cells;
    kntb_desc_idx_t join_desc_idx;
    logic [TLP_CELL_CNT_W-1:0] lead_cells;
  } kntb_read_job_t;

  // a job frees its own descriptor, or partly frees it ahead of a held tail
  function automatic logic job_own_free(input logic free_desc,
                                        input logic [TLP_CELL_CNT_W-1:0] lead_cells);
    return free_desc || (lead_cells != '0);
  endfunction

  // cell placement of a piece
  typedef struct packed {
    logic [STAGE_W-1:0] base;
    logic [TLP_CELL_CNT_W-1:0] join_cells;
    logic drop_first;
    logic [DW_POS_W-1:0] lead_rotate;
    logic [STAGE_W-1:0] lead_offset;
    logic [DW_POS_W-1:0] rest_rotate;
    logic [STAGE_W-1:0] rest_offset;
  } kntb_piece_shape_t;

  // placement of a returned cell in slots target and target + 1
  typedef struct packed {
    logic [STAGE_W-1:0] target;
    logic [DW_POS_W-1:0] rotate;
    logic drop_first;
  } kntb_cell_place_t;

  // a piece waiting for transmission
  typedef struct packed {
    kntb_tlp_hdr_t hdr;
    logic internal;
    logic [63:0] inline_data;
    logic [HALF_CNT_W-1:0] halves;
    logic [HALF_DWS-1:0] last_keep;
    kntb_cell_seq_t base;
    kntb_cell_seq_t limit;
  } kntb_staged_piece_t;

endpackage
