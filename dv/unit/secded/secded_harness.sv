// SECDED harness

module secded_harness #(
    parameter int DATA_W = 18,
    parameter string TEST = "secded",
    parameter int WORDS = 40,
    parameter int DOUBLE_SAMPLES = 0
) (
    input clk,
    input start,
    output logic done
);

  // Code size from the extended Hamming rule
  function automatic int hamming_bits(input int data_w);
    int r = 0;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  localparam int R = hamming_bits(DATA_W);
  localparam int CODE_W = DATA_W + R + 1;
  localparam int LENGTH = DATA_W + R;

  logic [DATA_W-1:0] data;
  wire [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  wire [DATA_W-1:0] corrected;
  wire sbe;
  wire dbe;

  int data_position[DATA_W];
  int words;
  int singles;
  int doubles;
  int unsigned seed;

  gbf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  gbf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(received),
      .data(corrected),
      .sbe (sbe),
      .dbe (dbe)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", TEST, message);
    $fatal(1, "%s", message);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W; i++) word[i] = 1'($urandom_range(1, 0));
    return word;
  endfunction

  // Reference encoder: data bits fill the Hamming positions that are not
  // powers of two, check bit i covers the positions with bit i set, and the
  // last bit makes the parity of the whole word even.
  function automatic logic [CODE_W-1:0] reference_code(input logic [DATA_W-1:0] value);
    logic [CODE_W-1:0] result;
    logic [R-1:0] check = '0;
    for (int j = 0; j < DATA_W; j++)
    for (int i = 0; i < R; i++) if (((data_position[j] >> i) & 1) != 0) check[i] ^= value[j];
    result = {1'b0, check, value};
    result[CODE_W-1] = ^result[CODE_W-2:0];
    return result;
  endfunction

  // Drive one data word and one received word, check on the next clock
  task automatic apply(input logic [DATA_W-1:0] value, input logic [CODE_W-1:0] flips,
                       input int errors);
    logic [CODE_W-1:0] expected_code = reference_code(value);
    @(posedge clk);
    data <= value;
    received <= expected_code ^ flips;
    @(negedge clk);
    if (code !== expected_code)
      fail($sformatf("W%0d: code %h for data %h, expected %h", DATA_W, code, value, expected_code));
    case (errors)
      0:
      if (corrected !== value || sbe || dbe)
        fail($sformatf(
             "W%0d: clean word %h decoded as %h sbe %0d dbe %0d", DATA_W, value, corrected, sbe, dbe
             ));
      1:
      if (corrected !== value || !sbe || dbe)
        fail($sformatf(
             "W%0d: flips %h on %h decoded as %h sbe %0d dbe %0d",
             DATA_W,
             flips,
             value,
             corrected,
             sbe,
             dbe
             ));
      default:
      if (corrected !== (value ^ flips[DATA_W-1:0]) || sbe || !dbe)
        fail($sformatf(
             "W%0d: flips %h on %h decoded as %h sbe %0d dbe %0d",
             DATA_W,
             flips,
             value,
             corrected,
             sbe,
             dbe
             ));
    endcase
  endtask

  initial begin
    automatic int position = 0;
    data = '0;
    received = '0;
    done = 1'b0;
    words = 0;
    singles = 0;
    doubles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + DATA_W);

    // Number the data positions
    for (int j = 0; j < DATA_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      data_position[j] = position;
    end
    if (position != LENGTH) fail($sformatf("W%0d: last position %0d", DATA_W, position));
    wait (start);

    for (int w = 0; w < WORDS; w++) begin
      logic [DATA_W-1:0] value;
      if (w == 0) value = '0;
      else if (w == 1) value = '1;
      else if (w < 2 + DATA_W && w < WORDS / 2) value = DATA_W'(1) << (w - 2);
      else value = random_data();

      // Clean word
      apply(value, '0, 0);
      words++;

      // Every single-bit error
      for (int b = 0; b < CODE_W; b++) begin
        apply(value, CODE_W'(1) << b, 1);
        singles++;
      end

      // Every double-bit error, or a sample of them
      if (DOUBLE_SAMPLES == 0) begin
        for (int b = 0; b < CODE_W; b++)
        for (int c = b + 1; c < CODE_W; c++) begin
          apply(value, (CODE_W'(1) << b) | (CODE_W'(1) << c), 2);
          doubles++;
        end
      end else begin
        for (int s = 0; s < DOUBLE_SAMPLES; s++) begin
          automatic int b = $urandom_range(CODE_W - 1);
          automatic int c = (b + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
          apply(value, (CODE_W'(1) << b) | (CODE_W'(1) << c), 2);
          doubles++;
        end
      end
    end

    $display("[%s] (%0d,%0d): %0d words, %0d single and %0d double errors", TEST, CODE_W, DATA_W,
             words, singles, doubles);
    done = 1'b1;
  end

endmodule
