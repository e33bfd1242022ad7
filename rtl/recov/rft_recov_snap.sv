// Snapshot ingest. Messages of the snapshot line are held in a frame FIFO
// until their frame ends. A good end appends an end marker and releases the
// frame, and a bad end drops it. The checker then walks the released messages
// at one per cycle, builds both rows of each snapshot and hands every
// well-formed one to the acceptance logic, which holds the rows until done.
module rft_recov_snap
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter int unsigned DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // The line has one open frame, so tags are not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           snap_msg_valid,
    input rft_rx_msg_t    snap_msg,
    input logic           snap_end_valid,
    input rft_frame_end_t snap_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     done_valid,
    input  logic                     done_ready,
    output logic [   RFT_INST_W-1:0] done_instrument,
    output logic [    RFT_SEQ_W-1:0] done_seq,
    output logic [RFT_CHANNEL_W-1:0] done_channel,
    output row_t                     done_bid,
    output row_t                     done_ask,
    output logic                     malformed,
    output logic                     no_room
);

  localparam int unsigned LEVELS = CFG.levels;
  localparam int unsigned LEVEL_INDEX_W = rft_clog2(LEVELS);
  localparam int unsigned COUNT_W = 8;

  typedef struct packed {
    logic                     frame_end;
    rft_msg_t                 msg;
    logic [RFT_CHANNEL_W-1:0] channel;
  } entry_t;

  typedef enum logic [1:0] {
    CHECK_HEADER,
    CHECK_LEVELS,
    CHECK_SKIP
  } check_state_e;

  // Frame capture
  // The frame end is taken a cycle late so that it never meets the push of
  // its own last message on the write port.
  logic   end_valid;
  logic   end_good;
  logic   frame_broken;
  logic   fifo_full;
  logic   push;
  entry_t push_entry;
  logic   commit;
  logic   discard;
  logic   end_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
      end_good  <= 1'b0;
    end else begin
      end_valid <= snap_end_valid;
      end_good  <= snap_end.good;
    end
  end

  assign commit = end_valid && end_good && !frame_broken && !fifo_full;
  assign discard = end_valid && !commit;
  assign end_overflow = end_valid && end_good && (frame_broken || fifo_full);

  always_comb begin
    push = 1'b0;
    push_entry = '0;
    if (commit) begin
      push = 1'b1;
      push_entry.frame_end = 1'b1;
    end else if (snap_msg_valid && !discard) begin
      push = 1'b1;
      push_entry.msg = snap_msg.msg;
      push_entry.channel = snap_msg.channel;
    end
  end

  // A frame that loses a message to a full FIFO, or to the write port taken
  // by the end marker, is dropped at its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_broken <= 1'b0;
    else if (end_valid) frame_broken <= snap_msg_valid;
    else if (snap_msg_valid && fifo_full) frame_broken <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) no_room <= 1'b0;
    else no_room <= end_overflow;
  end

  logic   out_valid;
  logic   out_ready;
  entry_t entry;

  rft_recov_frame_fifo #(
      .data_t(entry_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_entry),
      .full(fifo_full),
      .commit(commit),
      .discard(discard),
      .flush(1'b0),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(entry)
  );

  // Structure checker
  check_state_e                     state;
  logic         [RFT_INST_ID_W-1:0] instrument;
  logic         [      COUNT_W-1:0] bid_count;
  logic         [      COUNT_W-1:0] ask_count;
  logic         [        COUNT_W:0] position;
  logic         [  RFT_PRICE_W-1:0] last_price;

  logic                             is_header;
  logic                             is_level;
  logic         [        COUNT_W:0] total;
  logic                             want_ask;
  logic         [      COUNT_W-1:0] want_level;
  logic                             is_last;
  logic                             level_ok;
  logic                             header_counts_ok;
  logic                             header_ok;
  logic                             consume;
  logic                             bad;

  assign is_header = entry.msg.op == RFT_OP_SNAP_HEADER;
  assign is_level = entry.msg.op == RFT_OP_SNAP_LEVEL;
  assign total = {1'b0, bid_count} + {1'b0, ask_count};
  assign want_ask = position >= {1'b0, bid_count};
  assign want_level = want_ask ? COUNT_W'(position - {1'b0, bid_count}) : position[COUNT_W-1:0];
  assign is_last = (position + 1'b1) == total;

  always_comb begin
    level_ok = is_level && entry.msg.instrument == instrument && entry.msg.seq == done_seq &&
        entry.msg.side == want_ask && COUNT_W'(entry.msg.level) == want_level &&
        entry.msg.quantity != '0 && entry.msg.end_of_event == is_last;
    if (want_level != '0) begin
      if (want_ask) level_ok = level_ok && ($signed(entry.msg.price) > $signed(last_price));
      else level_ok = level_ok && ($signed(entry.msg.price) < $signed(last_price));
    end
  end

  assign header_counts_ok = entry.msg.quantity[15:8] <= COUNT_W'(LEVELS) &&
      entry.msg.quantity[7:0] <= COUNT_W'(LEVELS);
  assign header_ok = header_counts_ok &&
      (entry.msg.end_of_event == (entry.msg.quantity[15:0] == '0));

  // A header met inside a snapshot ends the broken one without being
  // consumed, so it is checked again as the start of the next snapshot.
  always_comb begin
    consume = 1'b0;
    bad = 1'b0;
    if (out_valid && !done_valid) begin
      if (entry.frame_end) begin
        consume = 1'b1;
        bad = state == CHECK_LEVELS;
      end else begin
        case (state)
          CHECK_HEADER: begin
            consume = 1'b1;
            bad = !is_header || !header_ok;
          end
          CHECK_LEVELS: begin
            consume = !is_header;
            bad = is_header || !level_ok;
          end
          default: consume = !is_header;
        endcase
      end
    end
  end

  assign out_ready = consume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CHECK_HEADER;
      instrument <= '0;
      bid_count <= '0;
      ask_count <= '0;
      position <= '0;
      last_price <= '0;
      done_valid <= 1'b0;
      done_seq <= '0;
      done_channel <= '0;
      malformed <= 1'b0;
    end else begin
      malformed <= bad;
      if (done_valid && done_ready) done_valid <= 1'b0;

      if (out_valid && !done_valid) begin
        if (entry.frame_end) begin
          state <= CHECK_HEADER;
        end else begin
          case (state)
            CHECK_HEADER: begin
              if (is_header && header_ok) begin
                instrument <= entry.msg.instrument;
                done_seq <= entry.msg.seq;
                done_channel <= entry.channel;
                bid_count <= entry.msg.quantity[15:8];
                ask_count <= entry.msg.quantity[7:0];
                position <= '0;
                if (entry.msg.end_of_event) done_valid <= 1'b1;
                else state <= CHECK_LEVELS;
              end else if (!entry.msg.end_of_event) begin
                state <= CHECK_SKIP;
              end
            end
            CHECK_LEVELS: begin
              if (is_header) begin
                state <= CHECK_HEADER;
              end else if (!level_ok) begin
                state <= entry.msg.end_of_event ? CHECK_HEADER : CHECK_SKIP;
              end else begin
                position   <= position + 1'b1;
                last_price <= entry.msg.price;
                if (is_last) begin
                  done_valid <= 1'b1;
                  state <= CHECK_HEADER;
                end
              end
            end
            default: begin
              if (is_header || entry.msg.end_of_event) state <= CHECK_HEADER;
            end
          endcase
        end
      end

    end
  end

  // Rows
  // Levels past the header's counts stay empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_bid <= '0;
      done_ask <= '0;
    end else if (out_valid && !done_valid && !entry.frame_end) begin
      if (state == CHECK_HEADER && is_header) begin
        done_bid <= '0;
        done_ask <= '0;
      end else if (state == CHECK_LEVELS && level_ok) begin
        if (want_ask) begin
          done_ask[want_level[LEVEL_INDEX_W-1:0]].price <= entry.msg.price;
          done_ask[want_level[LEVEL_INDEX_W-1:0]].quantity <= entry.msg.quantity;
        end else begin
          done_bid[want_level[LEVEL_INDEX_W-1:0]].price <= entry.msg.price;
          done_bid[want_level[LEVEL_INDEX_W-1:0]].quantity <= entry.msg.quantity;
        end
      end
    end
  end

  assign done_instrument = instrument[RFT_INST_W-1:0];

  // Handoff and checker invariants
`ifndef SYNTHESIS
  property done_held;
    @(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
        done_bid
    ) && $stable(
        done_ask
    ) && $stable(
        done_seq
    ) && $stable(
        done_instrument
    );
  endproperty
  property position_in_range;
    @(posedge clk) disable iff (!rst_n)
        state == CHECK_LEVELS |-> position < total && total <= (COUNT_W + 1)'(2 * LEVELS);
  endproperty
  property one_end_source;
    @(posedge clk) disable iff (!rst_n) !(commit && discard);
  endproperty
  assert property (done_held);
  assert property (position_in_range);
  assert property (one_end_source);
`endif

endmodule
