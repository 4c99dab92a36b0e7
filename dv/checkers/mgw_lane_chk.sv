// Lane checker

`include "mgw_defs.vh"

module mgw_lane_chk #(
    parameter HARD = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid,
    input logic                              in_first_lo,
    input logic                              in_first_hi,
    input logic                              in_force,
    input logic [         `MGW_WEIGHT_W-1:0] in_weight,
    input logic [         `MGW_THRESH_W-1:0] in_thresh,
    input logic                              in_veto_en,
    input logic [`MGW_N*`MGW_CH_W(HARD)-1:0] in_ch,
    input logic [`MGW_N*`MGW_ST_W(HARD)-1:0] in_st,
    input logic                              out_early_valid,
    input logic                              out_early_ok,
    input logic                              out_early_changed,
    input logic                              out_valid,
    input logic [`MGW_N*`MGW_ST_W(HARD)-1:0] out_st,
    input logic                              out_ok,
    input logic                              out_changed,
    input logic                              out_vetoed,
    input logic [            `MGW_CNT_W-1:0] out_ones,
    input logic [            `MGW_CNT_W-1:0] out_zeros,
    input logic [            `MGW_CNT_W-2:0] out_ones_lo,
    input logic [            `MGW_CNT_W-2:0] out_zeros_lo
);

  localparam int N = `MGW_N;
  localparam int CH_W = `MGW_CH_W(HARD);
  localparam int ST_W = `MGW_ST_W(HARD);
  localparam int LAT = `MGW_LANE_LAT;
  localparam int FLAG_LAT = `MGW_LANE_FLAG_LAT;
  localparam int MAX_FLIPS = (HARD != 0) ? 2 : 3;

  // Multiply by alpha in GF(2^8)
  function automatic logic [7:0] times_alpha(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  // Check zero syndromes and even parity
  function automatic bit is_codeword(logic [N-1:0] bits);
    logic [7:0] s1 = '0;
    logic [7:0] s3 = '0;
    logic [7:0] weight1 = 8'h01;
    logic [7:0] weight3 = 8'h01;
    for (int pos = N - 2; pos >= 0; pos--) begin
      if (bits[pos]) begin
        s1 ^= weight1;
        s3 ^= weight3;
      end
      weight1 = times_alpha(weight1);
      weight3 = times_alpha(times_alpha(times_alpha(weight3)));
    end
    return s1 == 8'h00 && s3 == 8'h00 && !(^bits);
  endfunction

  // Recompute the hard input, its change and the marks of the input
  logic [N-1:0] y_now;
  logic [N-1:0] hr_now;
  logic [N-1:0] moved_now;
  logic [N-1:0] sign_now;
  logic [N-1:0] known_now;

  always_comb begin
    for (int pos = 0; pos < N; pos++) begin
      logic in_first;
      in_first = pos < N / 2 ? in_first_lo : in_first_hi;
      sign_now[pos] = in_ch[pos*CH_W+CH_W-1];
      known_now[pos] = !$isunknown(in_ch[pos*CH_W+:CH_W]) &&
          (in_first || !$isunknown(in_st[pos*ST_W+:ST_W]));
      if (HARD != 0) begin
        y_now[pos] = in_first ? in_ch[pos*CH_W] : in_st[pos*ST_W];
        hr_now[pos] = 1'b0;
        moved_now[pos] = 1'b0;
      end else begin
        int   sign;
        int   level;
        int   mu;
        int   sr;
        logic stored_h;
        sign = in_ch[pos*CH_W+`MGW_CH_SIGN];
        level = sign ? -int'(in_ch[pos*CH_W+:3]) : int'(in_ch[pos*CH_W+:3]);
        stored_h = in_st[pos*ST_W+`MGW_ST_H];
        mu = (in_first || !in_st[pos*ST_W+`MGW_ST_F]) ? 0 : stored_h ? -1 : 1;
        sr = int'(in_weight) * mu + level;
        y_now[pos] = sr < 0 ? 1'b1 : sr > 0 ? 1'b0 : in_first ? sign[0] : stored_h;
        hr_now[pos] = (sr < 0 ? -sr : sr) >= int'(in_thresh);
        moved_now[pos] = y_now[pos] != (in_first ? sign[0] : stored_h);
      end
    end
  end

  // Delay them to the output
  logic [N-1:0] y_pipe    [1:LAT];
  logic [N-1:0] hr_pipe   [1:LAT];
  logic         veto_pipe [1:LAT];
  logic         moved_pipe[1:LAT];
  logic [N-1:0] sign_pipe [1:LAT];
  logic         force_pipe[1:LAT];
  logic [N-1:0] known_pipe[1:LAT];

  always_ff @(posedge clk) begin
    y_pipe[1] <= y_now;
    hr_pipe[1] <= hr_now;
    veto_pipe[1] <= in_veto_en && HARD == 0;
    moved_pipe[1] <= |moved_now;
    sign_pipe[1] <= sign_now;
    force_pipe[1] <= in_force;
    known_pipe[1] <= known_now;
    for (int stage = 2; stage <= LAT; stage++) begin
      y_pipe[stage] <= y_pipe[stage-1];
      hr_pipe[stage] <= hr_pipe[stage-1];
      veto_pipe[stage] <= veto_pipe[stage-1];
      moved_pipe[stage] <= moved_pipe[stage-1];
      sign_pipe[stage] <= sign_pipe[stage-1];
      force_pipe[stage] <= force_pipe[stage-1];
      known_pipe[stage] <= known_pipe[stage-1];
    end
  end

  logic [N-1:0] out_h;
  logic [N-1:0] out_f;

  always_comb begin
    for (int pos = 0; pos < N; pos++) begin
      out_h[pos] = out_st[pos*ST_W+`MGW_ST_H];
      out_f[pos] = (HARD != 0) ? out_ok : out_st[pos*ST_W+ST_W-1];
    end
  end

  wire [N-1:0] net_flips = out_h ^ y_pipe[LAT];
  wire [N-1:0] corrected_ones = sign_pipe[LAT] & ~out_h;
  wire [N-1:0] corrected_zeros = ~sign_pipe[LAT] & out_h;
  wire [N-1:0] known = known_pipe[LAT];

  // Latency
  a_latency_in :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && in_valid |-> ##LAT out_valid);
  a_latency_out :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid |-> $past(in_valid, LAT));

  // Early flags one cycle ahead of the outputs, and equal to them
  a_early_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_early_valid |-> $past(
      in_valid, FLAG_LAT
  ));
  a_early_in :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && in_valid |-> ##FLAG_LAT
                   out_early_valid);
  // A forced slot's changed flag may come from a half without a block, which is unknown in
  // simulation, so only its success flag is compared.
  a_early_flags :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_early_valid |-> ##(LAT -
      FLAG_LAT) out_valid && out_ok == $past(
      out_early_ok, LAT - FLAG_LAT
  ) && (force_pipe[LAT] || out_changed == $past(
      out_early_changed, LAT - FLAG_LAT
  )));

  // A success is a codeword
  a_ok_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid && out_ok |-> is_codeword(
      out_h
  ));

  // A success flips at most three bits and sets every f
  a_ok_flips :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid && out_ok |-> $countones(
      net_flips
  ) <= MAX_FLIPS && &out_f);

  // A failure keeps the hard input and clears every f
  a_fail_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && out_valid && !out_ok && !force_pipe[LAT] |-> net_flips == '0 && out_f == '0);

  // The change flag is an input change or any flip, so a retry that is taken moves a bit
  a_changed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && out_valid && !force_pipe[LAT] |->
                   out_changed == (moved_pipe[LAT] || net_flips != '0));

  // A forced failure neither succeeds nor reports a veto and keeps the hard input
  // The forced slot reads a half that holds no block, so positions with an unknown input are
  // left out, and the low-half counts are checked only when that half is known.
  a_force :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && out_valid && force_pipe[LAT] |-> !out_ok && !out_vetoed &&
                   out_f == '0 && (net_flips & known) == '0);

  a_force_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && out_valid && force_pipe[LAT] && known[N/2-1:0] == '1 |->
                   out_ones_lo == $countones(
      corrected_ones[N/2-1:0]
  ) && out_zeros_lo == $countones(
      corrected_zeros[N/2-1:0]
  ));

  // The counts follow the written decisions, in total and over positions 0 to 127
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid && !force_pipe[LAT] |->
      out_ones == $countones(
      corrected_ones
  ) && out_zeros == $countones(
      corrected_zeros
  ) && out_ones_lo == $countones(
      corrected_ones[N/2-1:0]
  ) && out_zeros_lo == $countones(
      corrected_zeros[N/2-1:0]
  ));

  // No marked bit flips inside the window
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rst_n && out_valid && veto_pipe[LAT] |-> (net_flips & hr_pipe[LAT]) == '0);

endmodule

bind mgw_lane mgw_lane_chk #(
    .HARD(HARD)
) u_lane_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_first_lo      (in_first_lo),
    .in_first_hi      (in_first_hi),
    .in_force         (in_force),
    .in_weight        (in_weight),
    .in_thresh        (in_thresh),
    .in_veto_en       (in_veto_en),
    .in_ch            (in_ch),
    .in_st            (in_st),
    .out_early_valid  (out_early_valid),
    .out_early_ok     (out_early_ok),
    .out_early_changed(out_early_changed),
    .out_valid        (out_valid),
    .out_st           (out_st),
    .out_ok           (out_ok),
    .out_changed      (out_changed),
    .out_vetoed       (out_vetoed),
    .out_ones         (out_ones),
    .out_zeros        (out_zeros),
    .out_ones_lo      (out_ones_lo),
    .out_zeros_lo     (out_zeros_lo)
);
