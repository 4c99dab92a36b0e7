// Column encoder states

`include "mgw_defs.vh"

module mgw_enc_col #(
    parameter integer COLUMNS = `MGW_N
) (
    input                clk,
    input                enable,
    input                first,
    input                single,
    input                shift,
    input                closing,
    input  [COLUMNS-1:0] row_even,
    input  [COLUMNS-1:0] row_odd,
    output [COLUMNS-1:0] parity_even,
    output [COLUMNS-1:0] parity_odd
);

  localparam integer PARITY_W = `MGW_N - `MGW_K - 1;

  // Generator polynomial of the narrow-sense BCH(255,239) code without its x^16 term
  localparam [PARITY_W-1:0] GENERATOR = 16'h6F63;

  // Advance a remainder by one row, highest term first
  function [PARITY_W-1:0] divide_step;
    input [PARITY_W-1:0] remainder;
    input row_bit;
    begin
      divide_step = {remainder[PARITY_W-2:0], 1'b0} ^
          ((remainder[PARITY_W-1] ^ row_bit) ? GENERATOR : {PARITY_W{1'b0}});
    end
  endfunction

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      reg  [PARITY_W-1:0] remainder_reg;
      reg                 parity_reg;

      // Keep the next state apart from the load enable
      // Synthesis must not fold the enable into the update logic, because the enable comes late
      // from the output ready and must reach the registers through one multiplexer.
      (* keep *)reg  [PARITY_W-1:0] remainder_next;
      (* keep *)reg                 parity_next;
      wire [PARITY_W-1:0] base = first ? {PARITY_W{1'b0}} : remainder_reg;
      wire                base_parity = first ? 1'b0 : parity_reg;
      wire [PARITY_W-1:0] after_even = divide_step(base, row_even[column]);
      wire [PARITY_W-1:0] after_odd = divide_step(after_even, row_odd[column]);

      // Take two rows, the last information row alone, or shift out two parity rows
      // Once the last information row is in, the remainder is shifted up one place a row and
      // every bit that leaves is added to the parity, which then ends as the column's own
      // overall parity.
      always @* begin
        remainder_next = after_odd;
        parity_next = base_parity ^ row_even[column] ^ row_odd[column];
        if (single) begin
          remainder_next = {after_even[PARITY_W-2:0], 1'b0};
          parity_next = parity_reg ^ row_even[column] ^ after_even[PARITY_W-1];
        end
        if (shift) begin
          remainder_next = {remainder_reg[PARITY_W-3:0], 2'b00};
          parity_next = parity_reg ^ remainder_reg[PARITY_W-1] ^ remainder_reg[PARITY_W-2];
        end
      end

      always @(posedge clk) begin
        if (enable) begin
          remainder_reg <= remainder_next;
          parity_reg <= parity_next;
        end
      end

      // Present the parity rows
      assign parity_even[column] = remainder_reg[PARITY_W-1];
      assign parity_odd[column] = single ? after_even[PARITY_W-1] :
          (closing ? parity_reg ^ remainder_reg[PARITY_W-1] : remainder_reg[PARITY_W-2]);
    end
  endgenerate

endmodule
