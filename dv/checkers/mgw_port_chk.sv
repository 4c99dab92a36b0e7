// APB and stream port checkers

// APB slave port and its master
module mgw_apb_chk #(
    parameter int ADDR_W = 12
) (
    input logic              clk,
    input logic              presetn,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  logic [ADDR_W+39:0] request;
  assign request = {pwrite, paddr, pwdata, pstrb, pprot};

  // Skip the first edge, where the registered flags are still unknown
  logic checks_on = 1'b0;
  always @(posedge clk) checks_on <= 1'b1;

  // Phases of a transfer
  a_enable_in_select :
  assert property (@(posedge clk) checks_on && penable |-> psel)
  else $error("penable high without psel");

  a_setup_then_access :
  assert property (@(posedge clk) psel && !penable |=> psel && penable && $stable(request))
  else $error("APB setup phase not followed by its access phase");

  a_access_after_setup :
  assert property (@(posedge clk) checks_on && $rose(penable) |-> $past(psel && !penable))
  else $error("APB access phase without a setup phase");

  a_wait_holds :
  assert property (@(posedge clk) psel && penable && !pready |=> psel && penable && $stable(
      request
  ))
  else $error("APB transfer changed or withdrawn while waiting for pready");

  a_access_ends :
  assert property (@(posedge clk) psel && penable && pready |=> !penable)
  else $error("APB access phase held after pready");

  // Response
  a_ready_after_reset :
  assert property (@(posedge clk) ##1 pready == $past(presetn))
  else $error("pready does not follow the presetn release");

  a_no_transfer_in_reset :
  assert property (@(posedge clk) checks_on && $past(!presetn) |-> !(psel && penable && pready))
  else $error("APB transfer completed in the cycle after presetn was sampled low");

  a_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("pslverr outside the last cycle of an access phase");

  a_response_known :
  assert property (@(posedge clk) presetn && psel && penable |-> !$isunknown({prdata, pslverr}))
  else $error("APB read data unknown");

endmodule

// AXI4-Stream port, OUTPUT = 1 when the design drives tvalid and 0 when it drives tready
module mgw_axis_chk #(
    parameter int    DATA_W = 8,
    parameter int    USER_W = 1,
    parameter bit    OUTPUT = 1,
    parameter string NAME   = "stream"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  logic [DATA_W+USER_W:0] beat;
  logic                   withdrawn;
  assign beat = {tdata, tuser, tlast};

  // Skip the first edge, where the registered flags are still unknown
  logic checks_on = 1'b0;
  always @(posedge clk) checks_on <= 1'b1;

  // Hold a beat until it is taken
  // The design's own beat held at an edge that samples rst_n high must still stand at the next
  // edge, because the flags show the state before the reset at the edge that first samples it
  // low. A source outside may withdraw its beat in the cycle rst_n falls.
  assign withdrawn = !OUTPUT && !rst_n;

  a_hold :
  assert property (@(posedge clk) rst_n && tvalid && !tready |=> withdrawn || tvalid && $stable(
      beat
  ))
  else $error("%s changed or dropped tvalid before tready", NAME);

  // Refuse transfers while rst_n is low
  a_quiet_in_reset :
  assert property (@(posedge clk) checks_on && $past(!rst_n) |-> !(OUTPUT ? tvalid : tready))
  else $error("%s ready or valid high in the cycle after rst_n was sampled low", NAME);

  // Drive known flags, and a known beat when valid
  generate
    if (OUTPUT) begin : g_output
      a_known :
      assert property (@(posedge clk) rst_n && $past(
          rst_n
      ) |-> !$isunknown(
          tvalid
      ) && (!tvalid || !$isunknown(
          beat
      )))
      else $error("%s tvalid or beat unknown", NAME);
    end else begin : g_input
      a_known :
      assert property (@(posedge clk) rst_n && $past(rst_n) |-> !$isunknown(tready))
      else $error("%s tready unknown", NAME);
    end
  endgenerate

endmodule
