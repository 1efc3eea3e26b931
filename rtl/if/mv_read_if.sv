interface mv_read_if;
  import mv_pkg::*;

  // committed cell of this input, valid in the PhDequeue cycle
  logic valid;
  ptr_t ptr;

  modport voq(output valid, output ptr);
  modport reader(input valid, input ptr);
endinterface
