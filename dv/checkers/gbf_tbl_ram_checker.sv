// Table RAM checker

module gbf_tbl_ram_checker #(
    parameter DEPTH = 512
) (
    input clk,
    input rst_n,
    input ld_en,
    input [$clog2(DEPTH)-1:0] ld_addr,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr,
    input rd_valid,
    input rd_sbe,
    input rd_dbe,
    input wb_done,
    input wb_pending,
    input [$clog2(DEPTH)-1:0] wb_addr
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Result two clocks after the read
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ##2 rd_valid)
  else $error("gbf_tbl_ram: read without a result two clocks later");

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(rd_en, 2))
  else $error("gbf_tbl_ram: result without a read two clocks earlier");

  // One error class per result
  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_sbe && rd_dbe))
  else $error("gbf_tbl_ram: sbe and dbe both set");

  // Write-back in an idle clock or in a read of the held word
  a_writeback_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done |-> $past(
      wb_pending && !ld_en && (!rd_en || rd_addr == wb_addr)
  ))
  else $error("gbf_tbl_ram: write-back outside an idle clock or a read of its word");

  a_writeback_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_pending && !ld_en && (!rd_en || rd_addr == wb_addr) |=> wb_done && !wb_pending)
  else $error("gbf_tbl_ram: idle clock or read of the word left the write-back pending");

  // A read of the held word returns it corrected without a flag
  a_writeback_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_pending && !ld_en && rd_en && rd_addr == wb_addr |-> ##2 !rd_sbe && !rd_dbe)
  else $error("gbf_tbl_ram: read of the held word reported an error");

  // A load to the held address cancels it
  a_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_pending && ld_en && ld_addr == wb_addr |=> !wb_pending)
  else $error("gbf_tbl_ram: load to address %0d left the write-back pending", wb_addr);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_tbl_ram gbf_tbl_ram_checker #(
    .DEPTH(DEPTH)
) u_gbf_tbl_ram_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ld_en(ld_en),
    .ld_addr(ld_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_valid(rd_valid),
    .rd_sbe(rd_sbe),
    .rd_dbe(rd_dbe),
    .wb_done(wb_done),
    .wb_pending(wb_pending),
    .wb_addr(wb_addr)
);
