// Frame store checker

`include "mgw_defs.vh"

module mgw_fbuf_chk #(
    parameter int HARD = 0
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           ch_wr_valid,
    input logic [                         `MGW_SET_W-1:0] ch_wr_set,
    input logic [                                    3:0] ch_wr_stripe,
    input logic                                           ch_wr_stair,
    input logic                                           ch_wr_half,
    input logic [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    input logic                                           rd_req_valid,
    input logic [                         `MGW_TAG_W-1:0] rd_req_tag,
    input logic                                           eng_in_valid,
    input logic [                         `MGW_TAG_W-1:0] eng_in_tag,
    input logic [           `MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane,
    input logic [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] eng_in_ch,
    input logic [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_in_st,
    input logic                                           eng_out_valid,
    input logic [                         `MGW_TAG_W-1:0] eng_out_tag,
    input logic [                         `MGW_TAG_W-1:0] eng_out_tag_early,
    input logic [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_out_st,
    input logic                                           eg_rd_valid,
    input logic [                         `MGW_SET_W-1:0] eg_rd_set,
    input logic [                                    3:0] eg_rd_stripe,
    input logic                                           eg_rd_stair,
    input logic                                           eg_rd_half,
    input logic                                           eg_rd_data_valid,
    input logic [                `MGW_STRIPES*`MGW_N-1:0] eg_rd_h,
    input logic [               `MGW_SETS*`MGW_BANKS-1:0] ch_ram_en,
    input logic [               `MGW_SETS*`MGW_BANKS-1:0] st_ram_en,
    input logic [             `MGW_SETS*`MGW_BANKS*4-1:0] ch_ram_addr,
    input logic [             `MGW_SETS*`MGW_BANKS*4-1:0] st_ram_addr,
    input logic                                           fill_start,
    input logic                                           fill_abort,
    input logic [                         `MGW_SET_W-1:0] fill_set,
    input logic                                           fill_free,
    input logic                                           dec_start,
    input logic [                         `MGW_SET_W-1:0] dec_start_set,
    input logic                                           dec_drop,
    input logic [                         `MGW_SET_W-1:0] dec_drop_set,
    input logic [                          `MGW_SETS-1:0] st_busy,
    input logic                                           eg_launch,
    input logic [                         `MGW_SET_W-1:0] eg_launch_set,
    input logic                                           eg_drain,
    input logic [                         `MGW_SET_W-1:0] eg_drain_set,
    input logic [                          `MGW_SETS-1:0] occupied
);

  localparam int SETS = `MGW_SETS;
  localparam int BANKS = `MGW_BANKS;
  localparam int TILE = `MGW_TILE;
  localparam int N = `MGW_N;
  localparam int CELLS = N * N;
  localparam int STRIPE_CELLS = TILE * N;
  localparam int CH_W = `MGW_CH_W(HARD);
  localparam int ST_W = `MGW_ST_W(HARD);
  localparam int LEAD = `MGW_FB_REQ_LEAD;
  localparam int RD_STAGES = `MGW_FB_REQ_LEAD + `MGW_FB_RD_LAT;
  localparam int EG_STAGES = `MGW_EG_RD_LAT;
  localparam int GROUPS = 2 * SETS;
  localparam int HALF_BANKS = BANKS / 2;
  localparam int BLOCK_TILES = `MGW_SC_TILES;

  typedef logic [STRIPE_CELLS*CH_W-1:0] ch_stripe_t;
  typedef logic [STRIPE_CELLS*ST_W-1:0] st_stripe_t;
  typedef logic [STRIPE_CELLS-1:0] mask_t;

  // Wait until the past values are defined
  logic [LEAD+1:0] edges_seen;
  logic primed;

  always_ff @(posedge clk) begin
    edges_seen <= {edges_seen[LEAD:0], 1'b1};
  end

  assign primed = (edges_seen[LEAD+1] === 1'b1);

  // Take a request when the bank columns take it
  // A column copy leaves reset a cycle after rst_n, and a request then reaches its RAM LEAD
  // cycles later whatever rst_n does in between.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  wire taken = rst_n && rst_n_q;
  wire ch_taken = ch_wr_valid && taken;
  wire rd_taken = rd_req_valid && taken;
  wire wb_taken = eng_out_valid && taken;
  wire eg_taken = eg_rd_valid && taken;

  // Follow each request to its RAM cycle
  logic [LEAD:1] ch_ram;
  logic [LEAD:1] rd_ram;
  logic [LEAD:1] wb_ram;
  logic [LEAD:1] eg_ram;
  logic [`MGW_SET_W-1:0] ch_set[1:LEAD];
  logic [3:0] ch_stripe[1:LEAD];
  logic [1:0] ch_mode[1:LEAD];
  logic [1:0] eg_mode[1:LEAD];
  logic [`MGW_TAG_W-1:0] rd_tag[1:LEAD];
  logic [`MGW_TAG_W-1:0] wb_tag[1:LEAD];
  logic [`MGW_SET_W-1:0] eg_set[1:LEAD];
  logic [3:0] eg_stripe[1:LEAD];
  logic [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_data;
  logic [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] wb_data[1:LEAD];

  always_ff @(posedge clk) begin
    ch_ram       <= {ch_ram[LEAD-1:1], ch_taken};
    rd_ram       <= {rd_ram[LEAD-1:1], rd_taken};
    wb_ram       <= {wb_ram[LEAD-1:1], wb_taken};
    eg_ram       <= {eg_ram[LEAD-1:1], eg_taken};
    ch_set[1]    <= ch_wr_set;
    ch_stripe[1] <= ch_wr_stripe;
    ch_mode[1]   <= {ch_wr_stair, ch_wr_half};
    eg_mode[1]   <= {eg_rd_stair, eg_rd_half};
    rd_tag[1]    <= rd_req_tag;
    wb_tag[1]    <= eng_out_tag;
    wb_data[1]   <= eng_out_st;
    eg_set[1]    <= eg_rd_set;
    eg_stripe[1] <= eg_rd_stripe;
    for (int stage = 2; stage <= LEAD; stage++) begin
      ch_set[stage]    <= ch_set[stage-1];
      ch_stripe[stage] <= ch_stripe[stage-1];
      ch_mode[stage]   <= ch_mode[stage-1];
      eg_mode[stage]   <= eg_mode[stage-1];
      rd_tag[stage]    <= rd_tag[stage-1];
      wb_tag[stage]    <= wb_tag[stage-1];
      wb_data[stage]   <= wb_data[stage-1];
      eg_set[stage]    <= eg_set[stage-1];
      eg_stripe[stage] <= eg_stripe[stage-1];
    end
    ch_data <= ch_wr_data;
  end

  wire ch_write = ch_ram[LEAD];
  wire engine_read = rd_ram[LEAD];
  wire engine_write = wb_ram[LEAD];
  wire egress_read = eg_ram[LEAD];
  wire [`MGW_SET_W-1:0] ch_write_set = ch_set[LEAD];
  wire [`MGW_SET_W-1:0] egress_read_set = eg_set[LEAD];
  wire [`MGW_TAG_W-1:0] read_tag = rd_tag[LEAD];
  wire [`MGW_TAG_W-1:0] write_tag = wb_tag[LEAD];

  // Give the set and side of bank b for an engine stripe
  // A pair stripe p takes B_p from the bank half p[0] and B_{p-1} from the other half. The high
  // side holds codeword positions 128 to 255.
  function automatic int engine_set(input logic [`MGW_TAG_W-1:0] tag, input int bank);
    logic [3:0] pair;
    logic [3:0] block;
    if (!tag[`MGW_TAG_STAIR]) return int'(tag[`MGW_TAG_SET]);
    pair  = tag[`MGW_TAG_PAIR];
    block = ((bank / HALF_BANKS) == int'(pair[0])) ? pair : pair - 4'd1;
    return int'(block[2:1]);
  endfunction

  function automatic bit engine_high(input logic [`MGW_TAG_W-1:0] tag, input int bank);
    return (bank / HALF_BANKS) == int'(tag[`MGW_TAG_PAIR] & 4'd1);
  endfunction

  // Tell whether bank b takes part in each access
  function automatic bit engine_state_read(input logic [`MGW_TAG_W-1:0] tag, input int bank);
    if (!tag[`MGW_TAG_STAIR]) return 1'b1;
    return engine_high(tag, bank) ? !tag[`MGW_TAG_FIRST_HI] : !tag[`MGW_TAG_FIRST_LO];
  endfunction

  function automatic bit engine_state_write(input logic [`MGW_TAG_W-1:0] tag, input int bank);
    if (!tag[`MGW_TAG_STAIR]) return 1'b1;
    return engine_high(tag, bank) ? tag[`MGW_TAG_WE_HI] : tag[`MGW_TAG_WE_LO];
  endfunction

  function automatic bit half_user(input logic [1:0] mode, input int bank);
    return !mode[1] || (bank / HALF_BANKS) == int'(mode[0]);
  endfunction

  // Expect the RAM enables of every bank from the users
  logic [SETS*BANKS-1:0] ch_expect_en;
  logic [SETS*BANKS-1:0] st_expect_en;
  logic [SETS*BANKS-1:0] ingress_en;
  logic [SETS*BANKS-1:0] read_ch_en;
  logic [SETS*BANKS-1:0] read_st_en;
  logic [SETS*BANKS-1:0] write_en;
  logic [SETS*BANKS-1:0] egress_en;

  always_comb begin
    ingress_en = '0;
    read_ch_en = '0;
    read_st_en = '0;
    write_en   = '0;
    egress_en  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (ch_write && half_user(ch_mode[LEAD], bank)) ingress_en[ch_write_set*BANKS+bank] = 1'b1;
      if (egress_read && half_user(eg_mode[LEAD], bank)) begin
        egress_en[egress_read_set*BANKS+bank] = 1'b1;
      end
      if (engine_read) begin
        read_ch_en[engine_set(read_tag, bank)*BANKS+bank] = 1'b1;
        if (engine_state_read(read_tag, bank)) begin
          read_st_en[engine_set(read_tag, bank)*BANKS+bank] = 1'b1;
        end
      end
      if (engine_write && engine_state_write(write_tag, bank)) begin
        write_en[engine_set(write_tag, bank)*BANKS+bank] = 1'b1;
      end
    end
    ch_expect_en = ingress_en | read_ch_en;
    st_expect_en = read_st_en | write_en | egress_en;
  end

  // Allow one user per store of every group, eight banks of one set
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int LOW = (group / 2) * BANKS + (group % 2) * HALF_BANKS;

    wire ingress_user = |ingress_en[LOW+:HALF_BANKS];
    wire read_ch_user = |read_ch_en[LOW+:HALF_BANKS];
    wire read_st_user = |read_st_en[LOW+:HALF_BANKS];
    wire write_user = |write_en[LOW+:HALF_BANKS];
    wire egress_user = |egress_en[LOW+:HALF_BANKS];

    a_ch_one_user :
    assert property (@(posedge clk) disable iff (!primed) !(ingress_user && read_ch_user))
    else $error("channel store of set %0d half %0d has two users", group / 2, group % 2);

    a_st_one_user :
    assert property (@(posedge clk) disable iff (!primed) $countones(
        {read_st_user, write_user, egress_user}
    ) <= 1)
    else $error("state store of set %0d half %0d has two users", group / 2, group % 2);

    // A group is used whole, never in part
    a_whole_group :
    assert property (@(posedge clk) disable iff (!primed)
        (ch_ram_en[LOW+:HALF_BANKS] == '0 || ch_ram_en[LOW+:HALF_BANKS] == '1) &&
        (st_ram_en[LOW+:HALF_BANKS] == '0 || st_ram_en[LOW+:HALF_BANKS] == '1))
    else $error("set %0d half %0d used by only some of its banks", group / 2, group % 2);
  end

  a_ch_enables :
  assert property (@(posedge clk) disable iff (!primed) ch_ram_en == ch_expect_en)
  else
    $error(
        "channel RAM enables are %h, not %h from the requests %0d cycles earlier",
        $sampled(
            ch_ram_en
        ),
        $sampled(
            ch_expect_en
        ),
        LEAD
    );

  a_st_enables :
  assert property (@(posedge clk) disable iff (!primed) st_ram_en == st_expect_en)
  else
    $error(
        "state RAM enables are %h, not %h from the requests %0d cycles earlier",
        $sampled(
            st_ram_en
        ),
        $sampled(
            st_expect_en
        ),
        LEAD
    );

  // Give the address of bank b for an engine stripe
  // Column stripe C finds tile row b - C. Pair stripe t takes tile row t of B_p at {p[3], t}, and
  // tile column t of B_{p-1} at {q[3], (b - t) mod 8} with q = p - 1.
  function automatic logic [3:0] engine_addr(input logic [`MGW_TAG_W-1:0] tag, input int bank);
    logic [3:0] stripe = tag[`MGW_TAG_STRIPE];
    logic [3:0] pair = tag[`MGW_TAG_PAIR];
    logic [3:0] previous = pair - 4'd1;
    if (!tag[`MGW_TAG_STAIR]) return tag[`MGW_TAG_COL] ? 4'(bank) - stripe : stripe;
    if (engine_high(tag, bank)) return {pair[3], stripe[2:0]};
    return {previous[3], 3'(bank % HALF_BANKS) - stripe[2:0]};
  endfunction

  // Check the address of every enabled RAM
  // A write-back takes the state port before egress, and egress before the engine read.
  int ch_addr_wrong;
  int st_addr_wrong;

  always_comb begin
    ch_addr_wrong = -1;
    st_addr_wrong = -1;
    for (int set = 0; set < SETS; set++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        int index;
        logic [3:0] ch_want;
        logic [3:0] st_want;
        index = set * BANKS + bank;
        ch_want = ingress_en[index] ? ch_stripe[LEAD] : engine_addr(read_tag, bank);
        st_want = write_en[index] ? engine_addr(write_tag, bank) :
            egress_en[index] ? eg_stripe[LEAD] : engine_addr(read_tag, bank);
        if (ch_ram_en[index] && ch_expect_en[index] && ch_ram_addr[index*4+:4] !== ch_want) begin
          ch_addr_wrong = index;
        end
        if (st_ram_en[index] && st_expect_en[index] && st_ram_addr[index*4+:4] !== st_want) begin
          st_addr_wrong = index;
        end
      end
    end
  end

  a_ch_address :
  assert property (@(posedge clk) disable iff (!primed) ch_addr_wrong < 0)
  else
    $error(
        "channel RAM of set %0d bank %0d at the wrong address",
        $sampled(
            ch_addr_wrong
        ) / BANKS,
        $sampled(
            ch_addr_wrong
        ) % BANKS
    );

  a_st_address :
  assert property (@(posedge clk) disable iff (!primed) st_addr_wrong < 0)
  else
    $error(
        "state RAM of set %0d bank %0d at the wrong address",
        $sampled(
            st_addr_wrong
        ) / BANKS,
        $sampled(
            st_addr_wrong
        ) % BANKS
    );

  // Leave the state store of a first-decode half to its other users
  logic [SETS*BANKS-1:0] first_half_banks;
  logic [SETS*BANKS-1:0] unforced_banks;

  always_comb begin
    first_half_banks = '0;
    unforced_banks   = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (engine_read && read_tag[`MGW_TAG_STAIR] && !engine_state_read(read_tag, bank)) begin
        first_half_banks[engine_set(read_tag, bank)*BANKS+bank] = 1'b1;
      end
      if (engine_write && write_tag[`MGW_TAG_STAIR] && write_tag[`MGW_TAG_FORCE] &&
          !engine_state_write(
              write_tag, bank
          )) begin
        unforced_banks[engine_set(write_tag, bank)*BANKS+bank] = 1'b1;
      end
    end
  end

  a_first_no_state :
  assert property (@(posedge clk) disable iff (!primed)
      (st_ram_en & first_half_banks & ~write_en & ~egress_en) == '0)
  else $error("state RAM of a first-decode half enabled by the engine read");

  // A forced failure writes only its enabled half
  a_force_half :
  assert property (@(posedge clk) disable iff (!primed)
      (st_ram_en & unforced_banks & ~read_st_en & ~egress_en) == '0)
  else $error("forced-failure write-back enabled the state RAM of its other half");

  // Hold the store idle in the first cycle after reset
  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_q |->
      !ch_wr_valid && !rd_req_valid && !eg_rd_valid && !eng_out_valid)
  else $error("frame store request in the first cycle after reset");

  // Check the early stripe of each write-back
  // The lane ends rotate the write-back by the stripe of the early tag.
  // They also take the mode and the pair parity from it.
  logic [3:0] early_stripe;
  logic [1:0] early_mode;
  wire  [3:0] early_pair = eng_out_tag_early[`MGW_TAG_PAIR];
  wire  [3:0] write_pair = eng_out_tag[`MGW_TAG_PAIR];

  always_ff @(posedge clk) begin
    early_stripe <= eng_out_tag_early[`MGW_TAG_STRIPE];
    early_mode   <= {eng_out_tag_early[`MGW_TAG_STAIR], early_pair[0]};
  end

  a_early_stripe :
  assert property (@(posedge clk) disable iff (!rst_n || !primed)
      eng_out_valid |-> eng_out_tag[`MGW_TAG_STRIPE] == early_stripe &&
      {eng_out_tag[`MGW_TAG_STAIR], write_pair[0]} == early_mode)
  else
    $error(
        "write-back of stripe %0d, early tag gave stripe %0d (or another mode or pair parity)",
        $sampled(
            eng_out_tag[`MGW_TAG_STRIPE]
        ),
        $sampled(
            early_stripe
        )
    );

  // Follow engine and egress reads to their outputs
  // A read delivers only if rst_n stays high until its data leave.
  logic [RD_STAGES:1] rd_out;
  logic [`MGW_TAG_W-1:0] rd_out_tag[1:RD_STAGES];
  logic [EG_STAGES:1] eg_out;

  always_ff @(posedge clk) begin
    rd_out        <= {rd_out[RD_STAGES-1:1] & {(RD_STAGES - 1) {rst_n}}, rd_taken};
    eg_out        <= {eg_out[EG_STAGES-1:1] & {(EG_STAGES - 1) {rst_n}}, eg_taken};
    rd_out_tag[1] <= rd_req_tag;
    for (int stage = 2; stage <= RD_STAGES; stage++) rd_out_tag[stage] <= rd_out_tag[stage-1];
  end

  a_engine_in :
  assert property (@(posedge clk) disable iff (!rst_n || !primed)
      eng_in_valid == rd_out[RD_STAGES] &&
      (!eng_in_valid || eng_in_tag == rd_out_tag[RD_STAGES]))
  else $error("engine input differs from the read request %0d cycles earlier", RD_STAGES);

  a_egress_out :
  assert property (@(posedge clk) disable iff (!rst_n || !primed)
      eg_rd_data_valid == eg_out[EG_STAGES])
  else $error("egress read data valid differs from the request %0d cycles earlier", EG_STAGES);

  // Check the lane copies of the tag
  for (genvar lane = 0; lane < `MGW_STRIPES; lane++) begin : g_lane
    a_lane_controls :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_in_valid |-> eng_in_lane[lane*`MGW_LANE_W+:`MGW_LANE_W] == eng_in_tag[`MGW_TAG_LANE])
    else $error("lane %0d controls differ from the tag", lane);
  end

  // Map lane order and bank order onto the banks
  // A store cell is numbered by bank, address and place in the tile. Product tile (R, C) sits in
  // bank (R + C) mod 16 at address R. Block j keeps tile (r, c) in bank 8 j[0] + (r + c) mod 8
  // at address 8 j[3] + r, in set j[2:1].
  function automatic int store_cell(input int bank, input int address, input int place);
    return (bank * TILE + address) * TILE * TILE + place;
  endfunction

  function automatic int product_cell(input int row, input int col);
    return
        store_cell((row / TILE + col / TILE) % BANKS, row / TILE, (row % TILE) * TILE + col % TILE);
  endfunction

  function automatic int block_cell(input int block, input int row, input int col);
    int tile_row = row / TILE;
    int tile_col = col / TILE;
    return store_cell(
        (block % 2) * HALF_BANKS + (tile_row + tile_col) % BLOCK_TILES,
        ((block / 8) % 2) * BLOCK_TILES + tile_row,
        (row % TILE) * TILE + col % TILE
    );
  endfunction

  // Lane a of row stripe R is row 16R + a and of column stripe C column 16C + a, with codeword
  // position p along it. Lane a of pair stripe t is codeword 16t + a of pair p: positions below
  // 128 run down column 16t + a of B_{p-1} and the rest along row 16t + a of B_p.
  function automatic void lane_cell(input logic [`MGW_TAG_W-1:0] tag, input int lane,
                                    input int position, output int set, output int place,
                                    output bit high);
    int stripe = int'(tag[`MGW_TAG_STRIPE]);
    int pair = int'(tag[`MGW_TAG_PAIR]);
    int block;
    high = position >= N / 2;
    if (tag[`MGW_TAG_STAIR]) begin
      block = high ? pair : (pair + 15) % 16;
      set   = (block / 2) % SETS;
      if (high) place = block_cell(block, (stripe % 8) * TILE + lane, position - N / 2);
      else place = block_cell(block, position, (stripe % 8) * TILE + lane);
    end else begin
      set = int'(tag[`MGW_TAG_SET]);
      if (tag[`MGW_TAG_COL]) place = product_cell(position, stripe * TILE + lane);
      else place = product_cell(stripe * TILE + lane, position);
    end
  endfunction

  // Word b of row a of a bank-order stripe is row a of the tile at the stripe's address in
  // bank b, in either mode.
  function automatic int bank_cell(input logic [3:0] stripe, input int row, input int bank,
                                   input int offset);
    return store_cell(bank, int'(stripe), row * TILE + offset);
  endfunction

  // Keep a model of every store
  // It follows the RAM writes, including those that land during a reset, so that every read can
  // be checked cell by cell against what was written there. Cells never written are not checked.
  logic [CH_W-1:0] ch_model[SETS][CELLS];
  logic [ST_W-1:0] st_model[SETS][CELLS];
  logic ch_known[SETS][CELLS];
  logic st_known[SETS][CELLS];
  logic model_ready;

  // Expected engine input and egress data, snapshot at the RAM read
  ch_stripe_t rd_ch_expect[LEAD+1:RD_STAGES];
  st_stripe_t rd_st_expect[LEAD+1:RD_STAGES];
  mask_t rd_ch_check[LEAD+1:RD_STAGES];
  mask_t rd_st_check[LEAD+1:RD_STAGES];
  mask_t eg_expect[LEAD+1:EG_STAGES];
  mask_t eg_check[LEAD+1:EG_STAGES];

  always_ff @(posedge clk) begin
    ch_stripe_t ch_expect;
    st_stripe_t st_expect;
    mask_t ch_mask;
    mask_t st_mask;
    mask_t h_expect;
    mask_t h_mask;
    logic [`MGW_TAG_W-1:0] tag;
    int array_cell;
    int set_index;
    bit high;

    // Snapshot the engine read
    // The state of a first-decode half is not read, so its lanes are not checked.
    tag = rd_tag[LEAD];
    ch_mask = '0;
    st_mask = '0;
    if (engine_read) begin
      for (int lane = 0; lane < TILE; lane++) begin
        for (int position = 0; position < N; position++) begin
          bit state_read;
          lane_cell(tag, lane, position, set_index, array_cell, high);
          state_read = !tag[`MGW_TAG_STAIR] ||
              !(high ? tag[`MGW_TAG_FIRST_HI] : tag[`MGW_TAG_FIRST_LO]);
          ch_expect[(lane*N+position)*CH_W+:CH_W] = ch_model[set_index][array_cell];
          st_expect[(lane*N+position)*ST_W+:ST_W] = st_model[set_index][array_cell];
          ch_mask[lane*N+position] = ch_known[set_index][array_cell];
          st_mask[lane*N+position] = st_known[set_index][array_cell] && state_read;
        end
      end
    end
    rd_ch_expect[LEAD+1] <= ch_expect;
    rd_st_expect[LEAD+1] <= st_expect;
    rd_ch_check[LEAD+1]  <= ch_mask;
    rd_st_check[LEAD+1]  <= st_mask;

    // Snapshot the egress read
    h_expect = '0;
    h_mask   = '0;
    if (egress_read) begin
      for (int row = 0; row < TILE; row++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int j = 0; j < TILE; j++) begin
            array_cell = bank_cell(eg_stripe[LEAD], row, bank, j);
            h_expect[(row*BANKS+bank)*TILE+j] = st_model[egress_read_set][array_cell][`MGW_ST_H];
            h_mask[(row*BANKS+bank)*TILE+j] = st_known[egress_read_set][array_cell] &&
                half_user(eg_mode[LEAD], bank);
          end
        end
      end
    end
    eg_expect[LEAD+1] <= h_expect;
    eg_check[LEAD+1]  <= h_mask;

    for (int stage = LEAD + 2; stage <= RD_STAGES; stage++) begin
      rd_ch_expect[stage] <= rd_ch_expect[stage-1];
      rd_st_expect[stage] <= rd_st_expect[stage-1];
      rd_ch_check[stage]  <= rd_ch_check[stage-1];
      rd_st_check[stage]  <= rd_st_check[stage-1];
    end
    for (int stage = LEAD + 2; stage <= EG_STAGES; stage++) begin
      eg_expect[stage] <= eg_expect[stage-1];
      eg_check[stage]  <= eg_check[stage-1];
    end

    // Forget the stores at the first edge
    model_ready <= 1'b1;
    if (model_ready !== 1'b1) begin
      for (int s = 0; s < SETS; s++) begin
        for (int c = 0; c < CELLS; c++) begin
          ch_known[s][c] <= 1'b0;
          st_known[s][c] <= 1'b0;
        end
      end
    end

    // Write the ingress stripe
    if (ch_write) begin
      for (int row = 0; row < TILE; row++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (!half_user(ch_mode[LEAD], bank)) continue;
          for (int j = 0; j < TILE; j++) begin
            array_cell = bank_cell(ch_stripe[LEAD], row, bank, j);
            ch_model[ch_write_set][array_cell] <= ch_data[((row*BANKS+bank)*TILE+j)*CH_W+:CH_W];
            ch_known[ch_write_set][array_cell] <= 1'b1;
          end
        end
      end
    end

    // Write the write-back
    tag = wb_tag[LEAD];
    if (engine_write) begin
      for (int lane = 0; lane < TILE; lane++) begin
        for (int position = 0; position < N; position++) begin
          lane_cell(tag, lane, position, set_index, array_cell, high);
          if (tag[`MGW_TAG_STAIR] && !(high ? tag[`MGW_TAG_WE_HI] : tag[`MGW_TAG_WE_LO])) continue;
          st_model[set_index][array_cell] <= wb_data[LEAD][(lane*N+position)*ST_W+:ST_W];
          st_known[set_index][array_cell] <= 1'b1;
        end
      end
    end
  end

  // Compare the read data cell by cell
  function automatic int ch_mismatch(input ch_stripe_t data, input ch_stripe_t wanted,
                                     input mask_t check);
    for (int i = 0; i < STRIPE_CELLS; i++) begin
      if (check[i] && data[i*CH_W+:CH_W] !== wanted[i*CH_W+:CH_W]) return i;
    end
    return -1;
  endfunction

  function automatic int st_mismatch(input st_stripe_t data, input st_stripe_t wanted,
                                     input mask_t check);
    for (int i = 0; i < STRIPE_CELLS; i++) begin
      if (check[i] && data[i*ST_W+:ST_W] !== wanted[i*ST_W+:ST_W]) return i;
    end
    return -1;
  endfunction

  function automatic int h_mismatch(input mask_t data, input mask_t wanted, input mask_t check);
    for (int i = 0; i < STRIPE_CELLS; i++) begin
      if (check[i] && data[i] !== wanted[i]) return i;
    end
    return -1;
  endfunction

  int ch_wrong;
  int st_wrong;
  int h_wrong;

  always_comb begin
    ch_wrong = -1;
    st_wrong = -1;
    h_wrong  = -1;
    if (eng_in_valid) begin
      ch_wrong = ch_mismatch(eng_in_ch, rd_ch_expect[RD_STAGES], rd_ch_check[RD_STAGES]);
      st_wrong = st_mismatch(eng_in_st, rd_st_expect[RD_STAGES], rd_st_check[RD_STAGES]);
    end
    if (eg_rd_data_valid) begin
      h_wrong = h_mismatch(eg_rd_h, eg_expect[EG_STAGES], eg_check[EG_STAGES]);
    end
  end

  a_engine_ch_map :
  assert property (@(posedge clk) disable iff (!rst_n || !primed) ch_wrong < 0)
  else
    $error(
        "engine read of tag %h: lane %0d position %0d has the wrong channel value",
        $sampled(
            eng_in_tag
        ),
        $sampled(
            ch_wrong
        ) / N,
        $sampled(
            ch_wrong
        ) % N
    );

  a_engine_st_map :
  assert property (@(posedge clk) disable iff (!rst_n || !primed) st_wrong < 0)
  else
    $error(
        "engine read of tag %h: lane %0d position %0d has the wrong state",
        $sampled(
            eng_in_tag
        ),
        $sampled(
            st_wrong
        ) / N,
        $sampled(
            st_wrong
        ) % N
    );

  a_egress_map :
  assert property (@(posedge clk) disable iff (!rst_n || !primed) h_wrong < 0)
  else
    $error(
        "egress read: row %0d word %0d cell %0d has the wrong decision",
        $sampled(
            h_wrong
        ) / N,
        ($sampled(
            h_wrong
        ) % N) / TILE,
        $sampled(
            h_wrong
        ) % TILE
    );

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
  // Each antecedent samples rst_n, because the edge that last samples it low releases it and
  // the attempt started there is not disabled.
  a_ring_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_start && !fill_abort |=> fill_set == $past(
      fill_set
  ) + 1'b1)
  else $error("fill_start did not advance the ring from set %0d", $past(fill_set));

  a_ring_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && fill_abort && !fill_start |=> fill_set == $past(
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

bind mgw_fbuf mgw_fbuf_chk #(
    .HARD(HARD)
) u_fbuf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ch_wr_valid      (ch_wr_valid),
    .ch_wr_set        (ch_wr_set),
    .ch_wr_stripe     (ch_wr_stripe),
    .ch_wr_stair      (ch_wr_stair),
    .ch_wr_half       (ch_wr_half),
    .ch_wr_data       (ch_wr_data),
    .rd_req_valid     (rd_req_valid),
    .rd_req_tag       (rd_req_tag),
    .eng_in_valid     (eng_in_valid),
    .eng_in_tag       (eng_in_tag),
    .eng_in_lane      (eng_in_lane),
    .eng_in_ch        (eng_in_ch),
    .eng_in_st        (eng_in_st),
    .eng_out_valid    (eng_out_valid),
    .eng_out_tag      (eng_out_tag),
    .eng_out_tag_early(eng_out_tag_early),
    .eng_out_st       (eng_out_st),
    .eg_rd_valid      (eg_rd_valid),
    .eg_rd_set        (eg_rd_set),
    .eg_rd_stripe     (eg_rd_stripe),
    .eg_rd_stair      (eg_rd_stair),
    .eg_rd_half       (eg_rd_half),
    .eg_rd_data_valid (eg_rd_data_valid),
    .eg_rd_h          (eg_rd_h),
    .ch_ram_en        (ch_ram_en),
    .st_ram_en        (st_ram_en),
    .ch_ram_addr      (ch_ram_addr),
    .st_ram_addr      (st_ram_addr),
    .fill_start       (fill_start),
    .fill_abort       (fill_abort),
    .fill_set         (fill_set),
    .fill_free        (fill_free),
    .dec_start        (dec_start),
    .dec_start_set    (dec_start_set),
    .dec_drop         (dec_drop),
    .dec_drop_set     (dec_drop_set),
    .st_busy          (st_busy),
    .eg_launch        (eg_launch),
    .eg_launch_set    (eg_launch_set),
    .eg_drain         (eg_drain),
    .eg_drain_set     (eg_drain_set),
    .occupied         (u_alloc.occupied_reg)
);
