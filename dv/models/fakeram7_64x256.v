// RAM macro simulation model

`timescale 1ns / 1ps

module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  localparam WORDS = 64;
  localparam WIDTH = 256;

  reg [WIDTH-1:0] memory[0:WORDS-1];
  integer word;

  // Read a word
  // rd_out turns unknown in every cycle without a clean read (idle, write or unknown controls),
  // because the macro's output is undefined there. The frame store takes read data only in the
  // cycle after a read, and this makes any other use show up as x.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

  // Write a word
  // A write that may have happened spoils the word it may have hit, or every word when the
  // address is unknown.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          memory[word] <= {WIDTH{1'bx}};
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        memory[addr_in] <= wd_in;
      end else begin
        memory[addr_in] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule
