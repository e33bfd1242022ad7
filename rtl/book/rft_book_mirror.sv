// Mirror read of one job slot: decode both rows, flag what the books must repair
module rft_book_mirror
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter bit HAS_COPY = 1'b1,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type code_row_t = rft_code_t[CFG.levels-1:0],
    parameter type mirror_rsp_t = struct packed {
      row_t bid;
      row_t ask;
      logic uncorrectable;
    },
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    input logic rst_n,

    input logic                            read,
    input logic      [    INST_ADDR_W-1:0] instrument,
    input code_row_t [                1:0] code,
    input logic      [CFG.instruments-1:0] stale,

    output mirror_rsp_t rsp,

    // Error events, one cycle after the response
    output logic                   stale_event,
    output logic                   scrub_event,
    output logic [            1:0] corrected_event,
    output logic [INST_ADDR_W-1:0] event_instrument
);

  logic                   pending;
  logic [INST_ADDR_W-1:0] pending_instrument;
  row_t [            1:0] row;
  logic [            1:0] corrected;
  logic [            1:0] uncorrectable;
  logic                   checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 1'b0;
    else pending <= read;
  end

  always_ff @(posedge clk) begin
    pending_instrument <= instrument;
  end

  if (HAS_COPY) begin : g_copy
    for (genvar side = 0; side < 2; side++) begin : g_side
      rft_book_row_dec #(
          .CFG(CFG),
          .row_t(row_t),
          .code_row_t(code_row_t)
      ) u_dec (
          .code(code[side]),
          .row(row[side]),
          .corrected(corrected[side]),
          .uncorrectable(uncorrectable[side])
      );
    end
  end else begin : g_no_copy
    // A slot without its own copy reads back as unusable
    assign row = '0;
    assign corrected = '0;
    assign uncorrectable = '1;
  end

  // Errors of a stale instrument are ignored
  assign checked = pending && !stale[pending_instrument];

  always_ff @(posedge clk) begin
    rsp.bid <= row[RFT_SIDE_BID];
    rsp.ask <= row[RFT_SIDE_ASK];
    rsp.uncorrectable <= checked && (|uncorrectable);
    event_instrument <= pending_instrument;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_event     <= 1'b0;
      scrub_event     <= 1'b0;
      corrected_event <= '0;
    end else begin
      stale_event     <= checked && (|uncorrectable);
      scrub_event     <= checked && !(|uncorrectable) && (|corrected);
      corrected_event <= checked ? corrected : '0;
    end
  end

endmodule
