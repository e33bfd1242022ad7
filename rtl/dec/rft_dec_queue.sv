// Decision queue: up to two ordered pushes a cycle, one pop, and squash by frame tag.
// A squashed entry stays in place with its kill bit set and is discarded when it
// reaches the head, so the queue never has to close a gap. The head and tail pointers
// are one-hot rings, so each pointer bit selects a single slot.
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

    // Pushes, slot 1 only with slot 0
    input logic      [1:0] push_valid,
    input data_t     [1:0] push_data,
    input rft_tags_t       push_tags,

    // Squash per line, tag at or after squash_tag
    input logic [1:0]                squash_valid,
    input logic [1:0][RFT_TAG_W-1:0] squash_tag,

    // Head
    output logic                    head_valid,
    output logic                    head_dead,
    output data_t                   head_data,
    output rft_tags_t               head_tags,
    input  logic                    pop,
    output logic      [COUNT_W-1:0] count
);

  data_t                 slot_data   [DEPTH];
  rft_tags_t [DEPTH-1:0] slot_tags;
  logic      [DEPTH-1:0] slot_killed;
  logic      [DEPTH-1:0] slot_hit;
  logic      [DEPTH-1:0] head;
  logic      [DEPTH-1:0] tail;
  logic      [DEPTH-1:0] tail_second;
  logic      [      1:0] push_count;

  function automatic logic [DEPTH-1:0] advance(input logic [DEPTH-1:0] ptr);
    return (DEPTH <= 1) ? ptr : {ptr[DEPTH-2:0], ptr[DEPTH-1]};
  endfunction

  // Tag t' is squashed when it is at or serially after the squash tag; tag 0 never is
  function automatic logic tag_hit(input logic [RFT_TAG_W-1:0] tag, input logic valid,
                                   input logic [RFT_TAG_W-1:0] squash);
    logic [RFT_TAG_W-1:0] distance;
    distance = tag - squash;
    return valid && (tag != '0) && !distance[RFT_TAG_W-1];
  endfunction

  function automatic logic squashed(input rft_tags_t tags, input logic [1:0] valid,
                                    input logic [1:0][RFT_TAG_W-1:0] squash);
    return tag_hit(tags.tag_a, valid[RFT_LINE_A], squash[RFT_LINE_A]) ||
        tag_hit(tags.tag_b, valid[RFT_LINE_B], squash[RFT_LINE_B]);
  endfunction

  // Every slot is compared with the squash tags in parallel, before the head select
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      slot_hit[i] = squashed(slot_tags[i], squash_valid, squash_tag);
    end
  end

  always_comb begin
    head_data = '0;
    head_tags = '0;
    head_dead = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      head_data = head_data | ({$bits(data_t) {head[i]}} & slot_data[i]);
      head_tags = head_tags | ({$bits(rft_tags_t) {head[i]}} & slot_tags[i]);
      head_dead = head_dead | (head[i] & (slot_killed[i] | slot_hit[i]));
    end
  end

  assign head_valid  = (count != '0);
  assign tail_second = advance(tail);
  assign push_count  = 2'(push_valid[0]) + 2'(push_valid[1]);

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= DEPTH'(1);
      tail  <= DEPTH'(1);
      count <= '0;
    end else begin
      if (pop) head <= advance(head);
      if (push_valid[1]) tail <= advance(tail_second);
      else if (push_valid[0]) tail <= tail_second;
      count <= count + COUNT_W'(push_count) - COUNT_W'(pop);
    end
  end

  // Kill bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_killed <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push_valid[0] && tail[i]) slot_killed[i] <= 1'b0;
        else if (push_valid[1] && tail_second[i]) slot_killed[i] <= 1'b0;
        else if (slot_hit[i]) slot_killed[i] <= 1'b1;
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_valid[0] && tail[i]) begin
        slot_data[i] <= push_data[0];
        slot_tags[i] <= push_tags;
      end else if (push_valid[1] && tail_second[i]) begin
        slot_data[i] <= push_data[1];
        slot_tags[i] <= push_tags;
      end
    end
  end

  // Occupancy and push order
`ifndef SYNTHESIS
  property no_overflow;
    @(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(count) + (COUNT_W + 1)'(push_count) -
        (COUNT_W + 1)'(pop) <= (COUNT_W + 1)'(DEPTH);
  endproperty
  property no_pop_when_empty;
    @(posedge clk) disable iff (!rst_n) !(pop && !head_valid);
  endproperty
  property pushes_in_order;
    @(posedge clk) disable iff (!rst_n) !(push_valid[1] && !push_valid[0]);
  endproperty
  property pushed_entries_live;
    @(posedge clk) disable iff (!rst_n) !(push_valid[0] && squashed(
        push_tags, squash_valid, squash_tag
    ));
  endproperty
  property pointers_one_hot;
    @(posedge clk) disable iff (!rst_n) $onehot(
        head
    ) && $onehot(
        tail
    );
  endproperty
  assert property (no_overflow);
  assert property (pointers_one_hot);
  assert property (no_pop_when_empty);
  assert property (pushes_in_order);
  assert property (pushed_entries_live);
`endif

endmodule
