// Encoder column state proof harness

`include "mgw_defs.vh"

module mgw_enc_col_fv (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic row_even,
    input logic row_odd
);

  localparam int N = `MGW_N;
  localparam int PARITY_W = `MGW_N - `MGW_K - 1;
  localparam int BEAT_W = 7;
  localparam logic [BEAT_W-1:0] LAST_INFO = BEAT_W'(`MGW_ENC_BEATS_IN - 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(`MGW_ENC_BEATS_OUT - 1);

  // Form the generator as the product of the minimal polynomials of a and a^3
  function automatic logic [PARITY_W:0] generator();
    logic [8:0] m1;
    logic [8:0] m3;
    logic [PARITY_W:0] product;
    m1 = 9'h11D;
    m3 = 9'h177;
    product = '0;
    for (int i = 0; i <= 8; i++) begin
      if (m3[i]) product ^= (PARITY_W + 1)'(m1) << i;
    end
    return product;
  endfunction

  localparam logic [PARITY_W:0] G = generator();

  // Divide by the generator one row at a time, highest term first
  function automatic logic [PARITY_W-1:0] divide(input logic [PARITY_W-1:0] remainder,
                                                 input logic row);
    logic [PARITY_W:0] wide;
    wide = {remainder, 1'b0};
    if (remainder[PARITY_W-1] ^ row) wide ^= G;
    return wide[PARITY_W-1:0];
  endfunction

  logic started = 1'b0;

  // Number the beats as the encoder issues them
  logic [BEAT_W-1:0] beat_reg;
  logic framed_reg;
  logic first;
  logic single;
  logic shift;
  logic closing;

  always_comb begin
    first = (beat_reg == '0);
    single = (beat_reg == LAST_INFO);
    shift = (beat_reg > LAST_INFO);
    closing = (beat_reg == LAST_BEAT);
  end

  logic [N-1:0] parity_even;
  logic [N-1:0] parity_odd;

  mgw_enc_col u_col (
      .clk        (clk),
      .enable     (enable),
      .first      (first),
      .single     (single),
      .shift      (shift),
      .closing    (closing),
      .row_even   ({{(N - 1) {1'b0}}, row_even}),
      .row_odd    ({{(N - 1) {1'b0}}, row_odd}),
      .parity_even(parity_even),
      .parity_odd (parity_odd)
  );

  // Divide the information rows of column 0, then hold the remainder
  logic [PARITY_W-1:0] remainder_reg;
  logic info_parity_reg;
  logic [PARITY_W-1:0] remainder_next;
  logic info_parity_next;

  always_comb begin
    logic [PARITY_W-1:0] base;
    base = first ? '0 : remainder_reg;
    remainder_next = remainder_reg;
    info_parity_next = info_parity_reg;
    if (!shift) begin
      remainder_next = divide(base, row_even);
      info_parity_next = (first ? 1'b0 : info_parity_reg) ^ row_even;
    end
    if (!shift && !single) begin
      remainder_next = divide(remainder_next, row_odd);
      info_parity_next = info_parity_next ^ row_odd;
    end
  end

  // Name the rows of column 0 that leave with this beat
  // Rows 239 to 254 carry the remainder from its highest bit down, and row 255 the parity of
  // all rows before it.
  logic [4:0] sent;
  logic [PARITY_W-1:0] sent_mask;
  logic even_expected;
  logic odd_expected;
  logic even_out;
  logic odd_out;

  always_comb begin
    sent = 5'(2 * (beat_reg - LAST_INFO) - 1);
    sent_mask = ~({PARITY_W{1'b1}} >> sent);
    even_expected = row_even;
    odd_expected = row_odd;
    if (single) odd_expected = remainder_next[PARITY_W-1];
    if (shift) begin
      even_expected = remainder_reg[PARITY_W-1-sent];
      odd_expected = closing ? info_parity_reg ^ (^remainder_reg) :
          remainder_reg[PARITY_W-2-sent];
    end
    even_out = shift ? parity_even[0] : row_even;
    odd_out = (shift || single) ? parity_odd[0] : row_odd;
  end

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= '0;
      framed_reg <= 1'b0;
    end else if (enable) begin
      beat_reg <= closing ? '0 : beat_reg + 1'b1;
      framed_reg <= 1'b1;
      remainder_reg <= remainder_next;
      info_parity_reg <= info_parity_next;
    end
  end

  // Send the information rows and then exactly the parity rows of the code
  always_ff @(posedge clk) begin
    if (started && rst_n && enable && framed_reg) begin
      assert (even_out == even_expected);
      assert (odd_out == odd_expected);
    end
  end

  // Tie the column state to the division here, which holds the induction to a few steps
  logic [PARITY_W-1:0] state;
  logic state_parity;

  always_comb begin
    state = u_col.g_column[0].remainder_reg;
    state_parity = u_col.g_column[0].parity_reg;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (framed_reg || first);
      if (framed_reg && !first && !shift) begin
        assert (state == remainder_reg);
        assert (state_parity == info_parity_reg);
      end
      if (framed_reg && shift) begin
        assert (state == remainder_reg << sent);
        assert (state_parity == info_parity_reg ^ (^(remainder_reg & sent_mask)));
      end
    end
  end

endmodule
