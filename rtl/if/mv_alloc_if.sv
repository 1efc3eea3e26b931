interface mv_alloc_if;
  import mv_pkg::*;

  // request at a header beat, answer exactly AllocLatency cycles later
  logic req;
  class_t req_class;
  logic rsp_valid;
  logic rsp_ok;
  ptr_t rsp_ptr;

  modport ingress(output req, output req_class, input rsp_valid, input rsp_ok, input rsp_ptr);
  modport admission(input req, input req_class, output rsp_valid, output rsp_ok, output rsp_ptr);
endinterface
