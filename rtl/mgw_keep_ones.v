// Keep the leading one bits of a value

module mgw_keep_ones #(
    parameter WIDTH = 8,
    parameter ONES  = 3
) (
    input      [WIDTH-1:0] value,
    output reg [WIDTH-1:0] kept
);

  // Clear every one bit below the leading ONES
  always @(*) begin : keep
    integer bit_index;
    integer ones;
    kept = {WIDTH{1'b0}};
    ones = 0;
    for (bit_index = WIDTH - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (value[bit_index] && ones < ONES) begin
        kept[bit_index] = 1'b1;
        ones = ones + 1;
      end
    end
  end

endmodule
