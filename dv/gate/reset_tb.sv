// Reset from unknown state

`include "mgw_defs.vh"

module tb_reset;
  timeunit 1ps; timeprecision 1ps;

  parameter int HARD = 0;
  parameter int RESET_CYCLES = 16;
  parameter int IDLE_CYCLES = 64;
  parameter int KNOWN_FROM = 1;

  localparam int IN_W = `MGW_IN_W(HARD);
  localparam int CONTROLS = 9;

  logic clk = 1'b0;
  always #938 clk = ~clk;

  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  wire llr_tready;
  wire info_tvalid;
  wire info_tlast;
  wire enc_tready;
  wire enc_tvalid;
  wire enc_tlast;
  wire pready;
  wire pslverr;
  wire irq;
  wire [`MGW_INFO_W-1:0] info_tdata;
  wire [`MGW_INFO_TUSER_W-1:0] info_tuser;
  wire [`MGW_ENC_OUT_W-1:0] enc_tdata;
  wire [0:0] enc_tuser;
  wire [31:0] prdata;

  mgw_top #(
      .HARD(HARD)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .presetn           (presetn),
      .cfg_commit        (1'b0),
      .s_axis_llr_tvalid (1'b0),
      .s_axis_llr_tready (llr_tready),
      .s_axis_llr_tdata  ({(512 * IN_W) {1'b0}}),
      .s_axis_llr_tuser  (1'b0),
      .s_axis_llr_tlast  (1'b0),
      .m_axis_info_tvalid(info_tvalid),
      .m_axis_info_tready(1'b1),
      .m_axis_info_tdata (info_tdata),
      .m_axis_info_tuser (info_tuser),
      .m_axis_info_tlast (info_tlast),
      .s_axis_enc_tvalid (1'b0),
      .s_axis_enc_tready (enc_tready),
      .s_axis_enc_tdata  ({`MGW_ENC_IN_W{1'b0}}),
      .s_axis_enc_tuser  (1'b0),
      .s_axis_enc_tlast  (1'b0),
      .m_axis_enc_tvalid (enc_tvalid),
      .m_axis_enc_tready (1'b1),
      .m_axis_enc_tdata  (enc_tdata),
      .m_axis_enc_tuser  (enc_tuser),
      .m_axis_enc_tlast  (enc_tlast),
      .psel              (1'b0),
      .penable           (1'b0),
      .pwrite            (1'b0),
      .paddr             (12'h000),
      .pwdata            (32'h0000_0000),
      .pstrb             (4'h0),
      .pprot             (3'h0),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  wire [CONTROLS-1:0] controls = {
    llr_tready, info_tvalid, info_tlast, enc_tready, enc_tvalid, enc_tlast, pready, pslverr, irq
  };
  string names[CONTROLS] = '{
      "s_axis_llr_tready",
      "m_axis_info_tvalid",
      "m_axis_info_tlast",
      "s_axis_enc_tready",
      "m_axis_enc_tvalid",
      "m_axis_enc_tlast",
      "pready",
      "pslverr",
      "irq"
  };

  int cycle = 0;
  int errors = 0;
  int first_known = -1;
  int known_from[CONTROLS];
  logic rst_n_sampled = 1'bx;
  logic presetn_sampled = 1'bx;

  // Count edges and keep the resets that each edge saw
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n_sampled <= rst_n;
    presetn_sampled <= presetn;
  end

  // Report one failed check
  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("tb_reset: cycle %0d: %s", cycle, text);
  endtask

  // Judge the outputs in the middle of each cycle
  // Sampling on the falling edge keeps the checks clear of the zero-delay updates at the rising edge.
  always @(negedge clk) begin
    if ($isunknown(controls)) begin
      first_known = -1;
    end else if (first_known < 0) begin
      first_known = cycle;
    end
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[CONTROLS-1-i])) begin
        known_from[i] = -1;
      end else if (known_from[i] < 0) begin
        known_from[i] = cycle;
      end
    end

    if (cycle >= KNOWN_FROM) begin
      for (int i = 0; i < CONTROLS; i++) begin
        if ($isunknown(controls[CONTROLS-1-i])) begin
          fail($sformatf("%s is %b", names[i], controls[CONTROLS-1-i]));
        end
      end
    end

    if (cycle >= 1 && rst_n_sampled === 1'b0) begin
      if (llr_tready !== 1'b0) fail($sformatf("s_axis_llr_tready is %b in reset", llr_tready));
      if (info_tvalid !== 1'b0) fail($sformatf("m_axis_info_tvalid is %b in reset", info_tvalid));
      if (enc_tready !== 1'b0) fail($sformatf("s_axis_enc_tready is %b in reset", enc_tready));
      if (enc_tvalid !== 1'b0) fail($sformatf("m_axis_enc_tvalid is %b in reset", enc_tvalid));
    end

    if (cycle >= 1 && rst_n_sampled === 1'b1) begin
      if (llr_tready !== 1'b1) fail($sformatf("s_axis_llr_tready is %b after reset", llr_tready));
      if (info_tvalid !== 1'b0) fail($sformatf("m_axis_info_tvalid is %b with no frame", info_tvalid));
      if (enc_tready !== 1'b1) fail($sformatf("s_axis_enc_tready is %b when idle", enc_tready));
      if (enc_tvalid !== 1'b0) fail($sformatf("m_axis_enc_tvalid is %b with no frame", enc_tvalid));
    end

    if (cycle >= 1) begin
      if (pready !== presetn_sampled) begin
        fail($sformatf("pready is %b after presetn was sampled %b", pready, presetn_sampled));
      end
      if (irq !== 1'b0) fail($sformatf("irq is %b with IRQ_ENABLE at its reset value", irq));
    end
  end

  // Hold both resets, release them and idle
  initial begin
    foreach (known_from[i]) known_from[i] = -1;
    $display("tb_reset: %s build, resets low for %0d cycles, outputs known from cycle %0d",
             HARD ? "hard" : "soft", RESET_CYCLES, KNOWN_FROM);

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("tb_reset: cycle %0d: releasing rst_n and presetn", cycle);
    rst_n   = 1'b1;
    presetn = 1'b1;

    repeat (IDLE_CYCLES) @(posedge clk);
    @(negedge clk);
    #1;

    for (int i = 0; i < CONTROLS; i++) begin
      if (known_from[i] < 0) $display("tb_reset: %-18s unknown at the end", names[i]);
      else $display("tb_reset: %-18s known from cycle %0d", names[i], known_from[i]);
    end
    if (first_known < 0) $display("tb_reset: control outputs not all known at the end");
    else $display("tb_reset: control outputs all known from cycle %0d", first_known);
    if (errors == 0) begin
      $display("PASS tb_reset (%0d cycles, %0d control outputs)", cycle, CONTROLS);
    end else begin
      $error("tb_reset: %0d failed checks", errors);
    end
    $finish;
  end
endmodule
