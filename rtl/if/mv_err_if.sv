interface mv_err_if;
  import mv_pkg::*;

  // per-input memory error reports, corrections counted per memory and cycle
  sbe_count_t sbe_count[NumPorts][NumMems];
  port_mask_t dbe;
  mem_id_t dbe_mem[NumPorts];
  mem_mask_t dbe_mask[NumPorts];
  ptr_t dbe_addr[NumPorts];

  // one-shot bit flip on the next write to one memory of one input
  logic inject_valid;
  port_t inject_input;
  mem_id_t inject_mem;
  logic inject_double;

  modport csr(
      input sbe_count,
      input dbe,
      input dbe_mem,
      input dbe_mask,
      input dbe_addr,
      output inject_valid,
      output inject_input,
      output inject_mem,
      output inject_double
  );
  modport admission(
      output sbe_count,
      output dbe,
      output dbe_mem,
      output dbe_mask,
      output dbe_addr,
      input inject_valid,
      input inject_input,
      input inject_mem,
      input inject_double
  );
endinterface
