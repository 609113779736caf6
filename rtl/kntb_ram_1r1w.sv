module kntb_ram_1r1w #(
    parameter  int DEPTH      = 256,
    parameter  int WIDTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    // undefined when rd_addr is written in the same cycle
    output logic [     WIDTH-1:0] rd_data,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data
);

  import kntb_ram_macro_pkg::*;

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int MACRO = select_macro(MACRO_ONE_READ_ONE_WRITE, DEPTH, WIDTH);

  // parameter checks
  if (DEPTH < 2) begin : gen_depth_error
    $error("kntb_ram_1r1w: DEPTH %0d is below 2", DEPTH);
  end
  if (WIDTH < 1) begin : gen_width_error
    $error("kntb_ram_1r1w: WIDTH %0d is below 1", WIDTH);
  end
  if (!USE_FLOPS && MACRO == NO_MACRO) begin : gen_tiling_error
    $error("kntb_ram_1r1w: no register-file macro depth divides DEPTH %0d", DEPTH);
  end

  if (USE_FLOPS) begin : gen_flops

    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory_q[wr_addr] <= wr_data;
      end
    end

    // an and-or mux on a short array, so that no read passes its end
    if (DEPTH == 2 ** ADDR_WIDTH) begin : gen_full_range
      assign read_word = memory_q[rd_addr];
    end else begin : gen_short
      always_comb begin
        read_word = '0;
        for (int index = 0; index < DEPTH; index++) begin
          read_word = read_word | (memory_q[index] & {WIDTH{rd_addr == ADDR_WIDTH'(index)}});
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= read_word;
      end
    end

  end else if (MACRO != NO_MACRO) begin : gen_macro

    localparam int MACRO_DEPTH = macro_depth(MACRO_ONE_READ_ONE_WRITE, MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO_ONE_READ_ONE_WRITE, MACRO);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = DEPTH / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [        ROWS-1:0] row_rd_enable;
    logic [        ROWS-1:0] row_wr_enable;
    logic [        ROWS-1:0] row_read_q;
    logic [PADDED_WIDTH-1:0] row_rd_data    [ROWS];
    logic [PADDED_WIDTH-1:0] rd_data_padded;

    assign wr_data_padded = PADDED_WIDTH'(wr_data);

    // row decode
    if (ROWS == 1) begin : gen_single_row
      assign row_rd_enable = rd_en;
      assign row_wr_enable = wr_en;
      assign row_read_q = 1'b1;
    end else begin : gen_rows
      localparam int ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] rd_addr_row;
      logic [ROW_WIDTH-1:0] wr_addr_row;

      assign rd_addr_row = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign wr_addr_row = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar row = 0; row < ROWS; row++) begin : gen_row_enable
        assign row_rd_enable[row] = rd_en && (rd_addr_row == ROW_WIDTH'(row));
        assign row_wr_enable[row] = wr_en && (wr_addr_row == ROW_WIDTH'(row));
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          row_read_q <= row_rd_enable;
        end
      end
    end

    // tiles
    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_ADDR_WIDTH-1:0] tile_rd_addr;
        logic [MACRO_ADDR_WIDTH-1:0] tile_wr_addr;
        logic [     MACRO_WIDTH-1:0] tile_wr_data;
        logic [     MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_rd_addr = rd_addr[MACRO_ADDR_WIDTH-1:0];
        assign tile_wr_addr = wr_addr[MACRO_ADDR_WIDTH-1:0];
        assign tile_wr_data = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        // whole-word writes only
        case (MACRO)
          0: begin : gen_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
          1: begin : gen_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
          2: begin : gen_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wr_data),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // read mux
    always_comb begin
      rd_data_padded = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_data_padded = rd_data_padded | (row_rd_data[row] & {PADDED_WIDTH{row_read_q[row]}});
      end
    end

    assign rd_data = rd_data_padded[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : gen_padding
      logic unused_rd_data_padding;
      assign unused_rd_data_padding = ^rd_data_padded[PADDED_WIDTH-1:WIDTH];
    end

  end

endmodule
