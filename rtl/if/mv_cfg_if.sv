interface mv_cfg_if;
  import mv_pkg::*;

  cfg_t active;

  // outputs in service, the active enables held off while a flush runs
  port_mask_t out_active;

  modport csr(output active, input out_active);
  modport flush(input active, output out_active);
  modport unit(input active, input out_active);
endinterface
