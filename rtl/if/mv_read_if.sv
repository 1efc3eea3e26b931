interface mv_read_if;
  import mv_pkg::*;

  // committed cell of this input, valid in the PhDequeue cycle
  logic valid;
  ptr_t ptr;

  // input-side mark of each copy of that cell, by output
  port_mask_t mark;

  modport voq(output valid, output ptr, output mark);
  modport reader(input valid, input ptr, input mark);
endinterface
