package kntb_secded_pkg;

  localparam int unsigned SECDED_MASK_W = 256;

  // hamming check bits for a data width, without the overall parity bit
  function automatic int unsigned secded_hamming_w(input int unsigned data_w);
    int unsigned bits;
    bits = 1;
    while ((32'd1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // codeword position (from 1) of a data bit, skipping the powers of two
  function automatic int unsigned secded_data_position(input int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 3;
    count = 0;
    while (count < index || (position & (position - 1)) == 0) begin
      if ((position & (position - 1)) != 0) begin
        count++;
      end
      position++;
    end
    return position;
  endfunction

  // data bits covered by one check bit
  function automatic logic [SECDED_MASK_W-1:0] secded_check_mask(input int unsigned data_w,
                                                                 input int unsigned check);
    logic [SECDED_MASK_W-1:0] mask;
    mask = '0;
    for (int unsigned index = 0; index < data_w; index++) begin
      mask[index] = ((secded_data_position(index) >> check) & 32'd1) != 0;
    end
    return mask;
  endfunction

endpackage
