interface mv_credit_if;
  import mv_pkg::*;

  // one pulse per cell whose last beat has left an egress buffer
  port_mask_t credit_return;

  modport egress(output credit_return);
  modport sched(input credit_return);
endinterface
