interface mv_stats_if;
  import mv_pkg::*;

  // per-input events, one per slot at most
  port_mask_t malformed;
  port_mask_t accepted;
  port_mask_t dropped;
  class_t in_class[NumPorts];

  // buffer cells in use per input
  len_t buf_used[NumPorts];

  // per-output events, one per slot at most
  port_mask_t served;
  class_t out_class[NumPorts];

  modport ingress(output malformed);
  modport replicator(output accepted, output dropped, output in_class);
  modport admission(output buf_used);
  modport egress(output served, output out_class);
  modport csr(
      input malformed,
      input accepted,
      input dropped,
      input in_class,
      input buf_used,
      input served,
      input out_class
  );
endinterface
