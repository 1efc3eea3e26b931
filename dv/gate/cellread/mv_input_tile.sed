/^  mv_cell_buffer u_cell_buffer ($/,/^  );$/d
/^  mv_cell_read #($/,/^  );$/c\
  mv_cellread_netlist #(\
      .Index(Row)\
  ) u_netlist (\
      .clk  (clk),\
      .rst_n(rst_n),\
      .slot (slot.unit),\
      .read (read.reader),\
      .cbuf (cbuf.buffer),\
      .xbar (xbar.reader)\
  );
