interface mv_limit_if;
  import mv_pkg::*;

  // classes of this input at their admission limit, xoff for lossless and the shared test for lossy
  logic [NumClasses-1:0] at_limit;

  modport admission(output at_limit);
  modport voq(input at_limit);
endinterface
