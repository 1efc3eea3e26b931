interface mv_group_cfg_if;
  import mv_pkg::*;

  logic wr_valid;
  group_t wr_group;
  port_mask_t wr_bitmap;
  logic rd_req;
  group_t rd_group;
  logic rd_valid;
  port_mask_t rd_bitmap;
  logic sweep_done;

  modport csr(
      output wr_valid,
      output wr_group,
      output wr_bitmap,
      output rd_req,
      output rd_group,
      input rd_valid,
      input rd_bitmap,
      input sweep_done
  );
  modport store(
      input wr_valid,
      input wr_group,
      input wr_bitmap,
      input rd_req,
      input rd_group,
      output rd_valid,
      output rd_bitmap,
      output sweep_done
  );
endinterface
