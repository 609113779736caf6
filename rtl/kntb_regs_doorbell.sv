module kntb_regs_doorbell
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // execute stage, one mapped write of the doorbell page
  input logic engine_doorbell_write,
  input kntb_reg_sel_t engine_doorbell_sel,
  input logic [BE_W-1:0] engine_doorbell_be,
  input logic [REG_DATA_W-1:0] engine_doorbell_wdata,

  // second stage
  input kntb_reg_sel_t engine_doorbell_read_sel,
  output logic [REG_DATA_W-1:0] doorbell_engine_rdata,

  // interrupt raised at a host
  output kntb_raise_t doorbell_msix_raise
);

  typedef logic [REG_DATA_W-1:0] word_t;

  // doorbells, masks and vector maps are held as [receiver][sender], messages as [sender][receiver]
  word_t [NUM_PORTS-1:0][NUM_PORTS-1:0] bell_q;
  word_t [NUM_PORTS-1:0][NUM_PORTS-1:0] bell_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] bell_en;
  word_t [NUM_PORTS-1:0][NUM_PORTS-1:0] bell_mask_q;
  word_t bell_mask_d;
  logic bell_mask_en;
  kntb_vector_map_t [NUM_PORTS-1:0][NUM_PORTS-1:0] vector_map_q;
  kntb_vector_map_t vector_map_d;
  logic vector_map_en;
  word_t [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_MESSAGES-1:0] message_q;
  logic message_en;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_MESSAGES-1:0] full_q;
  logic [NUM_MESSAGES-1:0] full_d;
  logic full_en;
  word_t [NUM_PAIRS-1:0][NUM_SCRATCHPADS-1:0] scratchpad_q;
  word_t [(1 << PAIR_W)-1:0][NUM_SCRATCHPADS-1:0] scratchpad_padded;
  logic scratchpad_en;
  kntb_raise_t raise_q;
  kntb_raise_t raise_d;

  kntb_port_t host;
  kntb_port_t peer;
  logic [4:0] word;
  logic [1:0] message;
  logic [2:0] scratchpad;
  logic [PAIR_W-1:0] pair;
  word_t bits;

  assign host = engine_doorbell_sel.port;
  assign peer = engine_doorbell_sel.index[6:5];
  assign word = engine_doorbell_sel.index[4:0];
  assign message = word[1:0];
  assign scratchpad = word[2:0];
  assign pair = pair_index(host, peer);
  assign bits = engine_doorbell_wdata & byte_mask(engine_doorbell_be);

  // register writes
  always_comb begin
    bell_d = bell_q;
    bell_en = '0;
    bell_mask_d = bell_mask_q[host][peer];
    bell_mask_en = 1'b0;
    vector_map_d = vector_map_q[host][peer];
    vector_map_en = 1'b0;
    message_en = 1'b0;
    full_d = '0;
    full_en = 1'b0;
    scratchpad_en = 1'b0;
    raise_d = '0;
    if (engine_doorbell_write) begin
      case (word)
        WORD_BELL_OUT: begin
          bell_d[peer][host] = bell_q[peer][host] | bits;
          bell_en[peer][host] = 1'b1;
          raise_d.valid = (bits & ~bell_mask_q[peer][host]) != '0;
          raise_d.port = peer;
          raise_d.vector = vector_map_q[peer][host].bell;
        end
        WORD_BELL_IN: begin
          bell_d[host][peer]  = bell_q[host][peer] & ~bits;
          bell_en[host][peer] = 1'b1;
        end
        WORD_BELL_MASK: begin
          bell_mask_d = merge(bell_mask_q[host][peer], engine_doorbell_wdata, engine_doorbell_be);
          bell_mask_en = 1'b1;
          // unmasking a bit that is already set rings again
          raise_d.valid = (bell_q[host][peer] & bell_mask_q[host][peer] & ~bell_mask_d) != '0;
          raise_d.port = host;
          raise_d.vector = vector_map_q[host][peer].bell;
        end
        WORD_VECTOR: begin
          if (engine_doorbell_be[0]) begin
            vector_map_d.bell = engine_doorbell_wdata[4:0];
          end
          if (engine_doorbell_be[1]) begin
            vector_map_d.message = engine_doorbell_wdata[12:8];
          end
          if (engine_doorbell_be[2]) begin
            vector_map_d.empty = engine_doorbell_wdata[20:16];
          end
          vector_map_en = 1'b1;
        end
        WORD_MSG_STATUS: begin
          // the reader acknowledges its incoming messages, the writer is told they are empty
          full_d = full_q[peer][host] & ~bits[11:8];
          full_en = 1'b1;
          raise_d.valid = (full_q[peer][host] & bits[11:8]) != '0;
          raise_d.port = peer;
          raise_d.vector = vector_map_q[peer][host].empty;
        end
        default: begin
          if (word[4:2] == WORD_MSG_OUT) begin
            // a message that is still full is kept and the write is ignored
            message_en = !full_q[host][peer][message];
            full_d = full_q[host][peer];
            full_d[message] = 1'b1;
            full_en = !full_q[host][peer][message];
            raise_d.valid = !full_q[host][peer][message];
            raise_d.port = peer;
            raise_d.vector = vector_map_q[peer][host].message;
          end
          scratchpad_en = word[4:3] == WORD_SCRATCHPAD;
        end
      endcase
    end
  end

  for (genvar receiver = 0; receiver < NUM_PORTS; receiver++) begin : g_bell
    for (genvar sender = 0; sender < NUM_PORTS; sender++) begin : g_bell_sender
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bell_q[receiver][sender] <= '0;
        end else if (bell_en[receiver][sender]) begin
          bell_q[receiver][sender] <= bell_d[receiver][sender];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bell_mask_q <= '0;
    end else if (bell_mask_en) begin
      bell_mask_q[host][peer] <= bell_mask_d;
    end
  end

  // events of peer k raise vector k, 4 + k and 8 + k after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int receiver = 0; receiver < NUM_PORTS; receiver++) begin
        for (int sender = 0; sender < NUM_PORTS; sender++) begin
          vector_map_q[receiver][sender] <= '{
            bell: MSIX_VECTOR_W'(sender),
            message: MSIX_VECTOR_W'(NUM_PORTS + sender),
            empty: MSIX_VECTOR_W'(2 * NUM_PORTS + sender)
          };
        end
      end
    end else if (vector_map_en) begin
      vector_map_q[host][peer] <= vector_map_d;
    end
  end

  // messages and scratchpads are written by byte lane, so a write never reads the word it changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_q <= '0;
    end else if (message_en) begin
      for (int lane = 0; lane < BE_W; lane++) begin
        if (engine_doorbell_be[lane]) begin
          message_q[host][peer][message][lane*8+:8] <= engine_doorbell_wdata[lane*8+:8];
        end
      end
    end
  end

  // message status writes touch the reader's incoming flags, message writes the writer's own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else if (full_en) begin
      if (word == WORD_MSG_STATUS) begin
        full_q[peer][host] <= full_d;
      end else begin
        full_q[host][peer] <= full_d;
      end
    end
  end

  for (genvar row = 0; row < NUM_PAIRS; row++) begin : g_scratchpad
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scratchpad_q[row] <= '0;
      end else if (scratchpad_en && pair == PAIR_W'(row)) begin
        for (int lane = 0; lane < BE_W; lane++) begin
          if (engine_doorbell_be[lane]) begin
            scratchpad_q[row][scratchpad][lane*8+:8] <= engine_doorbell_wdata[lane*8+:8];
          end
        end
      end
    end
  end

  // padded to a power of two, so an index never reads past the end
  assign scratchpad_padded = {
    {((1 << PAIR_W) - NUM_PAIRS) * NUM_SCRATCHPADS * REG_DATA_W{1'b0}}, scratchpad_q
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_q <= '0;
    end else begin
      raise_q <= raise_d;
    end
  end

  assign doorbell_msix_raise = raise_q;

  // read of the second stage
  kntb_port_t read_host;
  kntb_port_t read_peer;
  logic [4:0] read_word;
  logic [PAIR_W-1:0] read_pair;

  assign read_host = engine_doorbell_read_sel.port;
  assign read_peer = engine_doorbell_read_sel.index[6:5];
  assign read_word = engine_doorbell_read_sel.index[4:0];
  assign read_pair = pair_index(read_host, read_peer);

  always_comb begin
    doorbell_engine_rdata = '0;
    case (read_word)
      WORD_BELL_OUT:  doorbell_engine_rdata = bell_q[read_peer][read_host];
      WORD_BELL_IN:   doorbell_engine_rdata = bell_q[read_host][read_peer];
      WORD_BELL_MASK: doorbell_engine_rdata = bell_mask_q[read_host][read_peer];
      WORD_VECTOR: begin
        doorbell_engine_rdata = {
          11'd0,
          vector_map_q[read_host][read_peer].empty,
          3'd0,
          vector_map_q[read_host][read_peer].message,
          3'd0,
          vector_map_q[read_host][read_peer].bell
        };
      end
      WORD_MSG_STATUS: begin
        doorbell_engine_rdata = {
          20'd0, full_q[read_peer][read_host], 4'd0, full_q[read_host][read_peer]
        };
      end
      default: begin
        if (read_word[4:2] == WORD_MSG_OUT) begin
          doorbell_engine_rdata = message_q[read_host][read_peer][read_word[1:0]];
        end else if (read_word[4:2] == WORD_MSG_IN) begin
          doorbell_engine_rdata = message_q[read_peer][read_host][read_word[1:0]];
        end else if (read_word[4:3] == WORD_SCRATCHPAD) begin
          doorbell_engine_rdata = scratchpad_padded[read_pair][read_word[2:0]];
        end
      end
    endcase
  end

  logic unused_index;
  assign unused_index = ^{engine_doorbell_sel.kind, engine_doorbell_sel.index[7],
                          engine_doorbell_read_sel.kind, engine_doorbell_read_sel.index[7]};

endmodule
