// Frame store testbench

`include "mgw_defs.vh"

module tb_fbuf;

  parameter int HARD = 0;

  localparam int CH_W = `MGW_CH_W(HARD);
  localparam int ST_W = `MGW_ST_W(HARD);
  localparam int N = `MGW_N;
  localparam int SETS = `MGW_SETS;
  localparam int STRIPES = `MGW_STRIPES;
  localparam int LANES = 16;
  localparam int CH_STRIPE_W = LANES * N * CH_W;
  localparam int ST_STRIPE_W = LANES * N * ST_W;
  localparam int H_STRIPE_W = LANES * N;
  localparam int TAG_W = `MGW_TAG_W;
  localparam int FRAMES = 8;
  localparam int HALVES = 8;

  typedef logic [CH_STRIPE_W-1:0] ch_stripe_t;
  typedef logic [ST_STRIPE_W-1:0] st_stripe_t;
  typedef logic [H_STRIPE_W-1:0] h_stripe_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef struct {
    int         due;
    tag_t       tag;
    ch_stripe_t ch;
    st_stripe_t st;
    st_stripe_t st_mask;
  } engine_read_t;

  typedef struct {
    int        due;
    int        set;
    int        stripe;
    h_stripe_t h;
    h_stripe_t mask;
  } egress_read_t;

  typedef struct {
    int         land;
    int         set;
    int         stripe;
    ch_stripe_t data;
  } ch_write_t;

  typedef struct {
    int         land;
    int         set;
    bit         column;
    int         stripe;
    st_stripe_t data;
  } st_write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic ch_wr_valid;
  logic [`MGW_SET_W-1:0] ch_wr_set;
  logic [3:0] ch_wr_stripe;
  logic [`MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane;
  ch_stripe_t ch_wr_data;
  logic rd_next_valid;
  tag_t rd_next_tag;
  logic rd_valid;
  tag_t rd_tag;
  logic eng_in_valid;
  tag_t eng_in_tag;
  ch_stripe_t eng_in_ch;
  st_stripe_t eng_in_st;
  logic eng_out_valid;
  tag_t eng_out_tag;
  st_stripe_t eng_out_st;
  logic eg_rd_valid;
  logic [`MGW_SET_W-1:0] eg_rd_set;
  logic [3:0] eg_rd_stripe;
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

  // Reference array
  logic [CH_W-1:0] ch_model[SETS][N][N];
  logic [ST_W-1:0] st_model[SETS][N][N];
  bit st_known[SETS][N][N];

  // Allocator reference
  int alloc_ptr;
  bit [SETS-1:0] alloc_occupied;
  bit [SETS-1:0] alloc_busy;

  engine_read_t engine_next[$];
  egress_read_t egress_next[$];
  engine_read_t engine_queue[$];
  egress_read_t egress_queue[$];
  ch_write_t ch_pending[$];
  st_write_t st_pending[$];

  int cycle = 0;
  int engine_checks = 0;
  int egress_checks = 0;
  int alloc_checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Register the engine read as the scheduler does
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_tag   <= '0;
    end else begin
      rd_valid <= rd_next_valid;
      rd_tag   <= rd_next_tag;
    end
  end

  mgw_fbuf #(
      .HARD(HARD)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ch_wr_valid     (ch_wr_valid),
      .ch_wr_set       (ch_wr_set),
      .ch_wr_stripe    ({`MGW_BANKS{ch_wr_stripe}}),
      .ch_wr_data      (ch_wr_data),
      .rd_next_valid   (rd_next_valid),
      .rd_next_tag     (rd_next_tag),
      .rd_valid        (rd_valid),
      .rd_tag          (rd_tag),
      .eng_in_valid    (eng_in_valid),
      .eng_in_tag      (eng_in_tag),
      .eng_in_lane     (eng_in_lane),
      .eng_in_ch       (eng_in_ch),
      .eng_in_st       (eng_in_st),
      .eng_out_valid   (eng_out_valid),
      .eng_out_tag     (eng_out_tag),
      .eng_out_st      (eng_out_st),
      .eg_rd_valid     (eg_rd_valid),
      .eg_rd_set       (eg_rd_set),
      .eg_rd_stripe    (eg_rd_stripe),
      .eg_rd_data_valid(eg_rd_data_valid),
      .eg_rd_h         (eg_rd_h),
      .fill_start      (fill_start),
      .fill_abort      (fill_abort),
      .fill_set        (fill_set),
      .fill_free       (fill_free),
      .dec_start       (dec_start),
      .dec_start_set   (dec_start_set),
      .dec_drop        (dec_drop),
      .dec_drop_set    (dec_drop_set),
      .st_busy         (st_busy),
      .eg_launch       (eg_launch),
      .eg_launch_set   (eg_launch_set),
      .eg_drain        (eg_drain),
      .eg_drain_set    (eg_drain_set)
  );

  // Map a stripe cell to the array
  function automatic void cell_of(input bit column, input int stripe, input int lane, input int pos,
                                  output int row, output int col);
    if (column) begin
      row = pos;
      col = stripe * LANES + lane;
    end else begin
      row = stripe * LANES + lane;
      col = pos;
    end
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  function automatic ch_stripe_t random_ch();
    ch_stripe_t value;
    for (int w = 0; w < CH_STRIPE_W / 32; w++) value[w*32+:32] = random_word();
    return value;
  endfunction

  function automatic st_stripe_t random_st();
    st_stripe_t value;
    for (int w = 0; w < ST_STRIPE_W / 32; w++) value[w*32+:32] = random_word();
    return value;
  endfunction

  // Set every input idle
  task automatic idle_inputs();
    ch_wr_valid = 1'b0;
    ch_wr_set = '0;
    ch_wr_stripe = '0;
    ch_wr_data = '0;
    rd_next_valid = 1'b0;
    rd_next_tag = '0;
    eng_out_valid = 1'b0;
    eng_out_tag = '0;
    eng_out_st = '0;
    eg_rd_valid = 1'b0;
    eg_rd_set = '0;
    eg_rd_stripe = '0;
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

  // Land writes whose RAM cycle has passed
  task automatic land_writes();
    while (ch_pending.size() > 0 && ch_pending[0].land < cycle) begin
      ch_write_t w = ch_pending.pop_front();
      int row;
      int col;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int pos = 0; pos < N; pos++) begin
          cell_of(1'b0, w.stripe, lane, pos, row, col);
          ch_model[w.set][row][col] = w.data[(lane*N+pos)*CH_W+:CH_W];
        end
      end
    end
    while (st_pending.size() > 0 && st_pending[0].land < cycle) begin
      st_write_t w = st_pending.pop_front();
      int row;
      int col;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int pos = 0; pos < N; pos++) begin
          cell_of(w.column, w.stripe, lane, pos, row, col);
          st_model[w.set][row][col] = w.data[(lane*N+pos)*ST_W+:ST_W];
          st_known[w.set][row][col] = 1'b1;
        end
      end
    end
  endtask

  // Take the expected data of reads that reach the RAM in this cycle
  // Requests are made a cycle ahead of their RAM cycle, so the reference is read once the writes
  // of the cycle before have landed.
  task automatic resolve_reads();
    while (engine_next.size() > 0) begin
      engine_read_t e = engine_next.pop_front();
      int row;
      int col;
      int set = e.tag[`MGW_TAG_SET];
      bit column = e.tag[`MGW_TAG_COL];
      int stripe = e.tag[`MGW_TAG_STRIPE];
      for (int lane = 0; lane < LANES; lane++) begin
        for (int pos = 0; pos < N; pos++) begin
          cell_of(column, stripe, lane, pos, row, col);
          e.ch[(lane*N+pos)*CH_W+:CH_W] = ch_model[set][row][col];
          e.st[(lane*N+pos)*ST_W+:ST_W] = st_model[set][row][col];
          e.st_mask[(lane*N+pos)*ST_W+:ST_W] = {ST_W{st_known[set][row][col]}};
        end
      end
      engine_queue.push_back(e);
    end
    while (egress_next.size() > 0) begin
      egress_read_t e = egress_next.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        for (int col = 0; col < N; col++) begin
          e.h[lane*N+col] = st_model[e.set][e.stripe*LANES+lane][col][`MGW_ST_H];
          e.mask[lane*N+col] = st_known[e.set][e.stripe*LANES+lane][col];
        end
      end
      egress_queue.push_back(e);
    end
  endtask

  // Advance one cycle
  task automatic tick();
    @(posedge clk);
    #1;
    idle_inputs();
    land_writes();
    resolve_reads();
  endtask

  // Present one ingress stripe
  task automatic ingress_write(input int set, input int stripe);
    ch_write_t w;
    w.land = cycle + `MGW_FB_CH_WR_LAT;
    w.set = set;
    w.stripe = stripe;
    w.data = random_ch();
    ch_wr_valid = 1'b1;
    ch_wr_set = set[`MGW_SET_W-1:0];
    ch_wr_stripe = stripe[3:0];
    ch_wr_data = w.data;
    ch_pending.push_back(w);
  endtask

  function automatic tag_t make_tag(input int set, input bit column, input int stripe);
    tag_t tag;
    tag = random_word();
    tag[`MGW_TAG_SET] = set[`MGW_SET_W-1:0];
    tag[`MGW_TAG_COL] = column;
    tag[`MGW_TAG_STRIPE] = stripe[3:0];
    return tag;
  endfunction

  // Request one engine read for the next cycle
  task automatic engine_read(input int set, input bit column, input int stripe);
    engine_read_t e;
    e.due = cycle + 1 + `MGW_FB_RD_LAT;
    e.tag = make_tag(set, column, stripe);
    rd_next_valid = 1'b1;
    rd_next_tag = e.tag;
    engine_next.push_back(e);
  endtask

  // Present one engine write-back
  task automatic engine_write(input int set, input bit column, input int stripe);
    st_write_t w;
    w.land = cycle + `MGW_FB_WR_LAT;
    w.set = set;
    w.column = column;
    w.stripe = stripe;
    w.data = random_st();
    eng_out_valid = 1'b1;
    eng_out_tag = make_tag(set, column, stripe);
    eng_out_st = w.data;
    st_pending.push_back(w);
  endtask

  // Present one egress read, which reaches the RAM in the next cycle
  task automatic egress_read(input int set, input int stripe);
    egress_read_t e;
    e.due = cycle + `MGW_EG_RD_LAT;
    e.set = set;
    e.stripe = stripe;
    eg_rd_valid = 1'b1;
    eg_rd_set = set[`MGW_SET_W-1:0];
    eg_rd_stripe = stripe[3:0];
    egress_next.push_back(e);
  endtask

  // Check the read ports
  always @(negedge clk) begin
    if (rst_n) begin
      if (engine_queue.size() > 0 && engine_queue[0].due == cycle) begin
        engine_read_t e;
        e = engine_queue.pop_front();
        if (eng_in_valid !== 1'b1) begin
          $fatal(1, "cycle %0d: eng_in_valid low for tag %h", cycle, e.tag);
        end
        if (eng_in_tag !== e.tag) begin
          $fatal(1, "cycle %0d: eng_in_tag %h, expected %h", cycle, eng_in_tag, e.tag);
        end
        if (eng_in_ch !== e.ch) begin
          $fatal(1, "cycle %0d: eng_in_ch differs for set %0d %s stripe %0d", cycle,
                 e.tag[`MGW_TAG_SET], e.tag[`MGW_TAG_COL] ? "column" : "row",
                 e.tag[`MGW_TAG_STRIPE]);
        end
        if ((eng_in_st & e.st_mask) !== (e.st & e.st_mask)) begin
          $fatal(1, "cycle %0d: eng_in_st differs for set %0d %s stripe %0d", cycle,
                 e.tag[`MGW_TAG_SET], e.tag[`MGW_TAG_COL] ? "column" : "row",
                 e.tag[`MGW_TAG_STRIPE]);
        end
        engine_checks++;
      end else if (eng_in_valid !== 1'b0) begin
        $fatal(1, "cycle %0d: unexpected eng_in_valid", cycle);
      end

      if (egress_queue.size() > 0 && egress_queue[0].due == cycle) begin
        egress_read_t e;
        e = egress_queue.pop_front();
        if (eg_rd_data_valid !== 1'b1) begin
          $fatal(1, "cycle %0d: eg_rd_data_valid low for set %0d stripe %0d", cycle, e.set,
                 e.stripe);
        end
        if ((eg_rd_h & e.mask) !== (e.h & e.mask)) begin
          $fatal(1, "cycle %0d: eg_rd_h differs for set %0d stripe %0d", cycle, e.set, e.stripe);
        end
        egress_checks++;
      end else if (eg_rd_data_valid !== 1'b0) begin
        $fatal(1, "cycle %0d: unexpected eg_rd_data_valid", cycle);
      end
    end
  end

  // Apply allocator events to the reference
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

  // Compare allocator outputs with the reference
  task automatic alloc_check();
    if (fill_set !== alloc_ptr[`MGW_SET_W-1:0]) begin
      $fatal(1, "cycle %0d: fill_set %0d, expected %0d", cycle, fill_set, alloc_ptr);
    end
    if (fill_free !== !alloc_occupied[alloc_ptr]) begin
      $fatal(1, "cycle %0d: fill_free %b, expected %b", cycle, fill_free,
             !alloc_occupied[alloc_ptr]);
    end
    if (st_busy !== alloc_busy) begin
      $fatal(1, "cycle %0d: st_busy %b, expected %b", cycle, st_busy, alloc_busy);
    end
    alloc_checks++;
  endtask

  // Advance one cycle with allocator events
  task automatic alloc_tick();
    alloc_apply();
    tick();
    alloc_check();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) tick();
    rst_n = 1'b1;
    alloc_ptr = 0;
    alloc_occupied = '0;
    alloc_busy = '0;

    // Leave the first cycle after reset idle
    // The bank copies of the controls leave reset a cycle after rst_n, and the checker fails a
    // request made in that cycle.
    idle_inputs();
    tick();
    alloc_check();
  endtask

  task automatic drain_reads();
    while (engine_queue.size() > 0 || egress_queue.size() > 0 ||
           engine_next.size() > 0 || egress_next.size() > 0 ||
           ch_pending.size() > 0 || st_pending.size() > 0) begin
      tick();
    end
    repeat (2) tick();
  endtask

  // Fill all sets through ingress
  task automatic test_ingress();
    int order[STRIPES];
    $display("[%0d] ingress: random frames into all %0d sets", cycle, SETS);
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

  // Read every row and column stripe
  task automatic read_all_stripes(input int set);
    for (int column = 0; column < 2; column++) begin
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        engine_read(set, column[0], stripe);
        tick();
      end
    end
  endtask

  task automatic test_engine_read();
    $display("[%0d] engine read: row and column stripes of every set", cycle);
    for (int set = 0; set < SETS; set++) read_all_stripes(set);
    drain_reads();
    $display("[%0d] engine read: %0d stripes checked", cycle, engine_checks);
  endtask

  // Write back state and read it through both ports
  task automatic test_write_back();
    $display("[%0d] write-back: row then column stripes, read back by engine and egress", cycle);
    for (int set = 0; set < SETS; set++) begin
      for (int stripe = 0; stripe < STRIPES; stripe++) begin
        engine_write(set, 1'b0, stripe);
        tick();
      end
    end
    for (int round = 0; round < 24; round++) begin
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
    $display("[%0d] write-back: %0d engine and %0d egress stripes checked so far", cycle,
             engine_checks, egress_checks);
  endtask

  // Pin each write to its RAM cycle
  // A read of the same store one cycle before the write lands must see the old word, and one
  // cycle after it the new word. A read in the landing cycle itself would be a second user.
  // Reads are requested a cycle ahead of their RAM cycle.
  task automatic test_latency();
    $display("[%0d] latency: ingress write at +%0d, write-back at +%0d", cycle, `MGW_FB_CH_WR_LAT,
             `MGW_FB_WR_LAT);
    for (int round = 0; round < 8; round++) begin
      int set = $urandom_range(0, SETS - 1);
      int stripe = $urandom_range(0, STRIPES - 1);
      bit column = round[0];

      engine_read(set, 1'b0, stripe);
      tick();
      ingress_write(set, stripe);
      tick();
      engine_read(set, 1'b0, stripe);
      tick();
      drain_reads();

      engine_write(set, column, stripe);
      engine_read(set, column, stripe);
      tick();
      tick();
      engine_read(set, column, stripe);
      tick();
      drain_reads();

      engine_write(set, 1'b0, stripe);
      egress_read(set, stripe);
      tick();
      tick();
      egress_read(set, stripe);
      tick();
      drain_reads();
    end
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
    $display("[%0d] interleave: %0d frames in alternate slots", cycle, FRAMES);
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
            $fatal(1, "cycle %0d: frame %0d finds fill_set %0d fill_free %b", cycle, n, fill_set,
                   fill_free);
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
        offset = offset - 1 - `MGW_FB_RD_LAT - `MGW_LANE_LAT;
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
        $display("[%0d] interleave: %0d cycles, %0d engine and %0d egress stripes checked", cycle,
                 r + 1, engine_checks, egress_checks);
      end
    end
    drain_reads();
    engine_start = engine_checks - engine_start;
    egress_start = egress_checks - egress_start;
    if (engine_start != expected_reads || egress_start != FRAMES * STRIPES) begin
      $fatal(1, "interleave checked %0d engine and %0d egress stripes, expected %0d and %0d",
             engine_start, egress_start, expected_reads, FRAMES * STRIPES);
    end
  endtask

  // Drive the allocator through its cases
  task automatic test_alloc_directed();
    $display("[%0d] allocator: ring order, aborts, drops, launches and drains", cycle);

    // Fill all four sets in ring order
    for (int n = 0; n < SETS; n++) begin
      if (fill_set !== n[`MGW_SET_W-1:0] || fill_free !== 1'b1) begin
        $fatal(1, "cycle %0d: ring order broken at frame %0d", cycle, n);
      end
      fill_start = 1'b1;
      alloc_tick();
    end
    if (fill_free !== 1'b0) $fatal(1, "cycle %0d: fill_free with every set held", cycle);

    // Decode set 0, drop set 1
    dec_start = 1'b1;
    dec_start_set = 2'd0;
    alloc_tick();
    dec_drop = 1'b1;
    dec_drop_set = 2'd1;
    alloc_tick();
    if (fill_free !== 1'b0) $fatal(1, "cycle %0d: set 0 reported free before launch", cycle);

    // Launch set 0, refill it, then abort that fill
    eg_launch = 1'b1;
    eg_launch_set = 2'd0;
    alloc_tick();
    fill_start = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd1 || fill_free !== 1'b1) begin
      $fatal(1, "cycle %0d: dropped set 1 not next in the ring", cycle);
    end
    fill_abort = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd0 || fill_free !== 1'b1) begin
      $fatal(1, "cycle %0d: abort did not return set 0", cycle);
    end

    // Start a frame, then cut it short with another start
    fill_start = 1'b1;
    alloc_tick();
    fill_abort = 1'b1;
    fill_start = 1'b1;
    alloc_tick();
    if (fill_set !== 2'd1 || fill_free !== 1'b1) begin
      $fatal(1, "cycle %0d: restart in place moved the ring", cycle);
    end

    // Drain set 0 while it fills again
    eg_drain = 1'b1;
    eg_drain_set = 2'd0;
    alloc_tick();
    if (st_busy !== 4'b0000) $fatal(1, "cycle %0d: drain left st_busy %b", cycle, st_busy);
  endtask

  // Random legal allocator events
  task automatic test_alloc_random(input int cycles);
    $display("[%0d] allocator: %0d cycles of random events", cycle, cycles);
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

  initial begin
    $display("[%0d] tb_fbuf: HARD=%0d", cycle, HARD);
    reset_dut();

    test_ingress();
    test_engine_read();
    test_write_back();
    test_latency();

    reset_dut();
    test_interleave();

    reset_dut();
    test_alloc_directed();
    test_alloc_random(4000);

    $display("[%0d] %0d engine stripes, %0d egress stripes, %0d allocator cycles checked", cycle,
             engine_checks, egress_checks, alloc_checks);
    $display("PASS tb_fbuf");
    $finish;
  end

endmodule
