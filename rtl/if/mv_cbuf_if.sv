interface mv_cbuf_if;
  import mv_pkg::*;

  logic wr_en;
  beat_t wr_beat;
  ptr_t wr_ptr;
  data_t wr_data;

  logic rd_en;
  beat_t rd_beat;
  ptr_t rd_ptr;
  data_t rd_data;

  modport ingress(output wr_en, output wr_beat, output wr_ptr, output wr_data);
  modport reader(output rd_en, output rd_beat, output rd_ptr, input rd_data);
  modport buffer(
      input wr_en,
      input wr_beat,
      input wr_ptr,
      input wr_data,
      input rd_en,
      input rd_beat,
      input rd_ptr,
      output rd_data
  );
endinterface
