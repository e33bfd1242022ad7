// Register map of rft_csr as the RTL implements it, printed under the names of the C header
`timescale 1ns / 1ps

module tb_regs;
  import rft_pkg::*;

`ifdef RFT_RATIO
  localparam rft_cfg_t CFG = RFT_CFG_RATIO;
  localparam string BUILD = "ratio";
`else
  localparam rft_cfg_t CFG = RFT_CFG_CALENDAR;
  localparam string BUILD = "calendar";
`endif
  localparam int unsigned WORDS = 1 << 14;
  localparam logic [31:0] TOB_PRICE = 32'h70B0_0001;
  localparam logic [31:0] TOB_QUANTITY = 32'h0A0B_0002;

  // Writable fields, one entry per field instance
  typedef enum int {
    F_DECISIONS,
    F_GAP_TIMEOUT,
    F_DURATION,
    F_TOB_INSTRUMENT,
    F_TOB_SIDE,
    F_CHANNEL_ENABLE,
    F_INCR_PORT,
    F_SNAP_PORT,
    F_GROUP,
    F_INST_ENABLE,
    F_INST_CHANNEL,
    F_SPREAD_ENABLE,
    F_LISTED_ENABLE,
    F_LISTED,
    F_LEG,
    F_RATIO,
    F_THRESHOLD_ENABLE,
    F_LIMIT_LO,
    F_LIMIT_HI,
    F_MIN,
    F_MAX
  } field_e;

  typedef struct {
    field_e      kind;
    int unsigned i;
    int unsigned j;
  } field_t;

  // Everything a register write can move: the unit control outputs and the three tables
  typedef struct packed {
    rft_rx_ctrl_t                          rx;
    rft_arb_ctrl_t                         arb;
    rft_dec_ctrl_t                         dec;
    rft_inst_entry_t [CFG.instruments-1:0] instruments;
    rft_spread_def_t [CFG.spreads-1:0]     spreads;
    rft_threshold_t [CFG.spreads-1:0][1:0] thresholds;
  } view_t;

  logic                                      clk;
  logic                                      rst_n;
  logic               [                15:0] awaddr;
  logic                                      awvalid;
  logic                                      awready;
  logic               [                31:0] wdata;
  logic                                      wvalid;
  logic                                      wready;
  logic                                      bvalid;
  logic                                      bready;
  logic               [                15:0] araddr;
  logic                                      arvalid;
  logic                                      arready;
  logic               [                31:0] rdata;
  logic                                      rvalid;
  logic                                      rready;
  rft_rx_ctrl_t                              rx_ctrl;
  rft_arb_ctrl_t                             arb_ctrl;
  rft_dec_ctrl_t                             dec_ctrl;
  logic                                      table_req_valid;
  rft_table_req_t                            table_req;
  logic               [      RFT_TABLES-1:0] table_rsp_valid;
  rft_table_rsp_t     [      RFT_TABLES-1:0] table_rsp;
  logic                                      rollback_active;
  rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state;
  logic               [ CFG.instruments-1:0] stale;
  logic                                      tob_req_valid;
  logic               [      RFT_INST_W-1:0] tob_req_instrument;
  logic                                      tob_req_side;
  logic                                      tob_rsp_valid;
  rft_level_t                                tob_rsp;
  rft_rx_counts_t                            rx_a_counts;
  rft_rx_counts_t                            rx_b_counts;
  rft_rx_counts_t                            rx_s_counts;
  rft_arb_counts_t                           arb_counts;
  rft_book_counts_t                          book_counts;
  rft_recov_counts_t                         recov_counts;
  rft_syst_counts_t                          syst_counts;
  rft_dec_counts_t                           dec_counts;
  logic               [                 1:0] unused_resp;

  rft_csr #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(4'hF),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(unused_resp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'b000),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .rx_ctrl(rx_ctrl),
      .arb_ctrl(arb_ctrl),
      .dec_ctrl(dec_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .rollback_active(rollback_active),
      .channel_state(channel_state),
      .stale(stale),
      .tob_req_valid(tob_req_valid),
      .tob_req_instrument(tob_req_instrument),
      .tob_req_side(tob_req_side),
      .tob_rsp_valid(tob_rsp_valid),
      .tob_rsp(tob_rsp),
      .rx_a_counts(rx_a_counts),
      .rx_b_counts(rx_b_counts),
      .rx_s_counts(rx_s_counts),
      .arb_counts(arb_counts),
      .book_counts(book_counts),
      .recov_counts(recov_counts),
      .syst_counts(syst_counts),
      .dec_counts(dec_counts)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Top of book answers with fixed values, so that the price and quantity registers can be told apart
  always_ff @(posedge clk) begin
    tob_rsp_valid <= tob_req_valid;
    tob_rsp.price <= TOB_PRICE;
    tob_rsp.quantity <= TOB_QUANTITY;
  end

  // Table owners. A write lands at the end of its request cycle, and the owner of the addressed
  // table answers one to three cycles after the request, with the word read through the
  // package's register functions or with zero for a write. Indices past the configured count
  // are ignored and read zero.
  rft_inst_entry_t [CFG.instruments-1:0]      instruments;
  rft_spread_def_t [    CFG.spreads-1:0]      spreads;
  rft_threshold_t  [    CFG.spreads-1:0][1:0] thresholds;
  rft_table_req_t                             owner_request;
  logic                                       owner_busy;
  int unsigned                                owner_wait;

  function automatic logic [31:0] table_read(input rft_table_req_t request);
    int unsigned index;
    index = int'(request.index);
    case (request.target)
      RFT_TABLE_INSTRUMENT: begin
        if (index < CFG.instruments && request.word == '0) return rft_inst_read(instruments[index]);
      end
      RFT_TABLE_SPREAD: begin
        if (index < CFG.spreads) return rft_spread_read(spreads[index], request.word);
      end
      RFT_TABLE_THRESHOLD: begin
        if (index / 2 < CFG.spreads) begin
          return rft_threshold_read(thresholds[index/2][index%2], request.word);
        end
      end
      default: ;
    endcase
    return '0;
  endfunction

  task automatic table_write(input rft_table_req_t request);
    int unsigned index;
    index = int'(request.index);
    case (request.target)
      RFT_TABLE_INSTRUMENT: begin
        if (index < CFG.instruments && request.word == '0) begin
          instruments[index] = rft_inst_write(instruments[index], request.data, request.strobe);
        end
      end
      RFT_TABLE_SPREAD: begin
        if (index < CFG.spreads) begin
          spreads[index] =
              rft_spread_write(spreads[index], request.word, request.data, request.strobe);
        end
      end
      RFT_TABLE_THRESHOLD: begin
        if (index / 2 < CFG.spreads) begin
          thresholds[index/2][index%2] = rft_threshold_write(
              thresholds[index/2][index%2], request.word, request.data, request.strobe);
        end
      end
      default: ;
    endcase
  endtask

  task automatic table_answer(input rft_table_req_t request);
    table_rsp_valid[request.target] <= 1'b1;
    table_rsp[request.target].data  <= request.write ? '0 : table_read(request);
  endtask

  always @(posedge clk) begin
    int unsigned latency;
    table_rsp_valid <= '0;
    table_rsp <= '0;
    if (!rst_n) begin
      owner_busy <= 1'b0;
      instruments = '0;
      spreads = '0;
      thresholds = '0;
    end else if (table_req_valid) begin
      if (table_req.write) table_write(table_req);
      latency = $urandom_range(3, 1);
      if (latency == 1) begin
        table_answer(table_req);
      end else begin
        owner_request <= table_req;
        owner_busy <= 1'b1;
        owner_wait <= latency - 2;
      end
    end else if (owner_busy) begin
      if (owner_wait == 0) begin
        owner_busy <= 1'b0;
        table_answer(owner_request);
      end else begin
        owner_wait <= owner_wait - 1;
      end
    end
  end

  function automatic view_t view();
    view_t current;
    current.rx = rx_ctrl;
    current.arb = arb_ctrl;
    current.dec = dec_ctrl;
    current.instruments = instruments;
    current.spreads = spreads;
    current.thresholds = thresholds;
    return current;
  endfunction

  // AXI4-Lite master. Inputs change just after a clock edge, so ready is sampled before the next.
  task automatic write_word(input logic [15:0] address, input logic [31:0] data);
    bit address_taken;
    bit data_taken;
    awaddr  = address;
    wdata   = data;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (awvalid || wvalid) begin
      address_taken = awready;
      data_taken = wready;
      @(posedge clk);
      #0.1;
      if (address_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
    end
    while (!bvalid) begin
      @(posedge clk);
      #0.1;
    end
    @(posedge clk);
    #0.1;
    bready = 1'b0;
  endtask

  task automatic read_word(input logic [15:0] address, output logic [31:0] data);
    bit taken;
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b1;
    do begin
      taken = arready;
      @(posedge clk);
      #0.1;
    end while (!taken);
    arvalid = 1'b0;
    while (!rvalid) begin
      @(posedge clk);
      #0.1;
    end
    data = rdata;
    @(posedge clk);
    #0.1;
    rready = 1'b0;
  endtask

  // One field instance as the register file drives it
  function automatic logic [63:0] field_value(const ref view_t state,
                                              input logic [RFT_INST_W:0] select, input field_t f);
    case (f.kind)
      F_DECISIONS: return 64'(state.dec.decisions_enable);
      F_GAP_TIMEOUT: return 64'(state.arb.gap_timeout);
      F_DURATION: return 64'(state.rx.duration_limit);
      F_TOB_INSTRUMENT: return 64'(select[RFT_INST_W-1:0]);
      F_TOB_SIDE: return 64'(select[RFT_INST_W]);
      F_CHANNEL_ENABLE: return 64'(state.rx.channel_enable[f.i]);
      F_INCR_PORT: return 64'(state.rx.incr_port[f.i]);
      F_SNAP_PORT: return 64'(state.rx.snap_port[f.i]);
      F_GROUP: return 64'(state.rx.group_addr[f.i]);
      F_INST_ENABLE: return 64'(state.instruments[f.i].enable);
      F_INST_CHANNEL: return 64'(state.instruments[f.i].channel);
      F_SPREAD_ENABLE: return 64'(state.spreads[f.i].enable);
      F_LISTED_ENABLE: return 64'(state.spreads[f.i].listed_enable);
      F_LISTED: return 64'(state.spreads[f.i].listed);
      F_LEG: return 64'(state.spreads[f.i].leg[f.j]);
      F_RATIO: return 64'(state.spreads[f.i].ratio[f.j]);
      F_THRESHOLD_ENABLE: return 64'(state.thresholds[f.i][f.j].enable);
      F_LIMIT_LO: return 64'(state.thresholds[f.i][f.j].limit[31:0]);
      F_LIMIT_HI: return 64'(state.thresholds[f.i][f.j].limit[RFT_IPRICE_W-1:32]);
      F_MIN: return 64'(state.thresholds[f.i][f.j].min_quantity);
      F_MAX: return 64'(state.thresholds[f.i][f.j].max_quantity);
      default: return '0;
    endcase
  endfunction

  // Header names of a field instance: its register and, for a part of a word, its field
  function automatic string register_name(input field_t f);
    string threshold;
    threshold = $sformatf("(%0d,%0d)", f.i, f.j);
    case (f.kind)
      F_DECISIONS: return "RFT_CONTROL";
      F_GAP_TIMEOUT: return "RFT_GAP_TIMEOUT";
      F_DURATION: return "RFT_DURATION_LIMIT";
      F_TOB_INSTRUMENT, F_TOB_SIDE: return "RFT_TOB_SELECT";
      F_CHANNEL_ENABLE: return $sformatf("RFT_CHANNEL_CTRL(%0d)", f.i);
      F_INCR_PORT, F_SNAP_PORT: return $sformatf("RFT_CHANNEL_PORTS(%0d)", f.i);
      F_GROUP: return $sformatf("RFT_CHANNEL_GROUP(%0d)", f.i);
      F_INST_ENABLE, F_INST_CHANNEL: return $sformatf("RFT_INSTRUMENT(%0d)", f.i);
      F_SPREAD_ENABLE, F_LISTED_ENABLE: return $sformatf("RFT_SPREAD_CTRL(%0d)", f.i);
      F_LISTED, F_LEG: return $sformatf("RFT_SPREAD_LEGS(%0d)", f.i);
      F_RATIO: return $sformatf("RFT_SPREAD_RATIOS(%0d)", f.i);
      F_THRESHOLD_ENABLE: return {"RFT_THRESHOLD_CTRL", threshold};
      F_LIMIT_LO: return {"RFT_THRESHOLD_LIMIT_LO", threshold};
      F_LIMIT_HI: return {"RFT_THRESHOLD_LIMIT_HI", threshold};
      F_MIN: return {"RFT_THRESHOLD_MIN", threshold};
      F_MAX: return {"RFT_THRESHOLD_MAX", threshold};
      default: return "UNKNOWN";
    endcase
  endfunction

  // Header names of a field's shift and mask. A field that fills its word has neither, and
  // some fields have a mask but no shift.
  function automatic void field_names(input field_t f, output string shift, output string mask,
                                      output bit has_shift, output bit has_mask);
    string base;
    has_shift = 1'b1;
    has_mask  = 1'b1;
    case (f.kind)
      F_DECISIONS: base = "RFT_CONTROL_DECISIONS_ENABLE";
      F_GAP_TIMEOUT: base = "RFT_GAP_TIMEOUT";
      F_DURATION: base = "RFT_DURATION_LIMIT";
      F_TOB_INSTRUMENT: base = "RFT_TOB_SELECT_INSTRUMENT";
      F_TOB_SIDE: base = "RFT_TOB_SELECT_SIDE";
      F_CHANNEL_ENABLE: base = "RFT_CHANNEL_CTRL_ENABLE";
      F_INCR_PORT: base = "RFT_CHANNEL_PORTS_INCREMENTAL";
      F_SNAP_PORT: base = "RFT_CHANNEL_PORTS_SNAPSHOT";
      F_GROUP: base = "RFT_CHANNEL_GROUP";
      F_INST_ENABLE: base = "RFT_INSTRUMENT_ENABLE";
      F_INST_CHANNEL: base = "RFT_INSTRUMENT_CHANNEL";
      F_SPREAD_ENABLE: base = "RFT_SPREAD_CTRL_ENABLE";
      F_LISTED_ENABLE: base = "RFT_SPREAD_CTRL_LISTED_ENABLE";
      F_LISTED: base = "RFT_SPREAD_LEGS_LISTED";
      F_THRESHOLD_ENABLE: base = "RFT_THRESHOLD_CTRL_ENABLE";
      F_LIMIT_LO: base = "RFT_THRESHOLD_LIMIT_LO";
      F_LIMIT_HI: base = "RFT_THRESHOLD_LIMIT_HI";
      F_MIN, F_MAX: base = "RFT_THRESHOLD_QUANTITY";
      default: base = "";
    endcase
    shift = {base, "_SHIFT"};
    mask  = {base, "_MASK"};
    case (f.kind)
      F_LEG: begin
        shift = $sformatf("RFT_SPREAD_LEGS_LEG_SHIFT(%0d)", f.j);
        mask  = $sformatf("RFT_SPREAD_LEGS_LEG_MASK(%0d)", f.j);
      end
      F_RATIO: begin
        shift = $sformatf("RFT_SPREAD_RATIOS_LEG_SHIFT(%0d)", f.j);
        mask  = $sformatf("RFT_SPREAD_RATIOS_LEG_MASK(%0d)", f.j);
      end
      F_DURATION, F_LIMIT_HI, F_MIN, F_MAX: has_shift = 1'b0;
      F_GAP_TIMEOUT, F_GROUP, F_LIMIT_LO: begin
        has_shift = 1'b0;
        has_mask  = 1'b0;
      end
      default: ;
    endcase
  endfunction

  field_t fields[$];

  task automatic list_fields();
    fields.push_back('{F_DECISIONS, 0, 0});
    fields.push_back('{F_GAP_TIMEOUT, 0, 0});
    fields.push_back('{F_DURATION, 0, 0});
    fields.push_back('{F_TOB_INSTRUMENT, 0, 0});
    fields.push_back('{F_TOB_SIDE, 0, 0});
    for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
      fields.push_back('{F_CHANNEL_ENABLE, c, 0});
      fields.push_back('{F_INCR_PORT, c, 0});
      fields.push_back('{F_SNAP_PORT, c, 0});
      fields.push_back('{F_GROUP, c, 0});
    end
    for (int i = 0; i < CFG.instruments; i++) begin
      fields.push_back('{F_INST_ENABLE, i, 0});
      fields.push_back('{F_INST_CHANNEL, i, 0});
    end
    for (int s = 0; s < CFG.spreads; s++) begin
      fields.push_back('{F_SPREAD_ENABLE, s, 0});
      fields.push_back('{F_LISTED_ENABLE, s, 0});
      fields.push_back('{F_LISTED, s, 0});
      for (int l = 0; l < RFT_LEGS_MAX; l++) begin
        fields.push_back('{F_LEG, s, l});
        fields.push_back('{F_RATIO, s, l});
      end
      for (int d = 0; d < 2; d++) begin
        fields.push_back('{F_THRESHOLD_ENABLE, s, d});
        fields.push_back('{F_LIMIT_LO, s, d});
        fields.push_back('{F_LIMIT_HI, s, d});
        fields.push_back('{F_MIN, s, d});
        fields.push_back('{F_MAX, s, d});
      end
    end
  endtask

  function automatic logic [RFT_INST_W:0] tob_select();
    return {tob_req_side, tob_req_instrument};
  endfunction

  logic [31:0] seen[string];

  function automatic void line(input string name, input logic [31:0] value);
    $display("%s 0x%08h", name, value);
    $fflush();
    seen[name] = value;
  endfunction

  // Package constants
  task automatic print_package();
    rft_counter_e counter;
    rft_beat_e beat;
    line("RFT_ID", 32'(RFT_REG_ID));
    line("RFT_BUILD", 32'(RFT_REG_BUILD));
    line("RFT_CONTROL", 32'(RFT_REG_CONTROL));
    line("RFT_STATUS", 32'(RFT_REG_STATUS));
    line("RFT_GAP_TIMEOUT", 32'(RFT_REG_GAP_TIMEOUT));
    line("RFT_DURATION_LIMIT", 32'(RFT_REG_DURATION_LIMIT));
    line("RFT_TOB_SELECT", 32'(RFT_REG_TOB_SELECT));
    line("RFT_TOB_PRICE", 32'(RFT_REG_TOB_PRICE));
    line("RFT_TOB_QUANTITY", 32'(RFT_REG_TOB_QUANTITY));
    line("RFT_CHANNEL_BASE", 32'(RFT_REG_CHANNEL_BASE));
    line("RFT_CHANNEL_STRIDE", 32'(RFT_REG_CHANNEL_STRIDE));
    line("RFT_SEQ_BASE", 32'(RFT_REG_SEQ_BASE));
    line("RFT_SEQ_STRIDE", 32'(RFT_REG_SEQ_STRIDE));
    line("RFT_COUNTER_BASE", 32'(RFT_REG_COUNTER_BASE));
    line("RFT_STALE_BASE", 32'(RFT_REG_STALE_BASE));
    line("RFT_CHANNEL_STATE", 32'(RFT_REG_CHANNEL_STATE));
    line("RFT_INSTRUMENT_BASE", 32'(RFT_REG_INSTRUMENT_BASE));
    line("RFT_SPREAD_BASE", 32'(RFT_REG_SPREAD_BASE));
    line("RFT_SPREAD_STRIDE", 32'(RFT_REG_SPREAD_STRIDE));
    line("RFT_THRESHOLD_BASE", 32'(RFT_REG_THRESHOLD_BASE));
    line("RFT_THRESHOLD_STRIDE", 32'(RFT_REG_THRESHOLD_STRIDE));
    line("RFT_ID_VALUE", RFT_ID_VALUE);
    line("RFT_INSTRUMENTS", CFG.instruments);
    line("RFT_SPREADS", CFG.spreads);
    line("RFT_CHANNELS", CFG.channels);
    line("RFT_DIRECTIONS", $size(thresholds, 2));
    line("RFT_DIR_BUY", 32'(RFT_DIR_BUY));
    line("RFT_DIR_SELL", 32'(RFT_DIR_SELL));
    line("RFT_BEAT_TYPE_SHIFT", $bits(rft_decision_beat_t) - $bits(rft_beat_e));
    beat = beat.first();
    forever begin
      line(beat.name(), 32'(beat));
      if (beat == beat.last()) break;
      beat = beat.next();
    end
    counter = counter.first();
    forever begin
      line(counter.name(), 32'(counter));
      if (counter == counter.last()) break;
      counter = counter.next();
    end
  endtask

  // Writes: every word of the space is set to ones and put back, and each field that moves
  // is then mapped bit by bit with a walking one
  task automatic probe_writes();
    logic [31:0] original;
    view_t previous;
    view_t written;
    view_t walked;
    logic [RFT_INST_W:0] select_previous;
    logic [RFT_INST_W:0] select_written;
    logic [RFT_INST_W:0] select_walked;
    logic [63:0] value;
    logic [31:0] mask;
    int shift;
    bit orderly;
    bit found;
    string shift_name;
    string mask_name;
    bit has_shift;
    bit has_mask;

    for (int word = 0; word < WORDS; word++) begin
      logic [15:0] address;
      address = 16'(word * 4);
      read_word(address, original);
      previous = view();
      select_previous = tob_select();
      write_word(address, '1);
      written = view();
      select_written = tob_select();
      if (written != previous || select_written != select_previous) begin
        found = 1'b0;
        foreach (fields[n]) begin
          if (field_value(
                  written, select_written, fields[n]
              ) == field_value(
                  previous, select_previous, fields[n]
              ))
            continue;
          found = 1'b1;
          mask = '0;
          shift = -1;
          orderly = 1'b1;
          for (int b = 0; b < 32; b++) begin
            write_word(address, 32'(1) << b);
            walked = view();
            select_walked = tob_select();
            value = field_value(walked, select_walked, fields[n]);
            if (value != '0) begin
              if (shift < 0) shift = b;
              mask[b] = 1'b1;
              if (value != (64'(1) << (b - shift))) orderly = 1'b0;
            end
          end
          line(register_name(fields[n]), 32'(address));
          // A shift or mask that the header does not define is printed only when it differs
          // from a whole word, so that the comparison fails
          field_names(fields[n], shift_name, mask_name, has_shift, has_mask);
          if (has_shift || shift != 0) line(shift_name, 32'(shift));
          if (has_mask || mask != '1) line(mask_name, mask);
          if (!orderly) line({register_name(fields[n]), "_BIT_ORDER"}, mask);
        end
        if (!found) line("UNMAPPED_WRITE", 32'(address));
      end
      write_word(address, original);
    end
  endtask

  // Reads of the whole space
  logic [31:0] image[WORDS];

  task automatic scan(output int changed[$], input bit compare);
    logic [31:0] data;
    changed.delete();
    for (int word = 0; word < WORDS; word++) begin
      read_word(16'(word * 4), data);
      if (compare && data != image[word]) changed.push_back(word);
      image[word] = data;
    end
  endtask

  // Counter increments, each named by its header counter
  task automatic pulse(input string name);
    rx_a_counts  = '0;
    rx_b_counts  = '0;
    rx_s_counts  = '0;
    arb_counts   = '0;
    book_counts  = '0;
    recov_counts = '0;
    syst_counts  = '0;
    dec_counts   = '0;
    case (name)
      "RFT_CNT_FRAME_GOOD_A": rx_a_counts.frame_good = 1'b1;
      "RFT_CNT_FRAME_GOOD_B": rx_b_counts.frame_good = 1'b1;
      "RFT_CNT_FRAME_GOOD_S": rx_s_counts.frame_good = 1'b1;
      "RFT_CNT_FRAME_BAD_A": rx_a_counts.frame_bad = 1'b1;
      "RFT_CNT_FRAME_BAD_B": rx_b_counts.frame_bad = 1'b1;
      "RFT_CNT_FRAME_BAD_S": rx_s_counts.frame_bad = 1'b1;
      "RFT_CNT_HEADER_DROP_A": rx_a_counts.header_drop = 1'b1;
      "RFT_CNT_HEADER_DROP_B": rx_b_counts.header_drop = 1'b1;
      "RFT_CNT_HEADER_DROP_S": rx_s_counts.header_drop = 1'b1;
      "RFT_CNT_MALFORMED_A": rx_a_counts.malformed = 1'b1;
      "RFT_CNT_MALFORMED_B": rx_b_counts.malformed = 1'b1;
      "RFT_CNT_MALFORMED_S": rx_s_counts.malformed = 1'b1;
      "RFT_CNT_APPLIED": arb_counts.applied = 1'b1;
      "RFT_CNT_SHADOW": arb_counts.shadow = 1'b1;
      "RFT_CNT_DUPLICATE": arb_counts.duplicate = 1'b1;
      "RFT_CNT_AHEAD": arb_counts.ahead = 1'b1;
      "RFT_CNT_GAP": arb_counts.gap = 1'b1;
      "RFT_CNT_EXPIRY": arb_counts.expiry = 1'b1;
      "RFT_CNT_OVERFLOW_A": arb_counts.overflow_a = 1'b1;
      "RFT_CNT_OVERFLOW_B": arb_counts.overflow_b = 1'b1;
      "RFT_CNT_ECC_CORRECTED": book_counts.ecc_corrected = 1'b1;
      "RFT_CNT_ECC_UNCORRECTED": book_counts.ecc_uncorrected = 1'b1;
      "RFT_CNT_INTEGRITY_FAIL": book_counts.integrity_fail = 1'b1;
      "RFT_CNT_ROLLBACK": book_counts.rollback = 1'b1;
      "RFT_CNT_JOURNAL_FULL": book_counts.journal_full = 1'b1;
      "RFT_CNT_SNAP_APPLIED": recov_counts.snap_applied = 1'b1;
      "RFT_CNT_SNAP_REJECTED_OLD": recov_counts.snap_rejected_old = 1'b1;
      "RFT_CNT_SNAP_REJECTED_AHEAD": recov_counts.snap_rejected_ahead = 1'b1;
      "RFT_CNT_SNAP_REJECTED_JOURNAL": recov_counts.snap_rejected_journal = 1'b1;
      "RFT_CNT_SNAP_IGNORED": recov_counts.snap_ignored = 1'b1;
      "RFT_CNT_SNAP_MALFORMED": recov_counts.snap_malformed = 1'b1;
      "RFT_CNT_SNAP_NO_ROOM": recov_counts.snap_no_room = 1'b1;
      "RFT_CNT_POOL_DISCARD": recov_counts.pool_discard = 1'b1;
      "RFT_CNT_WINDOW_DROP": recov_counts.window_drop = 1'b1;
      "RFT_CNT_JOB": syst_counts.job = 1'b1;
      "RFT_CNT_COALESCED": syst_counts.coalesced = 7'd1;
      "RFT_CNT_DECISION": dec_counts.decision = 2'd1;
      "RFT_CNT_DECISION_DROPPED": dec_counts.decision_dropped = 2'd1;
      "RFT_CNT_RETRACT": dec_counts.retract = 1'b1;
      "RFT_CNT_NOTIFICATION": dec_counts.notification = 1'b1;
      "": ;
      default: line({"NO_INCREMENT_FOR_", name}, 0);
    endcase
    @(posedge clk);
    #0.1;
  endtask

  task automatic refresh(input int changed[$]);
    foreach (changed[n]) read_word(16'(changed[n] * 4), image[changed[n]]);
  endtask

  // One register and bit that moved between two scans, or a line that fails the comparison
  task automatic single_change(input string name, input int changed[$], output logic [15:0] address,
                               output int bit_index);
    logic [31:0] data;
    address   = '0;
    bit_index = -1;
    if (changed.size() != 1) begin
      line({name, "_CHANGED_WORDS"}, changed.size());
      return;
    end
    address = 16'(changed[0] * 4);
    data = image[changed[0]];
    if ($countones(data) != 1) begin
      line({name, "_CHANGED_BITS"}, data);
      return;
    end
    for (int b = 0; b < 32; b++) if (data[b]) bit_index = b;
  endtask

  // Reads: each status input and counter is moved on its own and found by a scan
  task automatic probe_reads();
    int changed[$];
    logic [15:0] address;
    logic [15:0] first;
    int bit_index;
    rft_counter_e counter;
    logic [15:0] counter_address[RFT_CNT_COUNT];
    logic [31:0] data;
    int stale_words = 0;

    scan(changed, 1'b0);
    foreach (image[word]) begin
      if (image[word] == RFT_ID_VALUE) line("RFT_ID", 32'(word * 4));
      if (image[word] == TOB_PRICE) line("RFT_TOB_PRICE", 32'(word * 4));
      if (image[word] == TOB_QUANTITY) line("RFT_TOB_QUANTITY", 32'(word * 4));
    end
    line({"RFT_BUILD(", BUILD, ")"}, image[RFT_REG_BUILD/4]);

    rollback_active = 1'b1;
    scan(changed, 1'b1);
    single_change("RFT_STATUS_ROLLBACK_ACTIVE", changed, address, bit_index);
    line("RFT_STATUS", 32'(address));
    line("RFT_STATUS_ROLLBACK_ACTIVE_SHIFT", bit_index);
    line("RFT_STATUS_ROLLBACK_ACTIVE_MASK", 32'(1) << bit_index);
    rollback_active = 1'b0;
    refresh(changed);

    for (int c = 0; c < CFG.channels; c++) begin
      string started;
      string gap_running;
      started = $sformatf("RFT_CHANNEL_STATE_STARTED_SHIFT(%0d)", c);
      gap_running = $sformatf("RFT_CHANNEL_STATE_GAP_RUNNING_SHIFT(%0d)", c);

      channel_state[c].started = 1'b1;
      scan(changed, 1'b1);
      single_change(started, changed, address, bit_index);
      line("RFT_CHANNEL_STATE", 32'(address));
      line(started, bit_index);
      channel_state[c].started = 1'b0;
      refresh(changed);

      channel_state[c].gap_running = 1'b1;
      scan(changed, 1'b1);
      single_change(gap_running, changed, address, bit_index);
      line("RFT_CHANNEL_STATE", 32'(address));
      line(gap_running, bit_index);
      channel_state[c].gap_running = 1'b0;
      refresh(changed);
    end

    // Sequence view and stale map from values that appear nowhere else
    for (int c = 0; c < CFG.channels; c++) begin
      channel_state[c].expected = 32'h5E00_0000 | 32'(c << 8) | 32'h1;
      channel_state[c].commit = 32'h5E00_0000 | 32'(c << 8) | 32'h2;
      channel_state[c].floor = 32'h5E00_0000 | 32'(c << 8) | 32'h3;
      channel_state[c].rewind_floor = 32'h5E00_0000 | 32'(c << 8) | 32'h4;
    end
    for (int w = 0; w < CFG.instruments / 32; w++) stale[w*32+:32] = {8'hA5, 8'(w), 16'h3C96};
    scan(changed, 1'b1);
    foreach (image[word]) begin
      for (int c = 0; c < CFG.channels; c++) begin
        if (image[word] == channel_state[c].expected)
          line($sformatf("RFT_SEQ_EXPECTED(%0d)", c), 32'(word * 4));
        if (image[word] == channel_state[c].commit)
          line($sformatf("RFT_SEQ_COMMIT(%0d)", c), 32'(word * 4));
        if (image[word] == channel_state[c].floor)
          line($sformatf("RFT_SEQ_FLOOR(%0d)", c), 32'(word * 4));
        if (image[word] == channel_state[c].rewind_floor)
          line($sformatf("RFT_SEQ_REWIND_FLOOR(%0d)", c), 32'(word * 4));
      end
      for (int w = 0; w < CFG.instruments / 32; w++) begin
        if (image[word] == {8'hA5, 8'(w), 16'h3C96}) begin
          line($sformatf("RFT_STALE(%0d)", w), 32'(word * 4));
          stale_words++;
        end
      end
    end
    line("RFT_STALE_WORDS", stale_words);
    if (changed.size() != CFG.channels * 4 + CFG.instruments / 32)
      line("STATUS_CHANGED_WORDS", changed.size());
    channel_state = '0;
    stale = '0;
    refresh(changed);

    // Counter k counts k + 1 pulses, so that its value names it
    counter = counter.first();
    while (counter != RFT_CNT_COUNT) begin
      repeat (int'(counter) + 1) pulse(counter.name());
      counter = counter.next();
    end
    pulse("");
    repeat (4) @(posedge clk);
    scan(changed, 1'b1);
    if (changed.size() != RFT_CNT_COUNT) line("COUNTER_CHANGED_WORDS", changed.size());
    foreach (changed[n]) begin
      data = image[changed[n]];
      counter = counter.first();
      while (counter != RFT_CNT_COUNT) begin
        if (data == 32'(counter) + 1) begin
          line($sformatf("RFT_COUNTER(%s)", counter.name()), 32'(changed[n] * 4));
          counter_address[counter] = 16'(changed[n] * 4);
        end
        counter = counter.next();
      end
    end
    first = counter_address[0];
    line("RFT_COUNTER_BASE", 32'(first));
    line("RFT_COUNTER_STRIDE", 32'(counter_address[1] - first));
  endtask

  // Bases and strides as the probed instances place them
  function automatic logic [31:0] at(input string name);
    if (!seen.exists(name)) begin
      $display("MISSING %s", name);
      return '1;
    end
    return seen[name];
  endfunction

  task automatic print_layout();
    line("RFT_CHANNEL_BASE", at("RFT_CHANNEL_CTRL(0)"));
    line("RFT_CHANNEL_STRIDE", at("RFT_CHANNEL_CTRL(1)") - at("RFT_CHANNEL_CTRL(0)"));
    line("RFT_SEQ_BASE", at("RFT_SEQ_EXPECTED(0)"));
    line("RFT_SEQ_STRIDE", at("RFT_SEQ_EXPECTED(1)") - at("RFT_SEQ_EXPECTED(0)"));
    line("RFT_STALE_BASE", at("RFT_STALE(0)"));
    line("RFT_INSTRUMENT_BASE", at("RFT_INSTRUMENT(0)"));
    line("RFT_INSTRUMENT_STRIDE", at("RFT_INSTRUMENT(1)") - at("RFT_INSTRUMENT(0)"));
    line("RFT_SPREAD_BASE", at("RFT_SPREAD_CTRL(0)"));
    line("RFT_SPREAD_STRIDE", at("RFT_SPREAD_CTRL(1)") - at("RFT_SPREAD_CTRL(0)"));
    line("RFT_THRESHOLD_BASE", at("RFT_THRESHOLD_CTRL(0,0)"));
    line("RFT_THRESHOLD_STRIDE", at("RFT_THRESHOLD_CTRL(1,0)") - at("RFT_THRESHOLD_CTRL(0,0)"));
    line("RFT_THRESHOLD_DIR_STRIDE", at("RFT_THRESHOLD_CTRL(0,1)") - at("RFT_THRESHOLD_CTRL(0,0)"));
  endtask

  initial begin
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    rollback_active = 1'b0;
    channel_state = '0;
    stale = '0;
    pulse("");
    list_fields();
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1;

    line("RFT_GAP_TIMEOUT_RESET", arb_ctrl.gap_timeout);
    line("RFT_DURATION_LIMIT_RESET", 32'(rx_ctrl.duration_limit));
    print_package();
    probe_reads();
    probe_writes();
    print_layout();
    $display("DONE");
    $finish;
  end

endmodule
