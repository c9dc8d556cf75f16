// RAM error injection for the top-level testbench
`timescale 1ps / 1ps

// Errors are forced onto the write ports of the RAM wrappers, whose insides the testbench does
// not know, so ASSIGNIN is waived here. The paths are those of the 1x64 build, so only the 1x64
// rows define GBF_TB_INJECT. Every 1x64 test shares that build, and the taps wait for
// +ram_inject so that the other tests do not pay for them on every clock.
/* verilator lint_off ASSIGNIN */
module tb_ram_inject (
    input wire clk,
    input wire tx_trigger
);
  import tb_pkg::*;

`ifdef GBF_TB_INJECT

  bit enabled = $test$plusargs("ram_inject") != 0;

  // Table load to corrupt
  int table_armed = -1;
  int table_word = 0;
  int table_loads = 0;
  longint table_injected_cycle = -1;
  bit table_seen = 1'b0;

  // Table word loaded with a double-bit error that nothing may read
  int plant_armed = -1;
  int plant_word = 0;
  bit plant_stored = 1'b0;
  bit plant_read = 1'b0;

  // Table entry rewritten with a double-bit error once the next event starts
  int fetch_armed = -1;
  int fetch_word = 0;
  bit fetch_started = 1'b0;
  bit fetch_seen = 1'b0;

  // Attempt that the last trigger started
  attempt_t current;
  longint trigger_cycle = -1;

  initial begin
    current.valid = 1'b0;
    wait (enabled);
    forever begin
      @(posedge clk);
      if (tx_trigger === 1'b1 && armed.valid) begin
        current = armed;
        trigger_cycle = core_cycle;
      end
    end
  end

  task automatic arm_table(int table_id, int word);
    if (!enabled)
      error($sformatf("table %0d word %0d: RAM injection needs +ram_inject", table_id, word));
    table_armed = table_id;
    table_word = word;
    table_loads = 0;
    table_seen = 1'b0;
    $display("[%0d] inject: double-bit error in word %0d of table %0d at its next load", core_cycle,
             word, table_id);
  endtask

  task automatic plant_table(int table_id, int word);
    if (!enabled)
      error($sformatf("table %0d word %0d: RAM injection needs +ram_inject", table_id, word));
    plant_armed = table_id;
    plant_word = word;
    plant_stored = 1'b0;
    plant_read = 1'b0;
    $display("[%0d] inject: double-bit error in word %0d of table %0d at its next load, never read",
             core_cycle, word, table_id);
  endtask

  task automatic arm_fetch(int table_id, int word);
    if (!enabled)
      error($sformatf("table %0d word %0d: RAM injection needs +ram_inject", table_id, word));
    fetch_armed = table_id;
    fetch_word = word;
    fetch_started = 1'b0;
    fetch_seen = 1'b0;
    $display("[%0d] inject: word %0d of table %0d to be corrupted once the next event starts",
             core_cycle, word, table_id);
  endtask

  // Time the waiting table detections at the first read of the corrupted word
  function automatic void table_dbe_read(int table_id);
    foreach (detections[index]) begin
      if (detections[index].rec_type == 'h20 && detections[index].cycle < 0)
        detections[index].cycle = core_cycle;
    end
    $display("[%0d] inject: table %0d double-bit error read", core_cycle, table_id);
    on_table_abort();
  endfunction

  // Window banks: flip data bits 0 and 1 of the write of one sample index
  for (genvar bank = 0; bank < 64; bank++) begin : g_win
    initial begin
      longint seen_trigger;
      int writes;
      int fault;
      bit [23:0] good;
      bit [23:0] bad;
      bit watching;
      seen_trigger = -1;
      writes = 0;
      fault = -1;
      watching = 1'b0;
      wait (enabled);
      forever begin
        @(negedge clk);

        // Pick up a fault of this bank when its attempt starts
        if (trigger_cycle != seen_trigger) begin
          seen_trigger = trigger_cycle;
          writes = 0;
          fault = -1;
          foreach (win_faults[index]) begin
            if (!win_faults[index].done && win_faults[index].channel == bank && current.valid &&
                win_faults[index].volume == current.volume &&
                win_faults[index].pass == current.pass &&
                win_faults[index].event_index == current.event_index &&
                win_faults[index].attempt == current.attempt)
              fault = index;
          end
        end

        // Count the writes of the address and corrupt the one of the sample
        if (fault >= 0 &&
            tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.wr_en === 1'b1 &&
            int'(tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.wr_addr) ==
            win_faults[fault].sample % depth) begin
          if (writes == win_faults[fault].sample / depth) begin
            good = tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.wr_data;
            bad = good ^ 24'h3;
            force tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.wr_data = bad;
            $display("[%0d] inject: channel %0d sample %0d written as %06h instead of %06h",
                     core_cycle, bank, win_faults[fault].sample, bad, good);
            @(posedge clk);
            #1;
            release tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.wr_data;
            add_detection($sformatf("win_dbe_c%0d_s%0d", bank, win_faults[fault].sample), 'h11,
                          'h11, bank, win_faults[fault].nappe, -1, 1'b1);
            win_faults[fault].done = 1'b1;
            fault = -1;
            watching = 1'b1;
          end
          writes++;
        end

        // The first read that returns the corrupted word is the detection
        if (watching && tb_top.u_dut.u_win.g_port[0].u_port.g_bank[bank].u_bank.rd_data === bad) begin
          foreach (detections[index]) begin
            if (detections[index].rec_type == 'h11 && detections[index].index == bank &&
                detections[index].cycle < 0)
              detections[index].cycle = core_cycle;
          end
          watching = 1'b0;
        end
      end
    end
  end

  // Table RAMs: corrupt the stored code word of one load, and take the first rd_dbe as detection
  `define TB_TABLE_TAP(ID, PATH) \
    initial begin \
      bit [1:0] flipped; \
      wait (enabled); \
      forever begin \
        @(negedge clk); \
        if (table_armed == ID && PATH.ld_en === 1'b1) begin \
          if (table_loads == table_word) begin \
            flipped = ~PATH.u_ram.wr_data[1:0]; \
            force PATH.u_ram.wr_data[1:0] = flipped; \
            $display("[%0d] inject: table %0d word %0d stored with bits 1:0 flipped", core_cycle, \
                     ID, table_word); \
            @(posedge clk); \
            #1; \
            release PATH.u_ram.wr_data[1:0]; \
            table_injected_cycle = core_cycle; \
            add_detection($sformatf("table_dbe_t%0d_w%0d", ID, table_word), 'h20, 'h20, ID, \
                          table_word, -1, 1'b1); \
          end \
          table_loads++; \
        end \
        if (plant_armed == ID && PATH.ld_en === 1'b1 && int'(PATH.ld_addr) == plant_word) begin \
          flipped = ~PATH.u_ram.wr_data[1:0]; \
          force PATH.u_ram.wr_data[1:0] = flipped; \
          $display("[%0d] inject: table %0d word %0d stored with bits 1:0 flipped", core_cycle, \
                   ID, plant_word); \
          @(posedge clk); \
          #1; \
          release PATH.u_ram.wr_data[1:0]; \
          plant_stored = 1'b1; \
        end \
        if (plant_armed == ID && plant_stored && !plant_read && PATH.rd_valid === 1'b1 && \
            PATH.rd_dbe === 1'b1) begin \
          plant_read = 1'b1; \
          error($sformatf("table %0d word %0d, which no event names, was read", ID, plant_word)); \
        end \
        if (table_armed == ID && table_injected_cycle >= 0 && !table_seen && \
            PATH.rd_valid === 1'b1 && PATH.rd_dbe === 1'b1) begin \
          table_seen = 1'b1; \
          table_dbe_read(ID); \
        end \
      end \
    end

  for (genvar lane = 0; lane < 8; lane++) begin : g_apod
    `TB_TABLE_TAP(0, tb_top.u_dut.u_wgt.g_port[0].u_port.g_apod[lane].u_apod)
  end
  `TB_TABLE_TAP(1, tb_top.u_dut.u_wgt.g_port[0].u_port.u_tgc)
  for (genvar lane = 0; lane < 16; lane++) begin : g_ref
    `TB_TABLE_TAP(2, tb_top.u_dut.u_rxd.u_ref.g_lane[lane].u_lane)
  end
  `TB_TABLE_TAP(3, tb_top.u_dut.u_txd.u_tbl.u_origin)
  `TB_TABLE_TAP(4, tb_top.u_dut.u_txd.u_tbl.u_az)
  `TB_TABLE_TAP(5, tb_top.u_dut.u_txd.u_tbl.u_el)
  `TB_TABLE_TAP(6, tb_top.u_dut.u_seq.u_group)
  `TB_TABLE_TAP(7, tb_top.u_dut.u_seq.u_event)
  `undef TB_TABLE_TAP

  // Event table: replay the RAM write of one loaded entry with data bits 1:0 flipped, in the
  // first clock after the next trigger in which the RAM is idle. The loads are refused while
  // the engine runs, so this stands for a soft error in the stored word.
  `define TB_TABLE_FETCH_TAP(ID, PATH) \
    initial begin \
      var type(PATH.u_ram.wr_data) code; \
      var type(PATH.u_ram.addr) where; \
      bit captured; \
      bit due; \
      bit injected; \
      captured = 1'b0; \
      due = 1'b0; \
      injected = 1'b0; \
      wait (enabled); \
      forever begin \
        @(negedge clk); \
        if (fetch_armed == ID && PATH.ld_en === 1'b1 && int'(PATH.ld_addr) == fetch_word) begin \
          code = PATH.u_ram.wr_data; \
          where = PATH.u_ram.addr; \
          captured = 1'b1; \
        end \
        if (fetch_armed == ID && !fetch_started && tx_trigger === 1'b1) begin \
          fetch_started = 1'b1; \
          due = 1'b1; \
        end \
        if (due && PATH.ld_en !== 1'b1 && PATH.rd_en !== 1'b1) begin \
          due = 1'b0; \
          if (!captured) begin \
            error($sformatf("table %0d word %0d: not loaded since the injection was armed", ID, \
                            fetch_word)); \
          end else begin \
            code[1:0] = ~code[1:0]; \
            force PATH.u_ram.en = 1'b1; \
            force PATH.u_ram.we = 1'b1; \
            force PATH.u_ram.addr = where; \
            force PATH.u_ram.wr_data = code; \
            $display("[%0d] inject: table %0d word %0d rewritten with bits 1:0 flipped", \
                     core_cycle, ID, fetch_word); \
            @(posedge clk); \
            #1; \
            release PATH.u_ram.en; \
            release PATH.u_ram.we; \
            release PATH.u_ram.addr; \
            release PATH.u_ram.wr_data; \
            add_detection($sformatf("table_dbe_t%0d_w%0d_running", ID, fetch_word), 'h20, 'h20, \
                          ID, fetch_word, -1, 1'b1); \
            injected = 1'b1; \
          end \
        end \
        if (injected && !fetch_seen && PATH.rd_valid === 1'b1 && PATH.rd_dbe === 1'b1) begin \
          fetch_seen = 1'b1; \
          table_dbe_read(ID); \
        end \
      end \
    end

  `TB_TABLE_FETCH_TAP(7, tb_top.u_dut.u_seq.u_event)
  `undef TB_TABLE_FETCH_TAP

`else

  wire unused_ports = clk ^ tx_trigger;

  task automatic arm_table(int table_id, int word);
    error($sformatf("table %0d word %0d: RAM injection needs a build with GBF_TB_INJECT", table_id,
                    word));
  endtask

  task automatic plant_table(int table_id, int word);
    error($sformatf("table %0d word %0d: RAM injection needs a build with GBF_TB_INJECT", table_id,
                    word));
  endtask

  task automatic arm_fetch(int table_id, int word);
    error($sformatf("table %0d word %0d: RAM injection needs a build with GBF_TB_INJECT", table_id,
                    word));
  endtask

`endif

endmodule
/* verilator lint_on ASSIGNIN */
