// Frame store bench for one build

`include "mgw_defs.vh"

module tb_fbuf_env #(
    parameter int HARD = 0
) (
    output bit done
);

  localparam int CH_W = `MGW_CH_W(HARD);
  localparam int ST_W = `MGW_ST_W(HARD);
  localparam int N = `MGW_N;
  localparam int SETS = `MGW_SETS;
  localparam int BANKS = `MGW_BANKS;
  localparam int STRIPES = `MGW_STRIPES;
  localparam int LANES = 16;
  localparam int TILE = 16;
  localparam int LEAD = `MGW_FB_REQ_LEAD;
  localparam int CH_STRIPE_W = LANES * N * CH_W;
  localparam int ST_STRIPE_W = LANES * N * ST_W;
  localparam int H_STRIPE_W = LANES * N;
  localparam int TAG_W = `MGW_TAG_W;
  localparam int LANE_W = `MGW_LANE_W;
  localparam int READ_TO_WRITE = `MGW_FB_RD_LAT + `MGW_LANE_LAT + `MGW_FB_WR_LAT;
  localparam int FRAMES = 8;
  localparam int HALVES = 8;
  localparam string BUILD = HARD ? "hard" : "soft";
  localparam int GROUPS = 2 * SETS;
  localparam int HALF_BANKS = BANKS / 2;
  localparam int BLOCKS = 16;
  localparam int PAIR_STRIPES = `MGW_SC_TILES;
  localparam int BLOCK_TILES = `MGW_SC_TILES;

  typedef logic [CH_STRIPE_W-1:0] ch_stripe_t;
  typedef logic [ST_STRIPE_W-1:0] st_stripe_t;
  typedef logic [H_STRIPE_W-1:0] h_stripe_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SETS*BANKS-1:0] enable_t;
  typedef bit [GROUPS-1:0] groups_t;

  typedef enum int {
    INGRESS,
    ENGINE_READ,
    WRITE_BACK,
    EGRESS_READ
  } user_e;

  typedef struct {
    user_e      user;
    int         ram_cycle;
    int         set;
    bit         column;
    int         stripe;
    bit         stair;
    int         half;
    tag_t       tag;
    ch_stripe_t ch;
    st_stripe_t st;
  } access_t;

  typedef struct {
    int         due;
    tag_t       tag;
    ch_stripe_t ch;
    ch_stripe_t ch_mask;
    st_stripe_t st;
    st_stripe_t st_mask;
  } engine_expect_t;

  typedef struct {
    int        due;
    int        set;
    int        stripe;
    bit        stair;
    int        half;
    h_stripe_t h;
    h_stripe_t mask;
  } egress_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ch_wr_valid;
  logic [`MGW_SET_W-1:0] ch_wr_set;
  logic [3:0] ch_wr_stripe;
  logic ch_wr_stair;
  logic ch_wr_half;
  ch_stripe_t ch_wr_data;
  logic rd_req_valid;
  tag_t rd_req_tag;
  logic eng_in_valid;
  tag_t eng_in_tag;
  logic [STRIPES*LANE_W-1:0] eng_in_lane;
  ch_stripe_t eng_in_ch;
  st_stripe_t eng_in_st;
  logic eng_out_valid;
  tag_t eng_out_tag;
  tag_t eng_out_tag_early;
  st_stripe_t eng_out_st;
  logic eg_rd_valid;
  logic [`MGW_SET_W-1:0] eg_rd_set;
  logic [3:0] eg_rd_stripe;
  logic eg_rd_stair;
  logic eg_rd_half;
  logic eg_rd_data_valid;
  h_stripe_t eg_rd_h;
  logic fill_start;
  logic fill_abort;
  logic [`MGW_SET_W-1:0] fill_set;
  logic fill_free;
  logic dec_start;
  logic [`MGW_SET_W-1:0] dec_start_set;
  logic dec_drop;
  logic [`MGW_SET_W-1:0] dec_drop_set;
  logic [SETS-1:0] st_busy;
  logic eg_launch;
  logic [`MGW_SET_W-1:0] eg_launch_set;
  logic eg_drain;
  logic [`MGW_SET_W-1:0] eg_drain_set;

  // Array model, one word of 16 by 16 cells per bank address
  logic [CH_W-1:0] ch_ram[SETS][BANKS][TILE][TILE*TILE];
  logic [ST_W-1:0] st_ram[SETS][BANKS][TILE][TILE*TILE];
  bit ch_known[SETS][BANKS][TILE][TILE*TILE];
  bit st_known[SETS][BANKS][TILE][TILE*TILE];

  // Allocator model
  int alloc_ptr;
  bit [SETS-1:0] alloc_occupied;
  bit [SETS-1:0] alloc_busy;

  access_t pending[$];
  engine_expect_t engine_queue[$];
  egress_expect_t egress_queue[$];
  enable_t ch_enable[int];
  enable_t st_enable[int];
  groups_t ch_claim[int];
  groups_t st_claim[int];

  int cycle = 0;
  int check_from = 1 << 30;
  int output_check_from = 1 << 30;
  int engine_checks = 0;
  int egress_checks = 0;
  int enable_checks = 0;
  int alloc_checks = 0;
  int resets = 0;
  int stair_reads = 0;
  int stair_writes = 0;
  int stair_ingress_count = 0;
  int stair_egress_count = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  mgw_fbuf #(
      .HARD(HARD)
  ) u_dut (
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
      .eg_drain_set     (eg_drain_set)
  );

  // Find the bank, address and tile position of a cell
  function automatic void locate(input int row, input int col, output int bank, output int address,
                                 output int place);
    bank = (row / TILE + col / TILE) % BANKS;
    address = row / TILE;
    place = (row % TILE) * TILE + col % TILE;
  endfunction

  // Find the bank, address and tile position of cell (x, y) of block j
  // Block j keeps tile (r, c) in set j[2:1], bank 8 j[0] + (r + c) mod 8, address 8 j[3] + r.
  function automatic void block_locate(input int block, input int x, input int y, output int set,
                                       output int bank, output int address, output int place);
    int r = x / TILE;
    int c = y / TILE;
    set = (block / 2) % SETS;
    bank = (block % 2) * HALF_BANKS + (r + c) % BLOCK_TILES;
    address = ((block / 8) % 2) * BLOCK_TILES + r;
    place = (x % TILE) * TILE + y % TILE;
  endfunction

  function automatic int block_group(input int block);
    return ((block / 2) % SETS) * 2 + block % 2;
  endfunction

  // Place lane a, position p of a pair stripe
  // Codeword 16t + a of pair p reads column 16t + a of B_{p-1} for positions 0 to 127 and row
  // 16t + a of B_p for the rest.
  function automatic void pair_locate(input int pair, input int stripe, input int lane,
                                      input int position, output int set, output int bank,
                                      output int address, output int place, output bit high);
    high = position >= N / 2;
    if (high) begin
      block_locate(pair, stripe * TILE + lane, position - N / 2, set, bank, address, place);
    end else begin
      block_locate((pair + BLOCKS - 1) % BLOCKS, position, stripe * TILE + lane, set, bank, address,
                   place);
    end
  endfunction

  // Place row a, word b, bit j of a block's tile row
  // Word b is tile column (b - r) mod 8 of tile row r, for the banks of the block's half.
  function automatic void tile_row_locate(input int set, input int half, input int stripe,
                                          input int a, input int b, input int j, output int s,
                                          output int bank, output int address, output int place);
    int block = (stripe / BLOCK_TILES) * 8 + set * 2 + half;
    int r = stripe % BLOCK_TILES;
    int c = (b % HALF_BANKS - r + BLOCK_TILES) % BLOCK_TILES;
    block_locate(block, r * TILE + a, c * TILE + j, s, bank, address, place);
  endfunction

  // Cell at lane a, position p of an engine stripe
  function automatic void lane_cell(input bit column, input int stripe, input int lane,
                                    input int position, output int row, output int col);
    if (column) begin
      row = position;
      col = stripe * LANES + lane;
    end else begin
      row = stripe * LANES + lane;
      col = position;
    end
  endfunction

  // Cell at row a, word b, bit j of a bank-order stripe
  function automatic int bank_order_index(input int a, input int b, input int j);
    return (a * BANKS + b) * TILE + j;
  endfunction

  function automatic void bank_order_cell(input int stripe, input int a, input int b, input int j,
                                          output int row, output int col);
    row = stripe * TILE + a;
    col = TILE * ((b - stripe + BANKS) % BANKS) + j;
  endfunction

  function automatic void ch_write_cell(input int set, input int row, input int col,
                                        input logic [CH_W-1:0] value);
    int bank, address, place;
    locate(row, col, bank, address, place);
    ch_ram[set][bank][address][place]   = value;
    ch_known[set][bank][address][place] = 1'b1;
  endfunction

  function automatic void st_write_cell(input int set, input int row, input int col,
                                        input logic [ST_W-1:0] value);
    int bank, address, place;
    locate(row, col, bank, address, place);
    st_ram[set][bank][address][place]   = value;
    st_known[set][bank][address][place] = 1'b1;
  endfunction

  function automatic void ch_read_cell(input int set, input int row, input int col,
                                       output logic [CH_W-1:0] value, output bit known);
    int bank, address, place;
    locate(row, col, bank, address, place);
    value = ch_ram[set][bank][address][place];
    known = ch_known[set][bank][address][place];
  endfunction

  function automatic void st_read_cell(input int set, input int row, input int col,
                                       output logic [ST_W-1:0] value, output bit known);
    int bank, address, place;
    locate(row, col, bank, address, place);
    value = st_ram[set][bank][address][place];
    known = st_known[set][bank][address][place];
  endfunction

  function automatic void forget_all();
    foreach (ch_known[s, b, a, c]) begin
      ch_known[s][b][a][c] = 1'b0;
      st_known[s][b][a][c] = 1'b0;
    end
  endfunction

  function automatic ch_stripe_t random_ch();
    ch_stripe_t value;
    for (int w = 0; w < CH_STRIPE_W / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic st_stripe_t random_st();
    st_stripe_t value;
    for (int w = 0; w < ST_STRIPE_W / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic tag_t random_tag(input int set, input bit column, input int stripe);
    tag_t tag;
    tag = $urandom();
    tag[`MGW_TAG_SET] = set[`MGW_SET_W-1:0];
    tag[`MGW_TAG_COL] = column;
    tag[`MGW_TAG_STRIPE] = stripe[3:0];
    tag[`MGW_TAG_STAIR] = 1'b0;
    return tag;
  endfunction

  // Staircase tag with random lane controls and random product fields
  function automatic tag_t pair_tag(input int pair, input int stripe, input bit first_lo,
                                    input bit first_hi, input bit we_lo, input bit we_hi,
                                    input bit force_fail);
    tag_t tag;
    tag = {$urandom(), $urandom()};
    tag[`MGW_TAG_STAIR] = 1'b1;
    tag[`MGW_TAG_PAIR] = pair[3:0];
    tag[`MGW_TAG_STRIPE] = {1'b0, stripe[2:0]};
    tag[`MGW_TAG_FIRST_LO] = first_lo;
    tag[`MGW_TAG_FIRST_HI] = first_hi;
    tag[`MGW_TAG_WE_LO] = we_lo;
    tag[`MGW_TAG_WE_HI] = we_hi;
    tag[`MGW_TAG_FORCE] = force_fail;
    return tag;
  endfunction

  // Idle every request, with random payloads that the frame store must ignore
  task automatic idle_inputs();
    ch_wr_valid = 1'b0;
    ch_wr_set = $urandom();
    ch_wr_stripe = $urandom();
    ch_wr_stair = $urandom();
    ch_wr_half = $urandom();
    ch_wr_data = random_ch();
    rd_req_valid = 1'b0;
    rd_req_tag = $urandom();
    eng_out_valid = 1'b0;
    eng_out_tag = $urandom();
    eng_out_tag_early = $urandom();
    eng_out_st = random_st();
    eg_rd_valid = 1'b0;
    eg_rd_set = $urandom();
    eg_rd_stripe = $urandom();
    eg_rd_stair = $urandom();
    eg_rd_half = $urandom();
    fill_start = 1'b0;
    fill_abort = 1'b0;
    dec_start = 1'b0;
    dec_start_set = '0;
    dec_drop = 1'b0;
    dec_drop_set = '0;
    eg_launch = 1'b0;
    eg_launch_set = '0;
    eg_drain = 1'b0;
    eg_drain_set = '0;
  endtask

  // Resolve the reads and land the writes of a finished RAM cycle
  // Reads take the array before the writes of their own cycle, which touch other stores only.
  task automatic finish_ram_cycle(input int ram_cycle);
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].ram_cycle != ram_cycle) continue;
      if (pending[i].user == ENGINE_READ) resolve_engine(pending[i]);
      if (pending[i].user == EGRESS_READ) resolve_egress(pending[i]);
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].ram_cycle != ram_cycle) continue;
      if (pending[i].user == INGRESS) land_ingress(pending[i]);
      if (pending[i].user == WRITE_BACK) land_write_back(pending[i]);
    end
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].ram_cycle <= ram_cycle) pending.delete(i);
    end
    ch_claim.delete(ram_cycle);
    st_claim.delete(ram_cycle);
  endtask

  task automatic resolve_engine(input access_t access);
    engine_expect_t expect_read;
    expect_read.due = access.ram_cycle + `MGW_FB_RD_LAT;
    expect_read.tag = access.tag;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int position = 0; position < N; position++) begin
        int row, col;
        logic [CH_W-1:0] ch;
        logic [ST_W-1:0] st;
        bit ch_ok, st_ok;
        int index = lane * N + position;
        if (access.stair) begin
          int set, bank, address, place;
          bit   high;
          tag_t tag = access.tag;
          pair_locate(int'(tag[`MGW_TAG_PAIR]), access.stripe, lane, position, set, bank, address,
                      place, high);
          ch = ch_ram[set][bank][address][place];
          ch_ok = ch_known[set][bank][address][place];
          st = st_ram[set][bank][address][place];
          st_ok = st_known[set][bank][address][place] &&
              !(high ? tag[`MGW_TAG_FIRST_HI] : tag[`MGW_TAG_FIRST_LO]);
        end else begin
          lane_cell(access.column, access.stripe, lane, position, row, col);
          ch_read_cell(access.set, row, col, ch, ch_ok);
          st_read_cell(access.set, row, col, st, st_ok);
        end
        expect_read.ch[index*CH_W+:CH_W] = ch;
        expect_read.ch_mask[index*CH_W+:CH_W] = {CH_W{ch_ok}};
        expect_read.st[index*ST_W+:ST_W] = st;
        expect_read.st_mask[index*ST_W+:ST_W] = {ST_W{st_ok}};
      end
    end
    engine_queue.push_back(expect_read);
  endtask

  task automatic resolve_egress(input access_t access);
    egress_expect_t expect_read;
    expect_read.due = access.ram_cycle + `MGW_EG_RD_LAT - LEAD;
    expect_read.set = access.set;
    expect_read.stripe = access.stripe;
    expect_read.stair = access.stair;
    expect_read.half = access.half;
    for (int a = 0; a < TILE; a++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < TILE; j++) begin
          int row, col;
          logic [ST_W-1:0] st;
          bit known;
          if (access.stair) begin
            int set, bank, address, place;
            tile_row_locate(access.set, access.half, access.stripe, a, b, j, set, bank, address,
                            place);
            st = st_ram[set][bank][address][place];
            known = st_known[set][bank][address][place] && b / HALF_BANKS == access.half;
          end else begin
            bank_order_cell(access.stripe, a, b, j, row, col);
            st_read_cell(access.set, row, col, st, known);
          end
          expect_read.h[bank_order_index(a, b, j)] = st[`MGW_ST_H];
          expect_read.mask[bank_order_index(a, b, j)] = known;
        end
      end
    end
    egress_queue.push_back(expect_read);
  endtask

  task automatic land_ingress(input access_t access);
    for (int a = 0; a < TILE; a++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < TILE; j++) begin
          int row, col;
          logic [CH_W-1:0] value = access.ch[bank_order_index(a, b, j)*CH_W+:CH_W];
          if (access.stair) begin
            int set, bank, address, place;
            if (b / HALF_BANKS != access.half) continue;
            tile_row_locate(access.set, access.half, access.stripe, a, b, j, set, bank, address,
                            place);
            ch_ram[set][bank][address][place]   = value;
            ch_known[set][bank][address][place] = 1'b1;
          end else begin
            bank_order_cell(access.stripe, a, b, j, row, col);
            ch_write_cell(access.set, row, col, value);
          end
        end
      end
    end
  endtask

  task automatic land_write_back(input access_t access);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int position = 0; position < N; position++) begin
        int row, col;
        logic [ST_W-1:0] value = access.st[(lane*N+position)*ST_W+:ST_W];
        if (access.stair) begin
          int set, bank, address, place;
          bit   high;
          tag_t tag = access.tag;
          pair_locate(int'(tag[`MGW_TAG_PAIR]), access.stripe, lane, position, set, bank, address,
                      place, high);
          if (!(high ? tag[`MGW_TAG_WE_HI] : tag[`MGW_TAG_WE_LO])) continue;
          st_ram[set][bank][address][place]   = value;
          st_known[set][bank][address][place] = 1'b1;
        end else begin
          lane_cell(access.column, access.stripe, lane, position, row, col);
          st_write_cell(access.set, row, col, value);
        end
      end
    end
  endtask

  // Advance one cycle
  // The ingress data follow their request by one cycle and a write-back follows its early tag by
  // one cycle. Every other payload is random.
  task automatic tick();
    @(posedge clk);
    #1;
    idle_inputs();
    foreach (pending[i]) begin
      if (pending[i].user == INGRESS && pending[i].ram_cycle == cycle + 1) begin
        ch_wr_data = pending[i].ch;
      end
      if (pending[i].user == WRITE_BACK && pending[i].ram_cycle == cycle + LEAD) begin
        eng_out_valid = 1'b1;
        eng_out_tag   = pending[i].tag;
        eng_out_st    = pending[i].st;
      end
    end
    finish_ram_cycle(cycle - 1);
  endtask

  // Claim stores of whole groups for the RAM cycle of a request, refusing a second user
  // A group is the eight banks of one set's half. Product requests take both groups of a set.
  function automatic groups_t set_groups(input int set);
    groups_t groups = '0;
    groups[2*set]   = 1'b1;
    groups[2*set+1] = 1'b1;
    return groups;
  endfunction

  function automatic bit groups_free(input groups_t channel, input groups_t state,
                                     input int ram_cycle);
    if (ch_claim.exists(ram_cycle) && (ch_claim[ram_cycle] & channel) != '0) return 1'b0;
    if (st_claim.exists(ram_cycle) && (st_claim[ram_cycle] & state) != '0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit store_free(input bit channel, input bit state, input int set,
                                    input int ram_cycle);
    return groups_free(channel ? set_groups(set) : '0, state ? set_groups(set) : '0, ram_cycle);
  endfunction

  task automatic claim_groups(input groups_t channel, input groups_t state, input int ram_cycle);
    if (!ch_claim.exists(ram_cycle)) ch_claim[ram_cycle] = '0;
    if (!st_claim.exists(ram_cycle)) st_claim[ram_cycle] = '0;
    if (!ch_enable.exists(ram_cycle)) ch_enable[ram_cycle] = '0;
    if (!st_enable.exists(ram_cycle)) st_enable[ram_cycle] = '0;
    if (!groups_free(channel, state, ram_cycle)) begin
      $fatal(1, "%s cycle %0d: stimulus gives groups %b / %b a second user in RAM cycle %0d",
             BUILD, cycle, channel, state, ram_cycle);
    end
    ch_claim[ram_cycle] |= channel;
    st_claim[ram_cycle] |= state;
    for (int group = 0; group < GROUPS; group++) begin
      int low = (group / 2) * BANKS + (group % 2) * HALF_BANKS;
      if (channel[group]) ch_enable[ram_cycle][low+:HALF_BANKS] = '1;
      if (state[group]) st_enable[ram_cycle][low+:HALF_BANKS] = '1;
    end
  endtask

  task automatic claim(input bit channel, input bit state, input int set, input int ram_cycle);
    claim_groups(channel ? set_groups(set) : '0, state ? set_groups(set) : '0, ram_cycle);
  endtask

  // Draw a set whose stores are free in a RAM cycle, or -1
  function automatic int free_set(input bit channel, input bit state, input int ram_cycle);
    int sets[$];
    for (int set = 0; set < SETS; set++) begin
      if (store_free(channel, state, set, ram_cycle)) sets.push_back(set);
    end
    if (sets.size() == 0) return -1;
    sets.shuffle();
    return sets[0];
  endfunction

  // Request an ingress write of one row stripe
  task automatic ingress_write(input int set, input int stripe);
    access_t access;
    access.user = INGRESS;
    access.ram_cycle = cycle + LEAD;
    access.set = set;
    access.column = 1'b0;
    access.stripe = stripe;
    access.stair = 1'b0;
    access.ch = random_ch();
    claim(1'b1, 1'b0, set, access.ram_cycle);
    ch_wr_valid = 1'b1;
    ch_wr_set = set[`MGW_SET_W-1:0];
    ch_wr_stripe = stripe[3:0];
    ch_wr_stair = 1'b0;
    pending.push_back(access);
  endtask

  // Request an engine read of a row or column stripe
  task automatic engine_read(input int set, input bit column, input int stripe);
    access_t access;
    access.user = ENGINE_READ;
    access.ram_cycle = cycle + LEAD;
    access.set = set;
    access.column = column;
    access.stripe = stripe;
    access.stair = 1'b0;
    access.tag = random_tag(set, column, stripe);
    claim(1'b1, 1'b1, set, access.ram_cycle);
    rd_req_valid = 1'b1;
    rd_req_tag   = access.tag;
    pending.push_back(access);
  endtask

  // Give the early tag of a write-back, which follows in the next cycle
  task automatic engine_write(input int set, input bit column, input int stripe);
    access_t access;
    access.user = WRITE_BACK;
    access.ram_cycle = cycle + 1 + LEAD;
    access.set = set;
    access.column = column;
    access.stripe = stripe;
    access.stair = 1'b0;
    access.tag = random_tag(set, column, stripe);
    access.st = random_st();
    claim(1'b0, 1'b1, set, access.ram_cycle);
    eng_out_tag_early = access.tag;
    pending.push_back(access);
  endtask

  // Request an egress read of a row stripe
  task automatic egress_read(input int set, input int stripe);
    access_t access;
    access.user = EGRESS_READ;
    access.ram_cycle = cycle + LEAD;
    access.set = set;
    access.column = 1'b0;
    access.stripe = stripe;
    access.stair = 1'b0;
    claim(1'b0, 1'b1, set, access.ram_cycle);
    eg_rd_valid = 1'b1;
    eg_rd_set = set[`MGW_SET_W-1:0];
    eg_rd_stripe = stripe[3:0];
    eg_rd_stair = 1'b0;
    pending.push_back(access);
  endtask

  // Request a staircase ingress write of one tile row of block j
  task automatic stair_ingress(input int block, input int tile_row);
    access_t access;
    groups_t groups = '0;
    access.user = INGRESS;
    access.ram_cycle = cycle + LEAD;
    access.set = (block / 2) % SETS;
    access.half = block % 2;
    access.column = 1'b0;
    access.stripe = ((block / 8) % 2) * BLOCK_TILES + tile_row;
    access.stair = 1'b1;
    access.ch = random_ch();
    groups[block_group(block)] = 1'b1;
    claim_groups(groups, '0, access.ram_cycle);
    ch_wr_valid = 1'b1;
    ch_wr_set = access.set[`MGW_SET_W-1:0];
    ch_wr_stripe = access.stripe[3:0];
    ch_wr_stair = 1'b1;
    ch_wr_half = access.half[0];
    stair_ingress_count++;
    pending.push_back(access);
  endtask

  // Groups of the two blocks of pair p
  function automatic groups_t pair_groups(input int pair, input bit low, input bit high);
    groups_t groups = '0;
    if (high) groups[block_group(pair)] = 1'b1;
    if (low) groups[block_group((pair+BLOCKS-1)%BLOCKS)] = 1'b1;
    return groups;
  endfunction

  // Request an engine read of pair stripe t
  task automatic stair_read(input int pair, input int stripe, input bit first_lo,
                            input bit first_hi, input bit force_fail);
    access_t access;
    access.user = ENGINE_READ;
    access.ram_cycle = cycle + LEAD;
    access.stripe = stripe;
    access.stair = 1'b1;
    access.tag = pair_tag(pair, stripe, first_lo, first_hi, $urandom(), $urandom(), force_fail);
    claim_groups(pair_groups(pair, 1'b1, 1'b1), pair_groups(pair, !first_lo, !first_hi),
                 access.ram_cycle);
    rd_req_valid = 1'b1;
    rd_req_tag   = access.tag;
    stair_reads++;
    pending.push_back(access);
  endtask

  // Give the early tag of a pair stripe's write-back
  task automatic stair_write(input int pair, input int stripe, input bit we_lo, input bit we_hi,
                             input bit force_fail);
    access_t access;
    access.user = WRITE_BACK;
    access.ram_cycle = cycle + 1 + LEAD;
    access.stripe = stripe;
    access.stair = 1'b1;
    access.tag = pair_tag(pair, stripe, $urandom(), $urandom(), we_lo, we_hi, force_fail);
    access.st = random_st();
    claim_groups('0, pair_groups(pair, we_lo, we_hi), access.ram_cycle);
    eng_out_tag_early = access.tag;
    stair_writes++;
    pending.push_back(access);
  endtask

  // Request an egress read of one tile row of block j
  task automatic stair_egress(input int block, input int tile_row);
    access_t access;
    groups_t groups = '0;
    access.user = EGRESS_READ;
    access.ram_cycle = cycle + LEAD;
    access.set = (block / 2) % SETS;
    access.half = block % 2;
    access.column = 1'b0;
    access.stripe = ((block / 8) % 2) * BLOCK_TILES + tile_row;
    access.stair = 1'b1;
    groups[block_group(block)] = 1'b1;
    claim_groups('0, groups, access.ram_cycle);
    eg_rd_valid = 1'b1;
    eg_rd_set = access.set[`MGW_SET_W-1:0];
    eg_rd_stripe = access.stripe[3:0];
    eg_rd_stair = 1'b1;
    eg_rd_half = access.half[0];
    stair_egress_count++;
    pending.push_back(access);
  endtask

  // Report the first place of a stripe that differs
  function automatic string first_lane_miss(input logic [CH_STRIPE_W-1:0] seen,
                                            input logic [CH_STRIPE_W-1:0] expected,
                                            input logic [CH_STRIPE_W-1:0] mask, input int width);
    for (int index = 0; index < LANES * N; index++) begin
      logic [3:0] got, want, care;
      got  = 4'(seen[index*width+:4] & ((1 << width) - 1));
      want = 4'(expected[index*width+:4] & ((1 << width) - 1));
      care = 4'(mask[index*width+:4] & ((1 << width) - 1));
      if ((got & care) !== (want & care)) begin
        return $sformatf("lane %0d position %0d: %h, expected %h", index / N, index % N, got, want);
      end
    end
    return "no cell differs";
  endfunction

  function automatic string first_bank_miss(input h_stripe_t seen, input h_stripe_t expected,
                                            input h_stripe_t mask, input int stripe);
    for (int a = 0; a < TILE; a++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int j = 0; j < TILE; j++) begin
          int index = bank_order_index(a, b, j);
          int row, col;
          if (mask[index] && seen[index] !== expected[index]) begin
            bank_order_cell(stripe, a, b, j, row, col);
            return $sformatf(
                "row %0d word %0d bit %0d (cell %0d, %0d): %b, expected %b",
                a,
                b,
                j,
                row,
                col,
                seen[index],
                expected[index]
            );
          end
        end
      end
    end
    return "no cell differs";
  endfunction

  function automatic string read_name(input tag_t tag);
    if (tag[`MGW_TAG_STAIR]) begin
      return $sformatf(
          "%s cycle %0d: pair %0d stripe %0d first %b%b",
          BUILD,
          cycle,
          tag[`MGW_TAG_PAIR],
          tag[`MGW_TAG_STRIPE],
          tag[`MGW_TAG_FIRST_HI],
          tag[`MGW_TAG_FIRST_LO]
      );
    end
    return $sformatf(
        "%s cycle %0d: set %0d %s stripe %0d",
        BUILD,
        cycle,
        tag[`MGW_TAG_SET],
        tag[`MGW_TAG_COL] ? "column" : "row",
        tag[`MGW_TAG_STRIPE]
    );
  endfunction

  // Check the read ports and the RAM enables
  always @(negedge clk) begin
    if (cycle >= output_check_from) begin
      if (engine_queue.size() > 0 && engine_queue[0].due == cycle) begin
        automatic engine_expect_t e = engine_queue.pop_front();
        automatic string what = read_name(e.tag);
        if (eng_in_valid !== 1'b1) $fatal(1, "%s: eng_in_valid low", what);
        if (eng_in_tag !== e.tag) begin
          $fatal(1, "%s: eng_in_tag %h, expected %h", what, eng_in_tag, e.tag);
        end
        if (eng_in_lane !== {STRIPES{e.tag[`MGW_TAG_LANE]}}) begin
          $fatal(1, "%s: eng_in_lane %h, expected 16 copies of %h", what, eng_in_lane,
                 e.tag[`MGW_TAG_LANE]);
        end
        if ((eng_in_ch & e.ch_mask) !== (e.ch & e.ch_mask)) begin
          $fatal(1, "%s: eng_in_ch differs at %s", what, first_lane_miss(eng_in_ch, e.ch,
                                                                         e.ch_mask, CH_W));
        end
        if ((eng_in_st & e.st_mask) !== (e.st & e.st_mask)) begin
          $fatal(1, "%s: eng_in_st differs at %s", what, first_lane_miss(
                 CH_STRIPE_W'(eng_in_st), CH_STRIPE_W'(e.st), CH_STRIPE_W'(e.st_mask), ST_W));
        end
        engine_checks++;
      end else if (eng_in_valid !== 1'b0) begin
        $fatal(1, "%s cycle %0d: eng_in_valid %b with no read due", BUILD, cycle, eng_in_valid);
      end

      if (egress_queue.size() > 0 && egress_queue[0].due == cycle) begin
        automatic egress_expect_t e = egress_queue.pop_front();
        if (eg_rd_data_valid !== 1'b1) begin
          $fatal(1, "%s cycle %0d: eg_rd_data_valid low for set %0d stripe %0d", BUILD, cycle,
                 e.set, e.stripe);
        end
        if ((eg_rd_h & e.mask) !== (e.h & e.mask)) begin
          $fatal(
              1,
              "%s cycle %0d: eg_rd_h of set %0d stripe %0d (staircase %b half %0d) differs at %s",
              BUILD, cycle, e.set, e.stripe, e.stair, e.half, first_bank_miss(eg_rd_h, e.h, e.mask,
                                                                              e.stripe));
        end
        egress_checks++;
      end else if (eg_rd_data_valid !== 1'b0) begin
        $fatal(1, "%s cycle %0d: eg_rd_data_valid %b with no read due", BUILD, cycle,
               eg_rd_data_valid);
      end
    end

    if (cycle >= check_from) begin
      begin
        automatic enable_t ch_expected = ch_enable.exists(cycle) ? ch_enable[cycle] : '0;
        automatic enable_t st_expected = st_enable.exists(cycle) ? st_enable[cycle] : '0;
        if (u_dut.ch_ram_en !== ch_expected) begin
          $fatal(1, "%s cycle %0d: ch_ram_en %h, expected %h", BUILD, cycle, u_dut.ch_ram_en,
                 ch_expected);
        end
        if (u_dut.st_ram_en !== st_expected) begin
          $fatal(1, "%s cycle %0d: st_ram_en %h, expected %h", BUILD, cycle, u_dut.st_ram_en,
                 st_expected);
        end
        ch_enable.delete(cycle);
        st_enable.delete(cycle);
        enable_checks++;
      end
    end
  end

  // Apply allocator events to the model
  task automatic alloc_apply();
    if (dec_drop) alloc_occupied[dec_drop_set] = 1'b0;
    if (eg_launch) alloc_occupied[eg_launch_set] = 1'b0;
    if (fill_abort) begin
      alloc_ptr = (alloc_ptr + SETS - 1) % SETS;
      alloc_occupied[alloc_ptr] = 1'b0;
    end
    if (fill_start) begin
      alloc_occupied[alloc_ptr] = 1'b1;
      alloc_ptr = (alloc_ptr + 1) % SETS;
    end
    if (eg_drain) alloc_busy[eg_drain_set] = 1'b0;
    if (dec_start) alloc_busy[dec_start_set] = 1'b1;
  endtask

  task automatic alloc_check();
    if (fill_set !== alloc_ptr[`MGW_SET_W-1:0]) begin
      $fatal(1, "%s cycle %0d: fill_set %0d, expected %0d", BUILD, cycle, fill_set, alloc_ptr);
    end
    if (fill_free !== !alloc_occupied[alloc_ptr]) begin
      $fatal(1, "%s cycle %0d: fill_free %b, expected %b", BUILD, cycle, fill_free,
             !alloc_occupied[alloc_ptr]);
    end
    if (st_busy !== alloc_busy) begin
      $fatal(1, "%s cycle %0d: st_busy %b, expected %b", BUILD, cycle, st_busy, alloc_busy);
    end
    alloc_checks++;
  endtask

  task automatic alloc_tick();
    alloc_apply();
    tick();
    alloc_check();
  endtask

  // Clear every expectation and forget the array
  task automatic forget_traffic();
    pending.delete();
    engine_queue.delete();
    egress_queue.delete();
    ch_enable.delete();
    st_enable.delete();
    ch_claim.delete();
    st_claim.delete();
    forget_all();
    alloc_ptr = 0;
    alloc_occupied = '0;
    alloc_busy = '0;
  endtask

  // Release rst_n and leave the cycle after it idle
  // The bank columns leave reset a cycle after rst_n, so the first request goes in the cycle
  // after that.
  task automatic release_reset();
    rst_n = 1'b1;
    tick();
    alloc_check();
  endtask

  task automatic reset_dut();
    check_from = 1 << 30;
    output_check_from = 1 << 30;
    rst_n = 1'b0;
    repeat (4) tick();
    forget_traffic();
    check_from = cycle;
    output_check_from = cycle + LEAD + `MGW_FB_RD_LAT;
    release_reset();
  endtask

  task automatic drain_reads();
    while (pending.size() > 0 || engine_queue.size() > 0 || egress_queue.size() > 0) tick();
    repeat (2) tick();
  endtask

  // Fill every set through ingress
  task automatic test_ingress();
    int order[STRIPES];
    $display("[%0d] %s ingress: every stripe of all %0d sets, random order and gaps", cycle, BUILD,
             SETS);
    for (int set = 0; set < SETS; set++) begin
      foreach (order[i]) order[i] = i;
      order.shuffle();
      for (int i = 0; i < STRIPES; i++) begin
        ingress_write(set, order[i]);
        tick();
        repeat ($urandom_range(0, 2)) tick();
      end
    end
    drain_reads();
  endtask

  task automatic read_all_stripes(input int set);
    for (int column = 0; column < 2; column++) begin
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        engine_read(set, column[0], stripe);
        tick();
      end
    end
  endtask

  task automatic test_engine_read();
    $display("[%0d] %s engine read: row and column stripes of every set, back to back", cycle,
             BUILD);
    for (int set = 0; set < SETS; set++) read_all_stripes(set);
    drain_reads();
    $display("[%0d] %s engine read: %0d stripes checked", cycle, BUILD, engine_checks);
  endtask

  // Write back state and read it through both ports
  task automatic test_write_back();
    $display("[%0d] %s write-back: row then column stripes, read back by engine and egress", cycle,
             BUILD);
    for (int set = 0; set < SETS; set++) begin
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        engine_write(set, 1'b0, stripe);
        tick();
      end
    end
    for (int round = 0; round < 32; round++) begin
      engine_write($urandom_range(0, SETS - 1), $urandom_range(0, 1), $urandom_range(0, STRIPES - 1
                   ));
      tick();
    end
    drain_reads();
    for (int set = 0; set < SETS; set++) begin
      read_all_stripes(set);
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        egress_read(set, stripe);
        tick();
      end
    end
    drain_reads();
    $display("[%0d] %s write-back: %0d engine and %0d egress stripes checked so far", cycle, BUILD,
             engine_checks, egress_checks);
  endtask

  // Pin each write to its RAM cycle
  // A read of the same store one RAM cycle before a write sees the old word and one cycle after it
  // the new word. A read in the write's own cycle would be a second user.
  task automatic test_latency();
    $display("[%0d] %s latency: reads one RAM cycle either side of each write", cycle, BUILD);
    for (int round = 0; round < 8; round++) begin
      int set = $urandom_range(0, SETS - 1);
      int stripe = $urandom_range(0, STRIPES - 1);
      bit column = round[0];

      // Read around an ingress write
      engine_read(set, column, stripe);
      tick();
      ingress_write(set, stripe);
      tick();
      engine_read(set, column, stripe);
      tick();
      drain_reads();

      // Read around a write-back, whose early tag leads its request by a cycle
      engine_read(set, column, stripe);
      engine_write(set, column, stripe);
      tick();
      tick();
      engine_read(set, column, stripe);
      tick();
      drain_reads();

      egress_read(set, stripe);
      engine_write(set, 1'b0, stripe);
      tick();
      tick();
      egress_read(set, stripe);
      tick();
      drain_reads();
    end
  endtask

  // Draw the users of the next RAM cycles under the one-user rule
  // The engine read takes both stores of its set, a write-back and an egress read the state store
  // and an ingress write the channel store. A write-back is drawn a cycle ahead of the others, for
  // its early tag, so the reads of its RAM cycle are drawn around it.
  task automatic random_users(input int percent);
    int ram_cycle = cycle + LEAD;
    int set;
    if ($urandom_range(99, 0) < percent) begin
      set = free_set(1'b1, 1'b1, ram_cycle);
      if (set >= 0) engine_read(set, $urandom_range(1, 0), $urandom_range(STRIPES - 1, 0));
    end
    if ($urandom_range(99, 0) < percent) begin
      set = free_set(1'b0, 1'b1, ram_cycle);
      if (set >= 0) egress_read(set, $urandom_range(STRIPES - 1, 0));
    end
    if ($urandom_range(99, 0) < percent) begin
      set = free_set(1'b1, 1'b0, ram_cycle);
      if (set >= 0) ingress_write(set, $urandom_range(STRIPES - 1, 0));
    end
    if ($urandom_range(99, 0) < percent) begin
      set = free_set(1'b0, 1'b1, ram_cycle + 1);
      if (set >= 0) engine_write(set, $urandom_range(1, 0), $urandom_range(STRIPES - 1, 0));
    end
  endtask

  task automatic test_traffic(input int cycles, input int percent);
    int engine_start = engine_checks;
    int egress_start = egress_checks;
    $display("[%0d] %s traffic: %0d cycles, each user in %0d%% of them", cycle, BUILD, cycles,
             percent);
    for (int i = 0; i < cycles; i++) begin
      random_users(percent);
      tick();
    end
    drain_reads();
    $display("[%0d] %s traffic: %0d engine and %0d egress stripes checked", cycle, BUILD,
             engine_checks - engine_start, egress_checks - egress_start);
  endtask

  // Run frames through two channels as the scheduler does
  // Frame n fills from cycle 128n, starts decoding at the first slot of its channel after the
  // fill and is read out by egress once its decode ends and the previous frame has left.
  task automatic test_interleave();
    int fill_base[FRAMES];
    int decode_base[FRAMES];
    int egress_base[FRAMES];
    int halves[FRAMES];
    int last;
    int expected_reads;
    int engine_start;
    int egress_start;
    $display("[%0d] %s interleave: %0d frames in alternate slots", cycle, BUILD, FRAMES);
    for (int n = 0; n < FRAMES; n++) begin
      fill_base[n]   = 128 * n;
      decode_base[n] = 128 * n + 128 + 16 * (n % 2);
      egress_base[n] = decode_base[n] + `MGW_DECODE_CYCLES;
      if (n > 0 && egress_base[n] < egress_base[n-1] + 8 * STRIPES) begin
        egress_base[n] = egress_base[n-1] + 8 * STRIPES;
      end
      halves[n] = HALVES;
    end

    // Stop frame 3 after three halves, as an early stop would
    halves[3] = 3;
    expected_reads = 0;
    foreach (halves[n]) expected_reads += halves[n] * STRIPES;
    last = egress_base[FRAMES-1] + 8 * STRIPES;

    engine_start = engine_checks;
    egress_start = egress_checks;
    for (int r = 0; r <= last; r++) begin
      for (int n = 0; n < FRAMES; n++) begin
        int set = n % SETS;
        int offset;

        // Ingress and allocation
        offset = r - fill_base[n];
        if (offset == 0) begin
          if (fill_free !== 1'b1 || fill_set !== set[`MGW_SET_W-1:0]) begin
            $fatal(1, "%s cycle %0d: frame %0d finds fill_set %0d fill_free %b", BUILD, cycle, n,
                   fill_set, fill_free);
          end
          fill_start = 1'b1;
        end
        if (offset >= 0 && offset < 8 * STRIPES && offset % 8 == n % 4) begin
          ingress_write(set, offset / 8);
        end

        // Engine reads and write-backs
        offset = r - decode_base[n];
        if (offset == 0) begin
          dec_start = 1'b1;
          dec_start_set = set[`MGW_SET_W-1:0];
        end
        if (offset >= 0 && offset < 32 * halves[n] && offset % 32 < STRIPES) begin
          engine_read(set, offset / 32 % 2 == 1, offset % 32);
        end
        offset = offset - READ_TO_WRITE + 1;
        if (offset >= 0 && offset < 32 * halves[n] && offset % 32 < STRIPES) begin
          engine_write(set, offset / 32 % 2 == 1, offset % 32);
        end

        // Egress
        offset = r - egress_base[n];
        if (offset == 0) begin
          eg_launch = 1'b1;
          eg_launch_set = set[`MGW_SET_W-1:0];
        end
        if (offset >= 0 && offset < 8 * STRIPES && offset % 8 == 0) begin
          egress_read(set, offset / 8);
          if (offset / 8 == STRIPES - 1) begin
            eg_drain = 1'b1;
            eg_drain_set = set[`MGW_SET_W-1:0];
          end
        end
      end
      alloc_tick();
      if ((r + 1) % 512 == 0) begin
        $display("[%0d] %s interleave: %0d cycles, %0d engine and %0d egress stripes checked",
                 cycle, BUILD, r + 1, engine_checks, egress_checks);
      end
    end
    drain_reads();
    engine_start = engine_checks - engine_start;
    egress_start = egress_checks - egress_start;
    if (engine_start != expected_reads || egress_start != FRAMES * STRIPES) begin
      $fatal(1, "%s interleave checked %0d engine and %0d egress stripes, expected %0d and %0d",
             BUILD, engine_start, egress_start, expected_reads, FRAMES * STRIPES);
    end
  endtask

  // Reset in mid-traffic, then request in the first cycle allowed
  // Requests made in the first cycle of the reset must never reach a RAM, so the enables are
  // checked from that request's RAM cycle. Reads requested before the reset may still reach their
  // port, so the read ports are checked only from the cycle in which that request's data would be
  // due.
  task automatic test_reset(input int length);
    $display("[%0d] %s reset: rst_n low for %0d cycles in mid-traffic", cycle, BUILD, length);
    for (int i = 0; i < $urandom_range(40, 8); i++) begin
      random_users(70);
      tick();
    end
    random_users(100);
    tick();

    // Drop rst_n with a request of every user
    check_from = 1 << 30;
    output_check_from = 1 << 30;
    rst_n = 1'b0;
    random_users(100);
    forget_traffic();
    check_from = cycle + LEAD;
    output_check_from = cycle + LEAD + `MGW_FB_RD_LAT;
    tick();
    repeat (length - 1) tick();
    release_reset();
    resets++;

    // Request every user in the first cycle allowed, on empty stores
    // The write-back gives its early tag in that cycle and its request in the next.
    random_users(100);
    alloc_tick();

    // Write everything again and read it back
    for (int i = 0; i < 60; i++) begin
      random_users(80);
      alloc_tick();
    end
    drain_reads();
    test_ingress();
    for (int set = 0; set < SETS; set++) begin
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        engine_write(set, $urandom_range(1, 0), stripe);
        tick();
      end
    end
    test_traffic(300, 60);
  endtask

  // Drive the allocator through its cases
  task automatic test_alloc_directed();
    $display("[%0d] %s allocator: ring order, aborts, drops, launches and drains", cycle, BUILD);

    // Fill all four sets in ring order
    for (int n = 0; n < SETS; n++) begin
      if (fill_set !== n[`MGW_SET_W-1:0] || fill_free !== 1'b1) begin
        $fatal(1, "%s cycle %0d: ring order broken at frame %0d", BUILD, cycle, n);
      end
      fill_start = 1'b1;
      alloc_tick();
    end
    if (fill_free !== 1'b0) $fatal(1, "%s cycle %0d: fill_free with every set held", BUILD, cycle);

    // Decode set 0, drop set 1
    dec_start = 1'b1;
    dec_start_set = 2'd0;
    alloc_tick();
    dec_drop = 1'b1;
    dec_drop_set = 2'd1;
    alloc_tick();
    if (fill_free !== 1'b0) begin
      $fatal(1, "%s cycle %0d: set 0 reported free before launch", BUILD, cycle);
    end

    // Launch set 0, refill it, then abort that fill
    eg_launch = 1'b1;
    eg_launch_set = 2'd0;
    alloc_tick();
    fill_start = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd1 || fill_free !== 1'b1) begin
      $fatal(1, "%s cycle %0d: dropped set 1 not next in the ring", BUILD, cycle);
    end
    fill_abort = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd0 || fill_free !== 1'b1) begin
      $fatal(1, "%s cycle %0d: abort did not return set 0", BUILD, cycle);
    end

    // Start a frame, then cut it short with another start
    fill_start = 1'b1;
    alloc_tick();
    fill_abort = 1'b1;
    fill_start = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd1 || fill_free !== 1'b1) begin
      $fatal(1, "%s cycle %0d: restart in place moved the ring", BUILD, cycle);
    end

    // Drain set 0 while it fills again
    eg_drain = 1'b1;
    eg_drain_set = 2'd0;
    alloc_tick();
    if (st_busy !== 4'b0000)
      $fatal(1, "%s cycle %0d: drain left st_busy %b", BUILD, cycle, st_busy);
  endtask

  // Random legal allocator events
  task automatic test_alloc_random(input int cycles);
    $display("[%0d] %s allocator: %0d cycles of random events", cycle, BUILD, cycles);
    for (int i = 0; i < cycles; i++) begin
      int set;
      bit [SETS-1:0] touched;
      touched = '0;

      if (alloc_occupied[(alloc_ptr+SETS-1)%SETS] && $urandom_range(0, 15) == 0) begin
        fill_abort = 1'b1;
        touched[(alloc_ptr+SETS-1)%SETS] = 1'b1;
        if ($urandom_range(0, 1)) fill_start = 1'b1;
      end else if (!alloc_occupied[alloc_ptr] && $urandom_range(0, 2) == 0) begin
        fill_start = 1'b1;
        touched[alloc_ptr] = 1'b1;
      end

      set = $urandom_range(0, SETS - 1);
      if (!touched[set] && alloc_occupied[set] && !alloc_busy[set] && $urandom_range(
              0, 3
          ) == 0) begin
        dec_start = 1'b1;
        dec_start_set = set[`MGW_SET_W-1:0];
        touched[set] = 1'b1;
      end

      set = $urandom_range(0, SETS - 1);
      if (!touched[set] && alloc_occupied[set] && $urandom_range(0, 15) == 0) begin
        dec_drop = 1'b1;
        dec_drop_set = set[`MGW_SET_W-1:0];
        touched[set] = 1'b1;
      end

      set = $urandom_range(0, SETS - 1);
      if (!touched[set] && alloc_occupied[set] && alloc_busy[set] && $urandom_range(
              0, 3
          ) == 0) begin
        eg_launch = 1'b1;
        eg_launch_set = set[`MGW_SET_W-1:0];
        touched[set] = 1'b1;
      end

      set = $urandom_range(0, SETS - 1);
      if (!touched[set] && alloc_busy[set] && $urandom_range(0, 4) == 0) begin
        eg_drain = 1'b1;
        eg_drain_set = set[`MGW_SET_W-1:0];
      end

      alloc_tick();
    end
  endtask

  // Write every tile row of all 16 blocks through the staircase ingress
  // Blocks 0 to 15 cover both halves and both slots of every set.
  task automatic test_stair_ingress();
    int order[BLOCKS*BLOCK_TILES];
    $display("[%0d] %s staircase ingress: tile rows 0 to 7 of blocks 0 to 15, random order", cycle,
             BUILD);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      stair_ingress(order[i] / BLOCK_TILES, order[i] % BLOCK_TILES);
      tick();
      repeat ($urandom_range(0, 1)) tick();
    end
    drain_reads();
  endtask

  // Read every stripe of every pair under each pattern of first flags
  task automatic read_all_pairs(input int pattern_offset);
    for (int pair = 0; pair < BLOCKS; pair++) begin
      for (int stripe = 0; stripe < PAIR_STRIPES; stripe++) begin
        int pattern = (pair + stripe + pattern_offset) % 4;
        stair_read(pair, stripe, pattern[0], pattern[1], $urandom_range(0, 1));
        tick();
      end
    end
  endtask

  // Write back every pair, then under every write-enable pattern, and read it all back
  task automatic test_stair_write_back();
    $display("[%0d] %s staircase write-back: all pairs, every write-enable pattern, read back",
             cycle, BUILD);
    for (int pair = 0; pair < BLOCKS; pair++) begin
      for (int stripe = 0; stripe < PAIR_STRIPES; stripe++) begin
        stair_write(pair, stripe, 1'b1, 1'b1, 1'b0);
        tick();
      end
    end
    drain_reads();
    read_all_pairs(0);
    drain_reads();
    for (int round = 0; round < 4 * BLOCKS; round++) begin
      stair_write($urandom_range(0, BLOCKS - 1), $urandom_range(0, PAIR_STRIPES - 1), round[0],
                  round[1], round[2]);
      tick();
    end
    drain_reads();
    for (int offset = 1; offset < 4; offset++) read_all_pairs(offset);
    for (int block = 0; block < BLOCKS; block++) begin
      for (int tile_row = 0; tile_row < BLOCK_TILES; tile_row++) begin
        stair_egress(block, tile_row);
        tick();
      end
    end
    drain_reads();
    $display("[%0d] %s staircase: %0d pair reads, %0d write-backs, %0d egress tile rows so far",
             cycle, BUILD, stair_reads, stair_writes, stair_egress_count);
  endtask

  // Pin the staircase write-back to its RAM cycle
  // A read one RAM cycle before a write-back of the same pair sees the old words and one cycle
  // after it the new ones, in both halves.
  task automatic test_stair_latency();
    $display("[%0d] %s staircase latency: reads either side of each write", cycle, BUILD);
    for (int round = 0; round < 8; round++) begin
      int pair = $urandom_range(0, BLOCKS - 1);
      int stripe = $urandom_range(0, PAIR_STRIPES - 1);
      int tile_row = $urandom_range(0, BLOCK_TILES - 1);

      stair_read(pair, stripe, 1'b0, 1'b0, 1'b0);
      stair_write(pair, stripe, round[0], round[1], 1'b0);
      tick();
      tick();
      stair_read(pair, stripe, 1'b0, 1'b0, 1'b0);
      tick();
      drain_reads();

      stair_read(pair, stripe, 1'b0, 1'b0, 1'b0);
      tick();
      stair_ingress(pair, tile_row);
      tick();
      stair_read(pair, stripe, 1'b0, 1'b0, 1'b0);
      tick();
      drain_reads();

      stair_egress(pair, tile_row);
      stair_write(pair, stripe, 1'b1, 1'b1, 1'b0);
      tick();
      tick();
      stair_egress(pair, tile_row);
      tick();
      drain_reads();
    end
  endtask

  // Draw staircase users, and product users when mixed, under the group rule
  task automatic random_stair_users(input int percent, input bit mixed);
    int ram_cycle = cycle + LEAD;
    if ($urandom_range(99, 0) < percent) begin
      int pair = $urandom_range(BLOCKS - 1, 0);
      bit first_lo = $urandom_range(3, 0) == 0;
      bit first_hi = $urandom_range(3, 0) == 0;
      if (groups_free(
              pair_groups(pair, 1'b1, 1'b1), pair_groups(pair, !first_lo, !first_hi), ram_cycle
          )) begin
        stair_read(pair, $urandom_range(PAIR_STRIPES - 1, 0), first_lo, first_hi, $urandom_range(
                   7, 0) == 0);
      end
    end
    if ($urandom_range(99, 0) < percent) begin
      int block = $urandom_range(BLOCKS - 1, 0);
      groups_t groups = '0;
      groups[block_group(block)] = 1'b1;
      if (groups_free('0, groups, ram_cycle))
        stair_egress(block, $urandom_range(BLOCK_TILES - 1, 0));
    end
    if ($urandom_range(99, 0) < percent) begin
      int block = $urandom_range(BLOCKS - 1, 0);
      groups_t groups = '0;
      groups[block_group(block)] = 1'b1;
      if (groups_free(groups, '0, ram_cycle)) begin
        stair_ingress(block, $urandom_range(BLOCK_TILES - 1, 0));
      end
    end
    if ($urandom_range(99, 0) < percent) begin
      int pair = $urandom_range(BLOCKS - 1, 0);
      bit we_lo = $urandom_range(3, 0) != 0;
      bit we_hi = $urandom_range(3, 0) != 0;
      if (groups_free('0, pair_groups(pair, we_lo, we_hi), ram_cycle + 1)) begin
        stair_write(pair, $urandom_range(PAIR_STRIPES - 1, 0), we_lo, we_hi, $urandom_range(7, 0
                    ) == 0);
      end
    end
    if (mixed && $urandom_range(99, 0) < percent / 2) begin
      int set = free_set(1'b1, 1'b1, ram_cycle);
      if (set >= 0 && !rd_req_valid) begin
        engine_read(set, $urandom_range(1, 0), $urandom_range(STRIPES - 1, 0));
      end
    end
  endtask

  task automatic test_stair_traffic(input int cycles, input int percent, input bit mixed);
    int engine_start = engine_checks;
    int egress_start = egress_checks;
    $display("[%0d] %s staircase traffic%s: %0d cycles, each user in %0d%% of them", cycle, BUILD,
             mixed ? " with product reads" : "", cycles, percent);
    for (int i = 0; i < cycles; i++) begin
      random_stair_users(percent, mixed);
      tick();
    end
    drain_reads();
    $display("[%0d] %s staircase traffic: %0d engine and %0d egress reads checked", cycle, BUILD,
             engine_checks - engine_start, egress_checks - egress_start);
  endtask

  // Run chains of blocks through the staircase schedule
  // Block n starts at t0, ends at t_last and has tile row r written in t_last + 4 - 4 (7 - r).
  // Step k starts at T_k = t_last + 5 and reads pairs k - 4, k - 2, k and k - 5, stripe t of
  // slot i in T_k + 8i + t, and writes each stripe back 16 cycles later. A chain ends by a
  // timeout, and its flush runs steps e + 1 to e + 6 from max(T_e + 32, t0_e + 45), 32 apart.
  // Block j is copied to egress in T_{j+6} + 48 + 2s. The second chain has one block, whose
  // next pair's slot runs as a forced failure. Every access goes through the group claims, so a
  // schedule that gives a group two users stops the bench.
  typedef struct {
    int issue;
    int kind;
    int block;
    int stripe;
    bit flag_lo;
    bit flag_hi;
    bit force_fail;
  } sched_event_t;

  sched_event_t schedule[$];

  task automatic schedule_event(input int ram_cycle, input int kind, input int block,
                                input int stripe, input bit flag_lo, input bit flag_hi,
                                input bit force_fail);
    sched_event_t event_item;
    event_item.issue = ram_cycle - LEAD - (kind == 2 ? 1 : 0);
    event_item.kind = kind;
    event_item.block = block % BLOCKS;
    event_item.stripe = stripe;
    event_item.flag_lo = flag_lo;
    event_item.flag_hi = flag_hi;
    event_item.force_fail = force_fail;
    schedule.push_back(event_item);
  endtask

  task automatic schedule_chain(input int first, input int last, input int t0[$],
                                input int t_last[$], output int flush_end);
    int step_start [int];
    int slot_pair  [4] = '{-4, -2, 0, -5};
    int slot_decode[4] = '{3, 2, 1, 4};
    for (int n = first; n <= last; n++) begin
      step_start[n] = t_last[n] + `MGW_SC_STEP_LEAD;
      for (int r = 0; r < BLOCK_TILES; r++) begin
        schedule_event(t_last[n] + 4 - 4 * (BLOCK_TILES - 1 - r), 0, n, r, 0, 0, 0);
      end
    end
    step_start[last+1] = step_start[last] + `MGW_SC_STEP;
    if (step_start[last+1] < t0[last] + `MGW_SC_PERIOD + `MGW_SC_FLUSH_LEAD) begin
      step_start[last+1] = t0[last] + `MGW_SC_PERIOD + `MGW_SC_FLUSH_LEAD;
    end
    for (int m = 2; m <= `MGW_SC_FLUSH_STEPS; m++) begin
      step_start[last+m] = step_start[last+1] + `MGW_SC_STEP * (m - 1);
    end
    flush_end = step_start[last+`MGW_SC_FLUSH_STEPS];

    for (int k = first; k <= last + `MGW_SC_FLUSH_STEPS; k++) begin
      for (int i = 0; i < `MGW_SC_SLOTS; i++) begin
        int pair = k + slot_pair[i];
        bit runs = pair - 1 >= first && pair <= last;
        bit forced = first == last && k == first + 1 && pair == first + 1;
        bit first_hi = slot_decode[i] == 1;
        bit first_lo = slot_decode[i] == 1 && pair - 1 == first;
        if (!runs && !forced) continue;
        for (int t = 0; t < PAIR_STRIPES; t++) begin
          int read_cycle = step_start[k] + `MGW_SC_SLOT * i + t;
          if (forced) begin
            schedule_event(read_cycle, 1, pair, t, 1, 1, 1);
            schedule_event(read_cycle + READ_TO_WRITE, 2, pair, t, 1, 0, 1);
          end else begin
            schedule_event(read_cycle, 1, pair, t, first_lo, first_hi, 0);
            schedule_event(read_cycle + READ_TO_WRITE, 2, pair, t, 1, 1, 0);
          end
        end
      end
    end

    for (int j = first; j <= last; j++) begin
      int copy = step_start[j+`MGW_SC_COPY_STEP] + `MGW_SC_COPY_OFS;
      for (int r = 0; r < BLOCK_TILES; r++) begin
        schedule_event(copy + `MGW_SC_COPY_SPACE * r, 3, j, r, 0, 0, 0);
      end
    end
  endtask

  task automatic test_stair_schedule(input int blocks);
    int t0[$];
    int t_last[$];
    int flush_end;
    int last_issue = 0;
    int reads = 0;
    int engine_start = engine_checks;
    int egress_start = egress_checks;
    int time_now = LEAD + 2;
    $display("[%0d] %s staircase schedule: a chain of %0d blocks, its flush, then a chain of one",
             cycle, BUILD, blocks);
    schedule.delete();

    // Draw the block times of the long chain, within G_S and P
    for (int n = 0; n < blocks; n++) begin
      int extra = $urandom_range(0, `MGW_SC_GAP);
      t0.push_back(time_now);
      t_last.push_back(time_now + `MGW_SC_BEATS - 1 + extra);
      time_now = t_last[n] + 1 + $urandom_range(0, `MGW_SC_GAP - extra);
    end
    schedule_chain(0, blocks - 1, t0, t_last, flush_end);

    // Start the one-block chain once the flush has ended
    time_now = flush_end + $urandom_range(0, 8);
    t0.push_back(time_now);
    t_last.push_back(time_now + `MGW_SC_BEATS - 1);
    schedule_chain(blocks, blocks, t0, t_last, flush_end);

    foreach (schedule[i]) begin
      if (schedule[i].issue > last_issue) last_issue = schedule[i].issue;
      reads += schedule[i].kind == 1 || schedule[i].kind == 3;
    end

    // Issue the events in their cycles
    for (int r = 0; r <= last_issue; r++) begin
      foreach (schedule[i]) begin
        sched_event_t event_item = schedule[i];
        if (event_item.issue != r) continue;
        case (event_item.kind)
          0: stair_ingress(event_item.block, event_item.stripe);
          1:
          stair_read(event_item.block, event_item.stripe, event_item.flag_lo, event_item.flag_hi,
                     event_item.force_fail);
          2:
          stair_write(event_item.block, event_item.stripe, event_item.flag_lo, event_item.flag_hi,
                      event_item.force_fail);
          default: stair_egress(event_item.block, event_item.stripe);
        endcase
      end
      tick();
      if ((r + 1) % 1024 == 0) begin
        $display("[%0d] %s staircase schedule: %0d cycles, %0d engine and %0d egress reads checked",
                 cycle, BUILD, r + 1, engine_checks - engine_start, egress_checks - egress_start);
      end
    end
    drain_reads();
    if (engine_checks + egress_checks - engine_start - egress_start != reads) begin
      $fatal(1, "%s staircase schedule checked %0d reads, expected %0d", BUILD,
             engine_checks + egress_checks - engine_start - egress_start, reads);
    end
    $display("[%0d] %s staircase schedule: %0d engine and %0d egress reads checked", cycle, BUILD,
             engine_checks - engine_start, egress_checks - egress_start);
  endtask

  initial begin
    $display("[%0d] %s build", cycle, BUILD);
    idle_inputs();
    reset_dut();

    test_ingress();
    test_engine_read();
    test_write_back();
    test_latency();
    test_traffic(1500, 50);
    test_traffic(400, 100);

    test_reset(1);
    test_reset($urandom_range(4, 2));

    reset_dut();
    test_interleave();

    reset_dut();
    test_stair_schedule(24);

    reset_dut();
    test_stair_ingress();
    test_stair_write_back();
    test_stair_latency();
    test_stair_traffic(1500, 50, 1'b0);
    test_stair_traffic(1000, 60, 1'b1);
    test_traffic(300, 60);

    reset_dut();
    test_alloc_directed();
    test_alloc_random(4000);

    $display(
        "[%0d] %s build: %0d engine and %0d egress stripes, %0d enable and %0d allocator cycles checked, %0d resets",
        cycle, BUILD, engine_checks, egress_checks, enable_checks, alloc_checks, resets);
    $display(
        "[%0d] %s build: staircase %0d pair reads, %0d write-backs, %0d ingress and %0d egress tile rows",
        cycle, BUILD, stair_reads, stair_writes, stair_ingress_count, stair_egress_count);
    done = 1'b1;
  end

endmodule
