// Replay pool. Retired buffered messages are kept in a ring in retirement
// order, with a linked list per instrument through a next-pointer RAM, so the
// oldest entry of an instrument is always its list head. When the ring is
// full the oldest entry is dropped, which advances its list head. A replay
// walks one instrument's list from the head, popping every entry and sending
// those above the snapshot's sequence to the book.
module rft_recov_pool
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic clk,
    input logic rst_n,

    input logic     push_valid,
    input rft_cls_t push,

    input  logic                     walk_start,
    // Smaller builds use the low bits of the instrument number
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   RFT_INST_W-1:0] walk_instrument,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    RFT_SEQ_W-1:0] walk_seq,
    input  logic [RFT_CHANNEL_W-1:0] walk_channel,
    input  logic                     walk_abandon,
    output logic                     walk_closing,
    output logic                     walk_done,
    output logic                     walk_lost,

    output logic     replay_valid,
    input  logic     replay_ready,
    output rft_cls_t replay,

    // Commit points, for the drag bound of every channel
    input logic [RFT_CHANNELS_MAX-1:0][RFT_SEQ_W-1:0] commit,

    output logic                     discard_count,
    output logic                     discard_valid,
    output logic [RFT_CHANNEL_W-1:0] discard_channel,
    output logic [    RFT_SEQ_W-1:0] discard_seq
);

  localparam int unsigned SEQ_W = CFG.seq_width;
  localparam int unsigned DEPTH = CFG.pool_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INST_INDEX_W = rft_clog2(INSTRUMENTS);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [INST_INDEX_W-1:0] inst_t;

  typedef struct packed {
    inst_t                    instrument;
    logic [RFT_CHANNEL_W-1:0] channel;
    logic [RFT_SEQ_W-1:0]     seq;
  } owner_t;

  function automatic logic seq_le(input logic [RFT_SEQ_W-1:0] a, input logic [RFT_SEQ_W-1:0] b);
    return rft_seq_le(a, b, SEQ_W);
  endfunction

  // Ring and lists
  ptr_t                   write_ptr;
  logic [        PTR_W:0] used;
  ptr_t                   oldest;
  ptr_t [INSTRUMENTS-1:0] head;
  ptr_t [INSTRUMENTS-1:0] tail;
  logic [INSTRUMENTS-1:0] listed;
  logic [      DEPTH-1:0] dragged;

  assign oldest = write_ptr - used[PTR_W-1:0];

  logic   discard_live;
  logic   discard_head;
  inst_t  discard_inst;

  // Oldest entry prefetch
  // The owner and next pointer of the oldest entry are read every cycle for
  // the address that will be oldest in the next cycle. A write that meets
  // that read is caught in a fix register, because the RAM returns old data.
  logic   do_push;
  logic   do_discard;
  ptr_t   oldest_next;
  owner_t owner_ram;
  owner_t owner_fix;
  logic   owner_fixed;
  owner_t oldest_owner;
  ptr_t   link_disc_ram;
  ptr_t   link_disc_fix;
  logic   link_disc_fixed;
  ptr_t   oldest_link;
  logic   link_write;
  ptr_t   link_addr;
  inst_t  push_instrument;
  owner_t push_owner;

  assign do_push = push_valid;
  assign do_discard = push_valid && used == (PTR_W + 1)'(DEPTH);
  assign oldest_next = do_discard ? oldest + 1'b1 : oldest;
  assign push_instrument = inst_t'(push.msg.instrument);
  assign push_owner = '{instrument: push_instrument, channel: push.channel, seq: push.msg.seq};
  assign oldest_owner = owner_fixed ? owner_fix : owner_ram;
  assign oldest_link = link_disc_fixed ? link_disc_fix : link_disc_ram;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_fixed <= 1'b0;
      owner_fix <= '0;
      link_disc_fixed <= 1'b0;
      link_disc_fix <= '0;
    end else begin
      owner_fixed <= do_push && write_ptr == oldest_next;
      owner_fix <= push_owner;
      link_disc_fixed <= link_write && link_addr == oldest_next;
      link_disc_fix <= write_ptr;
    end
  end

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(owner_t))
  ) u_owner (
      .clk(clk),
      .write_enable(do_push),
      .write_addr(write_ptr),
      .write_data(push_owner),
      .read_enable(1'b1),
      .read_addr(oldest_next),
      .read_data(owner_ram)
  );

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(PTR_W)
  ) u_link_disc (
      .clk(clk),
      .write_enable(link_write),
      .write_addr(link_addr),
      .write_data(write_ptr),
      .read_enable(1'b1),
      .read_addr(oldest_next),
      .read_data(link_disc_ram)
  );

  // Walker
  logic                            walk_active;
  inst_t                           walk_inst;
  logic     [       RFT_SEQ_W-1:0] walk_floor;
  logic     [   RFT_CHANNEL_W-1:0] walk_own;
  logic                            walk_have;
  ptr_t                            walk_addr;
  logic                            walk_issue;
  ptr_t                            walk_issue_addr;
  rft_cls_t                        walk_entry;
  logic     [$bits(rft_cls_t)-1:0] walk_data;
  ptr_t                            link_walk_ram;
  ptr_t                            link_walk_fix;
  logic                            link_walk_fixed;
  ptr_t                            walk_link;
  logic                            walk_foreign;
  logic                            walk_skip;
  logic                            walk_pop;
  logic                            walk_tail;
  logic                            walk_hit;
  logic                            walk_ready;
  logic                            walk_finish;
  logic                            walk_drop;
  logic                            walk_probed;
  logic                            probe_have;
  logic                            probe_issue;
  logic                            probe_clear;

  assign walk_entry = rft_cls_t'(walk_data);
  assign walk_link = link_walk_fixed ? link_walk_fix : link_walk_ram;
  assign walk_foreign = walk_entry.channel != walk_own;
  assign walk_skip = seq_le(walk_entry.msg.seq, walk_floor) || dragged[walk_addr] || walk_foreign;
  assign walk_tail = walk_addr == tail[walk_inst];

  // Dropping the head of the list being walked abandons the walk
  assign walk_hit = discard_live && discard_inst == walk_inst && walk_active;
  assign walk_drop = walk_active && (walk_abandon || walk_hit);
  assign walk_pop = walk_active && walk_have && !walk_drop &&
      (walk_skip || !replay_valid || replay_ready);
  assign walk_ready = walk_active && !walk_drop && !walk_have && !probe_have &&
      !listed[walk_inst] && !replay_valid && !(do_push && push_instrument == walk_inst);

  // The walk ends one cycle after it first finds the list empty. In that
  // cycle walk_closing keeps the journal from retiring an entry of the
  // instrument, and a retirement of the cycle before shows up as a push. We
  // register it so that no journal retirement reaches this decision in its
  // own cycle.
  assign walk_finish = walk_ready && walk_closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_closing <= 1'b0;
    else walk_closing <= walk_ready && !walk_finish;
  end

  // A walk first reads the list's tail. When even the newest entry is at or
  // below the snapshot's sequence, the whole list is dropped at once instead
  // of being walked, so an old full pool does not hold up the recovery. The
  // tail must not have moved since the read. A newest entry from another
  // channel says nothing about the older ones, so the list is walked then.
  assign probe_clear = probe_have && !walk_drop && listed[walk_inst] &&
      tail[walk_inst] == walk_addr && walk_skip && !walk_foreign;

  // The next read is the head that the list will have after this cycle. A
  // head created in this cycle is read one cycle later, once it is written.
  always_comb begin
    walk_issue = 1'b0;
    probe_issue = 1'b0;
    walk_issue_addr = head[walk_inst];
    if (walk_active && !walk_drop) begin
      if (!walk_probed && !probe_have) begin
        probe_issue = listed[walk_inst];
        walk_issue_addr = tail[walk_inst];
      end else if (probe_have) begin
        walk_issue = !probe_clear && listed[walk_inst];
      end else if (walk_pop) begin
        walk_issue = !walk_tail;
        walk_issue_addr = walk_link;
      end else if (!walk_have && listed[walk_inst]) begin
        walk_issue = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_inst <= '0;
      walk_floor <= '0;
      walk_own <= '0;
      walk_have <= 1'b0;
      walk_probed <= 1'b0;
      probe_have <= 1'b0;
      walk_addr <= '0;
      link_walk_fixed <= 1'b0;
      link_walk_fix <= '0;
    end else begin
      if (walk_start) begin
        walk_active <= 1'b1;
        walk_inst   <= inst_t'(walk_instrument);
        walk_floor  <= walk_seq;
        walk_own    <= walk_channel;
        walk_have   <= 1'b0;
        walk_probed <= 1'b0;
        probe_have  <= 1'b0;
      end else if (walk_drop || walk_finish) begin
        walk_active <= 1'b0;
        walk_have   <= 1'b0;
        probe_have  <= 1'b0;
      end else if (probe_issue) begin
        walk_probed <= 1'b1;
        probe_have  <= 1'b1;
        walk_addr   <= walk_issue_addr;
      end else if (walk_issue) begin
        probe_have  <= 1'b0;
        walk_probed <= 1'b1;
        walk_have   <= 1'b1;
        walk_addr   <= walk_issue_addr;
      end else if (walk_pop) begin
        walk_have <= 1'b0;
      end else if (probe_have) begin
        probe_have  <= 1'b0;
        walk_probed <= 1'b1;
      end
      if (walk_issue) begin
        link_walk_fixed <= link_write && link_addr == walk_issue_addr;
        link_walk_fix   <= write_ptr;
      end else if (link_write && link_addr == walk_addr) begin
        link_walk_fixed <= 1'b1;
        link_walk_fix   <= write_ptr;
      end
    end
  end

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rft_cls_t))
  ) u_data (
      .clk(clk),
      .write_enable(do_push),
      .write_addr(write_ptr),
      .write_data(push),
      .read_enable(walk_issue || probe_issue),
      .read_addr(walk_issue_addr),
      .read_data(walk_data)
  );

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(PTR_W)
  ) u_link_walk (
      .clk(clk),
      .write_enable(link_write),
      .write_addr(link_addr),
      .write_data(write_ptr),
      .read_enable(walk_issue),
      .read_addr(walk_issue_addr),
      .read_data(link_walk_ram)
  );

  // List updates
  // Within a cycle the discard of the oldest entry goes first, then the
  // walker's pop, then the push, so that a push always sees the list as the
  // other two left it.
  logic push_listed;

  // The oldest entry still matters only while it heads its instrument's list
  assign discard_head = do_discard && listed[discard_inst] && head[discard_inst] == oldest;
  assign discard_live = discard_head && !dragged[oldest];
  assign discard_inst = oldest_owner.instrument;

  always_comb begin
    logic emptied_by_discard;
    logic emptied_by_pop;
    emptied_by_discard = discard_head && discard_inst == push_instrument &&
        tail[push_instrument] == oldest;
    emptied_by_pop = (walk_pop && walk_tail || probe_clear) && walk_inst == push_instrument;
    push_listed = listed[push_instrument] && !emptied_by_discard && !emptied_by_pop;
  end

  assign link_write = do_push && push_listed;
  assign link_addr  = tail[push_instrument];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      used <= '0;
      listed <= '0;
    end else begin
      if (discard_head && tail[discard_inst] == oldest) listed[discard_inst] <= 1'b0;
      if (walk_pop && walk_tail || probe_clear) listed[walk_inst] <= 1'b0;
      if (do_push) begin
        write_ptr <= write_ptr + 1'b1;
        if (!do_discard) used <= used + 1'b1;
        listed[push_instrument] <= 1'b1;
      end
    end
  end

  // List heads and tails are not reset, because listed says whether they
  // mean anything.
  always_ff @(posedge clk) begin
    if (discard_head && tail[discard_inst] != oldest) head[discard_inst] <= oldest_link;
    if (walk_pop && !walk_tail) head[walk_inst] <= walk_link;
    if (do_push) begin
      tail[push_instrument] <= write_ptr;
      if (!push_listed) head[push_instrument] <= write_ptr;
    end
  end

  assign walk_done = walk_finish;
  assign walk_lost = walk_drop;

  // Drag bound
  // A sweep reads one ring slot per cycle from a copy of the owner RAM and
  // drops an entry that has fallen more than 2^30 behind its channel's C, so
  // that no serial comparison with it can wrap. A dropped entry stays in its
  // list and in the ring, and a walk skips it. It is counted once, when it is
  // dropped, and the sweep leaves a slot alone in a cycle that pushes or
  // discards, to keep one count per cycle.
  localparam logic [RFT_SEQ_W-1:0] DRAG = RFT_SEQ_W'(32'h4000_0000);

  typedef struct packed {
    logic [RFT_CHANNEL_W-1:0] channel;
    logic [RFT_SEQ_W-1:0]     seq;
  } age_t;

  ptr_t sweep_ptr;
  ptr_t sweep_read_ptr;
  logic sweep_read;
  age_t sweep_owner;
  logic sweep_in_ring;
  logic sweep_behind;
  logic drag_drop;

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(age_t))
  ) u_owner_sweep (
      .clk(clk),
      .write_enable(do_push),
      .write_addr(write_ptr),
      .write_data(age_t'({push.channel, push.msg.seq})),
      .read_enable(1'b1),
      .read_addr(sweep_ptr),
      .read_data(sweep_owner)
  );

  assign sweep_in_ring = (PTR_W + 1)'(sweep_read_ptr - oldest) < used;
  assign sweep_behind = rft_seq_lt(sweep_owner.seq, commit[sweep_owner.channel] - DRAG, SEQ_W);
  assign drag_drop = sweep_read && sweep_in_ring && sweep_behind && !dragged[sweep_read_ptr] &&
      !do_push && !do_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ptr <= '0;
      sweep_read_ptr <= '0;
      sweep_read <= 1'b0;
      dragged <= '0;
    end else begin
      sweep_ptr <= sweep_ptr + 1'b1;
      sweep_read_ptr <= sweep_ptr;
      // A slot written in the cycle of its read returns the old owner
      sweep_read <= !(do_push && write_ptr == sweep_ptr);
      if (drag_drop) dragged[sweep_read_ptr] <= 1'b1;
      if (do_push) dragged[write_ptr] <= 1'b0;
    end
  end

  // Replay output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid <= 1'b0;
    end else begin
      if (walk_pop && !walk_skip) replay_valid <= 1'b1;
      else if (replay_ready) replay_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_pop && !walk_skip) replay <= walk_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_valid <= 1'b0;
      discard_count <= 1'b0;
      discard_channel <= '0;
      discard_seq <= '0;
    end else begin
      discard_valid <= discard_live;
      discard_count <= (do_discard && !dragged[oldest]) || drag_drop;
      discard_channel <= oldest_owner.channel;
      discard_seq <= oldest_owner.seq;
    end
  end

  // List and handshake invariants
`ifndef SYNTHESIS
  property replay_held;
    @(posedge clk) disable iff (!rst_n) replay_valid && !replay_ready |=> replay_valid && $stable(
        replay
    );
  endproperty
  property probe_not_walk;
    @(posedge clk) disable iff (!rst_n) !(probe_have && walk_have);
  endproperty
  property walk_reads_head;
    @(posedge clk) disable iff (!rst_n)
        walk_active && walk_have |-> listed[walk_inst] && head[walk_inst] == walk_addr;
  endproperty
  property used_in_range;
    @(posedge clk) disable iff (!rst_n) used <= (PTR_W + 1)'(DEPTH);
  endproperty
  assert property (replay_held);
  assert property (probe_not_walk);
  assert property (walk_reads_head);
  assert property (used_in_range);
`endif

endmodule
