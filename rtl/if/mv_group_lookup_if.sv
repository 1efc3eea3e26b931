interface mv_group_lookup_if;
  import mv_pkg::*;

  // one request per input per slot, answer within GroupLookupMaxLatency cycles
  port_mask_t req;
  group_t group[NumPorts];
  port_mask_t rsp_valid;
  port_mask_t rsp_bitmap[NumPorts];

  modport ingress(output req, output group, input rsp_valid, input rsp_bitmap);
  modport store(input req, input group, output rsp_valid, output rsp_bitmap);
endinterface
