// Decision queue with up to two ordered pushes a cycle, one pop and squash by frame tag.
// A new entry takes any free slot and an age matrix keeps the push order, so a squashed
// entry gives its slot back at the next edge wherever it sits, and a squashed head is
// reported dead for the caller to drop. Both candidates are loaded into the two lowest
// free slots whenever they exist and the pushes only mark them valid, which keeps the
// late admission result off the wide payload write enables.
module rft_dec_queue
  import rft_pkg::*;
#(
    parameter type data_t = logic [63:0],
    parameter int unsigned DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset in disable iff, which is not a synchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Loads into the two lowest free slots, and the pushes that keep them
    input logic      [1:0] load_valid,
    input logic      [1:0] push_valid,
    input data_t     [1:0] push_data,
    input rft_tags_t       push_tags,

    // Squash and tag reuse per line
    input logic [1:0]                squash_valid,
    input logic [1:0][RFT_TAG_W-1:0] squash_tag,
    input logic [1:0]                reuse_valid,
    input logic [1:0][RFT_TAG_W-1:0] reuse_tag,

    // Head
    output logic                    head_valid,
    output logic                    head_dead,
    output data_t                   head_data,
    output rft_tags_t               head_tags,
    input  logic                    pop,
    // Entries not squashed, this cycle's squashes already left out
    output logic      [COUNT_W-1:0] live_count
);

  data_t                            slot_data    [DEPTH];
  rft_tags_t [DEPTH-1:0]            slot_tags;
  logic      [DEPTH-1:0]            slot_valid;
  logic      [DEPTH-1:0][      1:0] slot_reused;
  logic      [DEPTH-1:0]            slot_hit;
  logic      [DEPTH-1:0]            slot_live;
  // older[i][j] is set when slot i was pushed before slot j
  logic      [DEPTH-1:0][DEPTH-1:0] older;
  logic      [DEPTH-1:0]            head;
  logic      [DEPTH-1:0]            free;
  logic      [DEPTH-1:0]            first_free;
  logic      [DEPTH-1:0]            second_free;
  logic      [DEPTH-1:0]            write_first;
  logic      [DEPTH-1:0]            write_second;
  logic      [DEPTH-1:0]            load_first;
  logic      [DEPTH-1:0]            load_second;
  logic      [DEPTH-1:0]            released;
  logic      [      1:0]            push_count;

  // Squash tags are never 0, so entries with tag 0 for a line never match
  function automatic logic squashed(input rft_tags_t tags, input logic [1:0] reused,
                                    input logic [1:0] valid,
                                    input logic [1:0][RFT_TAG_W-1:0] squash);
    return (valid[RFT_LINE_A] && !reused[RFT_LINE_A] && (tags.tag_a == squash[RFT_LINE_A])) ||
        (valid[RFT_LINE_B] && !reused[RFT_LINE_B] && (tags.tag_b == squash[RFT_LINE_B]));
  endfunction

  function automatic logic [DEPTH-1:0] lowest(input logic [DEPTH-1:0] bits);
    return bits & (~bits + DEPTH'(1));
  endfunction

  // Every slot is compared with the squash tags in parallel, before the head select
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      slot_hit[i] = squashed(slot_tags[i], slot_reused[i], squash_valid, squash_tag);
    end
  end

  assign slot_live = slot_valid & ~slot_hit;

  always_comb begin
    live_count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      live_count = live_count + COUNT_W'(slot_live[i]);
    end
  end

  // Head, the slot in use with no older slot in use
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic ahead;
      ahead = 1'b0;
      for (int unsigned j = 0; j < DEPTH; j++) begin
        ahead = ahead | (slot_valid[j] & older[j][i]);
      end
      head[i] = slot_valid[i] & !ahead;
    end
  end

  always_comb begin
    head_data = '0;
    head_tags = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      head_data = head_data | ({$bits(data_t) {head[i]}} & slot_data[i]);
      head_tags = head_tags | ({$bits(rft_tags_t) {head[i]}} & slot_tags[i]);
    end
  end

  assign head_valid = slot_valid != '0;
  assign head_dead = (head & slot_hit) != '0;

  // Slot choice. A slot squashed in this cycle is free for a push at the same edge.
  assign free = ~slot_valid | slot_hit;
  assign first_free = lowest(free);
  assign second_free = lowest(free & ~first_free);
  assign write_first = push_valid[0] ? first_free : '0;
  assign write_second = push_valid[1] ? second_free : '0;
  assign load_first = load_valid[0] ? first_free : '0;
  assign load_second = load_valid[1] ? second_free : '0;
  assign released = slot_hit | (pop ? head : '0);
  assign push_count = 2'(push_valid[0]) + 2'(push_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= (slot_valid & ~released) | write_first | write_second;
    end
  end

  // Age matrix. The second push of a cycle is younger than the first, and either push can
  // come alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned j = 0; j < DEPTH; j++) begin
          if (i == j) older[i][j] <= 1'b0;
          else if (write_second[j]) older[i][j] <= 1'b1;
          else if (write_first[j]) older[i][j] <= !write_second[i];
          else if (write_first[i] || write_second[i]) older[i][j] <= 1'b0;
        end
      end
    end
  end

  // Tag reuse. An entry that waits while a new frame takes its tag belongs to the older
  // frame and is no longer squashed by that tag. A load of the reuse cycle is the new frame's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reused <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (load_first[i] || load_second[i]) begin
          slot_reused[i] <= '0;
        end else begin
          if (reuse_valid[RFT_LINE_A] && (slot_tags[i].tag_a == reuse_tag[RFT_LINE_A])) begin
            slot_reused[i][RFT_LINE_A] <= 1'b1;
          end
          if (reuse_valid[RFT_LINE_B] && (slot_tags[i].tag_b == reuse_tag[RFT_LINE_B])) begin
            slot_reused[i][RFT_LINE_B] <= 1'b1;
          end
        end
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (load_first[i]) begin
        slot_data[i] <= push_data[0];
        slot_tags[i] <= push_tags;
      end else if (load_second[i]) begin
        slot_data[i] <= push_data[1];
        slot_tags[i] <= push_tags;
      end
    end
  end

  // Occupancy, push order and a single head
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] free_count;
  always_comb begin
    free_count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) free_count = free_count + COUNT_W'(free[i]);
  end
  property no_overflow;
    @(posedge clk) disable iff (!rst_n) COUNT_W'(push_count) <= free_count;
  endproperty
  property no_pop_when_empty;
    @(posedge clk) disable iff (!rst_n) !(pop && !head_valid);
  endproperty
  property pushes_loaded;
    @(posedge clk) disable iff (!rst_n) (push_valid & ~load_valid) == '0;
  endproperty
  property loads_in_order;
    @(posedge clk) disable iff (!rst_n) !(load_valid[1] && !load_valid[0]);
  endproperty
  property pushed_entries_live;
    @(posedge clk) disable iff (!rst_n) !((push_valid != '0) && squashed(
        push_tags, 2'b00, squash_valid, squash_tag
    ));
  endproperty
  property squash_tag_nonzero(logic line);
    @(posedge clk) disable iff (!rst_n) squash_valid[line] |-> squash_tag[line] != '0;
  endproperty
  property one_head;
    @(posedge clk) disable iff (!rst_n) head_valid |-> $onehot(
        head
    );
  endproperty
  assert property (no_overflow);
  assert property (one_head);
  assert property (no_pop_when_empty);
  assert property (pushes_loaded);
  assert property (loads_in_order);
  assert property (pushed_entries_live);
  assert property (squash_tag_nonzero(RFT_LINE_A));
  assert property (squash_tag_nonzero(RFT_LINE_B));
`endif

endmodule
