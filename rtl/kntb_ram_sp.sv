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

  import kntb_ram_macro_pkg::*;

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int MACRO = select_macro(MACRO_SINGLE_PORT, DEPTH, WIDTH);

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

    localparam int MACRO_DEPTH = macro_depth(MACRO_SINGLE_PORT, MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO_SINGLE_PORT, MACRO);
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
