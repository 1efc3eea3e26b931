interface mv_flush_if;
  import mv_pkg::*;

  // output flush in progress, from the disable until done
  port_mask_t flushing;

  // tile i still holds queued copies for output j, fenced tiles report none
  port_mask_t tile_busy[NumPorts];

  // egress j still holds or receives a cell that is not on the transmit bus
  port_mask_t egress_busy;

  // one-cycle pulse when the flush of an output completes
  port_mask_t done;

  modport ctrl(input tile_busy, input egress_busy, output flushing, output done);
  modport tile(input flushing, output tile_busy);
  modport egress(input flushing, output egress_busy);
  modport csr(input flushing, input done);
endinterface
