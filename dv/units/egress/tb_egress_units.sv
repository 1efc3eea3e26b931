module tb_egress_units;

  tb_egress u_egress ();
  tb_csr u_csr ();

  initial begin
    wait (u_egress.done && u_csr.done);
    if (u_egress.errors == 0 && u_csr.errors == 0) $display("PASS: egress units");
    else $display("FAIL: egress units");
    $finish;
  end

endmodule
