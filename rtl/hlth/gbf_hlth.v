// Channel health
`include "gbf_build.vh"

module gbf_hlth (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    seq_evt_start,
    input  wire                                    seq_evt_active,
    input  wire                                    seq_evt_abort,
    input  wire [               `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [             `GBF_HLTH_CFG_W-1:0] cfg_hlth,
    input  wire [                  `GBF_PORTS-1:0] lnk_wr_valid,
    input  wire [       `GBF_PORTS*`GBF_IDX_W-1:0] lnk_wr_index,
    input  wire [`GBF_PORTS*`GBF_WORD_GROUP_W-1:0] lnk_wr_group,
    input  wire [       `GBF_PORTS*`GBF_LNK_W-1:0] lnk_wr_data,
    input  wire [                  `GBF_PORTS-1:0] lnk_slot_valid,
    input  wire [                  `GBF_PORTS-1:0] lnk_slot_erase,
    input  wire [      `GBF_PORTS*`GBF_SLOT_W-1:0] lnk_slot_index,
    input  wire                                    hlth_wr,
    input  wire [            `GBF_AXIL_ADDR_W-1:0] hlth_wr_addr,
    input  wire [            `GBF_AXIL_DATA_W-1:0] hlth_wr_data,
    input  wire [            `GBF_AXIL_DATA_W-1:0] hlth_wr_mask,
    input  wire [            `GBF_AXIL_ADDR_W-1:0] hlth_rd_addr,
    output reg  [            `GBF_AXIL_DATA_W-1:0] hlth_rd_value,
    output wire                                    hlth_rec_valid,
    input  wire                                    hlth_rec_ready,
    output wire [                  `GBF_REC_W-1:0] hlth_rec_data,
    output wire [            `GBF_HLTH_LOST_W-1:0] hlth_rec_lost,
    output wire [                   `GBF_N_CH-1:0] hlth_mask
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer P = GBF_PORTS;
  localparam integer NCH = GBF_N_CH;
  localparam integer LANES = GBF_SMP_PER_WORD;
  localparam integer RW = GBF_HLTH_REASONS;
  localparam integer MW = GBF_HS_W;
  localparam integer X_W = GBF_RAW_W;
  localparam integer PAIRS = (P + 1) / 2;
  localparam integer PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam integer GROUP_W = `GBF_WORD_GROUP_W;
  localparam integer LANE_W = `GBF_LANE_W;
  localparam integer SCAN_W = PAIR_W + GROUP_W;
  localparam integer SCAN_STEPS = PAIRS * GBF_GROUPS;
  localparam [SCAN_W-1:0] SCAN_LAST = SCAN_STEPS[SCAN_W-1:0] - 1'b1;
  localparam integer WORDS = NCH / LANES;
  localparam integer DATA_W = `GBF_AXIL_DATA_W;
  localparam integer ADDR_W = `GBF_AXIL_ADDR_W;
  localparam integer MASK_WORDS = NCH / DATA_W;
  localparam integer MASK_WORD_LSB = 2;
  localparam integer MASK_WORD_W = 5;
  localparam integer MASK_PAGE_LSB = MASK_WORD_LSB + MASK_WORD_W;
  localparam [MASK_WORD_W:0] MASK_LIMIT = MASK_WORDS[MASK_WORD_W:0];
  localparam integer SEL_PORT_W = `GBF_LINK_SEL_W;
  localparam integer SEL_W = SEL_PORT_W + GROUP_W + LANE_W;
  localparam [SEL_W:0] CHANNELS = NCH[SEL_W:0];
  localparam integer DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN = 16;
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam integer LOST_W = 16;
  localparam integer WORD_W = GBF_REC_INDEX_W;
  localparam [WORD_W-1:0] PAIR_STEP = GBF_GROUPS[WORD_W-1:0];
  localparam integer FAIL_BITS_W = $clog2(2 * LANES + 1);
  localparam integer FAILURES_W = 11;
  localparam integer CLEAN_W = 16;
  localparam [GBF_HC_K_W-1:0] K_MIN = 4;
  localparam [GBF_HC_K_W-1:0] K_MAX = 13;
  localparam [`GBF_SLOTS_W-1:0] SLOTS_ONE = 1;

  integer port;
  integer word;

  // Window and limits of the working set
  wire [GBF_HC_K_W-1:0] cfg_k = cfg_hlth[GBF_HC_K_LSB+:GBF_HC_K_W];
  wire [GBF_HC_K_W-1:0] win_k = (cfg_k < K_MIN) ? K_MIN : (cfg_k > K_MAX) ? K_MAX : cfg_k;
  wire [GBF_HC_K_W-1:0] win_shift = win_k - K_MIN;
  reg [GBF_SLOT_W-1:0] win_first;
  reg [`GBF_SLOTS_W-1:0] win_slots;
  reg [GBF_HL_W-1:0] limits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_first <= {GBF_SLOT_W{1'b0}};
      win_slots <= SLOTS_ONE;
      limits <= {GBF_HL_W{1'b0}};
    end else begin
      win_first <= cfg_hlth[GBF_HC_START_LSB+:GBF_SLOT_W];
      win_slots <= SLOTS_ONE << win_shift;
      limits[GBF_HL_MEAN_LSB+:GBF_HS_SUM_W] <= {
        {(GBF_HS_SUM_W - GBF_HC_MEAN_W) {1'b0}}, cfg_hlth[GBF_HC_MEAN_LSB+:GBF_HC_MEAN_W]
      } << win_shift;
      limits[GBF_HL_EMIN_LSB+:GBF_HS_ENERGY_W] <= {
        {(GBF_HS_ENERGY_W - GBF_HC_ENERGY_W) {1'b0}}, cfg_hlth[GBF_HC_EMIN_LSB+:GBF_HC_ENERGY_W]
      } << win_shift;
      limits[GBF_HL_EMAX_LSB+:GBF_HS_ENERGY_W] <= {
        {(GBF_HS_ENERGY_W - GBF_HC_ENERGY_W) {1'b0}}, cfg_hlth[GBF_HC_EMAX_LSB+:GBF_HC_ENERGY_W]
      } << win_shift;
      limits[GBF_HL_SAT_LSB+:GBF_HS_SAT_W] <= cfg_hlth[GBF_HC_SAT_LSB+:GBF_HS_SAT_W];
      limits[GBF_HL_STUCK_LSB+:X_W] <= cfg_hlth[GBF_HC_STUCK_LSB+:X_W];
    end
  end

  // Host register writes
  wire wr_ctrl = hlth_wr && hlth_wr_addr == GBF_R_HLTH_CTRL;
  wire wr_clear = hlth_wr && hlth_wr_addr == GBF_R_HLTH_CLEAR;
  wire wr_sel = hlth_wr && hlth_wr_addr == GBF_R_HLTH_SEL;
  wire [MASK_WORD_W-1:0] wr_mask_word = hlth_wr_addr[MASK_WORD_LSB+:MASK_WORD_W];
  wire [MASK_WORD_W-1:0] rd_mask_word = hlth_rd_addr[MASK_WORD_LSB+:MASK_WORD_W];
  wire wr_hmask = hlth_wr && hlth_wr_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_HMASK[ADDR_W-1:MASK_PAGE_LSB] &&
      {1'b0, wr_mask_word} < MASK_LIMIT;
  wire clear_all = wr_clear && hlth_wr_data[GBF_HLTH_CLEAR_MASK];
  wire clear_lost = wr_clear && hlth_wr_data[GBF_HLTH_CLEAR_LOST];
  reg check_enable;
  reg [SEL_W-1:0] stat_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_enable <= 1'b0;
      stat_sel <= {SEL_W{1'b0}};
    end else begin
      if (wr_ctrl && hlth_wr_mask[GBF_HLTH_CTRL_ENABLE]) begin
        check_enable <= hlth_wr_data[GBF_HLTH_CTRL_ENABLE];
      end
      if (wr_sel) stat_sel <= (stat_sel & ~hlth_wr_mask[SEL_W-1:0]) | (hlth_wr_data[SEL_W-1:0]);
    end
  end

  // Event boundaries
  reg evt_active_d;
  reg [GBF_EVT_ID_W-1:0] evt_id;
  reg acc_bank;
  wire evt_done = evt_active_d && !seq_evt_active && !seq_evt_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_active_d <= 1'b0;
      evt_id <= {GBF_EVT_ID_W{1'b0}};
      acc_bank <= 1'b0;
    end else begin
      evt_active_d <= seq_evt_active;
      if (seq_evt_start) evt_id <= seq_evt_id;
      if (evt_done) acc_bank <= !acc_bank;
    end
  end

  // Ports
  wire [P-1:0] port_clean;
  wire [P-1:0] port_idle;
  wire [P-1:0] scan_port;
  wire [P*LANES-1:0] port_fail;
  wire [P*LANES*RW-1:0] port_reason;
  wire [P-1:0] host_req;
  wire [P-1:0] host_grant;
  wire [P-1:0] host_valid;
  wire [P*MW-1:0] host_data;
  reg check_busy;
  reg check_bank;
  reg [SCAN_W-1:0] scan_count;
  reg scan_on;
  reg [`GBF_HLTH_MAIN_ADDR_W-1:0] snap_addr;
  reg [`GBF_LANE_W-1:0] snap_lane;

  genvar port_index;
  generate
    for (port_index = 0; port_index < P; port_index = port_index + 1) begin : g_port
      gbf_hlth_port u_port (
          .clk            (clk),
          .rst_n          (rst_n),
          .seq_evt_start  (seq_evt_start),
          .hlth_bank      (acc_bank),
          .hlth_first_slot(win_first),
          .hlth_slots     (win_slots),
          .hlth_limits    (limits),
          .lnk_wr_valid   (lnk_wr_valid[port_index]),
          .lnk_wr_index   (lnk_wr_index[GBF_IDX_W*port_index+:GBF_IDX_W]),
          .lnk_wr_group   (lnk_wr_group[`GBF_WORD_GROUP_W*port_index+:`GBF_WORD_GROUP_W]),
          .lnk_wr_data    (lnk_wr_data[GBF_LNK_W*port_index+:GBF_LNK_W]),
          .lnk_slot_valid (lnk_slot_valid[port_index]),
          .lnk_slot_erase (lnk_slot_erase[port_index]),
          .lnk_slot_index (lnk_slot_index[GBF_SLOT_W*port_index+:GBF_SLOT_W]),
          .port_clean     (port_clean[port_index]),
          .port_idle      (port_idle[port_index]),
          .scan_en        (scan_port[port_index]),
          .scan_bank      (check_bank),
          .scan_group     (scan_count[GROUP_W-1:0]),
          .scan_fail      (port_fail[LANES*port_index+:LANES]),
          .scan_reason    (port_reason[LANES*RW*port_index+:LANES*RW]),
          .host_req       (host_req[port_index]),
          .host_addr      (snap_addr),
          .host_lane      (snap_lane),
          .host_grant     (host_grant[port_index]),
          .host_valid     (host_valid[port_index]),
          .host_data      (host_data[MW*port_index+:MW])
      );
    end
  endgenerate

  // Run the check a fixed time after the event completes, when every fold
  // of the event has landed, two ports at a time. The clean flags are taken
  // a clock late, so that a verdict in the last clock of the event counts.
  reg [DRAIN_W-1:0] drain;
  reg check_on;
  reg [GBF_EVT_ID_W-1:0] check_evt;
  reg [P-1:0] check_clean;
  reg scan_valid_a;
  reg scan_valid_b;
  reg scan_last_a;
  reg scan_last_b;
  reg [SCAN_W-1:0] scan_count_a;
  reg [SCAN_W-1:0] scan_count_b;
  wire scan_last = scan_on && scan_count == SCAN_LAST;
  wire check_end = scan_valid_b && scan_last_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy <= 1'b0;
      check_bank <= 1'b0;
      check_on <= 1'b0;
      check_evt <= {GBF_EVT_ID_W{1'b0}};
      check_clean <= {P{1'b0}};
      drain <= {DRAIN_W{1'b0}};
      scan_on <= 1'b0;
      scan_count <= {SCAN_W{1'b0}};
      scan_valid_a <= 1'b0;
      scan_valid_b <= 1'b0;
      scan_last_a <= 1'b0;
      scan_last_b <= 1'b0;
    end else begin
      if (evt_done) begin
        check_busy <= 1'b1;
        check_bank <= acc_bank;
        check_on <= check_enable;
        check_evt <= evt_id;
        drain <= DRAIN;
      end else if (drain != {DRAIN_W{1'b0}}) begin
        if (drain == DRAIN) check_clean <= port_clean;
        drain   <= drain - DRAIN_ONE;
        scan_on <= drain == DRAIN_ONE;
      end else if (scan_last) begin
        scan_on <= 1'b0;
      end
      if (scan_on) scan_count <= scan_last ? {SCAN_W{1'b0}} : scan_count + 1'b1;
      if (check_end) check_busy <= 1'b0;
      scan_valid_a <= scan_on;
      scan_valid_b <= scan_valid_a;
      scan_last_a  <= scan_last;
      scan_last_b  <= scan_last_a;
    end
  end

  always @(posedge clk) begin
    scan_count_a <= scan_count;
    scan_count_b <= scan_count_a;
  end

  generate
    for (port_index = 0; port_index < P; port_index = port_index + 1) begin : g_scan
      localparam integer PAIR_INDEX = port_index / 2;
      localparam [PAIR_W-1:0] PAIR = PAIR_INDEX[PAIR_W-1:0];
      assign scan_port[port_index] = scan_on && scan_count[SCAN_W-1:GROUP_W] == PAIR;
    end
  endgenerate

  // Gather the failures of the two ports of the pair
  reg [2*LANES-1:0] fail_pair;
  reg [2*LANES*RW-1:0] reason_pair;

  always @(*) begin
    fail_pair   = {2 * LANES{1'b0}};
    reason_pair = {2 * LANES * RW{1'b0}};
    for (port = 0; port < P; port = port + 1) begin
      if (check_on && check_clean[port]) begin
        fail_pair[LANES*(port%2)+:LANES] = fail_pair[LANES*(port%2)+:LANES] |
            port_fail[LANES*port+:LANES];
        reason_pair[LANES*RW*(port%2)+:LANES*RW] = reason_pair[LANES*RW*(port%2)+:LANES*RW] |
            port_reason[LANES*RW*port+:LANES*RW];
      end
    end
  end

  // Locate the two checked words
  wire [WORD_W-1:0] word_low = {
    {(WORD_W - SCAN_W - 1) {1'b0}}, scan_count_b[SCAN_W-1:GROUP_W], 1'b0, scan_count_b[GROUP_W-1:0]
  };
  wire [WORD_W-1:0] word_high = word_low + PAIR_STEP;
  reg [NCH-1:0] fail_set;

  always @(*) begin
    fail_set = {NCH{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (word_low == word[WORD_W-1:0]) fail_set[LANES*word+:LANES] = fail_pair[0+:LANES];
      if (word_high == word[WORD_W-1:0]) fail_set[LANES*word+:LANES] = fail_pair[LANES+:LANES];
    end
  end

  // Count the failures of the check
  reg [FAIL_BITS_W-1:0] fail_bits;
  reg [ FAILURES_W-1:0] check_failures;

  always @(*) begin
    fail_bits = {FAIL_BITS_W{1'b0}};
    for (word = 0; word < 2 * LANES; word = word + 1) begin
      fail_bits = fail_bits + {{(FAIL_BITS_W - 1) {1'b0}}, fail_pair[word]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_failures <= {FAILURES_W{1'b0}};
    else if (evt_done) check_failures <= {FAILURES_W{1'b0}};
    else check_failures <= check_failures + {{(FAILURES_W - FAIL_BITS_W) {1'b0}}, fail_bits};
  end

  // Health mask. Failures found before the next event wait for its start.
  // The check ends well before the first focal point of that event, so
  // failures found after the start go straight into the mask.
  reg [NCH-1:0] mask;
  reg [NCH-1:0] pending;
  reg direct;
  reg [NCH-1:0] clear_bits;

  always @(*) begin
    clear_bits = {NCH{clear_all}};
    for (word = 0; word < MASK_WORDS; word = word + 1) begin
      if (wr_hmask && wr_mask_word == word[MASK_WORD_W-1:0]) begin
        clear_bits[DATA_W*word+:DATA_W] = hlth_wr_data;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= {NCH{1'b0}};
      pending <= {NCH{1'b0}};
      direct <= 1'b0;
    end else begin
      if (seq_evt_start) begin
        mask <= (mask & ~clear_bits) | (pending & ~clear_bits) | fail_set;
        pending <= {NCH{1'b0}};
      end else if (direct) begin
        mask <= (mask & ~clear_bits) | fail_set;
      end else begin
        mask <= mask & ~clear_bits;
        pending <= (pending & ~clear_bits) | fail_set;
      end
      if (seq_evt_start) direct <= check_busy && !check_end;
      else if (check_end) direct <= 1'b0;
    end
  end

  assign hlth_mask = mask;

  // Records
  wire [`GBF_HLTH_LOST_W-1:0] rec_lost;
  wire [LOST_W-1:0] lost;

  gbf_hlth_rec u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_fail      (fail_pair),
      .rec_reason    (reason_pair),
      .rec_base_low  ({word_low[WORD_W-LANE_W-1:0], {LANE_W{1'b0}}}),
      .rec_base_high ({word_high[WORD_W-LANE_W-1:0], {LANE_W{1'b0}}}),
      .rec_evt_id    (check_evt),
      .hlth_rec_valid(hlth_rec_valid),
      .hlth_rec_ready(hlth_rec_ready),
      .hlth_rec_data (hlth_rec_data),
      .rec_lost      (rec_lost)
  );

  assign hlth_rec_lost = rec_lost;

  // Count the records lost
  gbf_sat_count #(
      .WIDTH (LOST_W),
      .STEP_W(`GBF_HLTH_LOST_W)
  ) u_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_lost),
      .step (rec_lost),
      .count(lost)
  );

  // Status of the last check
  reg [     CLEAN_W-1:0] status_clean;
  reg [  FAILURES_W-1:0] status_failures;
  reg [GBF_EVT_ID_W-1:0] status_evt;
  reg                    last_bank;
  reg                    checked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_clean <= {CLEAN_W{1'b0}};
      status_failures <= {FAILURES_W{1'b0}};
      status_evt <= {GBF_EVT_ID_W{1'b0}};
      last_bank <= 1'b0;
      checked <= 1'b0;
    end else if (check_end) begin
      status_clean <= {{(CLEAN_W - P) {1'b0}}, check_clean};
      status_failures <= check_failures + {{(FAILURES_W - FAIL_BITS_W) {1'b0}}, fail_bits};
      status_evt <= check_evt;
      last_bank <= check_bank;
      checked <= 1'b1;
    end
  end

  // Load the selected channel's statistics after a selection or a check
  reg snap_request;
  reg snap_wait;
  reg [MW-1:0] snap;
  wire snap_exists = {1'b0, stat_sel} < CHANNELS;
  wire snap_read = snap_request && !snap_wait && !check_busy && checked && snap_exists;
  wire snap_zero = snap_request && !snap_wait && !check_busy && !(checked && snap_exists);
  wire snap_granted = (host_grant & host_req) != {P{1'b0}};
  wire snap_back = host_valid != {P{1'b0}};
  reg [MW-1:0] snap_data;

  generate
    for (port_index = 0; port_index < P; port_index = port_index + 1) begin : g_host
      localparam [SEL_PORT_W-1:0] PORT_ID = port_index;
      assign host_req[port_index] = snap_read && stat_sel[SEL_W-1:GROUP_W+LANE_W] == PORT_ID;
    end
  endgenerate

  always @(*) begin
    snap_addr = {last_bank, stat_sel[LANE_W+:GROUP_W]};
    snap_lane = stat_sel[0+:LANE_W];
    snap_data = {MW{1'b0}};
    for (port = 0; port < P; port = port + 1) begin
      if (host_valid[port]) snap_data = snap_data | host_data[MW*port+:MW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_request <= 1'b0;
      snap_wait <= 1'b0;
      snap <= {MW{1'b0}};
    end else begin
      if (wr_sel || check_end) snap_request <= 1'b1;
      else if (snap_granted || snap_zero) snap_request <= 1'b0;
      if (snap_granted) snap_wait <= 1'b1;
      else if (snap_back) snap_wait <= 1'b0;
      if (snap_back) snap <= snap_data;
      else if (snap_zero) snap <= {MW{1'b0}};
    end
  end

  // Register reads
  wire [GBF_HS_SUM_W-1:0] snap_sum = snap[GBF_HS_SUM_LSB+:GBF_HS_SUM_W];
  wire rd_hmask = hlth_rd_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_HMASK[ADDR_W-1:MASK_PAGE_LSB];

  // Pad the mask to every word the address can name
  localparam integer MASK_SLOTS = 1 << MASK_WORD_W;
  wire [DATA_W*MASK_SLOTS-1:0] rd_mask_words;

  generate
    if (MASK_WORDS < MASK_SLOTS) begin : g_mask_pad
      assign rd_mask_words = {{(DATA_W * (MASK_SLOTS - MASK_WORDS)) {1'b0}}, mask};
    end else begin : g_mask_full
      assign rd_mask_words = mask;
    end
  endgenerate

  // Index the mask word, so the full-size read is a mux tree and not a chain
  wire [DATA_W-1:0] rd_mask_value = rd_mask_words[DATA_W*rd_mask_word+:DATA_W];

  always @(*) begin
    hlth_rd_value = {DATA_W{1'b0}};
    case (hlth_rd_addr)
      GBF_R_HLTH_CTRL: hlth_rd_value[GBF_HLTH_CTRL_ENABLE] = check_enable;
      GBF_R_HLTH_STATUS: begin
        hlth_rd_value[GBF_HLTH_ST_LOADING] = snap_request || snap_wait;
        hlth_rd_value[CLEAN_W+:FAILURES_W] = status_failures;
        hlth_rd_value[0+:CLEAN_W] = status_clean;
      end
      GBF_R_HLTH_LOST: hlth_rd_value[0+:LOST_W] = lost;
      GBF_R_HLTH_SEL: hlth_rd_value[0+:SEL_W] = stat_sel;
      GBF_R_HLTH_SUM:
      hlth_rd_value = {{(DATA_W - GBF_HS_SUM_W) {snap_sum[GBF_HS_SUM_W-1]}}, snap_sum};
      GBF_R_HLTH_ENERGY:
      hlth_rd_value[0+:GBF_HS_ENERGY_W] = snap[GBF_HS_ENERGY_LSB+:GBF_HS_ENERGY_W];
      GBF_R_HLTH_SAT: hlth_rd_value[0+:GBF_HS_SAT_W] = snap[GBF_HS_SAT_LSB+:GBF_HS_SAT_W];
      GBF_R_HLTH_STUCK: begin
        hlth_rd_value[DATA_W/2+:X_W] = snap[GBF_HS_ONE_LSB+:X_W];
        hlth_rd_value[0+:X_W] = snap[GBF_HS_ZERO_LSB+:X_W];
      end
      GBF_R_HLTH_EVENT: hlth_rd_value[0+:GBF_EVT_ID_W] = status_evt;
      default: if (rd_hmask) hlth_rd_value = rd_mask_value;
    endcase
  end

  // The idle flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire hlth_unused = &{1'b0, port_idle};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
