// Frame set stores

`include "mgw_defs.vh"

module mgw_fbuf_bank #(
    parameter HARD = 0
) (
    input                                                       clk,
    input  [                                    `MGW_BANKS-1:0] ch_en,
    input  [                                    `MGW_BANKS-1:0] ch_we,
    input  [               `MGW_BANKS*$clog2(`MGW_STRIPES)-1:0] ch_addr,
    input  [`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] ch_wdata,
    output [`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] ch_rdata,
    input  [                                    `MGW_BANKS-1:0] st_en,
    input  [                                    `MGW_BANKS-1:0] st_we,
    input  [               `MGW_BANKS*$clog2(`MGW_STRIPES)-1:0] st_addr,
    input  [`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] st_wdata,
    output [`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] st_rdata
);

  localparam ADDR_W = $clog2(`MGW_STRIPES);
  localparam CH_WORD_W = `MGW_TILE * `MGW_TILE * `MGW_CH_W(HARD);
  localparam ST_WORD_W = `MGW_TILE * `MGW_TILE * `MGW_ST_W(HARD);

  // Channel and state banks
  genvar b;
  generate
    for (b = 0; b < `MGW_BANKS; b = b + 1) begin : g_bank
      mgw_ram_sp #(
          .DEPTH(`MGW_STRIPES),
          .WIDTH(CH_WORD_W)
      ) u_ch_ram (
          .clk  (clk),
          .en   (ch_en[b]),
          .we   (ch_we[b]),
          .addr (ch_addr[b*ADDR_W+:ADDR_W]),
          .wdata(ch_wdata[b*CH_WORD_W+:CH_WORD_W]),
          .rdata(ch_rdata[b*CH_WORD_W+:CH_WORD_W])
      );

      mgw_ram_sp #(
          .DEPTH(`MGW_STRIPES),
          .WIDTH(ST_WORD_W)
      ) u_st_ram (
          .clk  (clk),
          .en   (st_en[b]),
          .we   (st_we[b]),
          .addr (st_addr[b*ADDR_W+:ADDR_W]),
          .wdata(st_wdata[b*ST_WORD_W+:ST_WORD_W]),
          .rdata(st_rdata[b*ST_WORD_W+:ST_WORD_W])
      );
    end
  endgenerate

endmodule
