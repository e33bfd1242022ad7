// rft_rx netlist from unknown state: reset, then frames against the generator's messages
`timescale 1ns / 1ps
module tb_rx;
  localparam int unsigned CHANNEL = 0;
  localparam int unsigned INCR_PORT = 5000;

  // Bit positions in the flat control and table request ports
  localparam int unsigned CTRL_W = 276;
  localparam int unsigned CHANNEL_ENABLE_LSB = 272;
  localparam int unsigned INCR_PORT_LSB = 208;
  localparam int unsigned DURATION_LIMIT_LSB = 0;
  localparam int unsigned TABLE_REQ_W = 50;
  localparam int unsigned INSTRUMENTS = 256;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [     CTRL_W-1:0] ctrl;
  logic                   table_req_valid;
  logic [TABLE_REQ_W-1:0] table_req;
  logic [           63:0] s_axis_tdata;
  logic [            7:0] s_axis_tkeep;
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic                   s_axis_tlast;
  logic                   s_axis_tuser;

  logic                   msg_valid;
  logic [          130:0] msg;
  logic                   start_valid;
  logic [            9:0] start;
  logic                   end_valid;
  logic [           13:0] frame_end;
  logic [            3:0] counts;

  rft_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .msg_valid(msg_valid),
      .msg(msg),
      .start_valid(start_valid),
      .start(start),
      .end_valid(end_valid),
      .frame_end(frame_end),
      .counts(counts)
  );

  always #1.28 clk = ~clk;

  // Control fields
  initial begin
    ctrl = '0;
    ctrl[CHANNEL_ENABLE_LSB+CHANNEL] = 1'b1;
    ctrl[INCR_PORT_LSB+16*CHANNEL+:16] = 16'(INCR_PORT);
    ctrl[DURATION_LIMIT_LSB+:16] = 16'd256;
  end

  // Checks
  int errors = 0;
  int messages = 0;
  int frames_good = 0;
  int frames_bad = 0;
  bit out_of_reset = 1'b0;
  int expected_file;

  // Outputs are sampled at the falling edge to stay clear of the register updates
  always @(negedge clk) begin
    if (out_of_reset && ^{s_axis_tready, msg_valid, start_valid, end_valid} === 1'bx) begin
      $display("FAIL control output unknown at %0t: %b", $time, {s_axis_tready, msg_valid,
                                                                 start_valid, end_valid});
      errors++;
    end
    if (out_of_reset && msg_valid === 1'b1) begin
      int unsigned op, end_of_event, side, level, instrument, seq, price, quantity;
      if ($fscanf(
              expected_file,
              "%d %d %d %h %h %h %h %h\n",
              op,
              end_of_event,
              side,
              level,
              instrument,
              seq,
              price,
              quantity
          ) != 8) begin
        $display("FAIL message %0d not expected", messages);
        errors++;
      end else if (msg[130:128] !== op[2:0] || msg[127] !== end_of_event[0]
          || msg[126] !== side[0] || msg[125:122] !== level[3:0]
          || msg[121:106] !== instrument[15:0] || msg[105:74] !== seq
          || msg[73:42] !== price || msg[41:10] !== quantity || msg[9:8] !== 2'(CHANNEL)) begin
        $display("FAIL message %0d: seen %h, expected seq %h", messages, msg, seq);
        errors++;
      end
      messages++;
    end
    if (out_of_reset && end_valid === 1'b1) begin
      if (frame_end[3] === 1'b1) frames_good++;
      else begin
        $display("frame end bad, cause %0d", frame_end[2:0]);
        frames_bad++;
      end
    end
  end

  // Reset from unknown state, then the beats
  initial begin
    int beats_file;
    int unsigned valid, last, keep;
    logic [63:0] data;

    expected_file = $fopen({`RFT_NETLIST_DIR, "/expected.txt"}, "r");
    beats_file = $fopen({`RFT_NETLIST_DIR, "/beats.txt"}, "r");
    if (expected_file == 0 || beats_file == 0) begin
      $display("FAIL missing generator output");
      $finish;
    end
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = 1'b0;
    table_req_valid = 1'b0;
    table_req = '0;
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    out_of_reset = 1'b1;
    repeat (4) @(negedge clk);

    // Every instrument enabled on the test channel through the table port: write,
    // instrument table, index, word 0, enable bit 8 and channel, strobes of bytes 0 and 1
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      table_req_valid = 1'b1;
      table_req = {1'b1, 2'd0, 8'(i), 3'd0, 32'h100 | 32'(CHANNEL), 4'b0011};
      @(negedge clk);
      table_req_valid = 1'b0;
      @(negedge clk);
    end

    while ($fscanf(
        beats_file, "%d %d %h %h\n", valid, last, keep, data
    ) == 4) begin
      s_axis_tvalid = valid[0];
      s_axis_tlast  = last[0];
      s_axis_tkeep  = keep[7:0];
      s_axis_tdata  = data;
      while (valid[0] && s_axis_tready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
    repeat (40) @(negedge clk);

    if ($fscanf(expected_file, "%d", valid) == 1) begin
      $display("FAIL messages missing after %0d", messages);
      errors++;
    end
    if (frames_good != 12 || frames_bad != 0) begin
      $display("FAIL frames good %0d bad %0d, expected 12 good", frames_good, frames_bad);
      errors++;
    end
    if (errors == 0)
      $display("PASS rft_rx netlist: %0d messages, %0d frames", messages, frames_good);
    else $display("FAIL rft_rx netlist: %0d errors", errors);
    $finish;
  end
endmodule
