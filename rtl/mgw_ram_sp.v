// Single-port RAM wrapper

`include "mgw_defs.vh"

module mgw_ram_sp #(
    parameter DEPTH = 16,
    parameter WIDTH = 256
) (
    input                      clk,
    input                      en,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_ADDR_W = 6;
  localparam MACRO_W = 256;

  // Put every array of 4,096 bits or more in macros
  // The hard build's frame-store arrays are exactly 4,096 bits, and as macros they need less
  // area and far fewer registers than as flops on a free-running clock.
`ifdef MGW_SYNTH_MACROS
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      localparam MACROS = WIDTH / MACRO_W;
      wire [MACRO_ADDR_W-1:0] macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      genvar m;

      // Place macros side by side
      // DEPTH must not exceed the 64 macro words and WIDTH must be a multiple of MACRO_W.
      for (m = 0; m < MACROS; m = m + 1) begin : g_slice
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata[m*MACRO_W+:MACRO_W]),
            .rd_out (rdata[m*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_model
      reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            memory_reg[addr] <= wdata;
          end else begin
            rdata_reg <= memory_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
