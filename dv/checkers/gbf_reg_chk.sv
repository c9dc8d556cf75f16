// Register file checker

module gbf_reg_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq,
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic        seq_swap,
    input logic        reg_commit,
    input logic        commit_set,
    input logic        tbl_ld_en,
    input logic        seq_running,
    input logic        lnk_rec_valid,
    input logic        lnk_rec_ready,
    input logic [43:0] lnk_rec_data,
    input logic        win_rec_valid,
    input logic        win_rec_ready,
    input logic [43:0] win_rec_data,
    input logic        das_rec_valid,
    input logic        das_rec_ready,
    input logic [43:0] das_rec_data,
    input logic        cmp_rec_valid,
    input logic        cmp_rec_ready,
    input logic [43:0] cmp_rec_data,
    input logic        seq_rec_valid,
    input logic        seq_rec_ready,
    input logic [43:0] seq_rec_data,
    input logic        hlth_rec_valid,
    input logic        hlth_rec_ready,
    input logic        crc_rec_valid,
    input logic        crc_rec_take,
    input logic        dbe_rec_take,
    input logic        record_push,
    input logic [ 5:0] fault_count
);

  // Clocks that an offered record may wait before its grant, not counting
  // the clocks that serve table double-bit records
  localparam int LNK_WAIT_MAX = 1;
  localparam int OTHER_WAIT_MAX = 11;
  localparam int DBE_BURST_MAX = 8;
  localparam int SOURCES = 7;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Mark when the flops have taken the reset, at its falling edge or at its
  // first clock. A reset net that is low from time zero shows no falling edge,
  // so the flops keep their random start values until that clock.
  bit reset_taken;
  initial begin
    reset_taken = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n && $time > 0) reset_taken <= 1'b1;
    end
  end

  // Nothing is accepted or offered while in reset, from its first clock
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_taken |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !tbl_ld_en)
  else $error("gbf_reg: host port or table load active in reset");

  // Host side: valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave side: valid held until ready, payload stable
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_r_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // Count accepted requests against responses, one outstanding of each
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + int'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + int'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + int'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_count - b_count <= 1 && w_count - b_count <= 1 && aw_count >= b_count &&
                   w_count >= b_count);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1 && ar_count >= r_count);
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> aw_count > b_count && w_count > b_count);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count > r_count);

  // Tables load only while stopped
  a_load_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ld_en |-> !$past(seq_running));

  // The copy clears the commit flag unless it is written in that clock
  a_commit_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap |=> !reg_commit || $past(
      commit_set
  ));

  // The interrupt follows status and enable by one clock
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == ($past(
      irq_status & irq_enable
  ) != 5'd0));

  // The queue never holds more than its depth
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) fault_count <= 6'd32);

  // Record sources hold their offer until it is taken
  a_lnk_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lnk_rec_valid && !lnk_rec_ready |=> lnk_rec_valid && $stable(
      lnk_rec_data
  ));
  a_win_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   win_rec_valid && !win_rec_ready |=> win_rec_valid && $stable(
      win_rec_data
  ));
  a_das_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   das_rec_valid && !das_rec_ready |=> das_rec_valid && $stable(
      das_rec_data
  ));
  a_cmp_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_rec_valid && !cmp_rec_ready |=> cmp_rec_valid && $stable(
      cmp_rec_data
  ));
  a_ready_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!lnk_rec_ready || lnk_rec_valid) && (!win_rec_ready || win_rec_valid) &&
                   (!das_rec_ready || das_rec_valid) && (!cmp_rec_ready || cmp_rec_valid));

  a_seq_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_rec_valid && !seq_rec_ready |=> seq_rec_valid && $stable(
      seq_rec_data
  ));

  // Count how long each offer has waited for its grant
  logic [SOURCES-1:0] offer_valid;
  logic [SOURCES-1:0] offer_take;
  int offer_wait[SOURCES];
  int dbe_run;

  assign offer_valid = {
    hlth_rec_valid, crc_rec_valid, cmp_rec_valid, seq_rec_valid, das_rec_valid, win_rec_valid, lnk_rec_valid
  };
  assign offer_take = {
    hlth_rec_ready, crc_rec_take, cmp_rec_ready, seq_rec_ready, das_rec_ready, win_rec_ready, lnk_rec_ready
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < SOURCES; source++) offer_wait[source] <= 0;
      dbe_run <= 0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (!offer_valid[source] || offer_take[source]) offer_wait[source] <= 0;
        else if (!dbe_rec_take) offer_wait[source] <= offer_wait[source] + 1;
      end
      dbe_run <= dbe_rec_take ? dbe_run + 1 : 0;
    end
  end

  // Offer to grant within the bound of each source, so that the record is
  // queued, or dropped on a full queue and counted, in the next clock
  a_lnk_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) offer_wait[0] <= LNK_WAIT_MAX)
  else $error("gbf_reg: link record waited %0d clocks for its grant", offer_wait[0]);

  a_other_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   offer_wait[1] <= OTHER_WAIT_MAX && offer_wait[2] <= OTHER_WAIT_MAX &&
                   offer_wait[3] <= OTHER_WAIT_MAX && offer_wait[4] <= OTHER_WAIT_MAX &&
                   offer_wait[5] <= OTHER_WAIT_MAX && offer_wait[6] <= OTHER_WAIT_MAX)
  else $error("gbf_reg: a record waited more than %0d clocks for its grant", OTHER_WAIT_MAX);

  a_dbe_burst :
  assert property (@(posedge clk) disable iff (!rst_n) dbe_run <= DBE_BURST_MAX)
  else $error("gbf_reg: more than %0d table double-bit records in a row", DBE_BURST_MAX);

  // Every grant reaches the queue in the next clock
  a_grant_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (offer_valid & offer_take) != '0 || dbe_rec_take |=> record_push)
  else $error("gbf_reg: a granted record did not reach the queue");

  // A host request in the first clock after a core reset
  cp_core_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (s_axil_awvalid || s_axil_arvalid));

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Fault queue checker
// Kept in the unit's checker file, so that the file lists stay the same
/* verilator lint_off DECLFILENAME */
module gbf_reg_fault_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] grant,
    input logic [ 7:0] request,
    input logic        push_s1,
    input logic        push_go,
    input logic        drop_go,
    input logic        pop_go,
    input logic [ 4:0] wr_ptr,
    input logic [ 4:0] rd_ptr,
    input logic [ 5:0] count,
    input logic        clear_lost,
    input logic [15:0] lost,
    input logic        dropped,
    input logic        crc_lost,
    input logic [31:0] own_lost,
    input logic [ 7:0] dbe_seen,
    input logic [ 7:0] dbe_rearm
);

  localparam logic [5:0] DEPTH = 6'd32;
  localparam logic [15:0] LOST_MAX = 16'hFFFF;
  localparam logic [31:0] OWN_LOST_MAX = 32'hFFFF_FFFF;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Every grant reaches the queue stage, where it is queued or dropped
  a_fault_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (grant & (grant - 8'd1)) == 8'd0 && (grant & ~request) == 8'd0)
  else $error("gbf_reg_fault: grants %b for requests %b", grant, request);

  a_fault_grant_stage :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 push_s1 == $past(grant != 8'd0))
  else $error("gbf_reg_fault: granted record lost before the queue");

  a_fault_push_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_s1 == (push_go || drop_go) && !(push_go && drop_go))
  else $error("gbf_reg_fault: record both queued and dropped, or neither");

  // A dropped record adds one to the loss count, saturating, after a clear
  a_fault_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 lost == ($past(clear_lost) ? {15'd0, $past(drop_go)} :
                   ($past(drop_go) && $past(lost) != LOST_MAX) ? $past(lost) + 16'd1 : $past(lost)))
  else $error("gbf_reg_fault: loss count %0d after %0d", lost, $past(lost));

  a_fault_dropped_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dropped == $past(drop_go));

  a_fault_own_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 own_lost == (($past(crc_lost) && $past(own_lost) != OWN_LOST_MAX) ?
                   $past(own_lost) + 32'd1 : $past(own_lost)))
  else $error("gbf_reg_fault: own loss count %0d after %0d", own_lost, $past(own_lost));

  // Queued records leave in order: the pointers bound exactly the records
  // held, a pop only of a record held and a push only into a free entry
  a_fault_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr - rd_ptr == count[4:0] && count <= DEPTH)
  else $error("gbf_reg_fault: pointers %0d and %0d for %0d records", wr_ptr, rd_ptr, count);

  a_fault_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_go |-> count != 6'd0);

  a_fault_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) push_go |-> count != DEPTH || pop_go)
  else $error("gbf_reg_fault: record written over one not yet read");

  // Each source waits while every other source waits. A table double-bit
  // record is always granted first, so it waits for none.
  cp_fault_wait_lnk :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[0]);

  cp_fault_wait_win :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[1]);

  cp_fault_wait_das :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[2]);

  cp_fault_wait_seq :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[3]);

  cp_fault_wait_cmp :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[4]);

  cp_fault_wait_crc :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[5]);

  cp_fault_wait_hlth :
  cover property (@(posedge clk) disable iff (!rst_n) request[6:0] == 7'h7F && !grant[6]);

  cp_fault_all_requests : cover property (@(posedge clk) disable iff (!rst_n) request == 8'hFF);

  // Full queue, and a table reload after a double-bit error
  cp_fault_full_drop : cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH && drop_go);

  cp_reg_reload_after_dbe :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (dbe_seen & dbe_rearm) != 8'd0 && dbe_rearm != 8'hFF);

  /* verilator lint_on SYNCASYNCNET */

endmodule
