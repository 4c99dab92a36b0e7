// Frame set use checker

`include "mgw_defs.vh"

module mgw_set_use_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  eng_out_valid,
    input logic [`MGW_TAG_W-1:0] eng_out_tag,
    input logic                  done_valid,
    input logic [`MGW_SET_W-1:0] done_set,
    input logic                  eg_launch,
    input logic [`MGW_SET_W-1:0] eg_launch_set,
    input logic                  eg_drain,
    input logic [`MGW_SET_W-1:0] eg_drain_set
);

  localparam int SETS = `MGW_SETS;
  localparam int SET_W = `MGW_SET_W;
  localparam int WRITE_LAT = `MGW_FB_WR_LAT;

  // Sets that egress reads, from launch to the read of stripe 15
  logic [SETS-1:0] reading_reg;
  logic [SETS-1:0] reading_now;

  always_comb begin
    reading_now = reading_reg;
    if (eg_launch) reading_now[eg_launch_set] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_reg <= '0;
    end else begin
      if (eg_launch) reading_reg[eg_launch_set] <= 1'b1;
      if (eg_drain) reading_reg[eg_drain_set] <= 1'b0;
    end
  end

  // Sets whose decode has ended and that egress has not launched yet
  // The last write of a frame lands before its decode end in both modes, whether the frame
  // runs all its halves or stops early.
  logic [SETS-1:0] decoded_reg;
  logic [SETS-1:0] decoded_now;

  always_comb begin
    decoded_now = decoded_reg;
    if (done_valid) decoded_now[done_set] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_reg <= '0;
    end else begin
      if (done_valid) decoded_reg[done_set] <= 1'b1;
      if (eg_launch) decoded_reg[eg_launch_set] <= 1'b0;
    end
  end

  // Follow each decoded stripe down the write path
  logic [WRITE_LAT:0] write_valid_reg;
  logic [SET_W-1:0] write_set_reg[WRITE_LAT+1];
  logic write_clash;
  logic write_late;

  always_comb begin
    write_valid_reg[0] = eng_out_valid;
    write_set_reg[0] = eng_out_tag[`MGW_TAG_SET];
    write_clash = 1'b0;
    write_late = 1'b0;
    for (int stage = 0; stage <= WRITE_LAT; stage++) begin
      if (write_valid_reg[stage] && reading_now[write_set_reg[stage]]) write_clash = 1'b1;
      if (write_valid_reg[stage] && decoded_now[write_set_reg[stage]]) write_late = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg[WRITE_LAT:1] <= '0;
    end else begin
      for (int stage = 1; stage <= WRITE_LAT; stage++) begin
        write_valid_reg[stage] <= write_valid_reg[stage-1];
        write_set_reg[stage]   <= write_set_reg[stage-1];
      end
    end
  end

  // Never write a set that egress is reading
  a_no_write_under_egress :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !write_clash)
  else $error("decode writes a set that egress is reading");

  a_no_write_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !write_late)
  else $error("decode writes a set after its decode end");

  a_launch_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> decoded_now[eg_launch_set])
  else $error("launch of a set whose decode has not ended");

  a_launch_after_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> !(eng_out_valid && eng_out_tag[`MGW_TAG_SET] == eg_launch_set))
  else $error("launch of a set that decode still writes");

endmodule

bind mgw_top mgw_set_use_chk u_set_use_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eng_out_valid(eng_out_valid),
    .eng_out_tag  (eng_out_tag),
    .done_valid   (done_valid),
    .done_set     (done_set),
    .eg_launch    (eg_launch),
    .eg_launch_set(eg_launch_set),
    .eg_drain     (eg_drain),
    .eg_drain_set (eg_drain_set)
);
