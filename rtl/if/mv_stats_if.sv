interface mv_stats_if;
  import mv_pkg::*;

  // per-input events, one of each kind per slot at most
  port_mask_t malformed;
  port_mask_t accepted;
  port_mask_t dropped;
  class_t in_class[NumPorts];

  // flushed copies per input, a fenced input may report a whole class at once
  port_mask_t flushed;
  class_t flush_class[NumPorts];
  len_t flush_count[NumPorts];

  // lossless cell refused at admission
  port_mask_t lossless_drop;

  // buffer cells in use per input
  len_t buf_used[NumPorts];

  // per-output events, one of each kind per cycle at most
  port_mask_t served;
  class_t out_class[NumPorts];
  port_mask_t discarded;
  class_t discard_class[NumPorts];

  // copies whose CE bit the egress set
  port_mask_t marked;
  class_t mark_class[NumPorts];

  modport ingress(output malformed);
  modport replicator(output accepted, output dropped, output in_class);
  modport voq(output flushed, output flush_class, output flush_count);
  modport admission(output buf_used, output lossless_drop);
  modport egress(
      output served,
      output out_class,
      output discarded,
      output discard_class,
      output marked,
      output mark_class
  );
  modport csr(
      input malformed,
      input accepted,
      input dropped,
      input in_class,
      input flushed,
      input flush_class,
      input flush_count,
      input lossless_drop,
      input buf_used,
      input served,
      input out_class,
      input discarded,
      input discard_class,
      input marked,
      input mark_class
  );
endinterface
