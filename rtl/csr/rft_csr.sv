// Register file on AXI4-Lite with the run-time configuration in regs, the event
// counters and the status views, handling one write and one read at a time. A write
// waits a cycle in its bank's stage register and each register takes the strobed
// bytes over its own value. A read picks a word per bank in the cycle after the
// address handshake and the bank in the next, so rvalid rises three cycles after the
// handshake, and a top-of-book read asks rft_book instead.
module rft_csr
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic clk,
    // The assertions sample the reset in disable iff, which is not a synchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // AXI4-Lite. The protection bits and the byte offset in the word are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output rft_regs_t regs,

    // Status
    input logic                                         rollback_active,
    input rft_channel_state_t [   RFT_CHANNELS_MAX-1:0] channel_state,
    input logic               [RFT_INSTRUMENTS_MAX-1:0] stale,

    // Top of book
    output logic                        tob_req_valid,
    output logic       [RFT_INST_W-1:0] tob_req_instrument,
    output logic                        tob_req_side,
    input  logic                        tob_rsp_valid,
    input  rft_level_t                  tob_rsp,

    // Counter increments
    input rft_rx_counts_t    rx_a_counts,
    input rft_rx_counts_t    rx_b_counts,
    input rft_rx_counts_t    rx_s_counts,
    input rft_arb_counts_t   arb_counts,
    input rft_book_counts_t  book_counts,
    input rft_recov_counts_t recov_counts,
    input rft_syst_counts_t  syst_counts,
    input rft_dec_counts_t   dec_counts
);

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned SPREADS = CFG.spreads;
  localparam int unsigned COUNTERS = RFT_CNT_COUNT;
  localparam int unsigned INCREMENT_W = 7;
  localparam logic [31:0] GAP_TIMEOUT_RESET = 32'd4096;
  localparam logic [15:0] DURATION_LIMIT_RESET = 16'd256;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Register word offsets inside a channel, spread and threshold block
  localparam logic [1:0] CHANNEL_CTRL = 2'd0;
  localparam logic [1:0] CHANNEL_PORTS = 2'd1;
  localparam logic [1:0] CHANNEL_GROUP = 2'd2;
  localparam logic [2:0] SPREAD_CTRL = 3'd0;
  localparam logic [2:0] SPREAD_LEGS = 3'd1;
  localparam logic [2:0] SPREAD_RATIOS = 3'd2;
  localparam logic [2:0] THRESHOLD_CTRL = 3'd0;
  localparam logic [2:0] THRESHOLD_LIMIT_LO = 3'd1;
  localparam logic [2:0] THRESHOLD_LIMIT_HI = 3'd2;
  localparam logic [2:0] THRESHOLD_MIN = 3'd3;
  localparam logic [2:0] THRESHOLD_MAX = 3'd4;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_SELECT,
    READ_MERGE,
    READ_TOB,
    READ_RESPOND
  } read_state_e;

  // Read banks: general, sequence, counter and stale blocks, then the
  // instrument, spread and threshold tables in banks of 128, 32 and 8 entries
  localparam int unsigned BANK_GENERAL = 0;
  localparam int unsigned BANK_SEQ = 1;
  localparam int unsigned BANK_COUNTER = 2;
  localparam int unsigned BANK_STALE = 3;
  localparam int unsigned BANK_INSTRUMENT = 4;
  localparam int unsigned BANK_SPREAD = 6;
  localparam int unsigned BANK_THRESHOLD = 8;
  localparam int unsigned READ_BANKS = 16;
  localparam int unsigned INSTRUMENT_BANK = 128;
  localparam int unsigned SPREAD_BANK = 32;
  localparam int unsigned THRESHOLD_BANK = 8;

  // Write banks: the general block, then the instrument, spread and threshold
  // tables in the same banks as for reads
  localparam int unsigned WRITE_GENERAL = 0;
  localparam int unsigned WRITE_INSTRUMENT = 1;
  localparam int unsigned WRITE_SPREAD = 3;
  localparam int unsigned WRITE_THRESHOLD = 5;
  localparam int unsigned WRITE_BANKS = 13;

  typedef struct packed {
    logic        valid;
    logic [9:2]  address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } write_stage_t;

  // Storage
  logic                                                active;
  logic                                                decisions_enable;
  logic           [           31:0]                    gap_timeout;
  logic           [           15:0]                    duration_limit;
  logic           [ RFT_INST_W-1:0]                    tob_instrument;
  logic                                                tob_side;
  logic           [   CHANNELS-1:0]                    channel_enable;
  logic           [   CHANNELS-1:0][             31:0] channel_ports;
  logic           [   CHANNELS-1:0][             31:0] channel_group;
  logic           [INSTRUMENTS-1:0]                    inst_enable;
  logic           [INSTRUMENTS-1:0][RFT_CHANNEL_W-1:0] inst_channel;
  logic           [    SPREADS-1:0][              1:0] spread_ctrl;
  logic           [    SPREADS-1:0][             31:0] spread_legs;
  logic           [    SPREADS-1:0][             10:0] spread_ratios;
  rft_threshold_t [    SPREADS-1:0][              1:0] thresholds;
  logic           [   COUNTERS-1:0][             31:0] counter;
  logic           [   COUNTERS-1:0][  INCREMENT_W-1:0] increment;

  // Write channel
  logic                                                aw_held;
  logic           [           15:2]                    aw_addr;
  logic                                                w_held;
  logic           [           31:0]                    w_data;
  logic           [            3:0]                    w_strobe;
  logic                                                write_go;
  write_stage_t   [WRITE_BANKS-1:0]                    write_stage;

  // Read channel
  read_state_e                                         read_state;
  logic           [           15:0]                    read_address;
  logic           [ READ_BANKS-1:0]                    read_hit;
  logic           [ READ_BANKS-1:0][              9:2] read_bank_address;
  logic           [ READ_BANKS-1:0][             31:0] read_bank_value;
  logic           [ READ_BANKS-1:0][             31:0] bank_value;
  logic                                                read_is_tob;

  function automatic logic [3:0] write_bank_of(input logic [15:8] address);
    if (address[15:12] == 4'h1) return 4'(WRITE_THRESHOLD) + 4'(address[11:9]);
    if (address[15:11] == 5'h01) return 4'(WRITE_SPREAD) + 4'(address[10]);
    if (address[15:10] == 6'h01) return 4'(WRITE_INSTRUMENT) + 4'(address[9]);
    if (address[15:8] == 8'h00) return 4'(WRITE_GENERAL);
    return 4'(WRITE_BANKS);
  endfunction

  function automatic logic [4:0] read_bank_of(input logic [15:8] address);
    if (address[15:12] == 4'h1) return 5'(BANK_THRESHOLD) + 5'(address[11:9]);
    if (address[15:11] == 5'h01) return 5'(BANK_SPREAD) + 5'(address[10]);
    if (address[15:10] == 6'h01) return 5'(BANK_INSTRUMENT) + 5'(address[9]);
    if (address[15:10] == 6'h00) return 5'(address[9:8]);
    return 5'(READ_BANKS);
  endfunction

  // The strobed bytes of data over the register's own value
  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[b*8+:8] = strobe[b] ? data[b*8+:8] : current[b*8+:8];
    return merged;
  endfunction

  // Handshakes
  assign s_axil_awready = active && !aw_held;
  assign s_axil_wready  = active && !w_held;
  assign s_axil_arready = active && (read_state == READ_IDLE);
  assign s_axil_bresp   = RESP_OKAY;
  assign s_axil_rresp   = RESP_OKAY;
  assign write_go       = aw_held && w_held && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      else if (write_go) aw_held <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      else if (write_go) w_held <= 1'b0;
      if (write_go) s_axil_bvalid <= 1'b1;
      else if (s_axil_bready) s_axil_bvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr[15:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data   <= s_axil_wdata;
      w_strobe <= s_axil_wstrb;
    end
  end

  // Write stage
  // Only the bank that is written loads its copy, so the data, strobe and
  // address bits of one copy fan out to that bank's registers only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_stage <= '0;
    end else begin
      for (int b = 0; b < WRITE_BANKS; b++) begin
        write_stage[b].valid <= write_go && (write_bank_of(aw_addr[15:8]) == 4'(b));
        if (write_go && (write_bank_of(aw_addr[15:8]) == 4'(b))) begin
          write_stage[b].address <= aw_addr[9:2];
          write_stage[b].data <= w_data;
          write_stage[b].strobe <= w_strobe;
        end
      end
    end
  end

  // General registers and channels
  write_stage_t general;

  assign general = write_stage[WRITE_GENERAL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decisions_enable <= 1'b0;
      gap_timeout <= GAP_TIMEOUT_RESET;
      duration_limit <= DURATION_LIMIT_RESET;
      tob_instrument <= '0;
      tob_side <= 1'b0;
    end else if (general.valid) begin
      case ({
        8'h00, general.address[7:2], 2'b00
      })
        RFT_REG_CONTROL: begin
          if (general.strobe[0]) decisions_enable <= general.data[0];
        end
        RFT_REG_GAP_TIMEOUT: gap_timeout <= merge(gap_timeout, general.data, general.strobe);
        RFT_REG_DURATION_LIMIT: begin
          duration_limit <= 16'(merge(32'(duration_limit), general.data, general.strobe));
        end
        RFT_REG_TOB_SELECT: begin
          {tob_side, tob_instrument} <=
              9'(merge(32'({tob_side, tob_instrument}), general.data, general.strobe));
        end
        default: ;
      endcase
    end
  end

  // Channel registers at 0x0040 + 16c
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_enable <= '0;
      channel_ports  <= '0;
      channel_group  <= '0;
    end else if (general.valid && (general.address[7:6] == 2'd1)) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (general.address[5:4] == 2'(c)) begin
          case (general.address[3:2])
            CHANNEL_CTRL: begin
              if (general.strobe[0]) channel_enable[c] <= general.data[0];
            end
            CHANNEL_PORTS: begin
              channel_ports[c] <= merge(channel_ports[c], general.data, general.strobe);
            end
            CHANNEL_GROUP: begin
              channel_group[c] <= merge(channel_group[c], general.data, general.strobe);
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Instrument table at 0x0400 + 4i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_enable  <= '0;
      inst_channel <= '0;
    end else begin
      for (int i = 0; i < INSTRUMENTS; i++) begin
        write_stage_t stage;
        stage = write_stage[WRITE_INSTRUMENT+i/INSTRUMENT_BANK];
        if (stage.valid && (stage.address[8:2] == 7'(i % INSTRUMENT_BANK))) begin
          if (stage.strobe[1]) inst_enable[i] <= stage.data[8];
          if (stage.strobe[0]) inst_channel[i] <= stage.data[RFT_CHANNEL_W-1:0];
        end
      end
    end
  end

  // Spread table at 0x0800 + 32s
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_ctrl   <= '0;
      spread_legs   <= '0;
      spread_ratios <= '0;
    end else begin
      for (int s = 0; s < SPREADS; s++) begin
        write_stage_t stage;
        stage = write_stage[WRITE_SPREAD+s/SPREAD_BANK];
        if (stage.valid && (stage.address[9:5] == 5'(s % SPREAD_BANK))) begin
          case (stage.address[4:2])
            SPREAD_CTRL: begin
              if (stage.strobe[0]) spread_ctrl[s] <= stage.data[1:0];
            end
            SPREAD_LEGS: spread_legs[s] <= merge(spread_legs[s], stage.data, stage.strobe);
            SPREAD_RATIOS: begin
              spread_ratios[s] <= 11'(merge(32'(spread_ratios[s]), stage.data, stage.strobe)) &
                  11'h777;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Thresholds at 0x1000 + 64s + 32d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SPREADS; s++) thresholds[s] <= '0;
    end else begin
      for (int s = 0; s < SPREADS; s++) begin
        for (int d = 0; d < 2; d++) begin
          write_stage_t stage;
          stage = write_stage[WRITE_THRESHOLD+s/THRESHOLD_BANK];
          if (stage.valid && (stage.address[8:6] == 3'(s % THRESHOLD_BANK)) &&
              (stage.address[5] == 1'(d))) begin
            case (stage.address[4:2])
              THRESHOLD_CTRL: begin
                if (stage.strobe[0]) thresholds[s][d].enable <= stage.data[0];
              end
              THRESHOLD_LIMIT_LO: begin
                thresholds[s][d].limit[31:0] <=
                    merge(thresholds[s][d].limit[31:0], stage.data, stage.strobe);
              end
              THRESHOLD_LIMIT_HI: begin
                if (stage.strobe[0]) thresholds[s][d].limit[35:32] <= stage.data[3:0];
              end
              THRESHOLD_MIN: begin
                thresholds[s][d].min_quantity <= RFT_DEC_QTY_W
                    '(merge(32'(thresholds[s][d].min_quantity), stage.data, stage.strobe));
              end
              THRESHOLD_MAX: begin
                thresholds[s][d].max_quantity <= RFT_DEC_QTY_W
                    '(merge(32'(thresholds[s][d].max_quantity), stage.data, stage.strobe));
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // Configuration out
  always_comb begin
    regs.gap_timeout = gap_timeout;
    regs.duration_limit = duration_limit;
    regs.decisions_enable = decisions_enable;
    for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
      regs.channel_enable[c] = (c < CHANNELS) && channel_enable[c%CHANNELS];
      regs.incr_port[c] = (c < CHANNELS) ? channel_ports[c%CHANNELS][15:0] : '0;
      regs.snap_port[c] = (c < CHANNELS) ? channel_ports[c%CHANNELS][31:16] : '0;
      regs.group_addr[c] = (c < CHANNELS) ? channel_group[c%CHANNELS] : '0;
    end
    for (int i = 0; i < RFT_INSTRUMENTS_MAX; i++) begin
      regs.inst_enable[i]  = (i < INSTRUMENTS) && inst_enable[i%INSTRUMENTS];
      regs.inst_channel[i] = (i < INSTRUMENTS) ? inst_channel[i%INSTRUMENTS] : '0;
    end
    for (int s = 0; s < RFT_SPREADS_MAX; s++) begin
      regs.spreads[s] = '0;
      regs.thresholds[s] = '0;
      if (s < SPREADS) begin
        regs.spreads[s].enable = spread_ctrl[s%SPREADS][0];
        regs.spreads[s].listed_enable = spread_ctrl[s%SPREADS][1];
        regs.spreads[s].listed = spread_legs[s%SPREADS][31:24];
        for (int leg = 0; leg < RFT_LEGS_MAX; leg++) begin
          regs.spreads[s].leg[leg]   = spread_legs[s%SPREADS][leg*8+:8];
          regs.spreads[s].ratio[leg] = spread_ratios[s%SPREADS][leg*4+:RFT_RATIO_W];
        end
        // The calendar build is always leg 0 minus leg 1
        if (!CFG.ratio_build) begin
          regs.spreads[s].ratio[0] = RFT_RATIO_W'(1);
          regs.spreads[s].ratio[1] = RFT_RATIO_W'(-1);
          regs.spreads[s].ratio[2] = '0;
        end
        regs.thresholds[s] = thresholds[s%SPREADS];
      end
    end
  end

  // Counter increments, registered once to keep the unit outputs off the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment <= '0;
    end else begin
      increment <= '0;
      increment[RFT_CNT_FRAME_GOOD_A] <= INCREMENT_W'(rx_a_counts.frame_good);
      increment[RFT_CNT_FRAME_GOOD_B] <= INCREMENT_W'(rx_b_counts.frame_good);
      increment[RFT_CNT_FRAME_GOOD_S] <= INCREMENT_W'(rx_s_counts.frame_good);
      increment[RFT_CNT_FRAME_BAD_A] <= INCREMENT_W'(rx_a_counts.frame_bad);
      increment[RFT_CNT_FRAME_BAD_B] <= INCREMENT_W'(rx_b_counts.frame_bad);
      increment[RFT_CNT_FRAME_BAD_S] <= INCREMENT_W'(rx_s_counts.frame_bad);
      increment[RFT_CNT_HEADER_DROP_A] <= INCREMENT_W'(rx_a_counts.header_drop);
      increment[RFT_CNT_HEADER_DROP_B] <= INCREMENT_W'(rx_b_counts.header_drop);
      increment[RFT_CNT_HEADER_DROP_S] <= INCREMENT_W'(rx_s_counts.header_drop);
      increment[RFT_CNT_MALFORMED_A] <= INCREMENT_W'(rx_a_counts.malformed);
      increment[RFT_CNT_MALFORMED_B] <= INCREMENT_W'(rx_b_counts.malformed);
      increment[RFT_CNT_MALFORMED_S] <= INCREMENT_W'(rx_s_counts.malformed);
      increment[RFT_CNT_APPLIED] <= INCREMENT_W'(arb_counts.applied);
      increment[RFT_CNT_SHADOW] <= INCREMENT_W'(arb_counts.shadow);
      increment[RFT_CNT_DUPLICATE] <= INCREMENT_W'(arb_counts.duplicate);
      increment[RFT_CNT_AHEAD] <= INCREMENT_W'(arb_counts.ahead);
      increment[RFT_CNT_GAP] <= INCREMENT_W'(arb_counts.gap);
      increment[RFT_CNT_EXPIRY] <= INCREMENT_W'(arb_counts.expiry);
      increment[RFT_CNT_OVERFLOW_A] <= INCREMENT_W'(arb_counts.overflow_a);
      increment[RFT_CNT_OVERFLOW_B] <= INCREMENT_W'(arb_counts.overflow_b);
      increment[RFT_CNT_ECC_CORRECTED] <= INCREMENT_W'(book_counts.ecc_corrected);
      increment[RFT_CNT_ECC_UNCORRECTED] <= INCREMENT_W'(book_counts.ecc_uncorrected);
      increment[RFT_CNT_INTEGRITY_FAIL] <= INCREMENT_W'(book_counts.integrity_fail);
      increment[RFT_CNT_ROLLBACK] <= INCREMENT_W'(book_counts.rollback);
      increment[RFT_CNT_JOURNAL_FULL] <= INCREMENT_W'(book_counts.journal_full);
      increment[RFT_CNT_SNAP_APPLIED] <= INCREMENT_W'(recov_counts.snap_applied);
      increment[RFT_CNT_SNAP_REJECTED_OLD] <= INCREMENT_W'(recov_counts.snap_rejected_old);
      increment[RFT_CNT_SNAP_REJECTED_AHEAD] <= INCREMENT_W'(recov_counts.snap_rejected_ahead);
      increment[RFT_CNT_SNAP_REJECTED_JOURNAL] <= INCREMENT_W'(recov_counts.snap_rejected_journal);
      increment[RFT_CNT_SNAP_IGNORED] <= INCREMENT_W'(recov_counts.snap_ignored);
      increment[RFT_CNT_SNAP_MALFORMED] <= INCREMENT_W'(recov_counts.snap_malformed);
      increment[RFT_CNT_SNAP_NO_ROOM] <= INCREMENT_W'(recov_counts.snap_no_room);
      increment[RFT_CNT_POOL_DISCARD] <= INCREMENT_W'(recov_counts.pool_discard);
      increment[RFT_CNT_WINDOW_DROP] <= INCREMENT_W'(recov_counts.window_drop);
      increment[RFT_CNT_JOB] <= INCREMENT_W'(syst_counts.job);
      increment[RFT_CNT_COALESCED] <= INCREMENT_W'(syst_counts.coalesced);
      increment[RFT_CNT_DECISION] <= INCREMENT_W'(dec_counts.decision);
      increment[RFT_CNT_DECISION_DROPPED] <= INCREMENT_W'(dec_counts.decision_dropped);
      increment[RFT_CNT_RETRACT] <= INCREMENT_W'(dec_counts.retract);
      increment[RFT_CNT_NOTIFICATION] <= INCREMENT_W'(dec_counts.notification);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) counter[k] <= counter[k] + 32'(increment[k]);
    end
  end

  // Read, first stage
  // The large tables are split into banks. Each bank has its own copy of the
  // read address, loaded only when the read falls in it, and picks its word
  // into read_bank_value, so that no address bit drives the whole file.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hit <= '0;
      read_bank_address <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      for (int b = 0; b < READ_BANKS; b++) begin
        read_hit[b] <= read_bank_of(s_axil_araddr[15:8]) == 5'(b);
        if (read_bank_of(s_axil_araddr[15:8]) == 5'(b)) begin
          read_bank_address[b] <= s_axil_araddr[9:2];
        end
      end
    end
  end

  for (genvar b = 0; b < READ_BANKS; b++) begin : g_read_bank
    // A bank decodes only the address bits inside its own block
    /* verilator lint_off UNUSEDSIGNAL */
    logic [9:0] address;
    /* verilator lint_on UNUSEDSIGNAL */

    assign address = {read_bank_address[b], 2'b00};

    if (b == BANK_GENERAL) begin : g_general
      always_comb begin
        logic [1:0] channel;
        channel = address[5:4];
        bank_value[b] = '0;
        case (address[7:0])
          RFT_REG_ID[7:0]: bank_value[b] = RFT_ID_VALUE;
          RFT_REG_BUILD[7:0]: bank_value[b] = {23'b0, CFG.ratio_build, 4'b0, 4'(CFG.legs)};
          RFT_REG_CONTROL[7:0]: bank_value[b] = 32'(decisions_enable);
          RFT_REG_STATUS[7:0]: bank_value[b] = 32'(rollback_active);
          RFT_REG_GAP_TIMEOUT[7:0]: bank_value[b] = gap_timeout;
          RFT_REG_DURATION_LIMIT[7:0]: bank_value[b] = 32'(duration_limit);
          RFT_REG_TOB_SELECT[7:0]: bank_value[b] = 32'({tob_side, tob_instrument});
          default: begin
            if ((address[7:6] == 2'd1) && (32'(channel) < CHANNELS)) begin
              case (address[3:2])
                CHANNEL_CTRL: bank_value[b] = 32'(channel_enable[channel]);
                CHANNEL_PORTS: bank_value[b] = channel_ports[channel];
                CHANNEL_GROUP: bank_value[b] = channel_group[channel];
                default: ;
              endcase
            end
          end
        endcase
      end
    end else if (b == BANK_SEQ) begin : g_seq
      always_comb begin
        logic [1:0] channel;
        channel = address[5:4];
        bank_value[b] = '0;
        if ((address[7:6] == 2'd0) && (32'(channel) < CHANNELS)) begin
          case (address[3:2])
            2'd0: bank_value[b] = channel_state[channel].expected;
            2'd1: bank_value[b] = channel_state[channel].commit;
            2'd2: bank_value[b] = channel_state[channel].floor;
            default: bank_value[b] = channel_state[channel].rewind_floor;
          endcase
        end
      end
    end else if (b == BANK_COUNTER) begin : g_counter
      always_comb begin
        bank_value[b] = '0;
        if (32'(address[7:2]) < COUNTERS) bank_value[b] = counter[address[7:2]];
      end
    end else if (b == BANK_STALE) begin : g_stale
      always_comb begin
        bank_value[b] = '0;
        if (address[7:5] == 3'd0) begin
          bank_value[b] = stale[address[4:2]*32+:32];
        end else if (address[7:0] == RFT_REG_CHANNEL_STATE[7:0]) begin
          for (int c = 0; c < CHANNELS; c++) begin
            bank_value[b][c]   = channel_state[c].started;
            bank_value[b][4+c] = channel_state[c].gap_running;
          end
        end
      end
    end else if (b < BANK_SPREAD) begin : g_instrument
      always_comb begin
        int unsigned index;
        bank_value[b] = '0;
        index = (b - BANK_INSTRUMENT) * INSTRUMENT_BANK + 32'(address[8:2]);
        if (index < INSTRUMENTS) begin
          bank_value[b][8] = inst_enable[index];
          bank_value[b][RFT_CHANNEL_W-1:0] = inst_channel[index];
        end
      end
    end else if (b < BANK_THRESHOLD) begin : g_spread
      always_comb begin
        int unsigned index;
        bank_value[b] = '0;
        index = (b - BANK_SPREAD) * SPREAD_BANK + 32'(address[9:5]);
        if (index < SPREADS) begin
          case (address[4:2])
            SPREAD_CTRL: bank_value[b] = 32'(spread_ctrl[index]);
            SPREAD_LEGS: bank_value[b] = spread_legs[index];
            SPREAD_RATIOS: bank_value[b] = 32'(spread_ratios[index]);
            default: ;
          endcase
        end
      end
    end else begin : g_threshold
      always_comb begin
        int unsigned index;
        logic        direction;
        bank_value[b] = '0;
        index = (b - BANK_THRESHOLD) * THRESHOLD_BANK + 32'(address[8:6]);
        direction = address[5];
        if (index < SPREADS) begin
          case (address[4:2])
            THRESHOLD_CTRL: bank_value[b] = 32'(thresholds[index][direction].enable);
            THRESHOLD_LIMIT_LO: bank_value[b] = thresholds[index][direction].limit[31:0];
            THRESHOLD_LIMIT_HI: bank_value[b] = 32'(thresholds[index][direction].limit[35:32]);
            THRESHOLD_MIN: bank_value[b] = 32'(thresholds[index][direction].min_quantity);
            THRESHOLD_MAX: bank_value[b] = 32'(thresholds[index][direction].max_quantity);
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_state == READ_SELECT) read_bank_value <= bank_value;
  end

  // Read sequence
  assign read_is_tob = (read_address == RFT_REG_TOB_PRICE) ||
      (read_address == RFT_REG_TOB_QUANTITY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      read_address <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= '0;
      tob_req_valid <= 1'b0;
    end else begin
      tob_req_valid <= 1'b0;
      case (read_state)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            read_address <= {s_axil_araddr[15:2], 2'b00};
            read_state   <= READ_SELECT;
          end
        end
        READ_SELECT: begin
          if (read_is_tob) begin
            tob_req_valid <= 1'b1;
            read_state <= READ_TOB;
          end else begin
            read_state <= READ_MERGE;
          end
        end
        READ_MERGE: begin
          s_axil_rdata <= '0;
          for (int b = 0; b < READ_BANKS; b++) begin
            if (read_hit[b]) s_axil_rdata <= read_bank_value[b];
          end
          s_axil_rvalid <= 1'b1;
          read_state <= READ_RESPOND;
        end
        READ_TOB: begin
          if (tob_rsp_valid) begin
            s_axil_rdata <= (read_address == RFT_REG_TOB_PRICE) ? tob_rsp.price : tob_rsp.quantity;
            s_axil_rvalid <= 1'b1;
            read_state <= READ_RESPOND;
          end
        end
        default: begin
          if (s_axil_rready) begin
            s_axil_rvalid <= 1'b0;
            read_state <= READ_IDLE;
          end
        end
      endcase
    end
  end

  assign tob_req_instrument = tob_instrument;
  assign tob_req_side = tob_side;

  // AXI4-Lite handshakes
`ifndef SYNTHESIS
  property write_response_held;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid;
  endproperty
  property read_response_held;
    @(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    );
  endproperty
  property read_one_at_a_time;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready;
  endproperty
  property tob_answer_expected;
    @(posedge clk) disable iff (!rst_n) tob_rsp_valid |-> (read_state == READ_TOB);
  endproperty
  property write_response_after_write;
    @(posedge clk) disable iff (!rst_n) $rose(
        s_axil_bvalid
    ) |-> $past(
        write_go
    );
  endproperty
  assert property (write_response_held);
  assert property (read_response_held);
  assert property (read_one_at_a_time);
  assert property (tob_answer_expected);
  assert property (write_response_after_write);
`endif

endmodule
