// SECDED decoder checker

module gbf_secded_dec_checker #(
    parameter DATA_W = 18
) (
    input [DATA_W-1:0] code_data,
    input [DATA_W-1:0] data,
    input sbe,
    input dbe
);

  // Flags exclusive, data untouched without an error
  always @(*) begin
    a_flags_exclusive :
    assert (!(sbe && dbe))
    else $error("gbf_secded_dec: sbe and dbe both set");
    a_clean_data :
    assert (sbe || dbe || data == code_data)
    else $error("gbf_secded_dec: data changed without an error flag");
  end

endmodule

bind gbf_secded_dec gbf_secded_dec_checker #(
    .DATA_W(DATA_W)
) u_gbf_secded_dec_checker (
    .code_data(code_data),
    .data(data),
    .sbe(sbe),
    .dbe(dbe)
);
