// Egress unit testbench

`include "mgw_defs.vh"

module tb_egress;

  localparam integer N = `MGW_N;
  localparam integer K = `MGW_K;
  localparam integer BEATS = `MGW_BEATS_OUT;
  localparam integer LAUNCH = `MGW_LAUNCH;
  localparam integer LAUNCH_6 = `MGW_LAUNCH_6;
  localparam integer OUT_LAT = `MGW_EG_OUT_LAT;
  localparam integer RD_LAT = `MGW_EG_RD_LAT;
  localparam integer LEAD = `MGW_EG_ROT_LAT;
  localparam integer REQ_LEAD = `MGW_FB_REQ_LEAD;
  localparam integer DRAIN_BEAT = 111;
  localparam integer NEVER = 1 << 30;
  localparam integer FRAMES = 64;
  localparam [8:0] POLY = 9'h11D;

  // Generate clock, reset and time base
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [`MGW_STAMP_W-1:0] time_now;
  integer cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) time_now <= 0;
    else time_now <= time_now + 1'b1;
  end

  // Drive the decode-end records
  reg done_valid = 1'b0;
  reg [1:0] done_set = 0;
  reg [15:0] done_seq = 0;
  reg [11:0] done_stamp = 0;
  reg done_due = 1'b0;
  reg done_mode = 1'b0;
  integer done_id = 0;
  reg status_valid = 1'b0;
  reg [3:0] status_halves = 0;
  reg status_early = 1'b0;
  reg [8:0] status_fails = 0;

  // Model the state store read path
  reg [N-1:0] st_rows[0:3][0:N-1];
  wire eg_rd_valid;
  wire [1:0] eg_rd_set;
  wire [3:0] eg_rd_stripe;
  reg [RD_LAT-2:0] rd_valid_pipe = 0;
  reg [1:0] rd_set_pipe[0:RD_LAT-2];
  reg [3:0] rd_stripe_pipe[0:RD_LAT-2];
  reg eg_rd_data_valid;
  reg [16*N-1:0] eg_rd_h;
  integer r;

  // Return each read MGW_EG_RD_LAT cycles after its request, in bank order
  // Word b of row a of stripe R holds columns 16((b - R) mod 16) to 16((b - R) mod 16) + 15.
  integer b;
  reg [3:0] read_tile;

  always @(posedge clk) begin
    rd_valid_pipe[0] <= eg_rd_valid && rst_n;
    rd_set_pipe[0] <= eg_rd_set;
    rd_stripe_pipe[0] <= eg_rd_stripe;
    for (r = 1; r < RD_LAT - 1; r = r + 1) begin
      rd_valid_pipe[r] <= rd_valid_pipe[r-1] && rst_n;
      rd_set_pipe[r] <= rd_set_pipe[r-1];
      rd_stripe_pipe[r] <= rd_stripe_pipe[r-1];
    end
    eg_rd_data_valid <= rd_valid_pipe[RD_LAT-2] && rst_n;
    for (r = 0; r < 16; r = r + 1) begin
      for (b = 0; b < 16; b = b + 1) begin
        read_tile = b - rd_stripe_pipe[RD_LAT-2];
        eg_rd_h[r*N+b*16+:16] <=
            st_rows[rd_set_pipe[RD_LAT-2]][16*rd_stripe_pipe[RD_LAT-2]+r][read_tile*16+:16];
      end
    end
  end

  // Drive tready
  reg ready_random = 1'b0;
  reg stall = 1'b0;
  reg tready = 1'b1;

  always @(posedge clk) begin
    tready <= !stall && (!ready_random || ($urandom % 2 == 0));
  end

  // Connect the design
  wire eg_launch;
  wire [1:0] eg_launch_set;
  wire eg_drain;
  wire [1:0] eg_drain_set;
  wire tvalid;
  wire [`MGW_INFO_W-1:0] tdata;
  wire [`MGW_INFO_TUSER_W-1:0] tuser;
  wire tlast;
  wire ev_frame_out;
  wire ev_uncorrectable;

  mgw_egress #(
      .HARD(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .done_valid        (done_valid),
      .done_set          (done_set),
      .done_seq          (done_seq),
      .done_stamp        (done_stamp),
      .done_due          (done_due),
      .done_mode         (done_mode),
      .status_valid      (status_valid),
      .status_halves     (status_halves),
      .status_early      (status_early),
      .status_fails      (status_fails),
      .copy_valid        (1'b0),
      .copy_block        (4'd0),
      .copy_seq          (16'd0),
      .copy_stamp        (12'd0),
      .copy_decodes      (4'd0),
      .copy_chain_start  (1'b0),
      .copy_chain_end    (1'b0),
      .copy_status_valid (1'b0),
      .copy_fails        (9'd0),
      .copy_forced       (1'b0),
      .eg_rd_valid       (eg_rd_valid),
      .eg_rd_set         (eg_rd_set),
      .eg_rd_stripe      (eg_rd_stripe),
      .eg_rd_stair       (),
      .eg_rd_half        (),
      .eg_rd_data_valid  (eg_rd_data_valid),
      .eg_rd_h           (eg_rd_h),
      .eg_launch         (eg_launch),
      .eg_launch_set     (eg_launch_set),
      .eg_drain          (eg_drain),
      .eg_drain_set      (eg_drain_set),
      .m_axis_info_tvalid(tvalid),
      .m_axis_info_tready(tready),
      .m_axis_info_tdata (tdata),
      .m_axis_info_tuser (tuser),
      .m_axis_info_tlast (tlast),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .eg_drop           (),
      .ev_drop_egress    ()
  );

  // Run the staircase testbench beside the product one
  wire stair_done;
  integer stair_errors;

  tb_egress_stair u_stair (
      .done  (stair_done),
      .errors(stair_errors)
  );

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

  function automatic [7:0] gf_pow(input integer e);
    integer i;
    begin
      gf_pow = 8'h01;
      for (i = 0; i < e % 255; i = i + 1) gf_pow = gf_mul(gf_pow, 8'h02);
    end
  endfunction

  reg [ 7:0] alpha_pow [0:254];
  reg [16:0] generator;

  // Build the generator polynomial from the conjugates of alpha and alpha^3
  task automatic build_generator;
    reg [7:0] coef[0:16];
    integer i, j, e, deg;
    reg [7:0] root;
    begin
      for (i = 0; i < 255; i = i + 1) alpha_pow[i] = gf_pow(i);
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
      $display("generator polynomial %h", generator);
    end
  endtask

  // Compute the syndromes of a row, position j weighted by alpha^(254-j)
  task automatic row_syndromes(input [N-1:0] y, output [7:0] s1, output [7:0] s3, output parity);
    integer j;
    begin
      s1 = 0;
      s3 = 0;
      for (j = 0; j < 255; j = j + 1) begin
        if (y[j]) begin
          s1 = s1 ^ alpha_pow[254-j];
          s3 = s3 ^ alpha_pow[(3*(254-j))%255];
        end
      end
      parity = ^y;
    end
  endtask

  // Encode random information bits
  function automatic [N-1:0] random_codeword;
    integer j;
    reg [15:0] rem;
    reg feedback;
    reg [N-1:0] y;
    begin
      y   = 0;
      rem = 0;
      for (j = 0; j < K; j = j + 1) begin
        y[j] = $urandom % 2;
        feedback = y[j] ^ rem[15];
        rem = {rem[14:0], 1'b0} ^ (feedback ? generator[15:0] : 16'h0);
      end
      for (j = 0; j < 16; j = j + 1) y[254-j] = rem[j];
      y[255] = ^y[254:0];
      random_codeword = y;
    end
  endfunction

  // Keep the expected frames
  reg [N-1:0] f_rows[0:FRAMES-1][0:N-1];
  reg [1:0] f_set[0:FRAMES-1];
  reg [15:0] f_seq[0:FRAMES-1];
  reg [3:0] f_halves[0:FRAMES-1];
  reg f_early[0:FRAMES-1];
  reg [8:0] f_fails[0:FRAMES-1];
  reg f_uncorr[0:FRAMES-1];
  reg f_mode[0:FRAMES-1];
  integer f_stamp_cycle[0:FRAMES-1];
  integer f_push_cycle[0:FRAMES-1];
  integer launch_q[$];
  integer out_q[$];
  integer next_id = 0;
  integer errors = 0;
  integer frames_out = 0;
  integer uncorr_out = 0;
  integer last_end = -1000;
  integer launch_cycle = 0;
  integer beat = 0;
  integer max_queue = 0;
  reg pressure = 1'b0;
  reg [3:0] set_busy = 0;
  integer drain_cycle[0:3];
  reg [1:0] next_set = 0;
  reg frame_mode = `MGW_MODE_4;

  // Give the launch offset of a mode
  function automatic integer launch_of(input mode);
    launch_of = mode ? LAUNCH_6 : LAUNCH;
  endfunction

  // Make a frame of codewords, optionally with one bad row
  task automatic make_frame(input integer id, input integer bad_row, input integer bad_pos,
                            input [8:0] fails);
    integer i;
    reg [7:0] s1, s3;
    reg p;
    begin
      for (i = 0; i < N; i = i + 1) begin
        f_rows[id][i] = random_codeword();
        row_syndromes(f_rows[id][i], s1, s3, p);
        if (s1 != 0 || s3 != 0 || p != 0) $fatal(1, "encoder gave a non-codeword row");
      end
      if (bad_row >= 0) f_rows[id][bad_row][bad_pos] = !f_rows[id][bad_row][bad_pos];
      f_seq[id] = $urandom;
      f_halves[id] = 1 + $urandom % 8;
      f_early[id] = $urandom % 2;
      f_fails[id] = fails;
      f_uncorr[id] = (fails != 0) || (bad_row >= 0);
      f_mode[id] = frame_mode;
    end
  endtask

  // Present one queued record a clock, stamped age cycles before that clock
  // The record comes two cycles ahead of the decode end and is due once the frame may be read,
  // two cycles ahead of its launch. The status follows in the decode end cycle.
  integer push_q[$];
  integer age_q[$];
  integer push_id;
  integer push_age;
  integer status_pipe[0:LEAD-1];
  integer stage;

  initial for (stage = 0; stage < LEAD; stage = stage + 1) status_pipe[stage] = -1;

  always @(posedge clk) begin
    if (push_q.size() != 0) begin
      push_id  = push_q.pop_front();
      push_age = age_q.pop_front();
      done_valid <= 1'b1;
      done_set <= f_set[push_id];
      done_seq <= f_seq[push_id];
      done_stamp <= time_now + 1'b1 - push_age[11:0];
      done_due <= (push_age + LEAD >= launch_of(f_mode[push_id]));
      done_mode <= f_mode[push_id];
      done_id <= push_id;
    end else begin
      push_id = -1;
      done_valid <= 1'b0;
    end
    if (status_pipe[LEAD-1] >= 0) begin
      status_valid  <= 1'b1;
      status_halves <= f_halves[status_pipe[LEAD-1]];
      status_early  <= f_early[status_pipe[LEAD-1]];
      status_fails  <= f_fails[status_pipe[LEAD-1]];
    end else begin
      status_valid  <= 1'b0;
      status_halves <= $urandom;
      status_early  <= $urandom;
      status_fails  <= $urandom;
    end
    for (stage = LEAD - 1; stage > 0; stage = stage - 1) status_pipe[stage] = status_pipe[stage-1];
    status_pipe[0] = push_id;
    if (!rst_n) for (stage = 0; stage < LEAD; stage = stage + 1) status_pipe[stage] = -1;
  end

  // Push a frame whose start of frame was age cycles ago
  task automatic push_frame(input integer id, input integer age);
    integer i;
    begin
      @(negedge clk);
      if (set_busy[next_set]) begin
        $error("set %0d reused before its drain", next_set);
        errors = errors + 1;
      end
      f_set[id] = next_set;
      for (i = 0; i < N; i = i + 1) st_rows[next_set][i] = f_rows[id][i];
      set_busy[next_set] = 1'b1;
      drain_cycle[next_set] = NEVER;
      launch_q.push_back(id);
      next_set = next_set + 1'b1;
      push_q.push_back(id);
      age_q.push_back(age);
      while (push_q.size() != 0) @(negedge clk);
    end
  endtask

  // Follow the read of each frame's stripe 0, which runs ahead of its launch
  integer first_read_cycle = -1;
  integer early_reads = 0;
  reg [1:0] first_read_set;

  always @(posedge clk) begin
    if (rst_n && eg_rd_valid && eg_rd_stripe == 0) begin
      if (first_read_cycle >= 0) begin
        $error("second stripe 0 read before a launch");
        errors = errors + 1;
      end
      first_read_cycle = cycle;
      first_read_set   = eg_rd_set;
    end
  end

  // Record pushes, launches and drains
  integer id, expected;
  always @(posedge clk) begin
    if (rst_n) begin
      if (done_valid) begin
        id = done_id;
        f_push_cycle[id] = cycle;
        f_stamp_cycle[id] = cycle - ((time_now - done_stamp) & 12'hFFF);
      end
      if (launch_q.size() > max_queue) max_queue = launch_q.size();
      if (tvalid && !tready) pressure = 1'b1;
      if (eg_launch) begin
        id = launch_q.pop_front();
        expected = f_stamp_cycle[id] + launch_of(f_mode[id]);
        if (f_push_cycle[id] + LEAD > expected) expected = f_push_cycle[id] + LEAD;
        if (last_end + 1 > expected) expected = last_end + 1;
        if (cycle != expected || eg_launch_set != f_set[id]) begin
          $error("frame %0d launched in cycle %0d set %0d, expected cycle %0d set %0d", id, cycle,
                 eg_launch_set, expected, f_set[id]);
          errors = errors + 1;
        end

        // Read stripe 0 two cycles ahead, or earlier while the previous frame is leaving, and
        // never before the decisions are final in cycle L - 1
        if (first_read_cycle < 0 || first_read_set != f_set[id] ||
            first_read_cycle > cycle - LEAD ||
            (cycle != last_end + 1 && first_read_cycle != cycle - LEAD) ||
            first_read_cycle + LEAD < f_stamp_cycle[id] + launch_of(
                f_mode[id]
            )) begin
          $error("frame %0d launched in cycle %0d after its stripe 0 read in cycle %0d set %0d",
                 id, cycle, first_read_cycle, first_read_set);
          errors = errors + 1;
        end
        if (first_read_cycle < cycle - LEAD) early_reads = early_reads + 1;
        first_read_cycle = -1;
        launch_cycle = cycle;
        pressure = 1'b0;
        out_q.push_back(id);
        beat = 0;
      end
      if (eg_drain) begin
        if (out_q.size() == 0 || eg_drain_set != f_set[out_q[0]]) begin
          $error("drain of set %0d out of turn", eg_drain_set);
          errors = errors + 1;
        end
        set_busy[eg_drain_set] = 1'b0;
      end
    end
  end

  // Keep every RAM read of a set ahead of a decode that may start in it
  // A set counts as free at slot start S when eg_drain pulsed in S - 2 or earlier, and the first
  // engine read of a frame decoding into it can reach the RAM in S.
  always @(posedge clk) begin
    if (rst_n) begin
      if (eg_drain) drain_cycle[eg_drain_set] = cycle;
      if (eg_rd_valid && cycle + REQ_LEAD > drain_cycle[eg_rd_set] + 1) begin
        $error("read of set %0d stripe %0d reaches the RAM in cycle %0d, after its drain in %0d",
               eg_rd_set, eg_rd_stripe, cycle + REQ_LEAD, drain_cycle[eg_rd_set]);
        errors = errors + 1;
      end
    end
  end

  // Time each stripe read and the drain from the beats
  // Stripe 1 is read at the launch, and stripe k from 2 on in the cycle before beat 8k - 9 is
  // first valid, when the last pair of stripe k - 2 leaves its buffer.
  integer read_cycle[0:15];
  integer beat_next = 0;
  integer beat_index;
  reg beat_held = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_held <= 1'b0;
    end else begin
      if (eg_rd_valid) read_cycle[eg_rd_stripe] = cycle;
      if ((eg_rd_valid && eg_rd_stripe == 1) != eg_launch) begin
        $error("read of stripe 1 apart from the launch in cycle %0d", cycle);
        errors = errors + 1;
      end
      beat_index = tuser[`MGW_TUSER_SOF] ? 0 : beat_next;
      if (tvalid && !beat_held) begin
        if (beat_index % 8 == 7 && beat_index <= DRAIN_BEAT &&
            read_cycle[beat_index/8+2] != cycle - 1) begin
          $error("beat %0d first valid in cycle %0d, stripe %0d read in cycle %0d", beat_index,
                 cycle, beat_index / 8 + 2, read_cycle[beat_index/8+2]);
          errors = errors + 1;
        end
        if ((beat_index == DRAIN_BEAT) != eg_drain) begin
          $error("beat %0d first valid in cycle %0d with eg_drain %b", beat_index, cycle, eg_drain);
          errors = errors + 1;
        end
      end else if (eg_drain) begin
        $error("eg_drain in cycle %0d with no new beat", cycle);
        errors = errors + 1;
      end
      if (tvalid && tready) beat_next <= beat_index + 1;
      beat_held <= tvalid && !tready;
    end
  end

  // Compare every accepted beat
  reg [`MGW_INFO_W-1:0] exp_data;
  reg [`MGW_INFO_TUSER_W-1:0] exp_user;
  reg [31:0] status;
  integer bad_beats = 0;
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      id = out_q[0];
      status = {1'b0, f_uncorr[id], f_fails[id], f_early[id], f_halves[id], f_seq[id]};
      exp_data[K-1:0] = f_rows[id][2*beat][K-1:0];
      exp_data[2*K-1:K] = (beat < BEATS - 1) ? f_rows[id][2*beat+1][K-1:0] : {K{1'b0}};
      exp_user = {(beat == BEATS - 1) ? status : 32'h0, beat < BEATS - 1, beat == 0};
      if (tdata !== exp_data || tuser !== exp_user || tlast !== (beat == BEATS - 1)) begin
        if (bad_beats < 5)
          $error(
              "frame %0d beat %0d: tuser %h expected %h, data %s",
              id,
              beat,
              tuser,
              exp_user,
              tdata === exp_data ? "equal" : "differs"
          );
        bad_beats = bad_beats + 1;
        errors = errors + 1;
      end
      if (!pressure && cycle != launch_cycle + OUT_LAT + beat) begin
        $error("frame %0d beat %0d accepted in cycle %0d, expected %0d", id, beat, cycle,
               launch_cycle + OUT_LAT + beat);
        errors = errors + 1;
      end
      if (ev_frame_out != (beat == BEATS - 1) ||
          ev_uncorrectable != (beat == BEATS - 1 && f_uncorr[id])) begin
        $error("frame %0d beat %0d: event pulses %b%b", id, beat, ev_frame_out, ev_uncorrectable);
        errors = errors + 1;
      end
      beat = beat + 1;
      if (beat == BEATS) begin
        void'(out_q.pop_front());
        last_end   = cycle;
        frames_out = frames_out + 1;
        if (f_uncorr[id]) uncorr_out = uncorr_out + 1;
        $display("[%0d] frame %0d out: seq %0d status %h, launched %0d cycles after its stamp",
                 cycle, id, f_seq[id], status, launch_cycle - f_stamp_cycle[id]);
      end
    end else if (rst_n && (ev_frame_out || ev_uncorrectable)) begin
      $error("event pulse without a last-beat handshake");
      errors = errors + 1;
    end
  end

  task automatic wait_idle;
    begin
      while (launch_q.size() != 0 || out_q.size() != 0) @(posedge clk);
      repeat (4) @(posedge clk);
    end
  endtask

  task automatic expect_out(input string name, input integer count);
    begin
      if (frames_out != count) begin
        $error("%s: %0d frames out, expected %0d", name, frames_out, count);
        errors = errors + 1;
      end else begin
        $display("[%0d] %s: %0d frames out as expected", cycle, name, frames_out);
      end
    end
  endtask

  integer k, t, base;

  // Stop a run that hangs
  initial begin
    #200000;
    $fatal(1, "tb_egress: timeout in cycle %0d", cycle);
  end

  initial begin
    $display("tb_egress");
    build_generator();
    for (k = 0; k < 4; k = k + 1) drain_cycle[k] = NEVER;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);

    // Launch frames with the output ready
    $display("[%0d] launch timing", cycle);
    make_frame(0, -1, 0, 0);
    push_frame(0, 400);
    make_frame(1, -1, 0, 0);
    push_frame(1, 200);
    wait_idle();
    expect_out("launch timing", 2);

    // Push frames that are already due or late
    $display("[%0d] push when due", cycle);
    make_frame(2, -1, 0, 0);
    push_frame(2, LAUNCH);
    wait_idle();
    make_frame(3, -1, 0, 0);
    push_frame(3, LAUNCH + 77);
    wait_idle();
    make_frame(4, -1, 0, 0);
    push_frame(4, LAUNCH - 1);
    wait_idle();
    make_frame(48, -1, 0, 0);
    push_frame(48, LAUNCH - LEAD);
    wait_idle();
    make_frame(49, -1, 0, 0);
    push_frame(49, LAUNCH - LEAD - 1);
    wait_idle();
    expect_out("push when due", 7);

    // Run at full rate with status variants, stamps 128 cycles apart
    $display("[%0d] full rate", cycle);
    make_frame(5, -1, 0, 0);
    make_frame(6, -1, 0, 3);
    make_frame(7, 250, 17, 0);
    make_frame(8, 3, 255, 0);
    make_frame(9, 239, 100, 0);
    make_frame(10, 0, 5, 0);
    make_frame(11, 255, 240, 0);
    make_frame(12, -1, 0, 256);
    base = cycle;
    for (k = 5; k <= 12; k = k + 1) begin
      t = (k % 2) ? LAUNCH : 400;
      while (cycle < base + 128 * (k - 5) + t) @(posedge clk);
      push_frame(k, t);
    end
    wait_idle();
    expect_out("full rate", 15);

    // Apply random backpressure
    $display("[%0d] random backpressure", cycle);
    ready_random = 1'b1;
    for (k = 13; k < 23; k = k + 1) make_frame(k, (k % 3 == 0) ? 128 + k : -1, k, 0);
    base = cycle;
    for (k = 13; k < 23; k = k + 1) begin
      while (cycle < base + 128 * (k - 13) || set_busy[next_set]) @(posedge clk);
      push_frame(k, 420);
    end
    wait_idle();
    ready_random = 1'b0;
    expect_out("random backpressure", 25);

    // Stall the output with four frames queued
    $display("[%0d] stall with a full queue", cycle);
    for (k = 23; k < 28; k = k + 1) make_frame(k, (k == 26) ? 247 : -1, 9, 0);
    push_frame(23, LAUNCH);
    while (out_q.size() == 0 || out_q[0] != 23 || beat < 113) @(posedge clk);
    stall = 1'b1;
    for (k = 24; k < 28; k = k + 1) begin
      while (set_busy[next_set]) @(posedge clk);
      push_frame(k, 300);
    end
    repeat (600) @(posedge clk);
    if (launch_q.size() != 4) begin
      $error("%0d frames queued during the stall, expected 4", launch_q.size());
      errors = errors + 1;
    end
    stall = 1'b0;
    wait_idle();
    expect_out("stall with a full queue", 30);

    // Launch six-iteration frames with the output ready
    $display("[%0d] six-iteration launch timing", cycle);
    frame_mode = `MGW_MODE_6;
    make_frame(32, -1, 0, 0);
    push_frame(32, 600);
    make_frame(33, -1, 0, 0);
    push_frame(33, 300);
    wait_idle();
    expect_out("six-iteration launch timing", 32);

    // Push six-iteration frames already due, late or one cycle early
    $display("[%0d] six-iteration push when due", cycle);
    make_frame(34, -1, 0, 0);
    push_frame(34, LAUNCH_6);
    wait_idle();
    make_frame(35, -1, 0, 0);
    push_frame(35, LAUNCH_6 + 77);
    wait_idle();
    make_frame(36, -1, 0, 0);
    push_frame(36, LAUNCH_6 - 1);
    wait_idle();
    make_frame(37, -1, 0, 0);
    push_frame(37, LAUNCH);
    wait_idle();
    expect_out("six-iteration push when due", 36);

    // Run at the six-iteration rate, stamps 192 cycles apart, with random backpressure
    $display("[%0d] six-iteration rate with backpressure", cycle);
    for (k = 38; k < 46; k = k + 1) make_frame(k, (k % 3 == 0) ? 64 + k : -1, k, k % 2);
    base = cycle;
    for (k = 38; k < 42; k = k + 1) begin
      t = (k % 2) ? LAUNCH_6 : 560;
      while (cycle < base + 192 * (k - 38) + t) @(posedge clk);
      push_frame(k, t);
    end
    ready_random = 1'b1;
    for (k = 42; k < 46; k = k + 1) begin
      while (cycle < base + 192 * (k - 38) + 620 || set_busy[next_set]) @(posedge clk);
      push_frame(k, 620);
    end
    wait_idle();
    ready_random = 1'b0;
    expect_out("six-iteration rate with backpressure", 44);

    // Return to the four-iteration offset once egress has drained
    $display("[%0d] back to the four-iteration mode", cycle);
    frame_mode = `MGW_MODE_4;
    make_frame(46, -1, 0, 0);
    push_frame(46, 200);
    make_frame(47, -1, 0, 0);
    push_frame(47, 100);
    wait_idle();
    expect_out("back to the four-iteration mode", 46);

    // Reset with frames queued and one leaving
    $display("[%0d] reset", cycle);
    for (k = 28; k < 31; k = k + 1) make_frame(k, -1, 0, 0);
    push_frame(28, LAUNCH);
    for (k = 29; k < 31; k = k + 1) push_frame(k, 400);
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    launch_q.delete();
    out_q.delete();
    first_read_cycle = -1;
    set_busy = 0;
    next_set = 0;
    for (k = 0; k < 4; k = k + 1) drain_cycle[k] = NEVER;
    last_end = -1000;
    rst_n <= 1'b1;
    t = cycle;
    while (cycle < t + 600) begin
      @(posedge clk);
      if (eg_launch || tvalid) begin
        $error("egress active after reset with nothing pushed");
        errors = errors + 1;
      end
    end
    make_frame(31, 100, 0, 0);
    push_frame(31, 430);
    wait_idle();
    expect_out("after reset", 47);

    $display("largest queue seen by the testbench: %0d", max_queue);
    $display("stripe 0 read more than %0d cycles ahead of %0d launches", LEAD, early_reads);
    if (early_reads == 0) begin
      $error("no frame was read ahead of a launch held by backpressure");
      errors = errors + 1;
    end
    wait (stair_done);
    errors = errors + stair_errors;
    if (errors != 0) $fatal(1, "tb_egress: %0d errors", errors);
    $display("PASS tb_egress");
    $finish;
  end

endmodule
