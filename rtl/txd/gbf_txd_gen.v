// Transmit delay generator
`include "gbf_build.vh"

module gbf_txd_gen (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          evt_start,
    input  wire                          evt_abort,
    input  wire [     `GBF_ORIGIN_W-1:0] evt_origin,
    input  wire [      `GBF_ANGLE_W-1:0] evt_az0,
    input  wire [      `GBF_ANGLE_W-1:0] evt_el0,
    input  wire [       `GBF_LINE_W-1:0] evt_width,
    input  wire [       `GBF_LINE_W-1:0] evt_height,
    input  wire [      `GBF_LINES_W-1:0] cfg_lines,
    input  wire [     `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [     `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [`GBF_RADIUS_STEP_W-1:0] cfg_dr,
    input  wire [      `GBF_PITCH_W-1:0] cfg_pitch,
    input  wire                          gen_credit,
    output wire                          gen_take,
    output wire                          org_rd_en,
    output wire [`GBF_ORIGIN_ADDR_W-1:0] org_rd_addr,
    input  wire                          org_rd_valid,
    input  wire [`GBF_ORIGIN_WORD_W-1:0] org_rd_data,
    output wire                          line_rd_en,
    output wire [      `GBF_ANGLE_W-1:0] az_rd_addr,
    output wire [      `GBF_ANGLE_W-1:0] el_rd_addr,
    input  wire [ `GBF_ANGLE_WORD_W-1:0] az_rd_data,
    input  wire [ `GBF_ANGLE_WORD_W-1:0] el_rd_data,
    output reg                           setup_done,
    output reg  [        `GBF_LO0_W-1:0] setup_lo0,
    output wire                          pt_valid,
    output wire [         `GBF_Q4_W-1:0] pt_tx,
    output wire [      `GBF_STEER_W-1:0] pt_kt,
    output wire [      `GBF_STEER_W-1:0] pt_kp
);

  localparam integer COORD_W = 18;
  localparam integer TRIG_W = 16;
  localparam integer D2_W = 38;
  localparam integer ROOT_W = D2_W / 2;
  localparam integer ROOT_STAGES = (ROOT_W + 1) / 2;

  // Event setup
  reg         [               5:0] txd_org_index;
  reg                              txd_org_busy;
  reg         [               1:0] txd_org_count;
  reg                              txd_org_armed;
  reg         [               1:0] txd_org_ret;
  reg signed  [       COORD_W-1:0] txd_ox;
  reg signed  [       COORD_W-1:0] txd_oy;
  reg signed  [       COORD_W-1:0] txd_oz;
  reg signed  [       COORD_W-1:0] txd_st;
  reg                              txd_sq_valid;
  reg         [              34:0] txd_sq;
  reg         [              35:0] txd_o2;
  wire signed [       COORD_W-1:0] txd_org_coord;
  // A square is never negative, so its sign bit is not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [              35:0] txd_org_square;
  /* verilator lint_on UNUSEDSIGNAL */

  // Point counters
  reg                              txd_gen_active;
  reg         [               9:0] txd_gen_nappe;
  reg         [               7:0] txd_gen_line;
  reg         [               6:0] txd_gen_col;
  reg         [               6:0] txd_gen_row;
  reg         [ `GBF_RADIUS_W-1:0] txd_gen_r;
  reg         [               5:0] txd_gen_az0;
  reg         [               5:0] txd_gen_el0;
  reg         [               6:0] txd_gen_width;
  reg         [               6:0] txd_gen_height;
  wire                             txd_gen_line_end;
  wire                             txd_gen_col_end;

  // Geometry pipeline
  reg                              txd_v_s1;
  reg                              txd_v_s2;
  reg                              txd_v_s3;
  reg                              txd_v_s4;
  reg                              txd_v_s5;
  reg                              txd_v_s6;
  reg                              txd_v_s7;
  reg                              txd_v_s8;
  reg                              txd_v_s9;
  reg                              txd_v_s10;
  reg                              txd_v_s21;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s1;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s2;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s3;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s4;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s5;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s6;
  reg         [ `GBF_RADIUS_W-1:0] txd_r_s7;
  reg signed  [              31:0] txd_ctsp_s3;
  reg signed  [              31:0] txd_ctcp_s3;
  reg signed  [              32:0] txd_pst_s3;
  reg signed  [        TRIG_W-1:0] txd_ux_s3;
  reg signed  [        TRIG_W-1:0] txd_ux_s4;
  reg signed  [              17:0] txd_uy_s4;
  reg signed  [              17:0] txd_uz_s4;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s4;
  reg signed  [              33:0] txd_pox_s5;
  reg signed  [              35:0] txd_poy_s5;
  reg signed  [              35:0] txd_poz_s5;
  reg signed  [              34:0] txd_puy_s5;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s5;
  reg signed  [              36:0] txd_sxy_s6;
  reg signed  [              35:0] txd_poz_s6;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s6;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s6;
  reg signed  [              23:0] txd_ou_s7;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s7;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s7;
  reg         [              27:0] txd_rou_lo_s8;
  reg signed  [              28:0] txd_rou_hi_s8;
  reg         [              31:0] txd_rr_s8;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s8;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s8;
  reg signed  [              33:0] txd_near_s9;
  reg signed  [              42:0] txd_far_s9;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s9;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s9;
  reg         [          D2_W-1:0] txd_d2_s10;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s10;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s10;
  reg signed  [     `GBF_Q4_W-1:0] txd_tx_s21;
  reg signed  [  `GBF_STEER_W-1:0] txd_kt_s21;
  reg signed  [  `GBF_STEER_W-1:0] txd_kp_s21;
  reg         [16*ROOT_STAGES-1:0] txd_kt_pipe;
  reg         [16*ROOT_STAGES-1:0] txd_kp_pipe;
  wire signed [        TRIG_W-1:0] txd_sin_theta;
  wire signed [        TRIG_W-1:0] txd_cos_theta;
  wire signed [        TRIG_W-1:0] txd_sin_phi;
  wire signed [        TRIG_W-1:0] txd_cos_phi;
  wire signed [              16:0] txd_pitch;
  wire signed [              32:0] txd_kt_round;
  wire signed [              34:0] txd_kp_round;

  // The rounded sums drop their fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [              31:0] txd_uy_round;
  wire signed [              31:0] txd_uz_round;
  wire signed [              37:0] txd_ou_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [              42:0] txd_d2_signed;
  wire                             txd_root_valid;
  wire        [        ROOT_W-1:0] txd_root;
  wire signed [              20:0] txd_tx_full;
  wire                             txd_flush;

  assign txd_flush   = evt_start || evt_abort;

  // Read the four words of the event's origin
  assign org_rd_en   = txd_org_busy;
  assign org_rd_addr = {txd_org_index, txd_org_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_org_index <= 6'd0;
      txd_org_busy  <= 1'b0;
      txd_org_count <= 2'd0;
      txd_org_armed <= 1'b0;
      txd_org_ret   <= 2'd0;
    end else if (evt_start) begin
      txd_org_index <= evt_origin;
      txd_org_busy  <= 1'b1;
      txd_org_count <= 2'd0;
      txd_org_armed <= 1'b1;
      txd_org_ret   <= 2'd0;
    end else if (evt_abort) begin
      txd_org_busy  <= 1'b0;
      txd_org_armed <= 1'b0;
    end else begin
      if (txd_org_busy) begin
        txd_org_count <= txd_org_count + 2'd1;
        if (txd_org_count == 2'd3) txd_org_busy <= 1'b0;
      end
      if (txd_org_armed && org_rd_valid) begin
        txd_org_ret <= txd_org_ret + 2'd1;
        if (txd_org_ret == 2'd3) txd_org_armed <= 1'b0;
      end
    end
  end

  // Keep the coordinates and square them as they arrive
  assign txd_org_coord  = org_rd_data[COORD_W-1:0];
  assign txd_org_square = txd_org_coord * txd_org_coord;

  always @(posedge clk) begin
    if (org_rd_valid) begin
      case (txd_org_ret)
        2'd0: txd_ox <= txd_org_coord;
        2'd1: txd_oy <= txd_org_coord;
        2'd2: txd_oz <= txd_org_coord;
        default: begin
          txd_st    <= txd_org_coord;
          setup_lo0 <= org_rd_data[30:18];
        end
      endcase
    end
    txd_sq <= txd_org_square[34:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_sq_valid <= 1'b0;
      txd_o2       <= 36'd0;
      setup_done   <= 1'b0;
    end else begin
      txd_sq_valid <= txd_org_armed && org_rd_valid && txd_org_ret != 2'd3 && !txd_flush;
      setup_done   <= txd_org_armed && org_rd_valid && txd_org_ret == 2'd3 && !txd_flush;
      if (evt_start) txd_o2 <= 36'd0;
      else if (txd_sq_valid) txd_o2 <= txd_o2 + {1'b0, txd_sq};
    end
  end

  // Walk the focal points nappe by nappe, line by line
  assign gen_take         = txd_gen_active && gen_credit;
  assign txd_gen_line_end = txd_gen_line == cfg_lines - 8'd1;
  assign txd_gen_col_end  = txd_gen_col == txd_gen_width - 7'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_gen_active <= 1'b0;
      txd_gen_nappe  <= 10'd0;
      txd_gen_line   <= 8'd0;
      txd_gen_col    <= 7'd0;
      txd_gen_row    <= 7'd0;
      txd_gen_r      <= 16'd0;
      txd_gen_az0    <= 6'd0;
      txd_gen_el0    <= 6'd0;
      txd_gen_width  <= 7'd0;
      txd_gen_height <= 7'd0;
    end else if (txd_flush) begin
      txd_gen_active <= 1'b0;
      if (evt_start) begin
        txd_gen_nappe  <= 10'd0;
        txd_gen_line   <= 8'd0;
        txd_gen_col    <= 7'd0;
        txd_gen_row    <= 7'd0;
        txd_gen_r      <= cfg_r0;
        txd_gen_az0    <= evt_az0;
        txd_gen_el0    <= evt_el0;
        txd_gen_width  <= evt_width;
        txd_gen_height <= evt_height;
      end
    end else if (setup_done) begin
      txd_gen_active <= 1'b1;
    end else if (gen_take) begin
      if (txd_gen_line_end) begin
        txd_gen_line <= 8'd0;
        txd_gen_col <= 7'd0;
        txd_gen_row <= 7'd0;
        txd_gen_nappe <= txd_gen_nappe + 10'd1;
        txd_gen_r <= txd_gen_r + {4'd0, cfg_dr};
        if (txd_gen_nappe == cfg_nappes - 10'd1) txd_gen_active <= 1'b0;
      end else begin
        txd_gen_line <= txd_gen_line + 8'd1;
        if (txd_gen_col_end) begin
          txd_gen_col <= 7'd0;
          txd_gen_row <= (txd_gen_row == txd_gen_height - 7'd1) ? 7'd0 : txd_gen_row + 7'd1;
        end else begin
          txd_gen_col <= txd_gen_col + 7'd1;
        end
      end
    end
  end

  // Read the line's angles
  assign line_rd_en = gen_take;
  assign az_rd_addr = txd_gen_az0 + txd_gen_col[5:0];
  assign el_rd_addr = txd_gen_el0 + txd_gen_row[5:0];

  // Valid flags of the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_v_s1  <= 1'b0;
      txd_v_s2  <= 1'b0;
      txd_v_s3  <= 1'b0;
      txd_v_s4  <= 1'b0;
      txd_v_s5  <= 1'b0;
      txd_v_s6  <= 1'b0;
      txd_v_s7  <= 1'b0;
      txd_v_s8  <= 1'b0;
      txd_v_s9  <= 1'b0;
      txd_v_s10 <= 1'b0;
      txd_v_s21 <= 1'b0;
    end else begin
      txd_v_s1  <= gen_take && !txd_flush;
      txd_v_s2  <= txd_v_s1 && !txd_flush;
      txd_v_s3  <= txd_v_s2 && !txd_flush;
      txd_v_s4  <= txd_v_s3 && !txd_flush;
      txd_v_s5  <= txd_v_s4 && !txd_flush;
      txd_v_s6  <= txd_v_s5 && !txd_flush;
      txd_v_s7  <= txd_v_s6 && !txd_flush;
      txd_v_s8  <= txd_v_s7 && !txd_flush;
      txd_v_s9  <= txd_v_s8 && !txd_flush;
      txd_v_s10 <= txd_v_s9 && !txd_flush;
      txd_v_s21 <= txd_root_valid && !txd_flush;
    end
  end

  // Table read stages
  always @(posedge clk) begin
    txd_r_s1 <= txd_gen_r;
    txd_r_s2 <= txd_r_s1;
  end

  // Direction products and the azimuth steering term
  assign txd_sin_theta = az_rd_data[15:0];
  assign txd_cos_theta = az_rd_data[31:16];
  assign txd_sin_phi   = el_rd_data[15:0];
  assign txd_cos_phi   = el_rd_data[31:16];
  assign txd_pitch     = {1'b0, cfg_pitch};

  always @(posedge clk) begin
    txd_ctsp_s3 <= txd_cos_theta * txd_sin_phi;
    txd_ctcp_s3 <= txd_cos_theta * txd_cos_phi;
    txd_pst_s3  <= txd_pitch * txd_sin_theta;
    txd_ux_s3   <= txd_sin_theta;
    txd_r_s3    <= txd_r_s2;
  end

  // Round uy, uz and kt
  assign txd_uy_round = txd_ctsp_s3 + 32'sd8192;
  assign txd_uz_round = txd_ctcp_s3 + 32'sd8192;
  assign txd_kt_round = txd_pst_s3 + 33'sd16384;

  always @(posedge clk) begin
    txd_uy_s4 <= txd_uy_round[31:14];
    txd_uz_s4 <= txd_uz_round[31:14];
    txd_kt_s4 <= sat16_33(txd_kt_round >>> 15);
    txd_ux_s4 <= txd_ux_s3;
    txd_r_s4  <= txd_r_s3;
  end

  // Origin projections and the elevation steering term
  always @(posedge clk) begin
    txd_pox_s5 <= txd_ox * txd_ux_s4;
    txd_poy_s5 <= txd_oy * txd_uy_s4;
    txd_poz_s5 <= txd_oz * txd_uz_s4;
    txd_puy_s5 <= txd_pitch * txd_uy_s4;
    txd_kt_s5  <= txd_kt_s4;
    txd_r_s5   <= txd_r_s4;
  end

  assign txd_kp_round = txd_puy_s5 + 35'sd16384;

  always @(posedge clk) begin
    txd_sxy_s6 <= {{3{txd_pox_s5[33]}}, txd_pox_s5} + {txd_poy_s5[35], txd_poy_s5};
    txd_poz_s6 <= txd_poz_s5;
    txd_kp_s6  <= sat16_35(txd_kp_round >>> 15);
    txd_kt_s6  <= txd_kt_s5;
    txd_r_s6   <= txd_r_s5;
  end

  // Projection of the origin on the line, Q.4
  assign txd_ou_round = {txd_sxy_s6[36], txd_sxy_s6} + {{2{txd_poz_s6[35]}}, txd_poz_s6} + 38'sd8192;

  always @(posedge clk) begin
    txd_ou_s7 <= txd_ou_round[37:14];
    txd_kt_s7 <= txd_kt_s6;
    txd_kp_s7 <= txd_kp_s6;
    txd_r_s7  <= txd_r_s6;
  end

  // Radius products, split to keep each multiply near 16 bits
  always @(posedge clk) begin
    txd_rou_lo_s8 <= txd_r_s7 * txd_ou_s7[11:0];
    txd_rou_hi_s8 <= $signed({1'b0, txd_r_s7}) * $signed(txd_ou_s7[23:12]);
    txd_rr_s8     <= txd_r_s7 * txd_r_s7;
    txd_kt_s8     <= txd_kt_s7;
    txd_kp_s8     <= txd_kp_s7;
  end

  // Distance squared, Q.8, one long addition per stage
  always @(posedge clk) begin
    txd_near_s9 <= $signed({2'b00, txd_rr_s8}) - $signed({5'd0, txd_rou_lo_s8, 1'b0});
    txd_far_s9  <= $signed({7'd0, txd_o2}) - $signed({txd_rou_hi_s8[28], txd_rou_hi_s8, 13'd0});
    txd_kt_s9   <= txd_kt_s8;
    txd_kp_s9   <= txd_kp_s8;
  end

  assign txd_d2_signed = {{9{txd_near_s9[33]}}, txd_near_s9} + txd_far_s9;

  always @(posedge clk) begin
    if (txd_d2_signed < 0) txd_d2_s10 <= {D2_W{1'b0}};
    else if (txd_d2_signed[42:D2_W] != 5'd0) txd_d2_s10 <= {D2_W{1'b1}};
    else txd_d2_s10 <= txd_d2_signed[D2_W-1:0];
    txd_kt_s10 <= txd_kt_s9;
    txd_kp_s10 <= txd_kp_s9;
  end

  // Square root, Q.4
  gbf_txd_isqrt #(
      .IN_W(D2_W)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (txd_flush),
      .in_valid (txd_v_s10),
      .in_value (txd_d2_s10),
      .out_valid(txd_root_valid),
      .out_root (txd_root)
  );

  // Carry the steering terms past the root
  always @(posedge clk) begin
    txd_kt_pipe <= {txd_kt_pipe[16*ROOT_STAGES-17:0], txd_kt_s10};
    txd_kp_pipe <= {txd_kp_pipe[16*ROOT_STAGES-17:0], txd_kp_s10};
  end

  // Subtract the start offset
  assign txd_tx_full = $signed({2'b00, txd_root}) - {{3{txd_st[17]}}, txd_st};

  always @(posedge clk) begin
    txd_tx_s21 <= sat18_21(txd_tx_full);
    txd_kt_s21 <= txd_kt_pipe[16*ROOT_STAGES-1-:16];
    txd_kp_s21 <= txd_kp_pipe[16*ROOT_STAGES-1-:16];
  end

  assign pt_valid = txd_v_s21;
  assign pt_tx    = txd_tx_s21;
  assign pt_kt    = txd_kt_s21;
  assign pt_kp    = txd_kp_s21;

  // Saturate to 16 bits
  function automatic [15:0] sat16_33;
    input signed [32:0] value;
    begin
      if (value > 33'sd32767) sat16_33 = 16'h7fff;
      else if (value < -33'sd32768) sat16_33 = 16'h8000;
      else sat16_33 = value[15:0];
    end
  endfunction

  function automatic [15:0] sat16_35;
    input signed [34:0] value;
    begin
      if (value > 35'sd32767) sat16_35 = 16'h7fff;
      else if (value < -35'sd32768) sat16_35 = 16'h8000;
      else sat16_35 = value[15:0];
    end
  endfunction

  // Saturate to 18 bits
  function automatic [17:0] sat18_21;
    input signed [20:0] value;
    begin
      if (value > 21'sd131071) sat18_21 = 18'h1ffff;
      else if (value < -21'sd131072) sat18_21 = 18'h20000;
      else sat18_21 = value[17:0];
    end
  endfunction

endmodule
