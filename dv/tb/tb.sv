// Decoder top-level testbench

`include "mgw_defs.vh"

module tb;
  timeunit 1ps; timeprecision 1ps;

  import mgw_tb_pkg::*;

  parameter int HARD = 0;
  localparam int IN_W = `MGW_IN_W(HARD);

  logic clk = 1'b0;
  always #938 clk = ~clk;

  mgw_tb_if bus (.clk(clk));

  mgw_top #(
      .HARD(HARD)
  ) dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .presetn           (bus.presetn),
      .cfg_commit        (1'b0),
      .s_axis_llr_tvalid (bus.llr_tvalid),
      .s_axis_llr_tready (bus.llr_tready),
      .s_axis_llr_tdata  (bus.llr_tdata[512*IN_W-1:0]),
      .s_axis_llr_tuser  (bus.llr_tuser),
      .s_axis_llr_tlast  (bus.llr_tlast),
      .m_axis_info_tvalid(bus.info_tvalid),
      .m_axis_info_tready(bus.info_tready),
      .m_axis_info_tdata (bus.info_tdata),
      .m_axis_info_tuser (bus.info_tuser),
      .m_axis_info_tlast (bus.info_tlast),
      .s_axis_enc_tvalid (bus.enc_in_tvalid),
      .s_axis_enc_tready (bus.enc_in_tready),
      .s_axis_enc_tdata  (bus.enc_in_tdata),
      .s_axis_enc_tuser  (bus.enc_in_tuser),
      .s_axis_enc_tlast  (bus.enc_in_tlast),
      .m_axis_enc_tvalid (bus.enc_out_tvalid),
      .m_axis_enc_tready (bus.enc_out_tready),
      .m_axis_enc_tdata  (bus.enc_out_tdata),
      .m_axis_enc_tuser  (bus.enc_out_tuser),
      .m_axis_enc_tlast  (bus.enc_out_tlast),
      .psel              (bus.psel),
      .penable           (bus.penable),
      .pwrite            (bus.pwrite),
      .paddr             (bus.paddr),
      .pwdata            (bus.pwdata),
      .pstrb             (bus.pstrb),
      .pprot             (bus.pprot),
      .prdata            (bus.prdata),
      .pready            (bus.pready),
      .pslverr           (bus.pslverr),
      .irq               (bus.irq)
  );

  // Check stream and bus protocol
  info_stable :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.info_tvalid && !bus.info_tready |=>
      bus.info_tvalid && $stable(bus.info_tdata) && $stable(bus.info_tuser) &&
      $stable(bus.info_tlast))
  else $error("m_axis_info changed or dropped tvalid under backpressure");

  // Skip the first edge, where the registered flags are still unknown
  logic checks_on = 1'b0;
  always @(posedge clk) checks_on <= 1'b1;

  info_quiet_in_reset :
  assert property (@(posedge clk) checks_on && $past(!bus.rst_n) |-> !bus.info_tvalid)
  else $error("m_axis_info_tvalid high in the cycle after rst_n was sampled low");

  llr_closed_in_reset :
  assert property (@(posedge clk) checks_on && $past(!bus.rst_n) |-> !bus.llr_tready)
  else $error("s_axis_llr_tready high in the cycle after rst_n was sampled low");

  llr_open_after_reset :
  assert property (@(posedge clk) bus.rst_n && $past(bus.rst_n) |-> bus.llr_tready)
  else $error("s_axis_llr_tready low outside datapath reset");

  outputs_known :
  assert property (@(posedge clk) bus.rst_n && $past(bus.rst_n) |->
    !$isunknown({bus.info_tvalid, bus.llr_tready}))
  else $error("stream handshake outputs unknown");

  // Check the encoder streams
  enc_out_stable :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.enc_out_tvalid && !bus.enc_out_tready |=>
      bus.enc_out_tvalid && $stable(bus.enc_out_tdata) && $stable(bus.enc_out_tuser) &&
      $stable(bus.enc_out_tlast))
  else $error("m_axis_enc changed or dropped tvalid under backpressure");

  enc_quiet_in_reset :
  assert property (@(posedge clk) checks_on && $past(!bus.rst_n) |->
    !bus.enc_out_tvalid && !bus.enc_in_tready)
  else $error("m_axis_enc_tvalid or s_axis_enc_tready high in the cycle after rst_n was sampled low");

  enc_outputs_known :
  assert property (@(posedge clk) bus.rst_n && $past(bus.rst_n) |->
    !$isunknown({bus.enc_out_tvalid, bus.enc_in_tready}) &&
    (!bus.enc_out_tvalid || !$isunknown({bus.enc_out_tdata, bus.enc_out_tuser, bus.enc_out_tlast})))
  else $error("encoder stream outputs unknown");

  apb_ready :
  assert property (@(posedge clk) ##1 bus.pready == $past(bus.presetn))
  else $error("pready does not follow the presetn release");

  apb_known :
  assert property (@(posedge clk) bus.presetn && bus.psel && bus.penable |->
    !$isunknown({bus.prdata, bus.pslverr}))
  else $error("APB read data unknown");

  // Pick the test and start it
  initial begin
    mgw_tests tests;
    string    name;
    int       seed;

    bus.rst_n       = 1'b0;
    bus.presetn     = 1'b0;
    bus.llr_tvalid  = 1'b0;
    bus.llr_tdata   = '0;
    bus.llr_tuser   = '0;
    bus.llr_tlast   = 1'b0;
    bus.info_tready = 1'b0;
    bus.enc_in_tvalid  = 1'b0;
    bus.enc_in_tdata   = '0;
    bus.enc_in_tuser   = '0;
    bus.enc_in_tlast   = 1'b0;
    bus.enc_out_tready = 1'b0;
    bus.psel        = 1'b0;
    bus.penable     = 1'b0;
    bus.pwrite      = 1'b0;
    bus.paddr       = '0;
    bus.pwdata      = '0;
    bus.pstrb       = '0;
    bus.pprot       = '0;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("tb: test %s, %s build", name, HARD ? "hard" : "soft");

    tests = new(bus, HARD != 0);
    tests.run(name);
  end
endmodule
