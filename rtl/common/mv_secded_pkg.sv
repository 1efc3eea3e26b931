package mv_secded_pkg;

  // hamming check bits needed for a data width
  function automatic int check_bits(input int data_width);
    int bits;
    bits = 1;
    while ((1 << bits) < data_width + bits + 1) bits++;
    return bits;
  endfunction

  function automatic int code_width(input int data_width);
    return data_width + check_bits(data_width) + 1;
  endfunction

endpackage
