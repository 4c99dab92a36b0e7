// Stripe rotator bench

`include "mgw_defs.vh"

module tb_fbuf_rot (
    output bit done
);

  localparam int WORDS = `MGW_BANKS;
  localparam int WORD_W = 5;
  localparam int VECTORS = 4000;

  typedef logic [WORDS*WORD_W-1:0] stripe_t;

  logic [2:0] amount;
  logic [WORDS-1:0] level8;
  stripe_t data_in;
  stripe_t forward_out;
  stripe_t inverse_out;

  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(0)
  ) u_forward (
      .amount  (amount),
      .level8  (level8),
      .data_in (data_in),
      .data_out(forward_out)
  );

  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(1)
  ) u_inverse (
      .amount  (amount),
      .level8  (level8),
      .data_in (data_in),
      .data_out(inverse_out)
  );

  // Rotate by levels 1, 2 and 4 in common, then swap halves word by word
  function automatic stripe_t rotate(input stripe_t data, input int shift, input bit inverse,
                                     input logic [WORDS-1:0] swap);
    stripe_t middle;
    stripe_t result;
    for (int k = 0; k < WORDS; k++) begin
      int source = inverse ? (k - shift + WORDS) % WORDS : (k + shift) % WORDS;
      middle[k*WORD_W+:WORD_W] = data[source*WORD_W+:WORD_W];
    end
    for (int k = 0; k < WORDS; k++) begin
      int source = swap[k] ? (k + WORDS / 2) % WORDS : k;
      result[k*WORD_W+:WORD_W] = middle[source*WORD_W+:WORD_W];
    end
    return result;
  endfunction

  // Give each word a different value, so that a word from the wrong place shows
  function automatic stripe_t distinct_words();
    int values[$];
    stripe_t data;
    for (int v = 0; v < (1 << WORD_W); v++) values.push_back(v);
    values.shuffle();
    for (int k = 0; k < WORDS; k++) data[k*WORD_W+:WORD_W] = values[k][WORD_W-1:0];
    return data;
  endfunction

  initial begin
    automatic int stripe_checks = 0;
    #1;
    $display("rotator: %0d vectors, %0d-bit words, both directions", VECTORS, WORD_W);
    for (int i = 0; i < VECTORS; i++) begin
      automatic int stripe = $urandom_range(15, 0);
      data_in = i % 2 ? distinct_words() : stripe_t'({$urandom(), $urandom(), $urandom()});
      case (i % 4)
        0: begin
          amount = 3'(stripe);
          level8 = {WORDS{stripe[3]}};
        end
        1: begin
          amount = $urandom();
          level8 = $urandom();
        end
        2: begin
          amount = $urandom();
          level8 = 16'h0001 << $urandom_range(15, 0);
        end
        default: begin
          amount = $urandom();
          level8 = ~(16'h0001 << $urandom_range(15, 0));
        end
      endcase
      #1;
      if (forward_out !== rotate(data_in, amount, 0, level8)) begin
        $fatal(1, "rotator: forward, amount %0d level8 %h, in %h gave %h, expected %h", amount,
               level8, data_in, forward_out, rotate(data_in, amount, 0, level8));
      end
      if (inverse_out !== rotate(data_in, amount, 1, level8)) begin
        $fatal(1, "rotator: inverse, amount %0d level8 %h, in %h gave %h, expected %h", amount,
               level8, data_in, inverse_out, rotate(data_in, amount, 1, level8));
      end

      // Rotate by a whole stripe number in the product modes
      if (i % 4 == 0) begin
        for (int k = 0; k < WORDS; k++) begin
          if (forward_out[k*WORD_W+:WORD_W] !== data_in[((k+stripe)%WORDS)*WORD_W+:WORD_W] ||
              inverse_out[k*WORD_W+:WORD_W] !== data_in[((k-stripe+WORDS)%WORDS)*WORD_W+:WORD_W])
          begin
            $fatal(1, "rotator: stripe %0d, word %0d is not in word %0d forward and %0d inverse",
                   stripe, k, (k + stripe) % WORDS, (k - stripe + WORDS) % WORDS);
          end
        end
        stripe_checks++;
      end
    end
    $display("rotator: %0d vectors checked, %0d of them by stripe number", VECTORS, stripe_checks);
    done = 1'b1;
  end

endmodule
