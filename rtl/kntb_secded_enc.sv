module kntb_secded_enc
  import kntb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W    = 64,
    localparam int unsigned HAMMING_W = secded_hamming_w(DATA_W),
    localparam int unsigned CODE_W    = DATA_W + HAMMING_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] codeword
);

  logic [HAMMING_W-1:0] check;

  for (genvar bit_index = 0; bit_index < HAMMING_W; bit_index++) begin : gen_check
    localparam logic [SECDED_MASK_W-1:0] MASK = secded_check_mask(DATA_W, bit_index);
    assign check[bit_index] = ^(data & MASK[DATA_W-1:0]);
  end

  assign codeword = {^{check, data}, check, data};

endmodule
