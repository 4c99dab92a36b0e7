// Frame store checker

`include "mgw_defs.vh"

module mgw_fbuf_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ch_wr_valid,
    input logic [              `MGW_SET_W-1:0] ch_wr_set,
    input logic [            `MGW_BANKS*4-1:0] ch_wr_stripe,
    input logic                                rd_next_valid,
    input logic [              `MGW_TAG_W-1:0] rd_next_tag,
    input logic                                rd_valid,
    input logic [              `MGW_TAG_W-1:0] rd_tag,
    input logic                                eng_in_valid,
    input logic [              `MGW_TAG_W-1:0] eng_in_tag,
    input logic [`MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane,
    input logic                                eng_out_valid,
    input logic [              `MGW_TAG_W-1:0] eng_out_tag,
    input logic                                eg_rd_valid,
    input logic [              `MGW_SET_W-1:0] eg_rd_set,
    input logic [                         3:0] eg_rd_stripe,
    input logic                                st_next_valid,
    input logic [    `MGW_SETS*`MGW_BANKS-1:0] ch_ram_en,
    input logic [    `MGW_SETS*`MGW_BANKS-1:0] ch_ram_we,
    input logic [  `MGW_SETS*`MGW_BANKS*4-1:0] ch_ram_addr,
    input logic [    `MGW_SETS*`MGW_BANKS-1:0] st_ram_en,
    input logic [    `MGW_SETS*`MGW_BANKS-1:0] st_ram_we,
    input logic [  `MGW_SETS*`MGW_BANKS*4-1:0] st_ram_addr,
    input logic                                fill_start,
    input logic                                fill_abort,
    input logic [              `MGW_SET_W-1:0] fill_set,
    input logic                                fill_free,
    input logic                                dec_start,
    input logic [              `MGW_SET_W-1:0] dec_start_set,
    input logic                                dec_drop,
    input logic [              `MGW_SET_W-1:0] dec_drop_set,
    input logic [               `MGW_SETS-1:0] st_busy,
    input logic                                eg_launch,
    input logic [              `MGW_SET_W-1:0] eg_launch_set,
    input logic                                eg_drain,
    input logic [              `MGW_SET_W-1:0] eg_drain_set,
    input logic [               `MGW_SETS-1:0] occupied
);

  localparam int BANKS = `MGW_BANKS;
  localparam int ADDR_W = 4;

  logic                  ch_write_valid;
  logic [`MGW_SET_W-1:0] ch_write_set;
  logic [    ADDR_W-1:0] ch_write_stripe;
  logic                  tile_valid;
  logic [`MGW_TAG_W-1:0] tile_tag;
  logic                  st_write_valid;
  logic [`MGW_TAG_W-1:0] st_write_tag;
  logic                  eg_access_valid;
  logic [`MGW_SET_W-1:0] eg_access_set;
  logic [    ADDR_W-1:0] eg_access_stripe;

  // Follow writes and egress reads to their RAM cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_write_valid   <= 1'b0;
      ch_write_set     <= '0;
      ch_write_stripe  <= '0;
      tile_valid       <= 1'b0;
      tile_tag         <= '0;
      st_write_valid   <= 1'b0;
      st_write_tag     <= '0;
      eg_access_valid  <= 1'b0;
      eg_access_set    <= '0;
      eg_access_stripe <= '0;
    end else begin
      ch_write_valid   <= ch_wr_valid;
      ch_write_set     <= ch_wr_set;
      ch_write_stripe  <= ch_wr_stripe[3:0];
      tile_valid       <= eng_out_valid;
      tile_tag         <= eng_out_tag;
      st_write_valid   <= tile_valid;
      st_write_tag     <= tile_tag;
      eg_access_valid  <= eg_rd_valid;
      eg_access_set    <= eg_rd_set;
      eg_access_stripe <= eg_rd_stripe;
    end
  end

  // Check that a stripe reaches every bank once at its skewed address
  // Bank b at address a holds tile (a, b - a), so a row stripe must find tile row R in every bank
  // and a column stripe tile column C, each other index exactly once.
  function automatic logic stripe_ok(input logic [BANKS-1:0] en,
                                     input logic [BANKS*ADDR_W-1:0] addr, input logic column,
                                     input logic [ADDR_W-1:0] stripe);
    logic [ BANKS-1:0] seen;
    logic [ADDR_W-1:0] tile_row;
    logic [ADDR_W-1:0] tile_column;
    stripe_ok = (en == {BANKS{1'b1}});
    seen = '0;
    for (int b = 0; b < BANKS; b++) begin
      tile_row = addr[b*ADDR_W+:ADDR_W];
      tile_column = ADDR_W'(b) - tile_row;
      if (column) begin
        stripe_ok = stripe_ok && (tile_column == stripe);
        seen[tile_row] = 1'b1;
      end else begin
        stripe_ok = stripe_ok && (tile_row == stripe);
        seen[tile_column] = 1'b1;
      end
    end
    stripe_ok = stripe_ok && (seen == {BANKS{1'b1}});
  endfunction

  // Check each store of each set
  for (genvar s = 0; s < `MGW_SETS; s++) begin : g_set
    wire [BANKS-1:0] ch_en = ch_ram_en[s*BANKS+:BANKS];
    wire [BANKS-1:0] ch_we = ch_ram_we[s*BANKS+:BANKS];
    wire [BANKS*ADDR_W-1:0] ch_addr = ch_ram_addr[s*BANKS*ADDR_W+:BANKS*ADDR_W];
    wire [BANKS-1:0] st_en = st_ram_en[s*BANKS+:BANKS];
    wire [BANKS-1:0] st_we = st_ram_we[s*BANKS+:BANKS];
    wire [BANKS*ADDR_W-1:0] st_addr = st_ram_addr[s*BANKS*ADDR_W+:BANKS*ADDR_W];

    wire ingress_write = ch_write_valid && (ch_write_set == s);
    wire engine_read = rd_valid && (rd_tag[`MGW_TAG_SET] == s);
    wire engine_write = st_write_valid && (st_write_tag[`MGW_TAG_SET] == s);
    wire egress_read = eg_access_valid && (eg_access_set == s);

    // One user a store
    a_ch_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) !(ingress_write && engine_read))
    else $error("channel store of set %0d has two users", s);

    a_st_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {engine_read, engine_write, egress_read}
    ) <= 1)
    else $error("state store of set %0d has two users", s);

    // Bank use of each access
    a_ch_write_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingress_write |-> (ch_we == {BANKS{1'b1}}) && stripe_ok(
        ch_en, ch_addr, 1'b0, ch_write_stripe
    ))
    else $error("ingress write to set %0d misses the bank skew", s);

    a_ch_read_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_read && !ingress_write |-> (ch_we == '0) &&
        stripe_ok(
        ch_en, ch_addr, rd_tag[`MGW_TAG_COL], rd_tag[`MGW_TAG_STRIPE]
    ))
    else $error("engine read of set %0d channel misses the bank skew", s);

    a_ch_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ingress_write && !engine_read |-> (ch_en == '0))
    else $error("channel store of set %0d enabled with no user", s);

    a_st_read_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_read && !engine_write && !egress_read |-> (st_we == '0) &&
        stripe_ok(
        st_en, st_addr, rd_tag[`MGW_TAG_COL], rd_tag[`MGW_TAG_STRIPE]
    ))
    else $error("engine read of set %0d state misses the bank skew", s);

    a_st_write_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_write |-> (st_we == {BANKS{1'b1}}) &&
        stripe_ok(
        st_en, st_addr, st_write_tag[`MGW_TAG_COL], st_write_tag[`MGW_TAG_STRIPE]
    ))
    else $error("engine write of set %0d misses the bank skew", s);

    a_eg_read_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_read && !engine_write && !engine_read |-> (st_we == '0) &&
        stripe_ok(
        st_en, st_addr, 1'b0, eg_access_stripe
    ))
    else $error("egress read of set %0d misses the bank skew", s);

    a_st_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !engine_read && !engine_write && !egress_read |-> (st_en == '0))
    else $error("state store of set %0d enabled with no user", s);
  end

  // Check that the engine read was announced a cycle ahead
  a_read_announced :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> rd_valid == ($past(
      rd_next_valid
  ) && $past(
      rst_n
  )) && (!rd_valid || rd_tag == $past(
      rd_next_tag
  )))
  else $error("engine read differs from the request of the cycle before");

  // Hold the store idle in the first cycle after reset
  // The bank copies of the RAM and read controls take their reset from a register, so they
  // leave reset a cycle after rst_n and would drop a request made in that cycle.
  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !ch_wr_valid && !rd_next_valid && !eg_rd_valid && !st_next_valid)
  else $error("frame store request in the first cycle after reset");

  // Check the lane copies of the tag
  for (genvar lane = 0; lane < `MGW_STRIPES; lane++) begin : g_lane
    a_lane_controls :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_in_valid |-> eng_in_lane[lane*`MGW_LANE_W+:`MGW_LANE_W] == eng_in_tag[`MGW_TAG_LANE])
    else $error("lane %0d controls differ from the tag", lane);
  end

  // Allocator events
  a_fill_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_start && !fill_abort |-> fill_free)
  else $error("fill_start with set %0d not free", fill_set);

  a_fill_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_abort |-> occupied[fill_set-1'b1])
  else $error("fill_abort with set %0d not held", fill_set - 1'b1);

  a_dec_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start |-> !st_busy[dec_start_set] && occupied[dec_start_set])
  else $error("dec_start of set %0d while its state store is busy or empty", dec_start_set);

  a_dec_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) dec_drop |-> occupied[dec_drop_set])
  else $error("dec_drop of empty set %0d", dec_drop_set);

  a_launch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eg_launch |-> occupied[eg_launch_set] && st_busy[eg_launch_set])
  else $error("eg_launch of set %0d that holds no decoded frame", eg_launch_set);

  a_drain_busy :
  assert property (@(posedge clk) disable iff (!rst_n) eg_drain |-> st_busy[eg_drain_set])
  else $error("eg_drain of idle set %0d", eg_drain_set);

  // Ring order
  a_ring_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_start && !fill_abort |=> fill_set == $past(
      fill_set
  ) + 1'b1)
  else $error("fill_start did not advance the ring from set %0d", $past(fill_set));

  a_ring_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_abort && !fill_start |=> fill_set == $past(
      fill_set
  ) - 1'b1)
  else $error("fill_abort did not step the ring back from set %0d", $past(fill_set));

  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_start == fill_abort |=> fill_set == $past(
      fill_set
  ))
  else $error("ring moved from set %0d with no net fill event", $past(fill_set));

  // Allocator outputs
  a_fill_free_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_free == !occupied[fill_set])
  else $error("fill_free disagrees with the occupancy of set %0d", fill_set);

endmodule

bind mgw_fbuf mgw_fbuf_chk u_fbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ch_wr_valid  (ch_wr_valid),
    .ch_wr_set    (ch_wr_set),
    .ch_wr_stripe (ch_wr_stripe),
    .rd_next_valid(rd_next_valid),
    .rd_next_tag  (rd_next_tag),
    .rd_valid     (rd_valid),
    .rd_tag       (rd_tag),
    .eng_in_valid (eng_in_valid),
    .eng_in_tag   (eng_in_tag),
    .eng_in_lane  (eng_in_lane),
    .eng_out_valid(eng_out_valid),
    .eng_out_tag  (eng_out_tag),
    .eg_rd_valid  (eg_rd_valid),
    .eg_rd_set    (eg_rd_set),
    .eg_rd_stripe (eg_rd_stripe),
    .st_next_valid(st_next_valid),
    .ch_ram_en    (ch_ram_en),
    .ch_ram_we    (ch_ram_we),
    .ch_ram_addr  (ch_ram_addr),
    .st_ram_en    (st_ram_en),
    .st_ram_we    (st_ram_we),
    .st_ram_addr  (st_ram_addr),
    .fill_start   (fill_start),
    .fill_abort   (fill_abort),
    .fill_set     (fill_set),
    .fill_free    (fill_free),
    .dec_start    (dec_start),
    .dec_start_set(dec_start_set),
    .dec_drop     (dec_drop),
    .dec_drop_set (dec_drop_set),
    .st_busy      (st_busy),
    .eg_launch    (eg_launch),
    .eg_launch_set(eg_launch_set),
    .eg_drain     (eg_drain),
    .eg_drain_set (eg_drain_set),
    .occupied     (u_alloc.occupied_reg)
);
