// SECDED decoder

module gbf_secded_dec #(
    parameter DATA_W = 18
) (
    input wire [DATA_W+gbf_secded_chk_w(DATA_W)-1:0] code,
    output wire [DATA_W-1:0] data,
    output wire sbe,
    output wire dbe
);

  `include "gbf_secded.vh"

  localparam CHK_W = gbf_secded_chk_w(DATA_W);
  localparam HAMMING_W = CHK_W - 1;
  localparam integer CODE_LENGTH = DATA_W + HAMMING_W;
  localparam [HAMMING_W-1:0] LAST_POSITION = CODE_LENGTH[HAMMING_W-1:0];

  wire [DATA_W-1:0] code_data = code[DATA_W-1:0];
  wire [HAMMING_W-1:0] code_hamming = code[DATA_W+:HAMMING_W];
  wire [HAMMING_W*DATA_W-1:0] covered;
  wire [HAMMING_W-1:0] syndrome;
  wire parity_error = ^code;
  wire [DATA_W-1:0] flip;

  // Recompute each Hamming check bit
  genvar check_index;
  genvar bit_index;
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_data
        if (((gbf_secded_pos(bit_index) >> check_index) & 1) != 0) begin : g_used
          assign covered[check_index*DATA_W+bit_index] = code_data[bit_index];
        end else begin : g_unused
          assign covered[check_index*DATA_W+bit_index] = 1'b0;
        end
      end
      assign syndrome[check_index] =
          code_hamming[check_index] ^ (^covered[check_index*DATA_W+:DATA_W]);
    end
  endgenerate

  // Locate the data bit in error
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_flip
      localparam integer BIT_POSITION = gbf_secded_pos(bit_index);
      localparam [HAMMING_W-1:0] POSITION = BIT_POSITION[HAMMING_W-1:0];

      assign flip[bit_index] = parity_error && (syndrome == POSITION);
    end
  endgenerate

  // Correct one bit, report two
  assign data = code_data ^ flip;
  assign sbe  = parity_error && (syndrome <= LAST_POSITION);
  assign dbe  = parity_error ? (syndrome > LAST_POSITION) : (syndrome != {HAMMING_W{1'b0}});

endmodule
