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
    input [           3:0] irq_status_reg,
    input [`MGW_CFG_W-1:0] active_reg,
    input                  pending_reg
);

  localparam [11:0] ADDR_COMMIT = 12'h018;
  localparam [11:0] ADDR_SNAPSHOT = 12'h038;

  wire write_access = psel && penable && pwrite && pready;
  wire commit_write = (write_access && paddr == ADDR_COMMIT && pstrb[0] && pwdata[0]) || commit_in;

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
      presetn && {ev_sat, ev_uncorr, ev_framing, ev_drop} != 4'd0 |=>
      (irq_status_reg & $past(
      {ev_sat, ev_uncorr, ev_framing, ev_drop}
  )) == $past(
      {ev_sat, ev_uncorr, ev_framing, ev_drop}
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

  a_config_stable :
  assert property (@(posedge clk) disable iff (!presetn) presetn && !write_access && !cfg_take |=> $stable(
      cfg_next
  ))
  else $error("cfg_next changed without a write or a take");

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
    .irq_status_reg(irq_status_reg),
    .active_reg    (active_reg),
    .pending_reg   (pending_reg)
);
