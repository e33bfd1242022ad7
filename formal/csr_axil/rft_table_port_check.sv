// Table accesses of the register file: one request at a time, each one naming the table word
// of the write or read behind it, and a response to every access within its bound
module rft_table_port_check
  import rft_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 256,
    parameter int unsigned SPREADS = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic           [15:0] awaddr,
    input logic                  wvalid,
    input logic                  wready,
    input logic           [31:0] wdata,
    input logic           [ 3:0] wstrb,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  arvalid,
    input logic                  arready,
    input logic           [15:0] araddr,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  table_req_valid,
    input rft_table_req_t        table_req,
    input logic                  table_open
);

  localparam int unsigned ACCESS_MAX = 9;
  localparam int unsigned AGE_W = 4;

  typedef struct packed {
    logic                         hit;
    rft_table_e                   target;
    logic [RFT_TABLE_INDEX_W-1:0] index;
    logic [RFT_TABLE_WORD_W-1:0]  word;
  } table_word_t;

  // Table word of a register address: an instrument, a spread's words 0 to 2, or words 0 to 4
  // of a threshold at {spread, direction}
  function automatic table_word_t table_word(input logic [15:0] address);
    table_word_t decoded;
    int unsigned offset;
    decoded = '0;
    if (address >= RFT_REG_THRESHOLD_BASE) begin
      offset = 32'(address - RFT_REG_THRESHOLD_BASE);
      decoded.target = RFT_TABLE_THRESHOLD;
      decoded.index = RFT_TABLE_INDEX_W'(offset / 32);
      decoded.word = RFT_TABLE_WORD_W'((offset % 32) / 4);
      decoded.hit = (offset / 64 < SPREADS) && ((offset % 32) / 4 <= 4);
    end else if (address >= RFT_REG_SPREAD_BASE) begin
      offset = 32'(address - RFT_REG_SPREAD_BASE);
      decoded.target = RFT_TABLE_SPREAD;
      decoded.index = RFT_TABLE_INDEX_W'(offset / 32);
      decoded.word = RFT_TABLE_WORD_W'((offset % 32) / 4);
      decoded.hit = (offset / 32 < SPREADS) && ((offset % 32) / 4 <= 2);
    end else if (address >= RFT_REG_INSTRUMENT_BASE) begin
      offset = 32'(address - RFT_REG_INSTRUMENT_BASE);
      decoded.target = RFT_TABLE_INSTRUMENT;
      decoded.index = RFT_TABLE_INDEX_W'(offset / 4);
      decoded.hit = offset / 4 < INSTRUMENTS;
    end
    return decoded;
  endfunction

  // Writes accepted and not yet answered, the oldest first. A write can be taken while the
  // previous response waits, so two are tracked. The current read is tracked alone.
  localparam int unsigned DEPTH = 2;

  logic        [      1:0]       aw_count;
  logic        [      1:0]       w_count;
  logic        [DEPTH-1:0][15:0] aw_address;
  logic        [DEPTH-1:0][31:0] w_data;
  logic        [DEPTH-1:0][ 3:0] w_strobe;
  logic        [DEPTH-1:0]       write_sent;
  logic        [DEPTH-1:0]       write_whole;
  logic        [DEPTH-1:0]       write_whole_now;
  table_word_t [DEPTH-1:0]       write_word;
  logic                          head_answered;
  logic        [AGE_W-1:0]       head_age;
  logic                          write_pop;
  logic        [      1:0]       aw_slot;
  logic        [      1:0]       w_slot;
  logic                          request_slot;
  logic                          head_unsent;
  logic                          ar_got;
  logic        [     15:0]       ar_address;
  logic                          read_answered;
  logic                          read_sent;
  logic        [AGE_W-1:0]       read_age;
  logic                          read_is_tob;
  table_word_t                   read_word;
  logic                          read_whole;

  // A write is whole once its address and data have both arrived. The age of the oldest write
  // counts from its last handshake, or from the handshake of the response before it if that
  // is later.
  for (genvar k = 0; k < DEPTH; k++) begin : g_write
    assign write_whole[k] = (32'(aw_count) > k) && (32'(w_count) > k);
    assign write_whole_now[k] = (32'(aw_count) + 32'(awvalid && awready) > k)
        && (32'(w_count) + 32'(wvalid && wready) > k);
    assign write_word[k] = table_word(aw_address[k]);
  end

  // A write request belongs to the oldest whole table write not yet sent
  assign head_unsent = write_whole[0] && write_word[0].hit && !write_sent[0];
  assign request_slot = !head_unsent;
  assign write_pop = bvalid && bready;
  assign aw_slot = aw_count - 2'(write_pop);
  assign w_slot = w_count - 2'(write_pop);
  assign read_whole = ar_got || (arvalid && arready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count <= '0;
      write_sent <= '0;
      head_answered <= 1'b0;
      head_age <= '0;
      ar_got <= 1'b0;
      read_answered <= 1'b0;
      read_sent <= 1'b0;
      read_age <= '0;
    end else begin
      aw_count <= aw_slot + 2'(awvalid && awready);
      w_count  <= w_slot + 2'(wvalid && wready);
      if (write_pop) begin
        write_sent <= {1'b0, write_sent[1]};
        head_answered <= 1'b0;
        head_age <= write_whole_now[1] ? AGE_W'(1) : '0;
      end else begin
        if (bvalid) head_answered <= 1'b1;
        if (write_whole_now[0] && !head_answered && !bvalid && (head_age != '1)) begin
          head_age <= head_age + 1'b1;
        end
      end
      if (table_req_valid && table_req.write && !(write_pop && !request_slot)) begin
        write_sent[request_slot&&!write_pop] <= 1'b1;
      end
      if (rvalid && rready) begin
        ar_got <= 1'b0;
        read_answered <= 1'b0;
        read_sent <= 1'b0;
        read_age <= '0;
      end else begin
        if (arvalid && arready) ar_got <= 1'b1;
        if (rvalid) read_answered <= 1'b1;
        if (table_req_valid && !table_req.write) read_sent <= 1'b1;
        if (read_whole && !read_answered && !rvalid && (read_age != '1)) begin
          read_age <= read_age + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_pop) begin
      aw_address[0] <= aw_address[1];
      w_data[0] <= w_data[1];
      w_strobe[0] <= w_strobe[1];
    end
    if (awvalid && awready && (aw_slot < 2'(DEPTH))) begin
      aw_address[aw_slot[0]] <= {awaddr[15:2], 2'b00};
    end
    if (wvalid && wready && (w_slot < 2'(DEPTH))) begin
      w_data[w_slot[0]]   <= wdata;
      w_strobe[w_slot[0]] <= wstrb;
    end
    if (arvalid && arready) ar_address <= {araddr[15:2], 2'b00};
  end

  assign read_word   = table_word(ar_address);
  assign read_is_tob = (ar_address == RFT_REG_TOB_PRICE) || (ar_address == RFT_REG_TOB_QUANTITY);

  // A request is the oldest whole table write not yet sent, or the read under way
  logic one_at_a_time_ok;
  logic write_depth_ok;
  logic request_is_write_ok;
  logic request_is_read_ok;
  logic write_in_time_ok;
  logic read_in_time_ok;
  logic write_requested_ok;
  logic read_requested_ok;

  assign one_at_a_time_ok = !(table_req_valid && table_open);
  assign write_depth_ok = (aw_count <= 2'(DEPTH)) && (w_count <= 2'(DEPTH));
  assign request_is_write_ok = !(table_req_valid && table_req.write)
      || (write_whole[request_slot] && write_word[request_slot].hit && !write_sent[request_slot]
          && (table_req.target == write_word[request_slot].target)
          && (table_req.index == write_word[request_slot].index)
          && (table_req.word == write_word[request_slot].word)
          && (table_req.data == w_data[request_slot])
          && (table_req.strobe == w_strobe[request_slot]));
  assign request_is_read_ok = !(table_req_valid && !table_req.write)
      || (ar_got && read_word.hit && (table_req.target == read_word.target)
          && (table_req.index == read_word.index) && (table_req.word == read_word.word));
  assign write_in_time_ok = !(write_whole[0] && !head_answered
      && (32'(head_age) >= ACCESS_MAX)) || bvalid;
  assign write_requested_ok = !(bvalid && write_whole[0] && write_word[0].hit) || write_sent[0];
  assign read_requested_ok = !(rvalid && ar_got && read_word.hit) || read_sent;
  assign read_in_time_ok = !(ar_got && !read_answered && !read_is_tob
      && (32'(read_age) >= ACCESS_MAX)) || rvalid;

`ifndef SYNTHESIS
  one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) one_at_a_time_ok);
  write_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_depth_ok);
  request_is_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) request_is_write_ok);
  request_is_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) request_is_read_ok);
  write_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_in_time_ok);
  read_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_in_time_ok);
  write_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_requested_ok);
  read_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_requested_ok);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      one_at_a_time : assert (one_at_a_time_ok);
      write_depth : assert (write_depth_ok);
      request_is_write : assert (request_is_write_ok);
      request_is_read : assert (request_is_read_ok);
      write_in_time : assert (write_in_time_ok);
      read_in_time : assert (read_in_time_ok);
      write_requested : assert (write_requested_ok);
      read_requested : assert (read_requested_ok);
    end
  end
`endif

endmodule
