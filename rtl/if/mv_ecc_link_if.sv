interface mv_ecc_link_if;
  import mv_pkg::*;

  // next-pointer memory errors, reported to the tile's admission unit
  sbe_count_t sbe_count;
  logic dbe;
  ptr_t dbe_addr;
  logic fenced;
  logic inject_valid;
  logic inject_double;

  modport voq(output sbe_count, output dbe, output dbe_addr, input fenced, input inject_valid, input inject_double);
  modport admission(input sbe_count, input dbe, input dbe_addr, output fenced, output inject_valid, output inject_double);
endinterface
