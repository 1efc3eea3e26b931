interface mv_enq_req_if;
  import mv_pkg::*;

  logic valid;
  enq_kind_e kind;
  ptr_t ptr;
  class_t cls;
  port_mask_t bitmap;

  modport ingress(output valid, output kind, output ptr, output cls, output bitmap);
  modport replicator(input valid, input kind, input ptr, input cls, input bitmap);
endinterface
