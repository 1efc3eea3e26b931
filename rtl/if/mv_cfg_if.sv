interface mv_cfg_if;
  import mv_pkg::*;

  cfg_t active;

  modport csr(output active);
  modport unit(input active);
endinterface
