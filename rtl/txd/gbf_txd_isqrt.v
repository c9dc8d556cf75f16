// Pipelined integer square root

module gbf_txd_isqrt #(
    parameter IN_W = 38
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              in_valid,
    input  wire [  IN_W-1:0] in_value,
    output wire              out_valid,
    output wire [IN_W/2-1:0] out_root
);

  localparam integer ROOT_W = IN_W / 2;
  localparam integer STAGES = (ROOT_W + 1) / 2;
  localparam integer REM_W = ROOT_W + 3;

  reg  [       STAGES-1:0] txd_sq_valid;
  wire [STAGES*ROOT_W-1:0] txd_sq_root;

  // The last stage's remainder and input bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ STAGES*REM_W-1:0] txd_sq_rem;
  wire [  STAGES*IN_W-1:0] txd_sq_rest;
  /* verilator lint_on UNUSEDSIGNAL */

  // Two result bits per stage, each a trial subtraction
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer STEPS = (2 * stage + 1 < ROOT_W) ? 2 : 1;

      reg  [ REM_W-1:0] rem_in;
      reg  [ROOT_W-1:0] root_in;
      reg  [  IN_W-1:0] rest_in;
      reg  [ REM_W-1:0] rem_mid;
      reg  [ROOT_W-1:0] root_mid;
      reg  [  IN_W-1:0] rest_mid;
      reg  [ REM_W-1:0] rem_out;
      reg  [ROOT_W-1:0] root_out;
      reg  [  IN_W-1:0] rest_out;
      reg  [ REM_W-1:0] rem_q;
      reg  [ROOT_W-1:0] root_q;
      reg  [  IN_W-1:0] rest_q;
      wire              valid_in;

      // Select the stage input
      if (stage == 0) begin : g_first
        assign valid_in = in_valid;
        always @(*) begin
          rem_in  = {REM_W{1'b0}};
          root_in = {ROOT_W{1'b0}};
          rest_in = in_value;
        end
      end else begin : g_next
        assign valid_in = txd_sq_valid[stage-1];
        always @(*) begin
          rem_in  = txd_sq_rem[(stage-1)*REM_W+:REM_W];
          root_in = txd_sq_root[(stage-1)*ROOT_W+:ROOT_W];
          rest_in = txd_sq_rest[(stage-1)*IN_W+:IN_W];
        end
      end

      // Take the next two input bits and try the odd subtrahend
      always @(*) begin
        {rem_mid, root_mid, rest_mid} = isqrt_step(rem_in, root_in, rest_in);
        if (STEPS == 2) begin
          {rem_out, root_out, rest_out} = isqrt_step(rem_mid, root_mid, rest_mid);
        end else begin
          rem_out  = rem_mid;
          root_out = root_mid;
          rest_out = rest_mid;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) txd_sq_valid[stage] <= 1'b0;
        else txd_sq_valid[stage] <= valid_in && !flush;
      end

      always @(posedge clk) begin
        rem_q  <= rem_out;
        root_q <= root_out;
        rest_q <= rest_out;
      end

      assign txd_sq_rem[stage*REM_W+:REM_W] = rem_q;
      assign txd_sq_root[stage*ROOT_W+:ROOT_W] = root_q;
      assign txd_sq_rest[stage*IN_W+:IN_W] = rest_q;
    end
  endgenerate

  assign out_valid = txd_sq_valid[STAGES-1];
  assign out_root  = txd_sq_root[(STAGES-1)*ROOT_W+:ROOT_W];

  // One restoring step of the digit-by-digit root
  // The remainder never exceeds twice the root, so its top two bits are zero
  // at the input of a step.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [REM_W+ROOT_W+IN_W-1:0] isqrt_step;
    input [REM_W-1:0] rem;
    input [ROOT_W-1:0] root;
    input [IN_W-1:0] rest;
    reg [REM_W-1:0] rem_shift;
    reg [REM_W-1:0] trial;
    begin
      rem_shift = {rem[REM_W-3:0], rest[IN_W-1-:2]};
      trial = {{(REM_W - ROOT_W - 2) {1'b0}}, root, 2'b01};
      if (rem_shift >= trial) begin
        isqrt_step = {rem_shift - trial, root[ROOT_W-2:0], 1'b1, rest[IN_W-3:0], 2'b00};
      end else begin
        isqrt_step = {rem_shift, root[ROOT_W-2:0], 1'b0, rest[IN_W-3:0], 2'b00};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
