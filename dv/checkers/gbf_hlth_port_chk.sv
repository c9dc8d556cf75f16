// Channel health port checker

module gbf_hlth_port_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         part_valid_b,
    input wire         part_init_b,
    input wire         part_buf_b,
    input wire [  2:0] part_group_b,
    input wire [559:0] part_old_b,
    input wire         part_valid_c,
    input wire         part_buf_c,
    input wire [  2:0] part_group_c,
    input wire [559:0] part_word_c,
    input wire         main_valid_f,
    input wire [  2:0] main_group_f,
    input wire         fold_buf_f,
    input wire [559:0] part_rd_data_0,
    input wire [559:0] part_rd_data_1,
    input wire         window_bad,
    input wire         fold_busy,
    input wire         scan_en,
    input wire         host_grant
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Reference copy of the partial RAMs, written as the design writes them
  logic [559:0] written[2][8];

  always_ff @(posedge clk) begin
    if (part_valid_c) written[part_buf_c][part_group_c] <= part_word_c;
  end

  // The read-modify-write sees every earlier update of its word, including
  // the ones still on their way to the RAM
  wire          c_same = part_valid_c && part_buf_c == part_buf_b && part_group_c == part_group_b;
  wire  [559:0] latest = c_same ? part_word_c : written[part_buf_b][part_group_b];

  a_rmw_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   part_valid_b && !part_init_b |-> part_old_b == latest)
  else $error("gbf_hlth_port: read-modify-write used a stale partial word");
  c_rmw_forward_c :
  cover property (@(posedge clk) disable iff (!rst_n) part_valid_b && !part_init_b && c_same);

  // A fold reads the complete statistics of its frame
  wire [559:0] fold_data = fold_buf_f ? part_rd_data_1 : part_rd_data_0;

  a_fold_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   main_valid_f && !window_bad |-> fold_data == written[fold_buf_f][main_group_f])
  else $error("gbf_hlth_port: fold read a partial word before its last update");

  // The check and the host never meet a fold on the main RAM
  a_scan_no_fold :
  assert property (@(posedge clk) disable iff (!rst_n) scan_en |-> !fold_busy);
  a_host_no_fold :
  assert property (@(posedge clk) disable iff (!rst_n) host_grant |-> !fold_busy && !scan_en);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_hlth_port gbf_hlth_port_chk u_gbf_hlth_port_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .part_valid_b  (part_valid_b),
    .part_init_b   (part_init_b),
    .part_buf_b    (part_buf_b),
    .part_group_b  (part_group_b),
    .part_old_b    (part_old_b),
    .part_valid_c  (part_valid_c),
    .part_buf_c    (part_buf_c),
    .part_group_c  (part_group_c),
    .part_word_c   (part_word_c),
    .main_valid_f  (main_valid_f),
    .main_group_f  (main_addr_f[2:0]),
    .fold_buf_f    (fold_buf_f),
    .part_rd_data_0(part_rd_data[0]),
    .part_rd_data_1(part_rd_data[1]),
    .window_bad    (window_bad),
    .fold_busy     (fold_busy),
    .scan_en       (scan_en),
    .host_grant    (host_grant)
);
