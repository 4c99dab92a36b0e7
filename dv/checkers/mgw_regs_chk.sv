// Register file checker

`include "mgw_defs.vh"

module mgw_regs_chk (
    input                  clk,
    input                  presetn,
    input                  psel,
    input                  penable,
    input                  pwrite,
    input [          11:0] paddr,
    input [          31:0] pwdata,
    input [           3:0] pstrb,
    input [          31:0] prdata,
    input                  pready,
    input                  pslverr,
    input [`MGW_CFG_W-1:0] cfg_next,
    input                  cfg_take,
    input                  commit_in,
    input                  snapshot,
    input                  ev_drop,
    input                  ev_framing,
    input                  ev_uncorr,
    input                  ev_sat,
    input                  ev_enc_framing,
    input                  ev_chain_break,
    input                  enc_stair,
    input [`MGW_IRQ_W-1:0] irq_status_reg,
    input [`MGW_CFG_W-1:0] shadow_reg,
    input [`MGW_CFG_W-1:0] active_reg,
    input                  pending_reg
);

  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_COMMIT = 12'h018;
  localparam [11:0] ADDR_ITER56 = 12'h01C;
  localparam [11:0] ADDR_ACT_CTRL = 12'h020;
  localparam [11:0] ADDR_SNAPSHOT = 12'h038;
  localparam [11:0] ADDR_ACT_ITER56 = 12'h03C;
  localparam [11:0] ADDR_COUNTER_FIRST = 12'h040;
  localparam [11:0] ADDR_COUNTER_LAST = 12'h0FC;
  localparam [11:0] ADDR_ENC_CTRL = 12'h100;
  localparam [11:0] ADDR_UNMAPPED_FROM = 12'h104;
  localparam ITER56_W = 2 * `MGW_WEIGHT_W + 2 * `MGW_THRESH_W;

  wire access = psel && penable && pready;
  wire write_access = access && pwrite;
  wire read_access = access && !pwrite;
  wire ctrl_low_write = write_access && paddr == ADDR_CTRL && pstrb[0];
  wire iter56_write = write_access && paddr == ADDR_ITER56;
  wire enc_write = write_access && paddr == ADDR_ENC_CTRL && pstrb[0];
  wire six_limit = pwdata[7] && !pwdata[3];
  wire commit_write = (write_access && paddr == ADDR_COMMIT && pstrb[0] && pwdata[0]) || commit_in;

  // ITER56 fields of the shadow set, and their value after a write of this cycle
  logic [ITER56_W-1:0] shadow_iter56;
  logic [ITER56_W-1:0] iter56_written;

  // Limit of iterations and window in a mode
  function automatic int mode_limit(input logic mode);
    return mode ? 6 : 4;
  endfunction

  // Iterations after the clamp of a CTRL write
  function automatic logic [2:0] clamped_iters(input logic [2:0] value, input logic mode);
    return 3'(value == 3'd0 ? 1 : (int'(value) > mode_limit(mode) ? mode_limit(mode) : value));
  endfunction

  // Window after the clamp of a CTRL write
  function automatic logic [2:0] clamped_window(input logic [2:0] value, input logic mode);
    return 3'(int'(value) > mode_limit(mode) ? mode_limit(mode) : value);
  endfunction

  // Weight with its three leading one bits
  function automatic logic [`MGW_WEIGHT_W-1:0] leading_three(input logic [`MGW_WEIGHT_W-1:0] value);
    logic [`MGW_WEIGHT_W-1:0] kept;
    kept = value;
    while ($countones(kept) > 3) kept = kept & (kept - 1'b1);
    return kept;
  endfunction

  // A configuration whose iterations and window fit its own mode
  // The staircase mode never carries the six-iteration bit and keeps the limit of 4.
  function automatic bit in_range(input logic [`MGW_CFG_W-1:0] cfg);
    return cfg[`MGW_CFG_ITERS] >= 3'd1 &&
        int'(cfg[`MGW_CFG_ITERS]) <= mode_limit(cfg[`MGW_CFG_MODE]) && int'(cfg[`MGW_CFG_WINDOW]) <=
        mode_limit(cfg[`MGW_CFG_MODE]) && !(cfg[`MGW_CFG_MODE] && cfg[`MGW_CFG_STAIR]) &&
        $countones(cfg[`MGW_CFG_W5]) <= 3 && $countones(cfg[`MGW_CFG_W6]) <= 3;
  endfunction

  assign shadow_iter56 = {
    shadow_reg[`MGW_CFG_T6],
    shadow_reg[`MGW_CFG_T5],
    shadow_reg[`MGW_CFG_W6],
    shadow_reg[`MGW_CFG_W5]
  };

  always_comb begin
    iter56_written = {
      pstrb[3] ? pwdata[29:24] : shadow_reg[`MGW_CFG_T6],
      pstrb[2] ? pwdata[21:16] : shadow_reg[`MGW_CFG_T5],
      pstrb[1] ? leading_three(pwdata[12:8]) : shadow_reg[`MGW_CFG_W6],
      pstrb[0] ? leading_three(pwdata[4:0]) : shadow_reg[`MGW_CFG_W5]
    };
  end

  // APB response
  a_ready_after_reset :
  assert property (@(posedge clk) ##1 pready == $past(presetn))
  else $error("pready does not follow the reset release");

  a_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

  a_read_data_idle :
  assert property (@(posedge clk) !(psel && penable && !pwrite) |-> prdata == 32'd0)
  else $error("prdata nonzero outside a read access");

  // Snapshot request
  a_snapshot_on_write :
  assert property (@(posedge clk) snapshot |-> write_access && paddr == ADDR_SNAPSHOT)
  else $error("snapshot without a SNAPSHOT write");

  // Events set their status bits
  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!presetn)
      presetn && {ev_chain_break, ev_enc_framing, ev_sat, ev_uncorr, ev_framing, ev_drop} != 6'd0
      |=> (irq_status_reg & $past(
      {ev_chain_break, ev_enc_framing, ev_sat, ev_uncorr, ev_framing, ev_drop}
  )) == $past(
      {ev_chain_break, ev_enc_framing, ev_sat, ev_uncorr, ev_framing, ev_drop}
  ))
  else $error("an event did not set its status bit");

  // Commit and take
  a_take_clears_pending :
  assert property (@(posedge clk) disable iff (!presetn)
      presetn && cfg_take && pending_reg && !commit_write |=> !pending_reg)
  else $error("a taken commit stayed pending");

  a_commit_sets_pending :
  assert property (@(posedge clk) disable iff (!presetn) presetn && commit_write |=> pending_reg)
  else $error("a commit write did not set pending");

  a_active_only_on_take :
  assert property (@(posedge clk) disable iff (!presetn) presetn && !(cfg_take && pending_reg) |=> $stable(
      active_reg
  ))
  else $error("active configuration changed without a take");

  a_commit_copies_all :
  assert property (@(posedge clk) disable iff (!presetn) presetn && cfg_take && pending_reg |=>
      active_reg == $past(
      shadow_reg
  ))
  else $error("a taken commit did not copy the whole shadow configuration");

  // Mode and clamp of CTRL writes
  a_ctrl_mode_written :
  assert property (@(posedge clk) disable iff (!presetn) presetn && ctrl_low_write |=>
      shadow_reg[`MGW_CFG_MODE] == $past(
      six_limit
  ) && shadow_reg[`MGW_CFG_STAIR] == $past(
      pwdata[3]
  ))
  else $error("CTRL byte 0 write did not take the mode bits, bit 7 cleared by bit 3");

  a_ctrl_clamp :
  assert property (@(posedge clk) disable iff (!presetn) presetn && ctrl_low_write |=>
      shadow_reg[`MGW_CFG_ITERS] == clamped_iters(
      $past(pwdata[2:0]), $past(six_limit)
  ) && shadow_reg[`MGW_CFG_WINDOW] == clamped_window(
      $past(pwdata[6:4]), $past(six_limit)
  ))
  else $error("CTRL write not clamped against its own mode bits");

  a_mode_only_by_ctrl :
  assert property (@(posedge clk) disable iff (!presetn) presetn && !ctrl_low_write |=> $stable(
      shadow_reg[`MGW_CFG_MODE]
  ) && $stable(
      shadow_reg[`MGW_CFG_STAIR]
  ))
  else $error("shadow mode changed without a CTRL byte 0 write");

  // Encoder control
  a_enc_written :
  assert property (@(posedge clk) disable iff (!presetn) presetn && enc_write |=> enc_stair == $past(
      pwdata[0]
  ))
  else $error("ENC_CTRL write did not land");

  a_enc_only_by_write :
  assert property (@(posedge clk) disable iff (!presetn) presetn && !enc_write |=> $stable(
      enc_stair
  ))
  else $error("enc_stair changed without an ENC_CTRL write");

  a_enc_reset :
  assert property (@(posedge clk) !presetn |=> !enc_stair)
  else $error("enc_stair set after a presetn cycle");

  a_read_enc :
  assert property (@(posedge clk) read_access && paddr == ADDR_ENC_CTRL |->
      prdata == {31'd0, enc_stair} && !pslverr)
  else $error("ENC_CTRL read does not return enc_stair");

  a_shadow_in_range :
  assert property (@(posedge clk) disable iff (!presetn) presetn |-> in_range(shadow_reg))
  else $error("shadow configuration outside the range of its mode");

  a_active_in_range :
  assert property (@(posedge clk) disable iff (!presetn) presetn |-> in_range(active_reg))
  else $error("active configuration outside the range of its mode");

  // ITER56 byte writes
  a_iter56_write :
  assert property (@(posedge clk) disable iff (!presetn) presetn && iter56_write |=>
      shadow_iter56 == $past(
      iter56_written
  ))
  else $error("ITER56 write did not land by byte");

  a_iter56_only_by_write :
  assert property (@(posedge clk) disable iff (!presetn) presetn && !iter56_write |=> $stable(
      shadow_iter56
  ))
  else $error("ITER56 fields changed without a write");

  // Reads of the new fields
  a_read_ctrl_mode :
  assert property (@(posedge clk) read_access && paddr == ADDR_CTRL |->
      prdata[7] == shadow_reg[`MGW_CFG_MODE])
  else $error("CTRL read does not return the shadow mode");

  a_read_act_ctrl_mode :
  assert property (@(posedge clk) read_access && paddr == ADDR_ACT_CTRL |->
      prdata[7] == active_reg[`MGW_CFG_MODE] && prdata[3] == active_reg[`MGW_CFG_STAIR])
  else $error("ACT_CTRL read does not return the active mode");

  a_read_ctrl_stair :
  assert property (@(posedge clk) read_access && paddr == ADDR_CTRL |->
      prdata[3] == shadow_reg[`MGW_CFG_STAIR])
  else $error("CTRL read does not return the shadow staircase bit");

  a_read_iter56 :
  assert property (@(posedge clk) read_access && paddr == ADDR_ITER56 |-> prdata == {
      2'd0,
      shadow_reg[`MGW_CFG_T6],
      2'd0,
      shadow_reg[`MGW_CFG_T5],
      3'd0,
      shadow_reg[`MGW_CFG_W6],
      3'd0,
      shadow_reg[`MGW_CFG_W5]
  })
  else $error("ITER56 read does not return the shadow fields");

  a_read_act_iter56 :
  assert property (@(posedge clk) read_access && paddr == ADDR_ACT_ITER56 |-> prdata == {
      2'd0,
      active_reg[`MGW_CFG_T6],
      2'd0,
      active_reg[`MGW_CFG_T5],
      3'd0,
      active_reg[`MGW_CFG_W6],
      3'd0,
      active_reg[`MGW_CFG_W5]
  })
  else $error("ACT_ITER56 read does not return the active fields");

  // End of the map
  a_counters_mapped :
  assert property (@(posedge clk) access && paddr >= ADDR_COUNTER_FIRST &&
      paddr <= ADDR_COUNTER_LAST && paddr[1:0] == 2'd0 |-> !pslverr)
  else $error("pslverr on counter word 0x%03h", paddr);

  a_iter56_mapped :
  assert property (@(posedge clk) access && (paddr == ADDR_ITER56 || paddr == ADDR_ACT_ITER56) |->
      !pslverr)
  else $error("pslverr on ITER56 or ACT_ITER56");

  a_beyond_map :
  assert property (@(posedge clk) access && paddr >= ADDR_UNMAPPED_FROM |->
      pslverr && prdata == 32'd0)
  else $error("access beyond the map at 0x%03h without pslverr", paddr);

  // Configuration of the next frame
  a_config_stable :
  assert property (@(posedge clk) disable iff (!presetn)
      presetn && !write_access && !cfg_take && !commit_in |=> $stable(
      cfg_next
  ))
  else $error("cfg_next changed without a write, a take or a commit");

  a_config_commit :
  assert property (@(posedge clk) disable iff (!presetn)
      presetn && commit_in && !write_access && !cfg_take |=> cfg_next == $past(
      shadow_reg
  ))
  else $error("a commit pulse moved cfg_next elsewhere than to the shadow set");

endmodule

bind mgw_regs mgw_regs_chk u_regs_chk (
    .clk           (clk),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .cfg_next      (cfg_next),
    .cfg_take      (cfg_take),
    .commit_in     (commit_in),
    .snapshot      (snapshot),
    .ev_drop       (ev_drop),
    .ev_framing    (ev_framing),
    .ev_uncorr     (ev_uncorr),
    .ev_sat        (ev_sat),
    .ev_enc_framing(ev_enc_framing),
    .ev_chain_break(ev_chain_break),
    .enc_stair     (enc_stair),
    .irq_status_reg(irq_status_reg),
    .shadow_reg    (shadow_reg),
    .active_reg    (active_reg),
    .pending_reg   (pending_reg)
);
