interface mv_arrival_if;
  import mv_pkg::*;

  // one offered arrival per slot at most, admitted or dropped at admission
  logic valid;
  logic dropped;
  class_t cls;
  port_mask_t bitmap;

  modport replicator(output valid, output dropped, output cls, output bitmap);
  modport weight(input valid, input dropped, input cls, input bitmap);
endinterface
