interface mv_alloc_if;
  import mv_pkg::*;

  // request at a header beat, answer exactly AllocLatency cycles later
  logic   req;
  class_t req_class;
  logic   rsp_valid;
  logic   rsp_ok;
  ptr_t   rsp_ptr;

  // buffer cell of an admitted cell found malformed, once it has ended and been answered
  logic   discard_valid;
  ptr_t   discard_ptr;
  class_t discard_class;

  modport ingress(
      output req,
      output req_class,
      input rsp_valid,
      input rsp_ok,
      input rsp_ptr,
      output discard_valid,
      output discard_ptr,
      output discard_class
  );
  modport admission(
      input req,
      input req_class,
      output rsp_valid,
      output rsp_ok,
      output rsp_ptr,
      input discard_valid,
      input discard_ptr,
      input discard_class
  );
endinterface
