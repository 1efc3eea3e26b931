interface mv_voq_enq_if;
  import mv_pkg::*;

  // valid only in the PhEnqueue cycle, bitmap never empty
  logic valid;
  ptr_t ptr;
  class_t cls;
  port_mask_t bitmap;

  modport replicator(output valid, output ptr, output cls, output bitmap);
  modport voq(input valid, input ptr, input cls, input bitmap);
endinterface
