// Realignment and checks of one 32-byte message from the last five beats
module rft_rx_message
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter bit SNAPSHOT = 1'b0,
    parameter int unsigned WINDOW = 5
) (
    input  rft_inst_entry_t [CFG.instruments-1:0]                 instruments,
    input  logic                                                  vlan,
    input  logic            [  RFT_CHANNEL_W-1:0]                 channel,
    input  logic            [         WINDOW-1:0][RFT_AXIS_W-1:0] window,
    output rft_msg_t                                              message,
    output logic                                                  well_formed
);

  localparam int unsigned WINDOW_BYTES = WINDOW * RFT_KEEP_W;
  localparam int unsigned OFFSET = 2;
  localparam int unsigned OFFSET_VLAN = 6;
  localparam int unsigned INST_INDEX_W = rft_clog2(CFG.instruments);

  // Byte positions inside a message
  localparam int unsigned TYPE_BYTE = 0;
  localparam int unsigned FLAGS_BYTE = 1;
  localparam int unsigned LEVEL_BYTE = 2;
  localparam int unsigned INSTRUMENT_BYTE = 4;
  localparam int unsigned SEQ_BYTE = 8;
  localparam int unsigned PRICE_BYTE = 12;
  localparam int unsigned QUANTITY_BYTE = 16;

  localparam int unsigned FLAG_END_OF_EVENT = 0;
  localparam int unsigned FLAG_SIDE = 1;

  logic [WINDOW_BYTES-1:0][7:0] window_byte;
  logic [RFT_MSG_BYTES-1:0][7:0] message_byte;
  logic [7:0] message_type;
  logic [7:0] level;
  logic [RFT_INST_ID_W-1:0] instrument;
  logic [INST_INDEX_W-1:0] index;
  logic type_ok;
  logic level_ok;
  logic instrument_ok;

  assign window_byte = window;

  // First message byte is at frame byte 42 or 46
  always_comb begin
    for (int i = 0; i < RFT_MSG_BYTES; i++) begin
      message_byte[i] = vlan ? window_byte[i+OFFSET_VLAN] : window_byte[i+OFFSET];
    end
  end

  function automatic logic [31:0] word32(input int unsigned first);
    return {
      message_byte[first], message_byte[first+1], message_byte[first+2], message_byte[first+3]
    };
  endfunction

  assign message_type = message_byte[TYPE_BYTE];
  assign level = message_byte[LEVEL_BYTE];
  assign instrument = {message_byte[INSTRUMENT_BYTE], message_byte[INSTRUMENT_BYTE+1]};
  assign index = instrument[INST_INDEX_W-1:0];

  // Field decode
  always_comb begin
    message = '0;
    message.op = rft_op_e'(message_type[2:0]);
    message.end_of_event = message_byte[FLAGS_BYTE][FLAG_END_OF_EVENT];
    message.side = message_byte[FLAGS_BYTE][FLAG_SIDE];
    message.level = level[RFT_LEVEL_W-1:0];
    message.instrument = instrument;
    message.seq = word32(SEQ_BYTE);
    message.price = word32(PRICE_BYTE);
    message.quantity = word32(QUANTITY_BYTE);
  end

  // Malformed checks
  if (SNAPSHOT) begin : g_snapshot_types
    assign type_ok = (message_type == 8'(RFT_OP_SNAP_HEADER))
        || (message_type == 8'(RFT_OP_SNAP_LEVEL));
  end else begin : g_incremental_types
    assign type_ok = (message_type >= 8'(RFT_OP_ADD)) && (message_type <= 8'(RFT_OP_DELETE));
  end

  assign level_ok = (level < 8'(CFG.levels));
  assign instrument_ok = (instrument < RFT_INST_ID_W'(CFG.instruments))
      && instruments[index].enable && (instruments[index].channel == channel);
  assign well_formed = type_ok && level_ok && instrument_ok;

endmodule
