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
      .cfg_commit        (bus.cfg_commit),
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

  // Check the bus and stream rules at the ports
  mgw_apb_chk u_apb_chk (
      .clk    (clk),
      .presetn(bus.presetn),
      .psel   (bus.psel),
      .penable(bus.penable),
      .pwrite (bus.pwrite),
      .paddr  (bus.paddr),
      .pwdata (bus.pwdata),
      .pstrb  (bus.pstrb),
      .pprot  (bus.pprot),
      .prdata (bus.prdata),
      .pready (bus.pready),
      .pslverr(bus.pslverr)
  );

  mgw_axis_chk #(
      .DATA_W(512 * IN_W),
      .OUTPUT(0),
      .NAME  ("s_axis_llr")
  ) u_llr_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.llr_tvalid),
      .tready(bus.llr_tready),
      .tdata (bus.llr_tdata[512*IN_W-1:0]),
      .tuser (bus.llr_tuser),
      .tlast (bus.llr_tlast)
  );

  mgw_axis_chk #(
      .DATA_W(`MGW_INFO_W),
      .USER_W(`MGW_INFO_TUSER_W),
      .OUTPUT(1),
      .NAME  ("m_axis_info")
  ) u_info_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.info_tvalid),
      .tready(bus.info_tready),
      .tdata (bus.info_tdata),
      .tuser (bus.info_tuser),
      .tlast (bus.info_tlast)
  );

  mgw_axis_chk #(
      .DATA_W(`MGW_ENC_IN_W),
      .OUTPUT(0),
      .NAME  ("s_axis_enc")
  ) u_enc_in_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.enc_in_tvalid),
      .tready(bus.enc_in_tready),
      .tdata (bus.enc_in_tdata),
      .tuser (bus.enc_in_tuser),
      .tlast (bus.enc_in_tlast)
  );

  mgw_axis_chk #(
      .DATA_W(`MGW_ENC_OUT_W),
      .OUTPUT(1),
      .NAME  ("m_axis_enc")
  ) u_enc_out_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.enc_out_tvalid),
      .tready(bus.enc_out_tready),
      .tdata (bus.enc_out_tdata),
      .tuser (bus.enc_out_tuser),
      .tlast (bus.enc_out_tlast)
  );

  // Keep the LLR input open outside datapath reset
  llr_open_after_reset :
  assert property (@(posedge clk) bus.rst_n && $past(bus.rst_n) |-> bus.llr_tready)
  else $error("s_axis_llr_tready low outside datapath reset");

  // Pick the test and start it
  initial begin
    mgw_tests tests;
    string    name;
    int       seed;

    bus.rst_n       = 1'b0;
    bus.presetn     = 1'b0;
    bus.cfg_commit  = 1'b0;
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
