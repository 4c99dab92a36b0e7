// Demapper group test

`include "mgw_dm_defs.vh"

module tb_dm_group;
  timeunit 1ps; timeprecision 1ps;

  parameter int HARD = 0;
  parameter int FORMAT = 1;
  parameter int SNR_CDB = 1000;
  parameter int STALL_PERCENT = 10;
  parameter int TIMEOUT_CYCLES = 5000;

  localparam int LLR_W = HARD ? 1 : `MGW_DM_LLR_W;
  localparam int OUT_W = 512 * LLR_W;
  localparam int SYMS = `MGW_DM_SYMS_PER_BEAT;
  localparam int IN_BEATS = `MGW_DM_BEATS_GROUP;
  localparam int OUT_BEATS = `MGW_DM_GROUP_BEATS_OUT;
  localparam int FRAME_BEATS = `MGW_DM_FRAME_BEATS;
  localparam int GROUP_SYMS = IN_BEATS * SYMS;
  localparam int BITS = `MGW_DM_BITS;
  localparam int SLOT = 0;

  import "DPI-C" function void mgw_dm_dpi_format(input int slot, input int format, input int seed);
  import "DPI-C" function int mgw_dm_dpi_get_mag(input int slot, input int dim, input int index);
  import "DPI-C" function int mgw_dm_dpi_get_point(input int slot, input int label);
  import "DPI-C" function int mgw_dm_dpi_get_shift(input int slot);
  import "DPI-C" function int mgw_dm_dpi_llr(input int slot, input int sym, input int bit_index);
  import "DPI-C" function int mgw_dm_dpi_sat(input int slot, input int sym);
  import "DPI-C" function int mgw_dm_dpi_label(input int slot, input int sym);
  import "DPI-C" function int mgw_dm_dpi_channel(input int slot, input int label, input int snr_cdb,
                                                  input int seed, input int index);

  logic clk = 1'b0;
  always #938 clk = ~clk;

  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  logic sym_tvalid = 1'b0;
  logic [`MGW_DM_BEAT_W-1:0] sym_tdata = '0;
  logic [0:0] sym_tuser = 1'b0;
  wire sym_tready;
  wire llr_tvalid;
  logic llr_tready = 1'b0;
  wire [OUT_W-1:0] llr_tdata;
  wire [0:0] llr_tuser;
  wire llr_tlast;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [`MGW_DM_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire dec_commit;

  mgw_demap #(
      .HARD(HARD)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .s_axis_sym_tvalid(sym_tvalid),
      .s_axis_sym_tready(sym_tready),
      .s_axis_sym_tdata (sym_tdata),
      .s_axis_sym_tuser (sym_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tlast (llr_tlast),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (3'h0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .dec_commit       (dec_commit)
  );

  int seed = 1;
  int cycle = 0;
  int errors = 0;
  int llr_errors = 0;
  int in_beat = 0;
  int out_beat = 0;
  int stalls = 0;
  int sat_expected = 0;
  bit streaming = 1'b0;
  int unsigned label_state;
  int syms[GROUP_SYMS];

  always @(posedge clk) cycle <= cycle + 1;

  // Report one failed check
  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $error("tb_dm_group: cycle %0d: %s", cycle, text);
  endtask

  // Run one APB transfer, driven and sampled in the middle of each cycle
  task automatic apb(input bit write, input int address, input bit [31:0] wdata,
                     output bit [31:0] rdata);
    int waits = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address[`MGW_DM_ADDR_W-1:0];
    pwdata = write ? wdata : 32'd0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) begin
      if (++waits > 100) begin
        fail($sformatf("no pready for 0x%03x", address));
        break;
      end
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    if (pslverr !== 1'b0) fail($sformatf("pslverr is %b at 0x%03x", pslverr, address));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(input int address, input bit [31:0] data);
    bit [31:0] unused;
    apb(1'b1, address, data, unused);
  endtask

  task automatic read(input int address, output bit [31:0] data);
    apb(1'b0, address, 32'd0, data);
  endtask

  task automatic expect_read(input int address, input bit [31:0] mask, input bit [31:0] value,
                             input string name);
    bit [31:0] data;
    read(address, data);
    if ((data & mask) !== value) begin
      fail($sformatf("%s reads 0x%08x, expected 0x%08x under mask 0x%08x", name, data, value, mask));
    end else begin
      $display("tb_dm_group: %s reads 0x%08x", name, data);
    end
  endtask

  // Load the model's table through the register window and commit it
  task automatic load_table();
    bit [31:0] word;
    for (int dim = 0; dim < 4; dim++) begin
      for (int half = 0; half < 2; half++) begin
        word = '0;
        for (int k = 0; k < 4; k++) word[8*k+:6] = 6'(mgw_dm_dpi_get_mag(SLOT, dim, 4 * half + k));
        write('h040 + 8 * dim + 4 * half, word);
      end
    end
    for (int label = 0; label < `MGW_DM_POINTS; label++) begin
      write('h100 + 4 * label, 32'(mgw_dm_dpi_get_point(SLOT, label) & 16'hFFFF));
    end
    write('h008, 32'(mgw_dm_dpi_get_shift(SLOT)));
    write('h00C, 32'd1);
    expect_read('h00C, 32'h7, 32'h1, "DM_COMMIT before the group");
  endtask

  // Draw the group's symbols from the model's channel
  task automatic draw_symbols();
    int label;
    label_state = seed;
    for (int s = 0; s < GROUP_SYMS; s++) begin
      label_state = label_state * 32'd1664525 + 32'd1013904223;
      label = int'(label_state >> 26);
      syms[s] = mgw_dm_dpi_channel(SLOT, label, SNR_CDB, seed, s);
      if (!HARD) sat_expected += $countones(mgw_dm_dpi_sat(SLOT, syms[s]));
    end
  endtask

  // Check one output beat against the model
  task automatic check_beat();
    int index;
    int sym;
    int expected;
    logic [LLR_W-1:0] got;
    if (llr_tuser[0] !== (out_beat % FRAME_BEATS == 0)) begin
      fail($sformatf("beat %0d: tuser is %b", out_beat, llr_tuser));
    end
    if (llr_tlast !== (out_beat % FRAME_BEATS == FRAME_BEATS - 1)) begin
      fail($sformatf("beat %0d: tlast is %b", out_beat, llr_tlast));
    end
    for (int n = 0; n < 512; n++) begin
      index = 512 * out_beat + n;
      sym = syms[index/BITS];
      got = llr_tdata[LLR_W*n+:LLR_W];
      if (HARD) expected = (mgw_dm_dpi_label(SLOT, sym) >> (index % BITS)) & 1;
      else expected = mgw_dm_dpi_llr(SLOT, sym, index % BITS);
      if ($isunknown(got) || got !== LLR_W'(expected)) begin
        llr_errors++;
        if (llr_errors <= 10) begin
          fail($sformatf("beat %0d LLR %0d (symbol %0d bit %0d): got %0d, model %0d", out_beat, n,
                         index / BITS, index % BITS, HARD ? int'(got) : int'($signed(got)),
                         expected));
        end
      end
    end
    if (out_beat % 64 == 63) $display("tb_dm_group: cycle %0d: %0d beats out", cycle, out_beat + 1);
  endtask

  // Drive the symbol stream and the LLR backpressure in the middle of each cycle
  // Each handshake is judged 1 ps after the inputs change, and is taken at the next rising edge.
  always begin
    @(negedge clk);
    if (streaming) begin
      sym_tvalid = in_beat < IN_BEATS;
      sym_tuser = in_beat == 0;
      for (int k = 0; k < SYMS; k++) begin
        sym_tdata[32*k+:32] = in_beat < IN_BEATS ? syms[SYMS*in_beat+k] : 32'd0;
      end
      llr_tready = ($urandom_range(99) >= STALL_PERCENT);
      if (!llr_tready) stalls++;
    end
    #1;
    if (streaming && sym_tvalid && sym_tready === 1'b1) in_beat++;
    if (streaming && llr_tvalid === 1'b1 && llr_tready) begin
      if (out_beat >= OUT_BEATS) fail("a beat beyond the group");
      else check_beat();
      out_beat++;
    end
    if (streaming && out_beat > 0 && llr_tvalid === 1'b1 && $isunknown(llr_tdata)) begin
      fail($sformatf("beat %0d holds x", out_beat));
    end
    if (rst_n && (dec_commit !== 1'b0 || irq !== 1'b0)) begin
      fail($sformatf("dec_commit %b, irq %b with no system commit and no enable", dec_commit, irq));
    end
  end

  // Reset, load the table, demap one group and read the counters
  initial begin
    bit [31:0] low;
    bit [31:0] high;
    int start;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dm_group: %s build, format %0d, seed %0d, Es/N0 %0d.%02d dB, %0d%% stalls",
             HARD ? "hard" : "soft", FORMAT, seed, SNR_CDB / 100, SNR_CDB % 100, STALL_PERCENT);
    mgw_dm_dpi_format(SLOT, FORMAT, seed);
    draw_symbols();
    $display("tb_dm_group: %0d symbols drawn, %0d saturated LLRs expected", GROUP_SYMS, sat_expected);

    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;
    $display("tb_dm_group: cycle %0d: resets released, loading the table", cycle);
    load_table();

    $display("tb_dm_group: cycle %0d: sending the group", cycle);
    start = cycle;
    streaming = 1'b1;
    while (out_beat < OUT_BEATS && cycle - start < TIMEOUT_CYCLES) @(posedge clk);
    if (out_beat < OUT_BEATS) fail($sformatf("%0d of %0d beats out after %0d cycles", out_beat,
                                             OUT_BEATS, TIMEOUT_CYCLES));
    $display("tb_dm_group: cycle %0d: %0d beats in, %0d beats out in %0d cycles, %0d stalls",
             cycle, in_beat, out_beat, cycle - start, stalls);

    // Idle, so that a stray beat is seen
    repeat (64) @(posedge clk);
    streaming = 1'b0;
    @(negedge clk);
    sym_tvalid = 1'b0;
    llr_tready = 1'b1;

    // Read the commit state and the counters
    expect_read('h00C, 32'h7, 32'h4, "DM_COMMIT after the group");
    expect_read('h010, 32'h1F, {27'd0, 1'b1, 1'b0, sat_expected > 0, 2'b00}, "DM_IRQ_STATUS");
    write('h018, 32'd1);
    for (int i = 0; i < `MGW_DM_COUNTERS; i++) begin
      longint unsigned expected;
      read('h020 + 8 * i, low);
      read('h024 + 8 * i, high);
      case (i)
        0: expected = 1;
        3: expected = sat_expected;
        default: expected = 0;
      endcase
      if ({high[15:0], low} !== expected) begin
        fail($sformatf("counter %0d is %0d, expected %0d", i, {high[15:0], low}, expected));
      end else begin
        $display("tb_dm_group: counter %0d is %0d", i, {high[15:0], low});
      end
    end

    if (errors == 0) begin
      $display("PASS tb_dm_group (%0d beats in, %0d beats out, %0d LLRs checked)", in_beat, out_beat,
               512 * out_beat);
    end else begin
      $error("tb_dm_group: %0d failed checks, %0d wrong LLRs", errors, llr_errors);
    end
    $finish;
  end
endmodule
