module kntb_ram_sp #(
    parameter  int DEPTH      = 128,
    parameter  int WIDTH      = 64,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    // valid only in the cycle after a read
    output logic [     WIDTH-1:0] rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_COUNT = 15;
  localparam int NO_MACRO = -1;

  // macro catalog, evaluated only during elaboration
  // verilator coverage_off
  function automatic int macro_depth(input int macro);
    case (macro)
      0: return 128;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 64;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 2048;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 32;
      13: return 64;
      14: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int macro_width(input int macro);
    case (macro)
      0: return 64;
      1: return 32;
      2: return 34;
      3: return 256;
      4: return 256;
      5: return 21;
      6: return 25;
      7: return 28;
      8: return 39;
      9: return 64;
      10: return 128;
      11: return 8;
      12: return 46;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  // the macro whose depth divides DEPTH with the fewest padded bits, then the fewest tiles
  function automatic int select_macro();
    int best;
    int best_bits;
    int best_tiles;
    int columns;
    int bits;
    int tiles;
    best = NO_MACRO;
    best_bits = 0;
    best_tiles = 0;
    for (int macro = 0; macro < MACRO_COUNT; macro++) begin
      if (DEPTH % macro_depth(macro) == 0) begin
        columns = (WIDTH + macro_width(macro) - 1) / macro_width(macro);
        bits = columns * macro_width(macro);
        tiles = columns * (DEPTH / macro_depth(macro));
        if (best == NO_MACRO || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
          best = macro;
          best_bits = bits;
          best_tiles = tiles;
        end
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int MACRO = USE_FLOPS ? NO_MACRO : select_macro();

  // parameter checks
  if (DEPTH < 2) begin : gen_depth_error
    $error("kntb_ram_sp: DEPTH %0d is below 2", DEPTH);
  end
  if (WIDTH < 1) begin : gen_width_error
    $error("kntb_ram_sp: WIDTH %0d is below 1", WIDTH);
  end
  if (!USE_FLOPS && MACRO == NO_MACRO) begin : gen_tiling_error
    $error("kntb_ram_sp: no single-port macro depth divides DEPTH %0d", DEPTH);
  end

  if (USE_FLOPS) begin : gen_flops

    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory_q[addr] <= wdata;
      end
    end

    // an and-or mux on a short array, so that no read passes its end
    if (DEPTH == 2 ** ADDR_WIDTH) begin : gen_full_range
      assign read_word = memory_q[addr];
    end else begin : gen_short
      always_comb begin
        read_word = '0;
        for (int index = 0; index < DEPTH; index++) begin
          read_word = read_word | (memory_q[index] & {WIDTH{addr == ADDR_WIDTH'(index)}});
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= read_word;
      end
    end

  end else if (MACRO != NO_MACRO) begin : gen_macro

    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = DEPTH / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [        ROWS-1:0] row_enable;
    logic [        ROWS-1:0] row_read_q;
    logic [PADDED_WIDTH-1:0] row_rdata    [ROWS];
    logic [PADDED_WIDTH-1:0] rdata_padded;

    assign wdata_padded = PADDED_WIDTH'(wdata);

    // row decode
    if (ROWS == 1) begin : gen_single_row
      assign row_enable = en;
      assign row_read_q = 1'b1;
    end else begin : gen_rows
      localparam int ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] addr_row;

      assign addr_row = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar row = 0; row < ROWS; row++) begin : gen_row_enable
        assign row_enable[row] = en && (addr_row == ROW_WIDTH'(row));
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_read_q <= row_enable;
        end
      end
    end

    // tiles
    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_ADDR_WIDTH-1:0] tile_addr;
        logic [     MACRO_WIDTH-1:0] tile_wdata;
        logic [     MACRO_WIDTH-1:0] tile_rdata;

        assign tile_addr = addr[MACRO_ADDR_WIDTH-1:0];
        assign tile_wdata = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : gen_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : gen_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          9: begin : gen_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          10: begin : gen_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          11: begin : gen_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          12: begin : gen_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          13: begin : gen_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          14: begin : gen_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // read mux
    always_comb begin
      rdata_padded = '0;
      for (int row = 0; row < ROWS; row++) begin
        rdata_padded = rdata_padded | (row_rdata[row] & {PADDED_WIDTH{row_read_q[row]}});
      end
    end

    assign rdata = rdata_padded[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : gen_padding
      logic unused_rdata_padding;
      assign unused_rdata_padding = ^rdata_padded[PADDED_WIDTH-1:WIDTH];
    end

  end

endmodule
