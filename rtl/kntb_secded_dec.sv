module kntb_secded_dec
  import kntb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W    = 64,
    localparam int unsigned HAMMING_W = secded_hamming_w(DATA_W),
    localparam int unsigned CODE_W    = DATA_W + HAMMING_W + 1
) (
    input  logic [CODE_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  logic [   DATA_W-1:0] data_raw;
  logic [HAMMING_W-1:0] check;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;
  logic                 position_valid;

  assign data_raw = codeword[DATA_W-1:0];
  assign check = codeword[DATA_W+:HAMMING_W];
  assign parity_error = ^codeword;

  for (genvar bit_index = 0; bit_index < HAMMING_W; bit_index++) begin : gen_syndrome
    localparam logic [SECDED_MASK_W-1:0] MASK = secded_check_mask(DATA_W, bit_index);
    assign syndrome[bit_index] = ^(data_raw & MASK[DATA_W-1:0]) ^ check[bit_index];
  end

  // flip the data bit the syndrome names
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : gen_correct
    localparam int unsigned POSITION = secded_data_position(bit_index);
    assign data[bit_index] = data_raw[bit_index]
        ^ (parity_error && syndrome == HAMMING_W'(POSITION));
  end

  assign position_valid = {{(32 - HAMMING_W) {1'b0}}, syndrome} <= LAST_POSITION;
  assign corrected = parity_error && position_valid;
  assign uncorrectable = parity_error ? !position_valid : (syndrome != '0);

endmodule
