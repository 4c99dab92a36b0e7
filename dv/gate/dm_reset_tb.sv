// Demapper reset from unknown state

`include "mgw_dm_defs.vh"

module tb_dm_reset;
  timeunit 1ps; timeprecision 1ps;

  parameter int HARD = 0;
  parameter int RESET_CYCLES = 16;
  parameter int IDLE_CYCLES = 64;
  parameter int KNOWN_FROM = 1;

  localparam int OUT_W = 512 * (HARD ? 1 : `MGW_DM_LLR_W);
  localparam int CONTROLS = 8;

  logic clk = 1'b0;
  always #938 clk = ~clk;

  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  wire sym_tready;
  wire llr_tvalid;
  wire llr_tlast;
  wire [0:0] llr_tuser;
  wire [OUT_W-1:0] llr_tdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire dec_commit;
  wire [31:0] prdata;

  mgw_demap #(
      .HARD(HARD)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .s_axis_sym_tvalid(1'b0),
      .s_axis_sym_tready(sym_tready),
      .s_axis_sym_tdata ({`MGW_DM_BEAT_W{1'b0}}),
      .s_axis_sym_tuser (1'b0),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(1'b1),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tlast (llr_tlast),
      .psel             (1'b0),
      .penable          (1'b0),
      .pwrite           (1'b0),
      .paddr            ({`MGW_DM_ADDR_W{1'b0}}),
      .pwdata           (32'h0000_0000),
      .pstrb            (4'h0),
      .pprot            (3'h0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .dec_commit       (dec_commit)
  );

  wire [CONTROLS-1:0] controls = {
    sym_tready, llr_tvalid, llr_tuser, llr_tlast, pready, pslverr, irq, dec_commit
  };
  string names[CONTROLS] = '{
      "s_axis_sym_tready",
      "m_axis_llr_tvalid",
      "m_axis_llr_tuser",
      "m_axis_llr_tlast",
      "pready",
      "pslverr",
      "irq",
      "dec_commit"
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
    if (errors <= 20) $error("tb_dm_reset: cycle %0d: %s", cycle, text);
  endtask

  // Judge the outputs in the middle of each cycle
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
      if (sym_tready !== 1'b0) fail($sformatf("s_axis_sym_tready is %b in reset", sym_tready));
      if (llr_tvalid !== 1'b0) fail($sformatf("m_axis_llr_tvalid is %b in reset", llr_tvalid));
    end

    // Beats before the first group start are taken and discarded, so the input is ready
    if (cycle >= 1 && rst_n_sampled === 1'b1) begin
      if (sym_tready !== 1'b1) fail($sformatf("s_axis_sym_tready is %b after reset", sym_tready));
      if (llr_tvalid !== 1'b0) fail($sformatf("m_axis_llr_tvalid is %b with no group", llr_tvalid));
    end

    if (cycle >= 1) begin
      if (pready !== presetn_sampled) begin
        fail($sformatf("pready is %b after presetn was sampled %b", pready, presetn_sampled));
      end
      if (irq !== 1'b0) fail($sformatf("irq is %b with DM_IRQ_ENABLE at its reset value", irq));
      if (dec_commit !== 1'b0) fail($sformatf("dec_commit is %b with no commit", dec_commit));
    end
  end

  // Hold both resets, release them and idle
  initial begin
    foreach (known_from[i]) known_from[i] = -1;
    $display("tb_dm_reset: %s build, resets low for %0d cycles, outputs known from cycle %0d",
             HARD ? "hard" : "soft", RESET_CYCLES, KNOWN_FROM);

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("tb_dm_reset: cycle %0d: releasing rst_n and presetn", cycle);
    rst_n   = 1'b1;
    presetn = 1'b1;

    repeat (IDLE_CYCLES) @(posedge clk);
    @(negedge clk);
    #1;

    for (int i = 0; i < CONTROLS; i++) begin
      if (known_from[i] < 0) $display("tb_dm_reset: %-18s unknown at the end", names[i]);
      else $display("tb_dm_reset: %-18s known from cycle %0d", names[i], known_from[i]);
    end
    if ($isunknown(llr_tdata)) $display("tb_dm_reset: m_axis_llr_tdata holds x while not valid");
    if (first_known < 0) $display("tb_dm_reset: control outputs not all known at the end");
    else $display("tb_dm_reset: control outputs all known from cycle %0d", first_known);
    if (errors == 0) begin
      $display("PASS tb_dm_reset (%0d cycles, %0d control outputs)", cycle, CONTROLS);
    end else begin
      $error("tb_dm_reset: %0d failed checks", errors);
    end
    $finish;
  end
endmodule
