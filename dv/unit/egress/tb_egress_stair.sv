// Staircase egress testbench

`include "mgw_defs.vh"

module tb_egress_stair (
    output reg     done,
    output integer errors
);

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer ROWS = `MGW_SC_ROWS;
  localparam integer INFO = `MGW_SC_INFO;
  localparam integer BEATS = `MGW_SC_BEATS;
  localparam integer LAUNCH = `MGW_SC_LAUNCH;
  localparam integer LATENCY = `MGW_LATENCY_S;
  localparam integer FREE_BEAT = `MGW_SC_SLOT_FREE_BEAT;
  localparam integer RD_LAT = `MGW_EG_RD_LAT;
  localparam integer BLOCKS = 400;
  localparam integer NEVER = 1 << 30;
  localparam [8:0] POLY = 9'h11D;

  // Generate clock and time base
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [`MGW_STAMP_W-1:0] time_now = 0;
  integer cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now <= time_now + 1'b1;
  end

  // Keep every block, its copy time and its expected status
  reg [ROWS-1:0] data[0:BLOCKS*ROWS-1];
  integer b_number[0:BLOCKS-1];
  integer b_t0[0:BLOCKS-1];
  integer b_copy[0:BLOCKS-1];
  reg [15:0] b_seq[0:BLOCKS-1];
  reg [3:0] b_decodes[0:BLOCKS-1];
  reg b_start[0:BLOCKS-1];
  reg b_end[0:BLOCKS-1];
  reg [8:0] b_fails[0:BLOCKS-1];
  reg b_forced[0:BLOCKS-1];
  reg b_row_bad[0:BLOCKS-1];
  integer b_free[0:BLOCKS-1];
  integer b_first[0:BLOCKS-1];
  integer blocks = 0;
  integer next_event = 0;

  // Multiply in GF(2^8)
  function automatic [7:0] gf_mul(input [7:0] a, input [7:0] b);
    integer i;
    reg [8:0] p;
    begin
      p = 0;
      for (i = 7; i >= 0; i = i - 1) begin
        p = p << 1;
        if (p[8]) p = p ^ POLY;
        if (b[i]) p = p ^ a;
      end
      gf_mul = p[7:0];
    end
  endfunction

  reg [ 7:0] alpha_pow [0:254];
  reg [16:0] generator;

  // Build the generator polynomial from the conjugates of alpha and alpha^3
  task automatic build_generator;
    reg [7:0] coef[0:16];
    integer i, j, e, deg, r;
    reg [7:0] root;
    begin
      alpha_pow[0] = 8'h01;
      for (i = 1; i < 255; i = i + 1) alpha_pow[i] = gf_mul(alpha_pow[i-1], 8'h02);
      for (i = 0; i <= 16; i = i + 1) coef[i] = 0;
      coef[0] = 1;
      deg = 0;
      for (j = 0; j < 2; j = j + 1) begin
        e = (j == 0) ? 1 : 3;
        for (i = 0; i < 8; i = i + 1) begin
          root = alpha_pow[e];
          deg  = deg + 1;
          for (r = deg; r >= 1; r = r - 1) coef[r] = coef[r-1] ^ gf_mul(coef[r], root);
          coef[0] = gf_mul(coef[0], root);
          e = (2 * e) % 255;
        end
      end
      for (i = 0; i <= 16; i = i + 1) begin
        if (coef[i] > 1) $fatal(1, "generator coefficient %0d is %h", i, coef[i]);
        generator[i] = coef[i][0];
      end
    end
  endtask

  // Test a codeword, position j weighted by alpha^(254-j)
  function automatic bit is_codeword(input [N-1:0] y);
    integer j;
    reg [7:0] s1, s3;
    begin
      s1 = 0;
      s3 = 0;
      for (j = 0; j < 255; j = j + 1) begin
        if (y[j]) begin
          s1 = s1 ^ alpha_pow[254-j];
          s3 = s3 ^ alpha_pow[(3*(254-j))%255];
        end
      end
      is_codeword = (s1 == 0) && (s3 == 0) && !(^y);
    end
  endfunction

  // Fill positions 239 to 255 of a codeword from its first 239
  function automatic [N-1:0] encode(input [N-1:0] y_in);
    integer j;
    reg [15:0] rem;
    reg feedback;
    reg [N-1:0] y;
    begin
      y   = y_in;
      rem = 0;
      for (j = 0; j < K; j = j + 1) begin
        feedback = y[j] ^ rem[15];
        rem = {rem[14:0], 1'b0} ^ (feedback ? generator[15:0] : 16'h0);
      end
      for (j = 0; j < 16; j = j + 1) y[254-j] = rem[j];
      y[255] = ^y[254:0];
      encode = y;
    end
  endfunction

  // Give codeword r of the pair made of two kept blocks
  function automatic [N-1:0] pair_row(input integer previous, input integer id, input integer r);
    integer q;
    reg [N-1:0] y;
    begin
      for (q = 0; q < ROWS; q = q + 1) y[q] = (previous < 0) ? 1'b0 : data[previous*ROWS+q][r];
      y[N-1:ROWS] = data[id*ROWS+r];
      pair_row = y;
    end
  endfunction

  // Encode block id from the block before it
  task automatic encode_block(input integer previous, input integer id);
    integer r, c;
    reg [N-1:0] y;
    begin
      for (r = 0; r < ROWS; r = r + 1) begin
        y = pair_row(previous, id, r);
        for (c = 0; c < INFO; c = c + 1) y[ROWS+c] = $urandom % 2;
        y = encode(y);
        data[id*ROWS+r] = y[N-1:ROWS];
      end
    end
  endtask

  // Flip one bit of a block
  task automatic flip(input integer id, input integer r, input integer c);
    begin
      data[id*ROWS+r][c] = !data[id*ROWS+r][c];
    end
  endtask

  // Find the bad rows of pair j from the final blocks
  task automatic check_rows(input integer previous, input integer id);
    integer r;
    begin
      b_row_bad[id] = 1'b0;
      for (r = 0; r < ROWS; r = r + 1) begin
        if (!is_codeword(pair_row(previous, id, r))) b_row_bad[id] = 1'b1;
      end
    end
  endtask

  // Plan a chain with the scheduler's timing
  // Blocks start at most 40 cycles apart, beat 31 comes 31 to 39 cycles after the start, step
  // k starts five cycles after block k's last beat, and the chain ends by a timeout, so the
  // flush runs steps e+1 to e+6 32 cycles apart from max(T_e + 32, t0_e + 45). Block j is
  // copied from T_{j+6} + 48.
  integer flips_wanted = 0;
  integer flush_end;

  task automatic plan_chain(input integer number, input integer count, input integer start,
                            input integer slack, input integer bad_bits, input integer start_bad,
                            input integer hidden);
    integer k, first, t_last, idle, extra, r, c;
    integer step[0:BLOCKS+6];
    integer n_iters[0:BLOCKS];
    begin
      first = blocks;
      for (k = 0; k < count; k = k + 1) begin
        b_number[first+k] = (number + k) % 16;
        b_t0[first+k] = (k == 0) ? start : t_last + 1 + idle;
        extra = (slack != 0) ? $urandom % (slack + 1) : 0;
        t_last = b_t0[first+k] + 31 + extra;
        idle = (slack != 0) ? $urandom % (9 - extra) : 0;
        step[k] = t_last + 5;
        n_iters[k] = 1 + $urandom % 4;
        b_seq[first+k] = $urandom;
        b_start[first+k] = (k == 0);
        b_end[first+k] = (k == count - 1);
        encode_block(k == 0 ? -1 : first + k - 1, first + k);

        // Flip a bit before the next block is encoded, so only the block's own pair sees it, as
        // after a miscorrection in the last decode of the pair ahead
        if (k > 0 && k < count - 1 && k <= hidden)
          flip(first + k, $urandom % ROWS, $urandom % ROWS);
      end
      step[count] = step[count-1] + 32;
      if (step[count] < b_t0[first+count-1] + 45) step[count] = b_t0[first+count-1] + 45;
      for (k = count + 1; k < count + 6; k = k + 1) step[k] = step[k-1] + 32;
      flush_end = step[count+5];
      for (k = 0; k < count; k = k + 1) begin
        b_copy[first+k] = step[k+6] + 48;
        b_forced[first+k] = (count == 1);
        b_decodes[first+k] = (k == 0 ? 0 : n_iters[k]) + (k == count - 1 ? 0 : n_iters[k+1]);
        b_fails[first+k] = ($urandom % 6 == 0) ? 1 + $urandom % 256 : 0;
        if (count == 1) b_fails[first+k] = 0;
        b_free[first+k] = NEVER;
      end

      // Flip bits after the chain is encoded, so both pairs of a bit see it
      for (k = 0; k < bad_bits; k = k + 1) begin
        r = $urandom % ROWS;
        c = $urandom % ROWS;
        flip(first + $urandom % count, r, c);
      end
      if (start_bad != 0) flip(first, $urandom % ROWS, $urandom % ROWS);
      for (k = 0; k < count; k = k + 1) begin
        if (k == 0) b_row_bad[first] = 1'b0;
        else check_rows(first + k - 1, first + k);
      end
      blocks = first + count;
    end
  endtask

  // Model the frame store's egress read, data MGW_EG_RD_LAT cycles after the request
  // Bank 8h + k of tile row r holds tile (r, (k - r) mod 8), and the other half's words are
  // unknown.
  wire eg_rd_valid;
  wire [1:0] eg_rd_set;
  wire [3:0] eg_rd_stripe;
  wire eg_rd_stair;
  wire eg_rd_half;
  reg eg_rd_data_valid = 1'b0;
  reg [16*N-1:0] eg_rd_h;
  reg [RD_LAT-2:0] rd_valid_pipe = 0;
  reg [6:0] rd_addr_pipe[0:RD_LAT-2];
  reg [16*N-1:0] read_rows;
  reg [6:0] read_addr;
  integer store_id[0:15];
  integer stage, a, k, j, r;

  always @(posedge clk) begin
    rd_valid_pipe[0] <= eg_rd_valid && rst_n;
    rd_addr_pipe[0]  <= {eg_rd_stripe, eg_rd_set, eg_rd_half};
    for (stage = 1; stage < RD_LAT - 1; stage = stage + 1) begin
      rd_valid_pipe[stage] <= rd_valid_pipe[stage-1] && rst_n;
      rd_addr_pipe[stage]  <= rd_addr_pipe[stage-1];
    end
    eg_rd_data_valid <= rd_valid_pipe[RD_LAT-2] && rst_n;
    read_rows = {16 * N{1'bx}};
    if (rd_valid_pipe[RD_LAT-2]) begin
      read_addr = rd_addr_pipe[RD_LAT-2];
      j = {read_addr[6], read_addr[2:0]};
      r = read_addr[5:3];
      for (a = 0; a < 16; a = a + 1) begin
        for (k = 0; k < 8; k = k + 1) begin
          read_rows[(a*16+8*read_addr[0]+k)*16+:16] =
              data[store_id[j]*ROWS+16*r+a][16*((k-r+8)%8)+:16];
        end
      end
    end
    eg_rd_h <= read_rows;
  end

  // Drive tready
  reg ready_random = 1'b0;
  reg stall = 1'b0;
  reg tready = 1'b1;
  reg hold_enable = 1'b0;
  integer hold_block = -1;
  integer hold_beat = 0;
  wire hold_now;
  wire info_ready = tready && !hold_now;

  always @(posedge clk) begin
    tready <= !stall && (!ready_random || ($urandom % 3 != 0));
  end

  // Connect the design
  reg copy_valid = 1'b0;
  reg [3:0] copy_block;
  reg [15:0] copy_seq;
  reg [11:0] copy_stamp;
  reg [3:0] copy_decodes;
  reg copy_chain_start;
  reg copy_chain_end;
  reg copy_status_valid = 1'b0;
  reg [8:0] copy_fails;
  reg copy_forced;
  wire tvalid;
  wire [`MGW_INFO_W-1:0] tdata;
  wire [`MGW_INFO_TUSER_W-1:0] tuser;
  wire tlast;
  wire ev_frame_out;
  wire ev_uncorrectable;
  wire eg_drop;
  wire ev_drop_egress;

  mgw_egress #(
      .HARD(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .done_valid        (1'b0),
      .done_set          (2'd0),
      .done_seq          (16'd0),
      .done_stamp        (12'd0),
      .done_due          (1'b0),
      .done_mode         (1'b0),
      .status_valid      (1'b0),
      .status_halves     (4'd0),
      .status_early      (1'b0),
      .status_fails      (9'd0),
      .copy_valid        (copy_valid),
      .copy_block        (copy_block),
      .copy_seq          (copy_seq),
      .copy_stamp        (copy_stamp),
      .copy_decodes      (copy_decodes),
      .copy_chain_start  (copy_chain_start),
      .copy_chain_end    (copy_chain_end),
      .copy_status_valid (copy_status_valid),
      .copy_fails        (copy_fails),
      .copy_forced       (copy_forced),
      .eg_rd_valid       (eg_rd_valid),
      .eg_rd_set         (eg_rd_set),
      .eg_rd_stripe      (eg_rd_stripe),
      .eg_rd_stair       (eg_rd_stair),
      .eg_rd_half        (eg_rd_half),
      .eg_rd_data_valid  (eg_rd_data_valid),
      .eg_rd_h           (eg_rd_h),
      .eg_launch         (),
      .eg_launch_set     (),
      .eg_drain          (),
      .eg_drain_set      (),
      .m_axis_info_tvalid(tvalid),
      .m_axis_info_tready(info_ready),
      .m_axis_info_tdata (tdata),
      .m_axis_info_tuser (tuser),
      .m_axis_info_tlast (tlast),
      .eg_drop           (eg_drop),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .ev_drop_egress    (ev_drop_egress)
  );

  // Send each copy command in C - 3 and its status in C + 4, as the scheduler does
  integer status_id = -1;
  integer copy_id = -1;
  integer copy_cycle = -NEVER;

  always @(posedge clk) begin
    copy_valid <= 1'b0;
    copy_status_valid <= 1'b0;

    // Fill the fields with noise between their pulses
    // Egress must take each field only with its valid, as the scheduler gives no other guarantee.
    copy_block <= $urandom;
    copy_seq <= $urandom;
    copy_stamp <= $urandom;
    copy_decodes <= $urandom;
    copy_chain_start <= $urandom;
    copy_chain_end <= $urandom;
    copy_fails <= $urandom;
    copy_forced <= $urandom;
    if (rst_n && next_event < blocks && cycle + 1 == b_copy[next_event] - 3) begin
      copy_valid <= 1'b1;
      copy_block <= b_number[next_event];
      copy_seq <= b_seq[next_event];
      copy_stamp <= b_t0[next_event];
      copy_decodes <= b_decodes[next_event];
      copy_chain_start <= b_start[next_event];
      copy_chain_end <= b_end[next_event];
      store_id[b_number[next_event]] = next_event;
      copy_id = next_event;
      copy_cycle = cycle + 4;
      next_event = next_event + 1;
    end
    if (rst_n && copy_id >= 0 && cycle + 1 == copy_cycle + 4) begin
      copy_status_valid <= 1'b1;
      copy_fails <= b_fails[copy_id];
      copy_forced <= b_forced[copy_id];
    end
  end

  // Check the copy reads, in C - 2 + 2s for tile row s
  integer s;
  reg read_due;

  always @(posedge clk) begin
    if (rst_n) begin
      read_due = 1'b0;
      s = (cycle - (copy_cycle - 2)) / 2;
      if (copy_id >= 0 && cycle >= copy_cycle - 2 && (cycle - copy_cycle) % 2 == 0 && s < 8)
        read_due = 1'b1;
      if (eg_rd_valid != read_due || (eg_rd_valid && (!eg_rd_stair ||
          eg_rd_stripe != {b_number[copy_id][3], s[2:0]} ||
          eg_rd_set != b_number[copy_id][2:1] || eg_rd_half != b_number[copy_id][0]))) begin
        $error("[%0d] copy read %b stair %b stripe %0d set %0d half %b, expected %b for block %0d",
               cycle, eg_rd_valid, eg_rd_stair, eg_rd_stripe, eg_rd_set, eg_rd_half, read_due,
               copy_id);
        errors = errors + 1;
      end
    end
  end

  // Decide the drop of each copy from the slot's last kept block and its beat 28
  integer owner[0:7];
  integer out_q[$];
  integer drops = 0;
  integer kept = 0;
  integer id;
  reg drop_due;

  always @(posedge clk) begin
    if (rst_n) begin
      drop_due = 1'b0;
      if (copy_id >= 0 && cycle == copy_cycle) begin
        id = owner[b_number[copy_id]%8];
        drop_due = (id >= 0) && (b_free[id] > cycle - 1);
        if (drop_due) begin
          drops = drops + 1;
        end else begin
          owner[b_number[copy_id]%8] = copy_id;
          out_q.push_back(copy_id);
          kept = kept + 1;
        end
      end
      if (eg_drop != drop_due || ev_drop_egress != drop_due) begin
        $error("[%0d] eg_drop %b ev_drop_egress %b, expected %b", cycle, eg_drop, ev_drop_egress,
               drop_due);
        errors = errors + 1;
      end
    end
  end

  // Hold beat 27 of one block on the output, so that the next copies into its slot are dropped
  // The head and beat count are copied at the clock edge, so that tready does not race them.
  integer head_id = -1;
  integer head_beat = 0;

  assign hold_now = hold_enable && tvalid && head_id == hold_block && head_beat == hold_beat;

  // Compare every beat, its timing and the events
  reg [`MGW_INFO_W-1:0] exp_data;
  reg [`MGW_INFO_TUSER_W-1:0] exp_user;
  reg [31:0] status;
  reg [ROWS-1:0] row;
  reg beat_held = 1'b0;
  reg expect_next = 1'b0;
  integer beat = 0;
  integer last_end = -NEVER;
  integer first_due;
  integer blocks_out = 0;
  integer bad_beats = 0;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_held <= 1'b0;
      expect_next = 1'b0;
    end else begin
      if (expect_next && !tvalid) begin
        $error("[%0d] beat %0d of block %0d late with the output ready", cycle, beat, out_q[0]);
        errors = errors + 1;
      end
      expect_next = 1'b0;
      if (tvalid && out_q.size() == 0) begin
        $error("[%0d] beat with no kept block", cycle);
        errors = errors + 1;
      end else if (tvalid) begin
        id = out_q[0];
        if (!beat_held && beat == 0) begin
          b_first[id] = cycle;
          first_due   = b_t0[id] + LAUNCH + `MGW_EG_OUT_LAT;
          if (last_end + 1 > first_due) first_due = last_end + 1;
          if (cycle != first_due) begin
            $error("[%0d] block %0d first beat valid, expected in cycle %0d", cycle, id, first_due);
            errors = errors + 1;
          end
        end
        if (!beat_held && beat == FREE_BEAT) b_free[id] = cycle;
        status = {
          b_end[id],
          (b_fails[id] != 0) || b_forced[id] || b_row_bad[id],
          b_fails[id],
          b_start[id],
          b_decodes[id],
          b_seq[id]
        };
        exp_data = 0;
        for (i = 0; i < 4; i = i + 1) begin
          row = data[id*ROWS+4*beat+i];
          exp_data[INFO*i+:INFO] = row[INFO-1:0];
        end
        exp_user = {(beat == BEATS - 1) ? status : 32'h0, 1'b1, beat == 0};
        if (tdata !== exp_data || tuser !== exp_user || tlast !== (beat == BEATS - 1)) begin
          if (bad_beats < 5)
            $error(
                "[%0d] block %0d beat %0d: tuser %h expected %h, data %s",
                cycle,
                id,
                beat,
                tuser,
                exp_user,
                tdata === exp_data ? "equal" : "differs"
            );
          bad_beats = bad_beats + 1;
          errors = errors + 1;
        end
      end
      if (tvalid && info_ready) begin
        if (ev_frame_out != (beat == BEATS - 1) ||
            ev_uncorrectable != (beat == BEATS - 1 && status[30])) begin
          $error("[%0d] block %0d beat %0d: events %b%b", cycle, id, beat, ev_frame_out,
                 ev_uncorrectable);
          errors = errors + 1;
        end
        beat = beat + 1;
        expect_next = (beat < BEATS);
        if (beat == BEATS) begin
          void'(out_q.pop_front());
          beat = 0;
          last_end = cycle;
          blocks_out = blocks_out + 1;
          if (status[30] || status[20] || status[31] || blocks_out % 16 == 0)
            $display(
                "[%0d] block %0d (number %0d) out, status %h", cycle, id, b_number[id], status
            );
        end
      end else if (ev_frame_out || ev_uncorrectable) begin
        $error("[%0d] event pulse without a last-beat handshake", cycle);
        errors = errors + 1;
      end
      beat_held <= tvalid && !info_ready;
      head_id   <= (out_q.size() != 0) ? out_q[0] : -1;
      head_beat <= beat;
    end
  end

  // Wait until every planned block has been copied and every kept block sent
  task automatic wait_idle;
    begin
      while (next_event < blocks || cycle < copy_cycle + 30 || out_q.size() != 0) @(posedge clk);
      repeat (4) @(posedge clk);
    end
  endtask

  integer out_before = 0;
  integer drops_before = 0;
  integer planned_before = 0;

  task automatic begin_part(input string name);
    begin
      $display("[%0d] %s", cycle, name);
      out_before = blocks_out;
      drops_before = drops;
      planned_before = blocks;
    end
  endtask

  // Check that every block planned in the part was sent or dropped, and any drop limit
  task automatic end_part(input string name, input integer max_drops);
    integer planned;
    begin
      planned = blocks - planned_before;
      if (blocks_out - out_before + drops - drops_before != planned ||
          drops - drops_before > max_drops) begin
        $error("%s: %0d blocks out and %0d dropped of %0d, at most %0d drops expected", name,
               blocks_out - out_before, drops - drops_before, planned, max_drops);
        errors = errors + 1;
      end else begin
        $display("[%0d] %s: %0d blocks out, %0d dropped", cycle, name, blocks_out - out_before,
                 drops - drops_before);
      end
    end
  endtask

  integer next_number = 0;
  integer t;
  integer first;
  integer want;

  // Start a chain when the last one's flush has ended
  task automatic chain(input integer count, input integer gap, input integer slack,
                       input integer bad_bits, input integer start_bad, input integer hidden);
    begin
      plan_chain(next_number, count, (blocks == 0 || flush_end < cycle ? cycle : flush_end) + gap,
                 slack, bad_bits, start_bad, hidden);
      next_number = next_number + count + (gap % 2);
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    for (k = 0; k < 8; k = k + 1) owner[k] = -1;
    for (k = 0; k < 16; k = k + 1) store_id[k] = 0;
    build_generator();
    $display("tb_egress_stair");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    // Run one chain of blocks back to back, every pair a codeword
    begin_part("back-to-back chain");
    chain(64, 20, 0, 0, 0, 0);
    for (k = 1; k < blocks; k = k + 1) begin
      if (b_row_bad[k]) $fatal(1, "encoder left a bad row in block %0d", k);
    end
    wait_idle();
    for (k = planned_before; k < blocks; k = k + 1) begin
      if (b_first[k] != b_t0[k] + LATENCY) begin
        $error("block %0d: first beat %0d cycles after its start of frame with the output ready",
               k, b_first[k] - b_t0[k]);
        errors = errors + 1;
      end
    end
    end_part("back-to-back chain", 0);

    // Run gapped chains with bad rows, a chain of one block and a bad chain start
    begin_part("gapped chains with bad rows");
    chain(12, 7, 8, 0, 0, 3);
    for (k = 1; k <= 4; k = k + 1) begin
      if (b_row_bad[planned_before+k] != (k <= 3)) begin
        $error("block %0d: bad rows %b with a bit flipped before the next block was encoded",
               planned_before + k, b_row_bad[planned_before+k]);
        errors = errors + 1;
      end
    end
    chain(8, 7, 8, 3, 0, 0);
    chain(1, 40, 8, 0, 0, 0);
    chain(2, 3, 8, 0, 1, 0);
    chain(10, 50, 8, 2, 0, 0);
    want = 0;
    for (k = planned_before; k < blocks; k = k + 1) if (b_row_bad[k]) want = want + 1;
    $display("[%0d] %0d blocks planned with a bad row in their pair", cycle, want);
    if (want < 3 || !b_row_bad[planned_before+22]) begin
      $error("bad pairs not planned as intended");
      errors = errors + 1;
    end
    wait_idle();
    end_part("gapped chains with bad rows", 0);

    // Stall the output within the store's tolerance
    begin_part("stall within the tolerance");
    chain(30, 10, 0, 0, 0, 0);
    t = b_t0[blocks-30] + LATENCY + 3 * BEATS + 5;
    while (cycle < t) @(posedge clk);
    stall = 1'b1;
    repeat (140) @(posedge clk);
    stall = 1'b0;
    wait_idle();
    end_part("stall within the tolerance", 0);

    // Stall past the tolerance, and keep every block of the next chain
    begin_part("stall past the tolerance");
    chain(40, 10, 0, 0, 0, 0);
    chain(10, 10, 4, 0, 0, 0);
    hold_block = blocks - 48;
    hold_beat  = FREE_BEAT - 1;
    hold_enable <= 1'b1;
    while (!hold_now) @(posedge clk);
    repeat (700) @(posedge clk);
    hold_enable <= 1'b0;
    wait_idle();
    if (drops == drops_before) begin
      $error("no block dropped with beat 27 held for 700 cycles");
      errors = errors + 1;
    end
    for (k = blocks - 10; k < blocks; k = k + 1) begin
      if (b_free[k] == NEVER) begin
        $error("block %0d of the chain after the stall was not sent", k);
        errors = errors + 1;
      end
    end
    end_part("stall past the tolerance", 40);

    // Hold beat 29 of a block while the next block of its slot is kept
    begin_part("hold after beat 28");
    chain(20, 10, 0, 0, 0, 0);
    hold_block = blocks - 17;
    hold_beat  = FREE_BEAT + 1;
    hold_enable <= 1'b1;
    while (!hold_now) @(posedge clk);
    t = cycle;
    while (cycle < b_copy[hold_block+8] + 5) @(posedge clk);
    hold_enable <= 1'b0;
    if (owner[b_number[hold_block]%8] != hold_block + 8 || b_copy[hold_block+8] <= t) begin
      $error("block %0d was not kept while beat 29 of block %0d waited", hold_block + 8,
             hold_block);
      errors = errors + 1;
    end
    wait_idle();
    end_part("hold after beat 28", 20);

    // Apply random backpressure to gapped chains
    begin_part("random backpressure");
    ready_random = 1'b1;
    chain(20, 9, 8, 1, 0, 0);
    chain(3, 12, 4, 0, 0, 0);
    wait_idle();
    ready_random = 1'b0;
    end_part("random backpressure", 23);

    // Reset in mid-chain, then start again from block 0
    begin_part("reset");
    chain(12, 10, 8, 0, 0, 0);
    t = b_copy[blocks-12] + 120;
    while (cycle < t) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    next_event = blocks;
    copy_id = -1;
    copy_cycle = -NEVER;
    out_q.delete();
    beat = 0;
    last_end = -NEVER;
    for (k = 0; k < 8; k = k + 1) owner[k] = -1;
    rst_n <= 1'b1;
    t = cycle;
    while (cycle < t + 500) begin
      @(posedge clk);
      if (tvalid || eg_rd_valid) begin
        $error("egress active after reset with nothing copied");
        errors = errors + 1;
      end
    end
    next_number = 0;
    begin_part("after reset");
    chain(9, 5, 8, 1, 0, 0);
    wait_idle();
    end_part("after reset", 0);

    if (errors != 0) $display("tb_egress_stair: %0d errors", errors);
    else $display("tb_egress_stair: done");
    done = 1'b1;
  end

endmodule
