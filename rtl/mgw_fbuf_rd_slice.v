// Frame store read slice

`include "mgw_defs.vh"

module mgw_fbuf_rd_slice #(
    parameter WORD_W = 16
) (
    input                             clk,
    input                             bank_rst_n,
    input                             bank_valid,
    input  [          `MGW_SET_W-1:0] bank_set,
    input  [$clog2(`MGW_STRIPES)-1:0] bank_stripe,
    input                             bank_column,
    input  [    `MGW_SETS*WORD_W-1:0] ram_data,
    input  [              WORD_W-1:0] tile_data,
    input  [              WORD_W-1:0] lane_data,
    output [              WORD_W-1:0] select_data,
    output [$clog2(`MGW_STRIPES)-1:0] select_stripe,
    output [              WORD_W-1:0] rotate_data,
    output                            rotate_column,
    output [              WORD_W-1:0] out_data
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);

  // Control copies
  // Each stage loads from the stage before it in this slice, so no copy waits on a net that
  // crosses the die. Synthesis must keep every copy.
  (* keep *) reg ram_valid_copy_reg;
  (* keep *) reg [`MGW_SET_W-1:0] ram_set_copy_reg;
  (* keep *) reg [STRIPE_W-1:0] ram_stripe_copy_reg;
  (* keep *) reg ram_column_copy_reg;
  (* keep *) reg select_valid_copy_reg;
  (* keep *) reg [STRIPE_W-1:0] select_stripe_copy_reg;
  (* keep *) reg select_column_copy_reg;
  (* keep *) reg rotate_valid_copy_reg;
  (* keep *) reg rotate_column_copy_reg;

  reg [WORD_W-1:0] select_reg;
  reg [WORD_W-1:0] rotate_reg;
  reg [WORD_W-1:0] out_reg;

  // Pass the controls down the slice
  always @(posedge clk) begin
    if (!bank_rst_n) begin
      ram_valid_copy_reg     <= 1'b0;
      ram_set_copy_reg       <= {`MGW_SET_W{1'b0}};
      ram_stripe_copy_reg    <= {STRIPE_W{1'b0}};
      ram_column_copy_reg    <= 1'b0;
      select_valid_copy_reg  <= 1'b0;
      select_stripe_copy_reg <= {STRIPE_W{1'b0}};
      select_column_copy_reg <= 1'b0;
      rotate_valid_copy_reg  <= 1'b0;
      rotate_column_copy_reg <= 1'b0;
    end else begin
      ram_valid_copy_reg     <= bank_valid;
      ram_set_copy_reg       <= bank_set;
      ram_stripe_copy_reg    <= bank_stripe;
      ram_column_copy_reg    <= bank_column;
      select_valid_copy_reg  <= ram_valid_copy_reg;
      select_stripe_copy_reg <= ram_stripe_copy_reg;
      select_column_copy_reg <= ram_column_copy_reg;
      rotate_valid_copy_reg  <= select_valid_copy_reg;
      rotate_column_copy_reg <= select_column_copy_reg;
    end
  end

  // Select the set, rotate, then gather the lanes
  always @(posedge clk) begin
    if (ram_valid_copy_reg) begin
      select_reg <= ram_data[ram_set_copy_reg*WORD_W+:WORD_W];
    end
    if (select_valid_copy_reg) begin
      rotate_reg <= tile_data;
    end
    if (rotate_valid_copy_reg) begin
      out_reg <= lane_data;
    end
  end

  assign select_data   = select_reg;
  assign select_stripe = select_stripe_copy_reg;
  assign rotate_data   = rotate_reg;
  assign rotate_column = rotate_column_copy_reg;
  assign out_data      = out_reg;

endmodule
