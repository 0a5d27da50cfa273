// Scan-mode mux for reset and clock nets
module thb_test_mux (
    input  logic func_i,
    input  logic test_i,
    input  logic test_en_i,
    output logic out_o
);

`ifdef SYNTHESIS

  // Placed as cells, so that synthesis cannot merge the select into the logic
  // around it and the tester keeps a plain path from test_i
  logic test_en_n;

  INVx1_ASAP7_75t_R u_inv (
      .A(test_en_i),
      .Y(test_en_n)
  );

  AO22x1_ASAP7_75t_R u_ao (
      .A1(test_en_i),
      .A2(test_i),
      .B1(test_en_n),
      .B2(func_i),
      .Y (out_o)
  );

`else

  assign out_o = test_en_i ? test_i : func_i;

`endif

endmodule
