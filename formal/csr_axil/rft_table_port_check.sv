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

  localparam int unsigned ACCESS_MAX = 8;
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

  // Accepted parts of the current write and the current read
  logic                    aw_got;
  logic                    w_got;
  logic                    ar_got;
  logic        [     15:0] aw_address;
  logic        [     31:0] w_data;
  logic        [      3:0] w_strobe;
  logic        [     15:0] ar_address;
  logic                    write_answered;
  logic                    read_answered;
  logic                    write_sent;
  logic                    read_sent;
  logic        [AGE_W-1:0] write_age;
  logic        [AGE_W-1:0] read_age;
  logic                    read_is_tob;
  table_word_t             write_word;
  table_word_t             read_word;
  logic                    write_whole;
  logic                    read_whole;

  // Age is the number of cycles since the last handshake of the access
  assign write_whole = (aw_got || (awvalid && awready)) && (w_got || (wvalid && wready));
  assign read_whole  = ar_got || (arvalid && arready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_got <= 1'b0;
      w_got <= 1'b0;
      ar_got <= 1'b0;
      write_answered <= 1'b0;
      read_answered <= 1'b0;
      write_sent <= 1'b0;
      read_sent <= 1'b0;
      write_age <= '0;
      read_age <= '0;
    end else begin
      if (bvalid && bready) begin
        aw_got <= 1'b0;
        w_got <= 1'b0;
        write_answered <= 1'b0;
        write_sent <= 1'b0;
        write_age <= '0;
      end else begin
        if (awvalid && awready) aw_got <= 1'b1;
        if (wvalid && wready) w_got <= 1'b1;
        if (bvalid) write_answered <= 1'b1;
        if (table_req_valid && table_req.write) write_sent <= 1'b1;
        if (write_whole && !write_answered && !bvalid && (write_age != '1)) begin
          write_age <= write_age + 1'b1;
        end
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
    if (awvalid && awready) aw_address <= {awaddr[15:2], 2'b00};
    if (wvalid && wready) begin
      w_data   <= wdata;
      w_strobe <= wstrb;
    end
    if (arvalid && arready) ar_address <= {araddr[15:2], 2'b00};
  end

  assign write_word  = table_word(aw_address);
  assign read_word   = table_word(ar_address);
  assign read_is_tob = (ar_address == RFT_REG_TOB_PRICE) || (ar_address == RFT_REG_TOB_QUANTITY);

  // A request is the write whose parts have both arrived or the read under way. The write
  // goes first when both wait, so a read request is checked only with no write waiting.
  logic one_at_a_time_ok;
  logic request_is_write_ok;
  logic request_is_read_ok;
  logic write_in_time_ok;
  logic read_in_time_ok;
  logic write_requested_ok;
  logic read_requested_ok;

  assign one_at_a_time_ok = !(table_req_valid && table_open);
  assign request_is_write_ok = !(table_req_valid && table_req.write)
      || (aw_got && w_got && write_word.hit && (table_req.target == write_word.target)
          && (table_req.index == write_word.index) && (table_req.word == write_word.word)
          && (table_req.data == w_data) && (table_req.strobe == w_strobe));
  assign request_is_read_ok = !(table_req_valid && !table_req.write)
      || (ar_got && read_word.hit && (table_req.target == read_word.target)
          && (table_req.index == read_word.index) && (table_req.word == read_word.word));
  assign write_in_time_ok = !(aw_got && w_got && !write_answered
      && (32'(write_age) >= ACCESS_MAX)) || bvalid;
  assign write_requested_ok = !(bvalid && aw_got && write_word.hit) || write_sent;
  assign read_requested_ok = !(rvalid && ar_got && read_word.hit) || read_sent;
  assign read_in_time_ok = !(ar_got && !read_answered && !read_is_tob
      && (32'(read_age) >= ACCESS_MAX)) || rvalid;

`ifndef SYNTHESIS
  one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) one_at_a_time_ok);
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
