// rft_top netlist from unknown state: every control output known after reset and while idle
`timescale 1ns / 1ps
module tb_top_x;
  localparam int UNRESET_CYCLES = 4;
  localparam int RESET_CYCLES = 10;
  localparam int IDLE_CYCLES = 400;
  localparam int CONTROLS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic s_axis_a_tready;
  logic s_axis_b_tready;
  logic s_axis_snap_tready;
  logic m_axis_dec_tvalid;
  logic m_axis_dec_tlast;
  logic ladder_req_ready;
  logic ladder_rsp_valid;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;

  // Inputs idle and every ready of the testbench side high
  rft_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_a_tdata('0),
      .s_axis_a_tkeep('0),
      .s_axis_a_tvalid(1'b0),
      .s_axis_a_tready(s_axis_a_tready),
      .s_axis_a_tlast(1'b0),
      .s_axis_a_tuser(1'b0),
      .s_axis_b_tdata('0),
      .s_axis_b_tkeep('0),
      .s_axis_b_tvalid(1'b0),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tlast(1'b0),
      .s_axis_b_tuser(1'b0),
      .s_axis_snap_tdata('0),
      .s_axis_snap_tkeep('0),
      .s_axis_snap_tvalid(1'b0),
      .s_axis_snap_tready(s_axis_snap_tready),
      .s_axis_snap_tlast(1'b0),
      .s_axis_snap_tuser(1'b0),
      .m_axis_dec_tdata(),
      .m_axis_dec_tuser(),
      .m_axis_dec_tkeep(),
      .m_axis_dec_tvalid(m_axis_dec_tvalid),
      .m_axis_dec_tready(1'b1),
      .m_axis_dec_tlast(m_axis_dec_tlast),
      .ladder_req_valid(1'b0),
      .ladder_req_ready(ladder_req_ready),
      .ladder_req('0),
      .ladder_rsp_valid(ladder_rsp_valid),
      .ladder_rsp_ready(1'b1),
      .ladder_rsp(),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1)
  );

  always #1.28 clk = ~clk;

  // Control outputs in a fixed order for the report
  logic [CONTROLS-1:0] controls;
  assign controls = {
    s_axis_a_tready,
    s_axis_b_tready,
    s_axis_snap_tready,
    m_axis_dec_tvalid,
    m_axis_dec_tlast,
    ladder_req_ready,
    ladder_rsp_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  function automatic string control_name(int index);
    case (index)
      11: return "s_axis_a_tready";
      10: return "s_axis_b_tready";
      9: return "s_axis_snap_tready";
      8: return "m_axis_dec_tvalid";
      7: return "m_axis_dec_tlast";
      6: return "ladder_req_ready";
      5: return "ladder_rsp_valid";
      4: return "s_axil_awready";
      3: return "s_axil_wready";
      2: return "s_axil_bvalid";
      1: return "s_axil_arready";
      default: return "s_axil_rvalid";
    endcase
  endfunction

  int unknown_before_reset = 0;
  int unknown_cycles[CONTROLS];
  int first_unknown[CONTROLS];
  int errors = 0;

  // A few clocks without reset first, to see that the netlist really starts unknown. Then reset,
  // released between edges, and idle cycles sampled at the falling edge.
  initial begin
    for (int k = 0; k < CONTROLS; k++) begin
      unknown_cycles[k] = 0;
      first_unknown[k]  = -1;
    end
    repeat (UNRESET_CYCLES) @(negedge clk);
    for (int k = 0; k < CONTROLS; k++)
      if (controls[k] !== 1'b0 && controls[k] !== 1'b1) unknown_before_reset++;
    $display("unknown before reset: %0d of %0d control outputs", unknown_before_reset, CONTROLS);
    if (unknown_before_reset == 0) begin
      $display("FAIL every control output known before reset, so the start is not unknown");
      errors++;
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      for (int k = 0; k < CONTROLS; k++) begin
        if (controls[k] !== 1'b0 && controls[k] !== 1'b1) begin
          if (first_unknown[k] < 0) first_unknown[k] = cycle;
          unknown_cycles[k]++;
        end
      end
    end

    for (int k = CONTROLS - 1; k >= 0; k--) begin
      if (unknown_cycles[k] > 0) begin
        $display("FAIL %s unknown in %0d of %0d cycles after reset, first in cycle %0d",
                 control_name(k), unknown_cycles[k], IDLE_CYCLES, first_unknown[k]);
        errors++;
      end else begin
        $display("known %s = %b", control_name(k), controls[k]);
      end
    end
    if (errors == 0)
      $display("PASS rft_top netlist: %0d control outputs known for %0d cycles after reset",
               CONTROLS, IDLE_CYCLES);
    else $display("FAIL rft_top netlist from unknown state: %0d errors", errors);
    $finish;
  end
endmodule
