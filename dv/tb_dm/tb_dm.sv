// Demapper top-level testbench

`include "mgw_defs.vh"
`include "mgw_dm_defs.vh"

module tb_dm;
  timeunit 1ps; timeprecision 1ps;

  import mgw_dm_tb_pkg::*;

  parameter int HARD = 0;
  parameter int RX = 0;
  localparam int LLR_W = HARD ? 1 : 6;

  logic clk = 1'b0;
  always #938 clk = ~clk;

  mgw_dm_tb_if bus (.clk(clk));

  generate
    if (RX == 0) begin : alone
      mgw_demap #(
          .HARD(HARD)
      ) dut (
          .clk              (clk),
          .rst_n            (bus.rst_n),
          .presetn          (bus.presetn),
          .s_axis_sym_tvalid(bus.sym_tvalid),
          .s_axis_sym_tready(bus.sym_tready),
          .s_axis_sym_tdata (bus.sym_tdata),
          .s_axis_sym_tuser (bus.sym_tuser),
          .m_axis_llr_tvalid(bus.llr_tvalid),
          .m_axis_llr_tready(bus.llr_tready),
          .m_axis_llr_tdata (bus.llr_tdata[512*LLR_W-1:0]),
          .m_axis_llr_tuser (bus.llr_tuser),
          .m_axis_llr_tlast (bus.llr_tlast),
          .psel             (bus.psel),
          .penable          (bus.penable),
          .pwrite           (bus.pwrite),
          .paddr            (bus.paddr[11:0]),
          .pwdata           (bus.pwdata),
          .pstrb            (bus.pstrb),
          .pprot            (bus.pprot),
          .prdata           (bus.prdata),
          .pready           (bus.pready),
          .pslverr          (bus.pslverr),
          .irq              (bus.irq),
          .dec_commit       (bus.dec_commit)
      );

      // Tie off the system top's ports
      assign bus.info_tvalid    = 1'b0;
      assign bus.info_tdata     = '0;
      assign bus.info_tuser     = '0;
      assign bus.info_tlast     = 1'b0;
      assign bus.enc_in_tready  = 1'b0;
      assign bus.enc_out_tvalid = 1'b0;
      assign bus.enc_out_tdata  = '0;
      assign bus.enc_out_tuser  = '0;
      assign bus.enc_out_tlast  = 1'b0;
    end else begin : system
      mgw_rx #(
          .HARD(HARD)
      ) dut (
          .clk               (clk),
          .rst_n             (bus.rst_n),
          .presetn           (bus.presetn),
          .s_axis_sym_tvalid (bus.sym_tvalid),
          .s_axis_sym_tready (bus.sym_tready),
          .s_axis_sym_tdata  (bus.sym_tdata),
          .s_axis_sym_tuser  (bus.sym_tuser),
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

      // The demapper's LLR stream is internal to the system top
      assign bus.llr_tvalid = 1'b0;
      assign bus.llr_tdata  = '0;
      assign bus.llr_tuser  = '0;
      assign bus.llr_tlast  = 1'b0;
      assign bus.dec_commit = 1'b0;
    end
  endgenerate

  // Skip the first edge, where the registered flags are still unknown
  logic checks_on = 1'b0;
  always @(posedge clk) checks_on <= 1'b1;

  // Check the bus and stream rules at the ports
  mgw_apb_chk #(
      .ADDR_W(13)
  ) u_apb_chk (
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
      .DATA_W(4096),
      .OUTPUT(0),
      .NAME  ("s_axis_sym")
  ) u_sym_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.sym_tvalid),
      .tready(bus.sym_tready),
      .tdata (bus.sym_tdata),
      .tuser (bus.sym_tuser),
      .tlast (1'b0)
  );

  mgw_axis_chk #(
      .DATA_W(512 * LLR_W),
      .OUTPUT(1),
      .NAME  ("m_axis_llr")
  ) u_llr_chk (
      .clk   (clk),
      .rst_n (bus.rst_n),
      .tvalid(bus.llr_tvalid),
      .tready(bus.llr_tready),
      .tdata (bus.llr_tdata[512*LLR_W-1:0]),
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

  // Open the symbol input in the first cycle after rst_n is released
  sym_open_after_reset :
  assert property (@(posedge clk) checks_on && $past(bus.rst_n) && $past(!bus.rst_n, 2) |->
    bus.sym_tready)
  else $error("s_axis_sym_tready low in the first cycle after rst_n was released");

  dec_commit_known :
  assert property (@(posedge clk) bus.rst_n && $past(bus.rst_n) |-> !$isunknown(bus.dec_commit))
  else $error("dec_commit unknown");

  dec_commit_single :
  assert property (@(posedge clk) checks_on && bus.dec_commit |=> !bus.dec_commit)
  else $error("dec_commit high for more than one cycle");

  irq_known :
  assert property (@(posedge clk) checks_on && $past(bus.presetn) |-> !$isunknown(bus.irq))
  else $error("irq unknown");

  // Pick the test and start it
  initial begin
    mgw_dm_tests tests;
    string       name;
    int          seed;

    bus.rst_n          = 1'b0;
    bus.presetn        = 1'b0;
    bus.sym_tvalid     = 1'b0;
    bus.sym_tdata      = '0;
    bus.sym_tuser      = '0;
    bus.llr_tready     = 1'b0;
    bus.info_tready    = 1'b0;
    bus.enc_in_tvalid  = 1'b0;
    bus.enc_in_tdata   = '0;
    bus.enc_in_tuser   = '0;
    bus.enc_in_tlast   = 1'b0;
    bus.enc_out_tready = 1'b0;
    bus.psel           = 1'b0;
    bus.penable        = 1'b0;
    bus.pwrite         = 1'b0;
    bus.paddr          = '0;
    bus.pwdata         = '0;
    bus.pstrb          = '0;
    bus.pprot          = '0;

    if (!$value$plusargs("TEST=%s", name)) name = "dm_smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("tb_dm: test %s, %s build, %s", name, HARD ? "hard" : "soft",
             RX ? "mgw_rx" : "mgw_demap alone");

    tests = new(bus, HARD != 0, RX != 0);
    tests.run(name);
  end
endmodule
