// Ladder result rows, the ladder read port and the pending notifications.
// Every job that reaches the tail writes all ladders of its spread in one cycle, and
// the version, validity, tags and the job's spread definition sit in flops beside the
// RAMs, so a read samples them in the cycle it reads the RAM and always returns one
// whole row. Reads queue in a two-entry request buffer behind a registered ready and
// run one per cycle while the response side takes them. Row state is selected with
// one-hot registers decoded a cycle early, and the stale map is looked up when the
// response is loaded.
module rft_dec_result
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type ladder_t = rft_ladder_level_t[CFG.levels-1:0],
    parameter type tail_t = struct packed {
      logic [RFT_SPREAD_W-1:0] spread;
      rft_tags_t tags;
      logic kill;
      rft_spread_def_t definition;
      logic [RFT_KINDS-1:0] ladder_valid;
      ladder_t [RFT_KINDS-1:0] ladders;
      logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_price;
    },
    parameter type ladder_req_t = rft_ladder_req_t,
    parameter type ladder_rsp_t = rft_ladder_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in disable iff, which is not a synchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [CFG.instruments-1:0] stale,

    // Issued spread a cycle after its issue, and the array tail
    input logic  [RFT_SPREAD_W-1:0] issue_spread_q,
    input logic                     tail_valid,
    input tail_t                    tail,

    // Ladder read port
    input  logic        ladder_req_valid,
    output logic        ladder_req_ready,
    input  ladder_req_t ladder_req,
    output logic        ladder_rsp_valid,
    input  logic        ladder_rsp_ready,
    output ladder_rsp_t ladder_rsp,

    // Next notification
    output logic                          notify_valid,
    output logic      [ RFT_SPREAD_W-1:0] notify_spread,
    output logic      [RFT_VERSION_W-1:0] notify_version,
    output logic      [    RFT_KINDS-1:0] notify_ladder_valid,
    output rft_tags_t                     notify_tags,
    input  logic                          notify_take
);

  localparam int unsigned SPREADS = CFG.spreads;
  localparam int unsigned ADDR_W = rft_clog2(SPREADS);
  localparam int unsigned KINDS_BUILT = CFG.ratio_build ? 4 : RFT_KINDS;
  localparam int unsigned LADDER_W = $bits(ladder_t);
  localparam int unsigned INST_INDEX_W = rft_clog2(CFG.instruments);
  localparam int unsigned LEG_PRICES_W = 2 * RFT_LEGS_MAX * RFT_PRICE_W;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (SPREADS + GROUP - 1) / GROUP;
  localparam int unsigned PICK_W = rft_clog2(GROUPS * GROUP);
  localparam int unsigned TAIL_SPREAD_DELAY = rft_issue_to_tail(CFG) - 2;

  typedef logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_prices_t;

  typedef struct packed {
    ladder_req_t        request;
    logic [SPREADS-1:0] select;
  } request_t;

  // Row state in flops
  logic            [          SPREADS-1:0][RFT_VERSION_W-1:0] version;
  logic            [          SPREADS-1:0][    RFT_KINDS-1:0] ladder_valid;
  rft_tags_t       [          SPREADS-1:0]                    row_tags;
  logic            [          SPREADS-1:0]                    written;
  rft_spread_def_t [          SPREADS-1:0]                    row_definition;
  logic            [          SPREADS-1:0]                    pending;
  logic            [TAIL_SPREAD_DELAY-1:0][ RFT_SPREAD_W-1:0] tail_spread;
  logic            [          SPREADS-1:0]                    tail_select;
  logic                                                       row_write;
  logic            [           ADDR_W-1:0]                    write_addr;
  logic            [        RFT_KINDS-1:0]                    write_valid;

  // Read pipeline
  logic                                                       req_push;
  logic                                                       req_pop;
  logic                                                       req_empty;
  logic                                                       req_full;
  logic            [      REQ_COUNT_W-1:0]                    req_count;
  logic            [      REQ_COUNT_W-1:0]                    req_count_next;
  logic            [      REQ_COUNT_W-1:0]                    req_push_slot;
  request_t                                                   req_incoming;
  request_t        [        REQ_DEPTH-1:0]                    req_slot;
  ladder_req_t                                                req_head;
  logic            [          SPREADS-1:0]                    read_select;
  logic            [           ADDR_W-1:0]                    read_addr;
  logic                                                       read_busy;
  rft_kind_e                                                  read_kind;
  logic            [    RFT_VERSION_W-1:0]                    read_version;
  logic            [        RFT_KINDS-1:0]                    read_ladder_valid;
  rft_tags_t                                                  read_tags;
  logic                                                       read_written;
  rft_spread_def_t                                            read_definition;
  logic                                                       rsp_free;
  logic                                                       rsp_load;
  logic                                                       rsp_stale;

  // Read stage, RAM outputs and sampled row state
  logic                                                       stage_valid;
  logic            [     RFT_SPREAD_W-1:0]                    stage_spread;
  rft_kind_e                                                  stage_kind;
  logic            [    RFT_VERSION_W-1:0]                    stage_version;
  logic                                                       stage_ladder_valid;
  rft_tags_t                                                  stage_tags;
  logic                                                       stage_written;
  // The spread's enable plays no part in staleness
  /* verilator lint_off UNUSEDSIGNAL */
  rft_spread_def_t                                            stage_definition;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [      KINDS_BUILT-1:0][     LADDER_W-1:0] ram_ladder;
  logic            [     LEG_PRICES_W-1:0]                    ram_leg_prices;
  leg_prices_t                                                stage_leg_prices;
  ladder_t                                                    stage_ladder;
  rft_ladder_t                                                rsp_ladder;

  // Notification pick
  logic            [           ADDR_W-1:0]                    notify_index;
  logic            [          SPREADS-1:0]                    notify_select;
  logic            [           ADDR_W-1:0]                    last_index;
  logic            [           ADDR_W-1:0]                    base_index;
  logic            [     GROUPS*GROUP-1:0]                    pending_wide;
  logic            [     GROUPS*GROUP-1:0]                    pending_rest;
  logic                                                       pick_stay_valid;
  logic            [           PICK_W-1:0]                    pick_stay;
  logic                                                       pick_next_valid;
  logic            [           PICK_W-1:0]                    pick_next;

  // Tail row select. The issued spread is carried to the cycle before the tail and
  // decoded there, so the row enables do not wait for the tail's spread to arrive.
  always_ff @(posedge clk) begin
    tail_spread[0] <= issue_spread_q;
    for (int unsigned d = 1; d < TAIL_SPREAD_DELAY; d++) tail_spread[d] <= tail_spread[d-1];
    for (int unsigned s = 0; s < SPREADS; s++) begin
      tail_select[s] <= (32'(tail_spread[TAIL_SPREAD_DELAY-1]) == s);
    end
  end

  // Tail write
  assign row_write   = tail_valid && !tail.kill;
  assign write_addr  = ADDR_W'(tail.spread);
  // The ratio build has no implied-out ladders
  assign write_valid = CFG.ratio_build ? (tail.ladder_valid & 8'h0F) : tail.ladder_valid;

  for (genvar kind = 0; kind < KINDS_BUILT; kind++) begin : g_ladder_ram
    rft_ram_1r1w #(
        .DEPTH(SPREADS),
        .WIDTH(LADDER_W)
    ) u_ram (
        .clk(clk),
        .write_enable(row_write),
        .write_addr(write_addr),
        .write_data(tail.ladders[kind]),
        .read_enable(req_pop && (req_head.kind == rft_kind_e'(kind))),
        .read_addr(read_addr),
        .read_data(ram_ladder[kind])
    );
  end

  rft_ram_1r1w #(
      .DEPTH(SPREADS),
      .WIDTH(LEG_PRICES_W)
  ) u_leg_price_ram (
      .clk(clk),
      .write_enable(row_write),
      .write_addr(write_addr),
      .write_data(tail.leg_price),
      .read_enable(req_pop),
      .read_addr(read_addr),
      .read_data(ram_leg_prices)
  );

  // Each row increments its own version, so a write needs no read mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      version      <= '0;
      ladder_valid <= '0;
      row_tags     <= '0;
      written      <= '0;
    end else begin
      for (int unsigned s = 0; s < SPREADS; s++) begin
        if (row_write && tail_select[s]) begin
          version[s]      <= version[s] + 1'b1;
          ladder_valid[s] <= write_valid;
          row_tags[s]     <= tail.tags;
          written[s]      <= 1'b1;
        end
      end
    end
  end

  // The read port checks staleness against the instruments the row was built from
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SPREADS; s++) begin
      if (row_write && tail_select[s]) row_definition[s] <= tail.definition;
    end
  end

  // Request buffer
  assign req_push = ladder_req_valid && ladder_req_ready;
  assign rsp_free = !ladder_rsp_valid || ladder_rsp_ready;
  assign read_busy = stage_valid && !rsp_free;
  assign req_pop = !req_empty && !read_busy;
  assign req_count_next = req_count + REQ_COUNT_W'(req_push) - REQ_COUNT_W'(req_pop);

  // The head is always slot 0, so the read address and the one-hot select come
  // straight from flops instead of a pointer mux that would drive every row.
  assign req_empty = (req_count == '0);
  assign req_full = (req_count == REQ_COUNT_W'(REQ_DEPTH));
  assign req_push_slot = req_count - REQ_COUNT_W'(req_pop);
  assign req_head = req_slot[0].request;
  assign read_select = req_slot[0].select;

  always_comb begin
    req_incoming.request = ladder_req;
    for (int unsigned s = 0; s < SPREADS; s++) begin
      req_incoming.select[s] = (32'(ladder_req.spread) == s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_count <= '0;
    else req_count <= req_count_next;
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      if (req_push && (req_push_slot == REQ_COUNT_W'(i))) req_slot[i] <= req_incoming;
      else if (req_pop && (i + 1 < REQ_DEPTH)) req_slot[i] <= req_slot[i+1];
    end
  end

  // Ready is a flop, so it only promises room that exists whatever the response side does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ladder_req_ready <= 1'b0;
    else ladder_req_ready <= (req_count_next < REQ_COUNT_W'(REQ_DEPTH));
  end

  // Row state and stored definition of the head request. A spread past the table
  // has no select bit and reads as an invalid row of zeros.
  assign read_addr = ADDR_W'(req_head.spread);
  assign read_kind = req_head.kind;

  always_comb begin
    read_version = '0;
    read_ladder_valid = '0;
    read_tags = '0;
    read_written = 1'b0;
    read_definition = '0;
    for (int unsigned s = 0; s < SPREADS; s++) begin
      read_version = read_version | ({RFT_VERSION_W{read_select[s]}} & version[s]);
      read_ladder_valid = read_ladder_valid | ({RFT_KINDS{read_select[s]}} & ladder_valid[s]);
      read_tags = read_tags | ({$bits(rft_tags_t) {read_select[s]}} & row_tags[s]);
      read_written = read_written | (read_select[s] & written[s]);
      read_definition = read_definition |
          ({$bits(rft_spread_def_t) {read_select[s]}} & row_definition[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= 1'b0;
    else if (req_pop) stage_valid <= 1'b1;
    else if (rsp_free) stage_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      stage_spread <= req_head.spread;
      stage_kind <= read_kind;
      stage_version <= read_version;
      stage_ladder_valid <= read_ladder_valid[read_kind];
      stage_tags <= read_tags;
      stage_written <= read_written;
      stage_definition <= read_definition;
    end
  end

  // An instrument past the table has no book and counts as stale
  function automatic logic instrument_stale(input logic [CFG.instruments-1:0] map,
                                            input logic [RFT_INST_W-1:0] instrument);
    return (32'(instrument) >= CFG.instruments) || map[INST_INDEX_W'(instrument)];
  endfunction

  // Staleness when the response is loaded, a cycle after the row was read
  always_comb begin
    logic legs_stale;
    logic listed_stale;
    legs_stale = 1'b0;
    for (int unsigned index = 0; index < CFG.legs; index++) begin
      if (!CFG.ratio_build || (stage_definition.ratio[index] != '0)) begin
        legs_stale = legs_stale || instrument_stale(stale, stage_definition.leg[index]);
      end
    end
    listed_stale = instrument_stale(stale, stage_definition.listed);
    case (stage_kind)
      RFT_KIND_IN_BID, RFT_KIND_IN_ASK: rsp_stale = legs_stale;
      RFT_KIND_CONS_BID, RFT_KIND_CONS_ASK:
      rsp_stale = legs_stale || (stage_definition.listed_enable && listed_stale);
      RFT_KIND_OUT0_BID, RFT_KIND_OUT0_ASK:
      rsp_stale = listed_stale || instrument_stale(stale, stage_definition.leg[1]);
      default: rsp_stale = listed_stale || instrument_stale(stale, stage_definition.leg[0]);
    endcase
  end

  // Response register
  assign rsp_load = stage_valid && rsp_free;
  assign stage_leg_prices = leg_prices_t'(ram_leg_prices);

  // Levels past CFG.levels read as zero at the port
  always_comb begin
    stage_ladder = '0;
    for (int unsigned kind = 0; kind < KINDS_BUILT; kind++) begin
      if (stage_kind == rft_kind_e'(kind)) stage_ladder = ladder_t'(ram_ladder[kind]);
    end
    rsp_ladder = '0;
    rsp_ladder[CFG.levels-1:0] = stage_ladder;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ladder_rsp_valid <= 1'b0;
    else if (rsp_load) ladder_rsp_valid <= 1'b1;
    else if (ladder_rsp_ready) ladder_rsp_valid <= 1'b0;
  end

  // A row that was never written returns zeros rather than uninitialised RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ladder_rsp <= '0;
    end else if (rsp_load) begin
      ladder_rsp.spread <= stage_spread;
      ladder_rsp.kind <= stage_kind;
      ladder_rsp.version <= stage_version;
      ladder_rsp.valid <= stage_ladder_valid && !rsp_stale;
      ladder_rsp.tags <= stage_tags;
      ladder_rsp.leg_price <= stage_written ? stage_leg_prices[stage_kind[0]] : '0;
      ladder_rsp.ladder <= stage_written ? rsp_ladder : '0;
    end
  end

  // Pending notifications
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int unsigned s = 0; s < SPREADS; s++) begin
        if (row_write && tail_select[s]) pending[s] <= 1'b1;
        else if (notify_take && notify_select[s]) pending[s] <= 1'b0;
      end
    end
  end

  // Round robin in two levels of eight so that the pick stays shallow
  function automatic logic [PICK_W:0] lowest_set(input logic [GROUPS*GROUP-1:0] bits);
    logic        [GROUPS-1:0] group_any;
    logic        [ GROUP-1:0] group_bits;
    int unsigned              group_index;
    int unsigned              bit_index;
    for (int unsigned g = 0; g < GROUPS; g++) group_any[g] = |bits[g*GROUP+:GROUP];
    group_index = 0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) group_index = g;
    end
    group_bits = bits[group_index*GROUP+:GROUP];
    bit_index  = 0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (group_bits[b]) bit_index = b;
    end
    return {|group_any, PICK_W'(group_index * GROUP + bit_index)};
  endfunction

  function automatic logic [PICK_W:0] round_robin(input logic [GROUPS*GROUP-1:0] bits,
                                                  input logic [ADDR_W-1:0] after);
    logic [GROUPS*GROUP-1:0] above;
    logic [PICK_W:0] upper;
    for (int unsigned i = 0; i < GROUPS * GROUP; i++) above[i] = (i > 32'(after));
    upper = lowest_set(bits & above);
    return upper[PICK_W] ? upper : lowest_set(bits);
  endfunction

  assign pending_wide = (GROUPS * GROUP)'(pending);
  assign base_index   = notify_take ? notify_index : last_index;

  always_comb begin
    pending_rest = pending_wide & ~(GROUPS * GROUP)'(notify_select);
    {pick_stay_valid, pick_stay} = round_robin(pending_wide, last_index);
    {pick_next_valid, pick_next} = round_robin(pending_rest, notify_index);
  end

  // The candidate is picked a cycle ahead; a take moves it on at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_valid  <= 1'b0;
      notify_index  <= '0;
      notify_select <= '0;
      last_index    <= '0;
    end else begin
      last_index <= base_index;
      if (notify_take) begin
        notify_valid <= pick_next_valid;
        notify_index <= ADDR_W'(pick_next);
        for (int unsigned s = 0; s < SPREADS; s++) begin
          notify_select[s] <= pick_next_valid && (32'(pick_next) == s);
        end
      end else begin
        notify_valid <= pick_stay_valid;
        notify_index <= ADDR_W'(pick_stay);
        for (int unsigned s = 0; s < SPREADS; s++) begin
          notify_select[s] <= pick_stay_valid && (32'(pick_stay) == s);
        end
      end
    end
  end

  assign notify_spread = RFT_SPREAD_W'(notify_index);

  always_comb begin
    notify_version = '0;
    notify_ladder_valid = '0;
    notify_tags = '0;
    for (int unsigned s = 0; s < SPREADS; s++) begin
      notify_version = notify_version | ({RFT_VERSION_W{notify_select[s]}} & version[s]);
      notify_ladder_valid = notify_ladder_valid | ({RFT_KINDS{notify_select[s]}} & ladder_valid[s]);
      notify_tags = notify_tags | ({$bits(rft_tags_t) {notify_select[s]}} & row_tags[s]);
    end
  end

  // Read port handshakes and notification candidate
`ifndef SYNTHESIS
  property rsp_held;
    @(posedge clk) disable iff (!rst_n) ladder_rsp_valid && !ladder_rsp_ready |=> ladder_rsp_valid;
  endproperty
  property rsp_stable;
    @(posedge clk) disable iff (!rst_n) ladder_rsp_valid && !ladder_rsp_ready |=> $stable(
        ladder_rsp
    );
  endproperty
  property req_room;
    @(posedge clk) disable iff (!rst_n) !(req_push && req_full);
  endproperty
  // Requests accepted and not yet answered, so that none is lost or answered twice
  int outstanding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + int'(req_push) - int'(ladder_rsp_valid && ladder_rsp_ready);
  end

  // Shadow copy of the accepted requests, answered in the same order
  ladder_req_t       shadow       [8];
  logic        [2:0] shadow_write;
  logic        [2:0] shadow_read;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read  <= '0;
    end else begin
      if (req_push) shadow_write <= shadow_write + 1'b1;
      if (ladder_rsp_valid && ladder_rsp_ready) shadow_read <= shadow_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) shadow[shadow_write] <= ladder_req;
  end

  property responses_in_order;
    @(posedge clk) disable iff (!rst_n)
        ladder_rsp_valid |-> (ladder_rsp.spread == shadow[shadow_read].spread) &&
        (ladder_rsp.kind == shadow[shadow_read].kind);
  endproperty
  property outstanding_bounded;
    @(posedge clk) disable iff (!rst_n) outstanding >= 0 && outstanding <= REQ_DEPTH + 2;
  endproperty
  property answered_only_when_asked;
    @(posedge clk) disable iff (!rst_n) ladder_rsp_valid |-> outstanding > 0;
  endproperty
  property notify_is_pending;
    @(posedge clk) disable iff (!rst_n) notify_valid |-> pending[notify_index];
  endproperty
  property notify_select_matches;
    @(posedge clk) disable iff (!rst_n)
        notify_valid |-> (notify_select == SPREADS'(1) << notify_index);
  endproperty
  property tail_select_matches;
    @(posedge clk) disable iff (!rst_n) tail_valid |-> (tail_select == SPREADS'(1) << write_addr);
  endproperty
  property read_select_matches;
    @(posedge clk) disable iff (!rst_n)
        !req_empty && (32'(req_head.spread) < SPREADS) |-> (read_select == SPREADS'(1) << read_addr);
  endproperty
  assert property (rsp_held);
  assert property (rsp_stable);
  assert property (req_room);
  assert property (notify_is_pending);
  assert property (notify_select_matches);
  assert property (read_select_matches);
  assert property (tail_select_matches);
  assert property (outstanding_bounded);
  assert property (answered_only_when_asked);
  assert property (responses_in_order);
`endif

endmodule
