// SECDED encoder

module gbf_secded_enc #(
    parameter DATA_W = 18
) (
    input wire [DATA_W-1:0] data,
    output wire [DATA_W+gbf_secded_chk_w(DATA_W)-1:0] code
);

  `include "gbf_secded.vh"

  localparam CHK_W = gbf_secded_chk_w(DATA_W);
  localparam HAMMING_W = CHK_W - 1;

  wire [HAMMING_W*DATA_W-1:0] covered;
  wire [HAMMING_W-1:0] hamming;

  // Form each Hamming check bit
  genvar check_index;
  genvar data_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_data
        if (((gbf_secded_pos(data_index) >> check_index) & 1) != 0) begin : g_used
          assign covered[check_index*DATA_W+data_index] = data[data_index];
        end else begin : g_unused
          assign covered[check_index*DATA_W+data_index] = 1'b0;
        end
      end
      assign hamming[check_index] = ^covered[check_index*DATA_W+:DATA_W];
    end
  endgenerate

  // Append the overall parity
  assign code = {^{hamming, data}, hamming, data};

endmodule
