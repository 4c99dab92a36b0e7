// Encoder staircase-mode tests

// Sweep stimulus, one block or frame with its gaps, output stalls and reset
class mgw_enc_sweep_block;
  string      label;
  bit         stair;
  bit [110:0] rows[ENC_SC_ROWS];
  byte        info[];
  int         beats;
  int         tlast_beat;
  int         gap[ENC_BEATS_IN];
  int         stall[ENC_BEATS_IN];
  int         reset_beat = -1;
  int         reset_delay = 1;
  int         reset_cycles = 1;
  int         mode_after_sof = -1;
  int         tail_stall = 0;

  function new(string label, bit stair = 1);
    this.label = label;
    this.stair = stair;
    gap        = '{default: 0};
    stall      = '{default: 0};
    if (stair) begin
      foreach (rows[r]) rows[r] = {$urandom, $urandom, $urandom, $urandom};
      beats = ENC_SC_BEATS;
    end else begin
      info = new[INFO_BITS];
      foreach (info[i]) info[i] = $urandom_range(1, 0);
      beats = ENC_BEATS_IN;
    end
    tlast_beat = beats - 1;
  endfunction

  // Fill the ignored bits with noise
  function bit [477:0] beat_data(int beat);
    bit [479:0] data;
    for (int w = 0; w < 15; w++) data[32*w+:32] = $urandom;
    if (stair) begin
      for (int i = 0; i < 4; i++) data[ENC_SC_INFO*i+:ENC_SC_INFO] = rows[4*beat+i];
      return data[477:0];
    end
    for (int c = 0; c < 239; c++) begin
      data[c] = info[2*beat*239+c][0];
      if (beat < ENC_BEATS_IN - 1) data[239+c] = info[(2*beat+1)*239+c][0];
    end
    return data[477:0];
  endfunction
endclass

// Expected block or frame, built from the accepted input beats
class mgw_enc_sweep_record;
  int         index;
  string      label;
  bit         stair;
  bit         chain_start;
  bit         mode_first;
  bit [110:0] rows[ENC_SC_ROWS];
  byte        info[];
  int         beats_in = 0;
  longint     t_in[ENC_BEATS_IN];
  bit         complete = 0;
  bit [511:0] expected[];
  bit [511:0] seen[];

  function int beats_out();
    return stair ? ENC_SC_BEATS : ENC_BEATS_OUT;
  endfunction

  function int latency();
    return stair ? ENC_LAT_S : `MGW_ENC_LAT;
  endfunction
endclass

// Cycle-exact driver and checker of both encoder streams
// The checker follows the framing, hold and mode rules on its own and takes every coded bit from
// the encoder model. It counts mismatches instead of stopping, so that a sweep reports them all.
class mgw_enc_sweep;
  virtual mgw_tb_if    vif;
  mgw_apb              apb;
  string               name;
  longint              cyc = 0;
  int                  print_max = 12;

  // Driver state
  bit                  enc_ctrl = 1;
  bit                  apb_busy = 0;
  bit                  stall[longint];
  longint              taken_at = -1;
  string               next_label = "idle";
  bit                  ready_loose = 0;
  bit                  check_release = 0;

  // Input side of the model
  bit                  rst_low = 0;
  longint              release_cyc = -1;
  bit                  in_block = 0;
  longint              in_taken = -1;
  mgw_enc_sweep_record current;
  mgw_enc_sweep_record expect_q[$];
  int                  started = 0;
  bit                  mode_run = 0;
  bit                  chain_fresh = 1;
  bit [127:0]          chain_code[ENC_SC_ROWS];
  bit [127:0]          seen_code[ENC_SC_ROWS];
  string               last_label = "idle";
  longint              last_sof = 0;

  // Cycles of s_axis_enc_tready low that the rules give
  bit                  closed[longint];
  bit                  hold = 0;
  int                  mode_close_index = -1;
  longint              mode_close_from = 0;
  longint              mode_old_last = -1000;

  // Output side of the model
  int                  out_beat = 0;
  bit                  pending = 0;
  bit [511:0]          held_data;
  bit                  held_user;
  bit                  held_last;
  longint              prev_accept = -1000;
  bit                  ready_ring[1024];

  // Results
  int                  errors = 0;
  int                  kind_errors[string];
  int                  frames_done = 0;
  int                  framing_errors = 0;
  int                  blocks_checked = 0;
  int                  beats_checked = 0;
  int                  timed_beats = 0;
  int                  exact_beats = 0;
  int                  mode_firsts = 0;
  int                  abandoned = 0;
  int                  releases_checked = 0;
  int                  partial_checked = 0;
  int                  loose_cycles = 0;
  int                  rows_checked = 0;
  int                  holds = 0;

  function new(virtual mgw_tb_if vif, mgw_apb apb, string name);
    this.vif  = vif;
    this.apb  = apb;
    this.name = name;
    ready_ring = '{default: 0};
  endfunction

  // Count a mismatch and print the first ones
  function void fail(string kind, string label, string text);
    errors++;
    if (kind_errors.exists(kind)) kind_errors[kind]++;
    else kind_errors[kind] = 1;
    if (errors <= print_max)
      $display("[%0d] %s: ERROR %s, case \"%s\": %s", cyc, name, kind, label, text);
    if (errors == print_max) $display("%s: further errors are counted only", name);
  endfunction

  function string at(longint cycle);
    return $sformatf("cycle SOF+%0d of \"%s\"", cycle - last_sof, last_label);
  endfunction

  // Input side
  function void store_beat(mgw_enc_sweep_record record);
    int beat = record.beats_in;
    if (record.stair)
      for (int i = 0; i < 4; i++)
        record.rows[4*beat+i] = vif.enc_in_tdata[ENC_SC_INFO*i+:ENC_SC_INFO];
    else
      for (int c = 0; c < 239; c++) begin
        record.info[2*beat*239+c] = vif.enc_in_tdata[c];
        if (beat < ENC_BEATS_IN - 1) record.info[(2*beat+1)*239+c] = vif.enc_in_tdata[239+c];
      end
    record.t_in[beat] = cyc;
    record.beats_in++;
  endfunction

  // Encode with the model, the rows not received being zero
  function void finish_input(mgw_enc_sweep_record record);
    bit [511:0] beats[ENC_BEATS_OUT];
    record.complete = 1;
    in_block = 0;
    mgw_enc_expect_beats(record.stair, record.chain_start, record.rows, record.info, chain_code,
                         beats);
    record.expected = new[record.beats_out()];
    foreach (record.expected[k]) record.expected[k] = beats[k];
  endfunction

  function void close_for(int cycles);
    for (int i = 1; i <= cycles; i++) closed[cyc+i] = 1;
  endfunction

  function void start_record();
    mgw_enc_sweep_record record = new();

    // Close the input at a mode change until the old mode's last beat has left
    if (enc_ctrl != mode_run) begin
      mode_run = enc_ctrl;
      record.mode_first = 1;
      if (expect_q.size() == 0) begin
        closed[cyc+1] = 1;
        mode_old_last = prev_accept;
      end else begin
        mode_close_index = expect_q[$].index;
        mode_close_from  = cyc + 1;
        mode_old_last    = -1;
      end
    end

    record.index = started++;
    record.label = next_label;
    record.stair = enc_ctrl;
    record.seen  = new[record.beats_out()];
    if (record.stair) begin
      record.chain_start = chain_fresh;
      chain_fresh = 0;
    end else begin
      record.info = new[INFO_BITS];
      chain_fresh = 1;
    end
    expect_q.push_back(record);
    current    = record;
    in_block   = 1;
    last_sof   = cyc;
    last_label = record.label;
  endfunction

  function void input_step();
    bit sof;
    bit last;
    int beat;
    if (!(vif.enc_in_tvalid && vif.enc_in_tready)) return;
    in_taken = cyc;
    if ($isunknown({vif.enc_in_tdata, vif.enc_in_tuser, vif.enc_in_tlast})) begin
      fail("input", last_label, "unknown bits on an accepted input beat");
      return;
    end
    if (vif.enc_out_tvalid && !vif.enc_out_tready) begin
      hold = 1;
      holds++;
    end
    sof  = vif.enc_in_tuser[0];
    last = vif.enc_in_tlast;

    // Take a start of frame, cutting a block in progress
    if (sof) begin
      int window = 0;
      if (in_block) begin
        beat = current.beats_in;
        framing_errors++;
        if (current.stair) window = last ? 64 - beat : 33 - beat;
        else window = last ? 256 - beat : 129 - beat;
        finish_input(current);
      end else if (last) window = enc_ctrl ? ENC_SC_BEATS - 1 : ENC_BEATS_OUT - 1;
      start_record();
      store_beat(current);
      if (last) begin
        framing_errors++;
        finish_input(current);
      end
      close_for(window);
      return;
    end
    if (!in_block) return;

    // Close the input for the zero rows or parity beats after the last information beat
    store_beat(current);
    beat = current.beats_in - 1;
    if (current.stair) begin
      if (beat == ENC_SC_BEATS - 1 || last) begin
        if (!last || beat < ENC_SC_BEATS - 1) framing_errors++;
        close_for(ENC_SC_BEATS - 1 - beat);
        finish_input(current);
      end
    end else if (beat == ENC_BEATS_IN - 1 || last) begin
      if (!last || beat < ENC_BEATS_IN - 1) framing_errors++;
      close_for(ENC_BEATS_OUT - 1 - beat);
      finish_input(current);
    end
  endfunction

  // Compare s_axis_enc_tready with the rules in every cycle outside reset
  function void check_ready();
    bit low = closed.exists(cyc) || hold || (mode_close_index >= 0 && cyc >= mode_close_from);
    if (closed.exists(cyc)) closed.delete(cyc);
    if (ready_loose && !low && vif.enc_in_tready === 1'b0) loose_cycles++;
    else if (vif.enc_in_tready !== !low)
      fail("ready", last_label, $sformatf("s_axis_enc_tready %b in %s, expected %b",
                                          vif.enc_in_tready, at(cyc), !low));
    if (hold && vif.enc_out_tready) hold = 0;
  endfunction

  // Output side
  function bit ready_since(longint first, longint last);
    if (cyc - first >= $size(ready_ring)) return 0;
    for (longint c = first; c <= last; c++) if (!ready_ring[c%$size(ready_ring)]) return 0;
    return 1;
  endfunction

  function void check_beat(mgw_enc_sweep_record record);
    int     beat = out_beat;
    int     latency = record.latency();
    longint t;
    if (vif.enc_out_tuser[0] !== (beat == 0) ||
        vif.enc_out_tlast !== (beat == record.beats_out() - 1))
      fail("framing", record.label, $sformatf("block %0d beat %0d with tuser %b and tlast %b",
                                              record.index, beat, vif.enc_out_tuser[0],
                                              vif.enc_out_tlast));
    if (beat >= record.beats_in) begin
      if (!record.complete)
        fail("latency", record.label, $sformatf("block %0d beat %0d valid before its input beat",
                                                record.index, beat));
      else if (!record.stair && beat >= ENC_BEATS_IN && cyc != prev_accept + 1)
        fail("latency", record.label, $sformatf("parity beat %0d valid %0d cycles after the beat before was taken",
                                                beat, cyc - prev_accept));
      return;
    end

    // Time the beat from its input beat, exactly when the output was ready from then on
    t = record.t_in[beat];
    timed_beats++;
    if (cyc - t < latency)
      fail("latency", record.label, $sformatf("block %0d beat %0d valid %0d cycles after its input beat, at least %0d",
                                              record.index, beat, cyc - t, latency));
    else if (ready_since(t, t + latency - 1) && prev_accept <= t + latency - 1) begin
      exact_beats++;
      if (cyc - t != latency)
        fail("latency", record.label, $sformatf("block %0d beat %0d valid %0d cycles after its input beat, expected %0d",
                                                record.index, beat, cyc - t, latency));
    end

    // Time the first beat of a new mode from the old mode's last beat
    if (beat == 0 && record.mode_first && mode_old_last != -1 && ready_since(t, cyc - 1)) begin
      longint due = mode_old_last + 1 > t + latency ? mode_old_last + 1 : t + latency;
      mode_firsts++;
      if (cyc != due)
        fail("mode", record.label, $sformatf("first beat of the new mode valid in cycle SOF+%0d, expected SOF+%0d",
                                             cyc - t, due - t));
    end
  endfunction

  // Compare the first beats taken of a block with the model, one error a beat
  function void compare_beats(mgw_enc_sweep_record record, int beats);
    int width = record.stair ? ENC_SC_ROWS : 256;
    int rows = record.stair ? 4 : 2;
    for (int k = 0; k < beats; k++) begin
      bit [511:0] differ = record.seen[k] ^ record.expected[k];
      beats_checked++;
      if (differ == 0) continue;
      for (int i = 0; i < 512; i++)
        if (differ[i]) begin
          fail("data", record.label,
               $sformatf("%s %0d beat %0d: %0d bits differ, first row %0d column %0d, expected %b, seen %b",
                         record.stair ? "block" : "frame", record.index, k, $countones(differ),
                         rows * k + i / width, i % width, record.expected[k][i],
                         record.seen[k][i]));
          break;
        end
    end
  endfunction

  // Check every row of [B_{j-1}^T | B_j] with the testbench's own arithmetic, from the blocks seen
  function void check_rows(mgw_enc_sweep_record record);
    bit [127:0] block[ENC_SC_ROWS];
    if (record.chain_start) seen_code = '{default: '0};
    foreach (block[r]) block[r] = record.seen[r/4][128*(r%4)+:128];
    foreach (block[r]) begin
      bit [255:0] word;
      for (int q = 0; q < ENC_SC_ROWS; q++) word[q] = seen_code[q][r];
      word[255:128] = block[r];
      rows_checked++;
      if (!mgw_gf::is_codeword(word))
        fail("codeword", record.label, $sformatf("block %0d row %0d of [B_{j-1}^T | B_j] is not a codeword",
                                                 record.index, r));
    end
    seen_code = block;
  endfunction

  function void finish_output(mgw_enc_sweep_record record);
    if (!record.complete) begin
      fail("output", record.label, $sformatf("block %0d ended before its input", record.index));
      return;
    end
    blocks_checked++;
    compare_beats(record, record.beats_out());
    if (record.stair) check_rows(record);
  endfunction

  function void output_step();
    mgw_enc_sweep_record record;
    if (!vif.enc_out_tvalid) begin
      if (pending) fail("output", last_label, "m_axis_enc_tvalid fell before the beat was taken");
      pending = 0;
      return;
    end
    if ($isunknown({vif.enc_out_tdata, vif.enc_out_tuser, vif.enc_out_tlast})) begin
      fail("output", last_label, $sformatf("unknown bits on output beat %0d", out_beat));
      return;
    end
    if (expect_q.size() == 0) begin
      if (!pending) fail("output", last_label, "output beat with no block started");
      pending = !vif.enc_out_tready;
      return;
    end
    record = expect_q[0];

    // Hold the beat stable while stalled
    if (pending) begin
      if (vif.enc_out_tdata !== held_data || vif.enc_out_tuser[0] !== held_user ||
          vif.enc_out_tlast !== held_last)
        fail("output", record.label, $sformatf("block %0d beat %0d changed while stalled",
                                               record.index, out_beat));
    end else begin
      pending   = 1;
      held_data = vif.enc_out_tdata;
      held_user = vif.enc_out_tuser[0];
      held_last = vif.enc_out_tlast;
      check_beat(record);
    end
    if (!vif.enc_out_tready) return;

    // Take the beat
    pending = 0;
    record.seen[out_beat] = vif.enc_out_tdata;
    prev_accept = cyc;
    if (out_beat < record.beats_out() - 1) begin
      out_beat++;
      return;
    end
    out_beat = 0;
    frames_done++;
    void'(expect_q.pop_front());
    if (record.index == mode_close_index) begin
      mode_close_index = -1;
      mode_old_last    = cyc;
    end
    finish_output(record);
  endfunction

  // Abandon every block on a datapath reset, checking the beats it delivered
  // A delivered row depends only on its own input row and the block before, so a block cut short
  // by the reset is encoded from the rows it received.
  function void datapath_reset();
    if (expect_q.size() != 0 && out_beat != 0) begin
      if (!expect_q[0].complete) finish_input(expect_q[0]);
      compare_beats(expect_q[0], out_beat);
      partial_checked++;
    end
    abandoned += expect_q.size();
    expect_q.delete();
    closed.delete();
    in_block         = 0;
    out_beat         = 0;
    pending          = 0;
    hold             = 0;
    mode_close_index = -1;
    mode_run         = 0;
    chain_fresh      = 1;
    prev_accept      = -1000;
  endfunction

  // Follow both streams, then drive m_axis_enc_tready for the next cycle
  // The flags in the cycle after an edge that samples rst_n low must show the reset, and an output
  // beat taken at that edge has been delivered.
  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      ready_ring[cyc%$size(ready_ring)] = vif.enc_out_tready;
      if (rst_low && (vif.enc_in_tready !== 1'b0 || vif.enc_out_tvalid !== 1'b0))
        fail("reset", last_label, $sformatf("s_axis_enc_tready %b and m_axis_enc_tvalid %b after rst_n was sampled low",
                                            vif.enc_in_tready, vif.enc_out_tvalid));
      if (!vif.rst_n) begin
        if (!rst_low) begin
          check_ready();
          output_step();
        end
        datapath_reset();
        rst_low = 1;
      end else if (rst_low) begin
        rst_low = 0;
        release_cyc = cyc;
      end else begin
        check_ready();
        output_step();
        input_step();
      end
      vif.enc_out_tready <= !stall.exists(cyc + 1);
      if (stall.exists(cyc)) stall.delete(cyc);
    end
  endtask

  // Driver, working between edges on what the checker has seen at the last edge
  // A caller coming from an APB access resumes on a rising edge, where a write would race the
  // design's sampling, so every entry first moves to the falling edge.
  task sync();
    if (vif.clk) @(negedge vif.clk);
  endtask

  task idle(int cycles);
    vif.enc_in_tvalid = 1'b0;
    vif.enc_in_tuser  = 1'b0;
    vif.enc_in_tlast  = 1'b0;
    repeat (cycles) @(negedge vif.clk);
  endtask

  task put(bit [477:0] data, bit sof, bit last);
    int waited = 0;
    vif.enc_in_tvalid = 1'b1;
    vif.enc_in_tdata  = data;
    vif.enc_in_tuser  = sof;
    vif.enc_in_tlast  = last;
    do begin
      @(negedge vif.clk);
      if (++waited > 2000) begin
        summary();
        $fatal(1, "%s: input beat of \"%s\" not taken in %0d cycles", name, next_label, waited);
      end
    end while (in_taken != cyc);
    taken_at = cyc;
  endtask

  task send(mgw_enc_sweep_block block);
    sync();
    for (int beat = 0; beat < block.beats; beat++) begin
      if (block.gap[beat] > 0) idle(block.gap[beat]);
      if (beat == 0) begin
        while (apb_busy) idle(1);
        next_label = block.label;
      end
      put(block.beat_data(beat), beat == 0, beat == block.tlast_beat);
      if (beat == 0 && block.mode_after_sof >= 0) write_mode(block.mode_after_sof, 0);
      if (beat == 0 && check_release) begin
        check_release = 0;
        releases_checked++;
        if (taken_at != release_cyc + 1)
          fail("reset", block.label, $sformatf("start of frame taken %0d cycles after rst_n was sampled high, expected 1",
                                               taken_at - release_cyc));
      end
      for (int i = 0; i < block.stall[beat]; i++)
        stall[taken_at+(block.stair ? ENC_LAT_S : `MGW_ENC_LAT)+i] = 1;

      // Stall from the cycle after the last beat's own output beat, where the first zero row is due
      if (beat == block.beats - 1)
        for (int i = 0; i < block.tail_stall; i++) stall[taken_at+ENC_LAT_S+1+i] = 1;
      if (beat == block.reset_beat) begin
        pulse_reset(block.reset_delay, block.reset_cycles);
        return;
      end
    end
    vif.enc_in_tvalid = 1'b0;
    vif.enc_in_tuser  = 1'b0;
    vif.enc_in_tlast  = 1'b0;
  endtask

  // Sample rst_n low delay cycles after the last beat taken, and present the next block's start
  // of frame from the cycle rst_n is sampled high
  task pulse_reset(int delay, int cycles);
    idle(delay - 1);
    vif.rst_n = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    stall.delete();
    check_release = 1;
  endtask

  // Write ENC_CTRL, either waiting or while the driver goes on
  task write_mode(bit value, bit wait_done);
    sync();
    apb_busy = 1;
    fork
      begin
        apb.write(12'h100, {31'b0, value});
        enc_ctrl = value;
        apb_busy = 0;
      end
    join_none
    if (wait_done) while (apb_busy) @(negedge vif.clk);
  endtask

  // Wait for every block out and both streams quiet
  task drain(int quiet = 16);
    int waited = 0;
    sync();
    idle(1);
    while (expect_q.size() != 0 || stall.size() != 0 || apb_busy || cyc - prev_accept < quiet) begin
      @(negedge vif.clk);
      if (++waited > 5000) begin
        summary();
        $fatal(1, "%s: %0d blocks still expected after %0d cycles", name, expect_q.size(), waited);
      end
    end
  endtask

  function void summary();
    $display("%s: %0d blocks and frames checked, %0d cut by rst_n checked up to the reset, %0d beats, %0d rows of [B_{j-1}^T | B_j]",
             name, blocks_checked, partial_checked, beats_checked, rows_checked);
    $display("%s: %0d beats timed, %0d on exact latency, %0d first beats of a mode, %0d releases, %0d framing errors",
             name, timed_beats, exact_beats, mode_firsts, releases_checked, framing_errors);
    $display("%s: %0d input beats held, %0d abandoned by rst_n, %0d cycles of s_axis_enc_tready low beyond a cut under stalls",
             name, holds, abandoned, loose_cycles);
    foreach (kind_errors[kind]) $display("%s: %0d %s errors", name, kind_errors[kind], kind);
  endfunction
endclass

typedef class mgw_enc_soak;

class mgw_enc_sc_tests;
  mgw_tests         top;
  virtual mgw_tb_if vif;
  bit               hard;
  mgw_env           env;
  mgw_enc_env       enc;
  mgw_sc_env        dec;
  string            name;
  int               channel_errors = 0;
  bit               new_frame_sent = 0;

  function new(mgw_tests top);
    this.top = top;
    vif      = top.vif;
    hard     = top.hard;
    env      = top.env;
    enc      = new(vif, env.apb);
  endfunction

  task dispatch(string test_name, output bit taken);
    taken = 1;
    case (test_name)
      "enc_sc_throughput", "enc_sc_gaps", "enc_sc_backpressure", "enc_sc_random", "enc_sc_cut",
          "enc_sc_reset", "enc_sc_mode", "enc_sc_decode", "enc_sc_loopback", "enc_mode_ready",
          "enc_sc_stall_sweep", "enc_sc_soak":
      ;
      default: begin
        taken = 0;
        return;
      end
    endcase
    run(test_name);
  endtask

  task run(string test_name);
    name        = test_name;
    enc.verbose = env.verbose;

    // Hand the decoder's streams to the staircase scoreboard before the encoder's processes start
    // The product scoreboard does not know ENC_CTRL, and the staircase one also keeps the watchdog.
    dec = new(vif, hard);
    dec.verbose = env.verbose;
    mgw_sc_tests::take_over(dec);
    if (name == "enc_sc_soak") begin
      test_soak();
      return;
    end

    // Leave both encoder streams to the sweep, which drives and checks them itself
    if (name != "enc_sc_stall_sweep")
      fork
        enc.monitor();
        enc.sink.run();
      join_none
    set_mode(1);
    enc.baseline();
    case (name)
      "enc_sc_throughput": test_throughput();
      "enc_sc_gaps": test_gaps();
      "enc_sc_backpressure": test_backpressure();
      "enc_sc_random": test_random(48);
      "enc_sc_cut": test_cut();
      "enc_sc_reset": test_reset();
      "enc_sc_decode": test_decode();
      "enc_sc_loopback": test_loopback();
      "enc_mode_ready": test_mode_ready();
      "enc_sc_stall_sweep": test_stall_sweep();
      default: test_mode();
    endcase
    if (name != "enc_sc_stall_sweep") enc.report();
  endtask

  // Run the soak with its own reference, sink and counts in place of the encoder monitor
  task test_soak();
    mgw_enc_soak soak = new(vif, env.apb, dec, hard);
    soak.run();
  endtask

  task set_watchdog(longint cycles);
    dec.watchdog = dec.cyc + cycles;
  endtask

  // Write ENC_CTRL while the encoder input is idle
  task set_mode(bit stair);
    env.apb.write(12'h100, {31'b0, stair});
    enc.stair_next = stair;
    $display("[%0d] %s: ENC_CTRL = %0d", enc.cyc, name, stair);
  endtask

  // Draw blocks and frames
  function mgw_enc_frame block(string label, int density_percent = 50);
    mgw_enc_frame frame = new();
    frame.fill(density_percent);
    frame.make_block();
    frame.label = label;
    return frame;
  endfunction

  function mgw_enc_frame product_frame(string label);
    mgw_enc_frame frame = new();
    frame.fill();
    frame.label = label;
    return frame;
  endfunction

  function mgw_enc_frame stray_beats(int count, bit with_tlast);
    mgw_enc_frame frame = block("stray");
    frame.with_sof = 0;
    frame.cut(count, with_tlast ? count - 1 : -1);
    return frame;
  endfunction

  function mgw_enc_frame gapped_block(string label, int gap_max, int idle_max);
    mgw_enc_frame frame = block(label, $urandom_range(9, 0) == 0 ? 2 : 50);
    frame.gap_before = $urandom_range(gap_max, 0);
    frame.scatter_idle($urandom_range(idle_max, 0));
    return frame;
  endfunction

  task set_sink(int mode);
    enc.sink.mode          = mgw_sink_mode_e'(mode);
    enc.sink.ready_percent = $urandom_range(95, 30);
    enc.sink.burst_max     = $urandom_range(120, 4);
    $display("%s: sink mode %0d, ready %0d%%, bursts up to %0d", name, mode,
             enc.sink.ready_percent, enc.sink.burst_max);
  endtask

  // Require every started block out, exact, counted and in one chain unless stated
  task expect_all_out(string what, int started_before, int chain_starts = -1);
    enc.drain();
    enc.check_counters(what);
    if (enc.frames_out != enc.started - started_before)
      $fatal(1, "%s: %0d frames started, %0d out", what, enc.started - started_before,
             enc.frames_out);
    if (chain_starts >= 0 && enc.chain_starts_seen != chain_starts)
      $fatal(1, "%s: %0d chain starts, expected %0d", what, enc.chain_starts_seen, chain_starts);
  endtask

  // Take the mode change with a first block, so that the blocks measured after it run in the chain
  task warm_up();
    enc.src.send(block("first in the mode"));
    enc.drain();
    enc.check_closed({name, ": first block in the mode"});
    enc.baseline();
  endtask

  // Back-to-back blocks at one beat a cycle into a ready output
  task test_throughput();
    longint span;
    int     blocks = 64;
    int     started_before;
    set_watchdog(20000);
    enc.sink.mode = SINK_READY;
    warm_up();
    started_before = enc.started;
    for (int i = 0; i < blocks; i++)
      enc.src.send(block("back to back", i == 0 ? 0 : i == 1 ? 100 : 50));
    expect_all_out("enc_sc throughput", started_before, 0);
    if (enc.blocks_out != blocks || enc.framing_errors != 0)
      $fatal(1, "enc_sc throughput: %0d blocks out, %0d framing errors", enc.blocks_out,
             enc.framing_errors);
    enc.check_closed("enc_sc throughput");
    if (enc.exact_beats != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc throughput: %0d beats on exact latency, expected %0d", enc.exact_beats,
             blocks * ENC_SC_BEATS);

    // Time the blocks on both ports
    for (int i = 1; i < blocks; i++)
      if (enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0] != ENC_SC_BEATS)
        $fatal(1, "enc_sc throughput: block %0d started %0d cycles after the previous one", i,
               enc.seen[i].expected.t_in[0] - enc.seen[i-1].expected.t_in[0]);
    span = enc.seen[blocks-1].t_last - enc.seen[0].t_first + 1;
    $display("enc_sc throughput: %0d blocks in %0d cycles on m_axis_enc, latency %0d, s_axis_enc_tready low in %0d cycles",
             blocks, span, enc.latency_max, enc.ready_low_cycles.size());
    if (span != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc throughput: %0d cycles, expected %0d", span, blocks * ENC_SC_BEATS);
  endtask

  // Gaps inside and between blocks with the output ready
  task test_gaps();
    int blocks = 40;
    int started_before;
    set_watchdog(40000);
    enc.sink.mode = SINK_READY;
    warm_up();
    started_before = enc.started;
    for (int i = 0; i < blocks; i++) enc.src.send(gapped_block("gaps", i % 4 == 0 ? 60 : 8, 8));
    expect_all_out("enc_sc gaps", started_before, 0);
    enc.check_closed("enc_sc gaps");
    if (enc.exact_beats != blocks * ENC_SC_BEATS)
      $fatal(1, "enc_sc gaps: %0d beats on exact latency, expected %0d", enc.exact_beats,
             blocks * ENC_SC_BEATS);
    $display("enc_sc gaps: %0d blocks, every beat %0d cycles after its input beat", blocks,
             ENC_LAT_S);
  endtask

  // Back-to-back blocks into random and bursty backpressure, then a ready output again
  task test_backpressure();
    int blocks = 0;
    int started_before;
    set_watchdog(80000);
    for (int round = 0; round < 4; round++) begin
      set_sink(round % 2 == 0 ? int'(SINK_RANDOM) : int'(SINK_BURSTS));
      for (int i = 0; i < 12; i++) enc.src.send(block("backpressure"));
      blocks += 12;
    end
    expect_all_out("enc_sc backpressure", 0, 1);
    $display("enc_sc backpressure: %0d blocks, s_axis_enc_tready low in %0d cycles, latency max %0d",
             blocks, enc.ready_low_cycles.size(), enc.latency_max);

    // Recover the line rate
    enc.sink.mode = SINK_READY;
    repeat (4) @(posedge vif.clk);
    enc.baseline();
    started_before = enc.started;
    for (int i = 0; i < 8; i++) enc.src.send(block("after backpressure"));
    expect_all_out("enc_sc backpressure recovery", started_before, 0);
    enc.check_closed("enc_sc backpressure recovery");
    if (enc.exact_beats != 8 * ENC_SC_BEATS)
      $fatal(1, "enc_sc backpressure: %0d beats on exact latency after the stalls",
             enc.exact_beats);
  endtask

  // Random chains with gaps, backpressure and malformed blocks
  function mgw_enc_frame random_block();
    mgw_enc_frame frame = gapped_block("random", 30, 12);
    if ($urandom_range(5, 0) == 0)
      case ($urandom_range(3, 0))
        0: frame.cut($urandom_range(ENC_SC_BEATS - 1, 1), -1);
        1: begin
          int last = $urandom_range(ENC_SC_BEATS - 2, 0);
          frame.cut($urandom_range(ENC_SC_BEATS, last + 1), last);
        end
        2: frame.tlast_beat = -1;
        default: begin
          frame.with_sof = 0;
          frame.cut($urandom_range(6, 1), $urandom_range(1, 0) ? 0 : -1);
        end
      endcase
    return frame;
  endfunction

  task test_random(int blocks);
    set_watchdog(400 * blocks + 20000);
    for (int i = 0; i < blocks; i++) begin
      if (i % 8 == 0) set_sink(i == 0 ? int'(SINK_RANDOM) : $urandom_range(2, 0));
      enc.src.send(random_block());
    end
    enc.sink.mode = SINK_READY;

    // Close a block that the last draw left open
    @(posedge vif.clk);
    if (enc.in_frame) enc.src.send(block("close"));
    expect_all_out("enc_sc random", 0, 1);
    $display("enc_sc random: %0d blocks out, %0d framing errors, %0d beats on exact latency",
             enc.blocks_out, enc.framing_errors, enc.exact_beats);
    if (enc.exact_beats == 0) $fatal(1, "enc_sc random: no beat was timed exactly");
  endtask

  // Cut one block inside a chain and check that the chain carries on through it
  task cut_section(string section, mgw_enc_frame frames[$], int errors, int outputs);
    bit [31:0] status;
    $display("enc_sc cut: %s", section);
    env.apb.write(12'h030, 32'h10);
    enc.baseline();
    foreach (frames[i]) enc.src.send(frames[i]);
    enc.drain();
    enc.check_counters({"enc_sc cut: ", section});
    if (enc.framing_errors != errors || enc.frames_out != outputs)
      $fatal(1, "enc_sc cut: %s gave %0d errors and %0d blocks, expected %0d and %0d", section,
             enc.framing_errors, enc.frames_out, errors, outputs);
    if (enc.chain_starts_seen != 0)
      $fatal(1, "enc_sc cut: %s restarted the chain", section);
    if (enc.sink.mode == SINK_READY) enc.check_closed({"enc_sc cut: ", section});
    top.read_reg(12'h030, status);
    if (status[4] !== (errors != 0))
      $fatal(1, "enc_sc cut: %s left IRQ_STATUS at 0x%08h", section, status);
  endtask

  function mgw_enc_frame early_tlast(int beat, int sent = -1);
    mgw_enc_frame frame = block($sformatf("tlast on beat %0d", beat));
    frame.cut(sent < 0 ? beat + 1 : sent, beat);
    return frame;
  endfunction

  function mgw_enc_frame cut_by_sof(int beats);
    mgw_enc_frame frame = block($sformatf("cut at beat %0d", beats));
    frame.cut(beats, -1);
    return frame;
  endfunction

  task test_cut();
    int           early_beats[4] = '{0, 1, 15, 30};
    int           cut_beats[3] = '{1, 16, 31};
    mgw_enc_frame frames[$];
    set_watchdog(120000);
    enc.sink.mode = SINK_READY;

    // Open the chain
    enc.src.send(block("chain start"));
    enc.drain();
    if (enc.chain_starts_seen != 1) $fatal(1, "enc_sc cut: the first block started no chain");

    // Blocks 1 to 10 with tlast on beat 10 of block 6 and its other beats as stray beats
    frames.delete();
    for (int i = 1; i <= 10; i++)
      frames.push_back(i == 6 ? early_tlast(10, ENC_SC_BEATS) : block("chain"));
    cut_section("tlast on beat 10 of a block in a run of ten", frames, 1, 10);

    // Cut with tlast
    foreach (early_beats[i])
      cut_section($sformatf("tlast on beat %0d", early_beats[i]),
                  '{block("before"), early_tlast(early_beats[i]), block("after")}, 1, 3);

    // Cut with a start of frame
    foreach (cut_beats[i])
      cut_section($sformatf("start of frame on beat %0d", cut_beats[i]),
                  '{block("before"), cut_by_sof(cut_beats[i]), block("cutting"), block("after")},
                  1, 4);
    begin
      mgw_enc_frame single = block("start of frame with tlast");
      single.cut(1, 0);
      cut_section("start of frame with tlast cutting a block",
                  '{cut_by_sof(20), single, block("after")}, 2, 3);
    end

    // Leave out tlast on beat 31
    begin
      mgw_enc_frame frame = block("no tlast");
      frame.tlast_beat = -1;
      cut_section("no tlast on beat 31, then stray beats", '{frame, stray_beats(5, 1),
                                                              block("next")}, 1, 2);
    end

    // Send stray beats between blocks
    cut_section("stray beats between blocks", '{block("complete"), stray_beats(4, 0),
                                                block("next")}, 0, 2);

    // Repeat under backpressure
    set_sink(int'(SINK_BURSTS));
    frames.delete();
    for (int i = 0; i < 8; i++)
      frames.push_back(i == 3 ? early_tlast(12) : i == 5 ? cut_by_sof(7) : block("chain"));
    cut_section("tlast on beat 12 and a cut at beat 7 under backpressure", frames, 2, 8);
    enc.sink.mode = SINK_READY;
    env.apb.write(12'h030, 32'h10);
  endtask

  // Pulse rst_n with a block half sent and start a block in the first cycle after it
  task reset_encoder(string what, int cycles);
    int started_before;
    bit [31:0] data;
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    enc.src.stop = 1;
    fork
      env.apb.write(12'h034, 32'h10);
    join_none
    repeat (cycles) @(posedge vif.clk);
    enc.src.stop  = 0;
    enc.sink.hold = 0;
    vif.rst_n <= 1'b1;
    started_before = enc.started;
    fork
      begin
        @(posedge vif.clk);
        env.apb.read(12'h100, data);
      end
    join_none
    enc.src.send(block("first after reset"));
    if (enc.started != started_before + 1 || enc.last_sof != enc.last_release + 1)
      $fatal(1, "%s: start of frame taken in cycle %0d, reset released in cycle %0d", what,
             enc.last_sof, enc.last_release);
    if (data !== 32'h1) $fatal(1, "%s: ENC_CTRL read 0x%08h after rst_n", what, data);
  endtask

  function bit in_block(int index);
    return enc.in_frame && enc.current.index == index;
  endfunction

  task test_reset();
    mgw_enc_frame frame;
    int           index;
    set_watchdog(60000);

    for (int round = 0; round < 3; round++) begin
      string what = round == 0 ? "enc_sc reset: rst_n at input beat 14" :
          round == 1 ? "enc_sc reset: rst_n at output beat 20" :
          "enc_sc reset: rst_n with the output stalled";
      $display("%s", what);
      enc.sink.mode = SINK_READY;
      enc.baseline();
      for (int i = 0; i < 3; i++) enc.src.send(block("before"));
      frame = block("cut by reset");
      index = enc.started;
      fork
        enc.src.send(frame);
      join_none

      // Look at the monitor between edges, after it has taken the beats of the edge
      case (round)
        0: do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 14));
        1: do @(negedge vif.clk);
          while (!(enc.expect_q.size() > 0 && enc.expect_q[0].index == index && enc.out_beat >= 20));
        default: begin
          do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 6));
          enc.sink.hold = 1;
          repeat ($urandom_range(8, 2)) @(negedge vif.clk);
        end
      endcase
      reset_encoder(what, $urandom_range(5, 1));
      for (int i = 0; i < 3; i++) enc.src.send(block("after"));
      enc.drain();
      if (enc.frames_flushed + enc.frames_cut == 0)
        $fatal(1, "%s: no block was in flight at the reset", what);
      if (enc.chain_starts_seen != (round == 0 ? 2 : 1) || enc.seen[$-3].expected.chain_start != 1)
        $fatal(1, "%s: the first block after the reset did not restart the chain", what);
      enc.check_counters(what);
      $display("%s: %0d blocks out, %0d abandoned, chain restarted from a zero block", what,
               enc.frames_out, enc.frames_flushed);
    end
    env.apb.write(12'h034, 32'h0);
  endtask

  // Change the mode each way between blocks, inside a block and back to back
  task test_mode();
    int           index;
    int           started_before = enc.started;
    int           starts = 0;
    mgw_enc_frame frame;
    set_watchdog(120000);
    enc.sink.mode = SINK_READY;

    $display("enc_sc mode: staircase chain, product frame, staircase chain");
    for (int i = 0; i < 3; i++) enc.src.send(block("first chain"));
    enc.drain();
    set_mode(0);
    enc.src.send(product_frame("product"));
    enc.drain();
    set_mode(1);
    for (int i = 0; i < 3; i++) enc.src.send(block("second chain"));
    starts += 2;
    enc.drain();
    enc.check_closed("enc_sc mode: chains around a product frame");

    $display("enc_sc mode: ENC_CTRL written inside a block");
    enc.drain();
    index = enc.started;
    fork
      begin
        frame = block("written inside");
        frame.scatter_idle(20);
        enc.src.send(frame);
        enc.src.send(product_frame("product after"));
      end
      begin
        do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 10));
        env.apb.write(12'h100, 32'h0);
        enc.stair_next = 0;
        if (!enc.in_frame || !enc.current.stair)
          $fatal(1, "enc_sc mode: ENC_CTRL written after the block ended");
      end
    join
    enc.drain();
    index = enc.started;
    fork
      begin
        enc.src.send(product_frame("written inside a product frame"));
        for (int i = 0; i < 2; i++) enc.src.send(block("third chain"));
      end
      begin
        do @(negedge vif.clk); while (!(in_block(index) && enc.current.beats_in >= 40));
        set_mode(1);
      end
    join
    starts += 1;
    enc.drain();
    enc.check_closed("enc_sc mode: ENC_CTRL written inside a frame");

    $display("enc_sc mode: back to back under backpressure");
    enc.drain();
    index = enc.started;
    set_sink(int'(SINK_RANDOM));
    fork
      begin
        for (int i = 0; i < 3; i++) enc.src.send(block("end of third chain"));
        enc.src.send(product_frame("back to back product"));
        for (int i = 0; i < 3; i++) enc.src.send(block("fourth chain"));
      end
      begin
        do @(negedge vif.clk); while (!in_block(index + 2));
        set_mode(0);
        do @(negedge vif.clk); while (!(in_block(index + 3) && enc.current.beats_in >= 60));
        set_mode(1);
      end
    join
    starts += 1;
    enc.sink.mode = SINK_READY;
    expect_all_out("enc_sc mode", started_before, starts);
    $display("enc_sc mode: %0d blocks and %0d product frames out, %0d chain starts",
             enc.blocks_out, enc.frames_out - enc.blocks_out, enc.chain_starts_seen);
  endtask

  // Sweep gaps, stalls, early ends, cuts, idles, mode changes and resets through chains
  mgw_enc_sweep    sweep;
  longint unsigned sweep_frames;
  longint unsigned sweep_framing;
  int              section_frames;
  int              section_framing;
  int              section_errors;
  int              section_timed;
  int              section_exact;

  function mgw_enc_sweep_block sweep_block(string label, bit stair = 1);
    mgw_enc_sweep_block block = new(label, stair);
    return block;
  endfunction

  task section_begin(string title);
    sweep.drain();
    $display("[%0d] %s: %s", sweep.cyc, name, title);
    enc.read_counters(sweep_frames, sweep_framing);
    section_frames  = sweep.frames_done;
    section_framing = sweep.framing_errors;
    section_errors  = sweep.errors;
    section_timed   = sweep.timed_beats;
    section_exact   = sweep.exact_beats;
  endtask

  // Drain and compare ENC_FRAMES and ENC_FRAMING_ERR with the checker
  task section_end(string title);
    longint unsigned frames;
    longint unsigned framing;
    sweep.drain();
    enc.read_counters(frames, framing);
    if (frames - sweep_frames != sweep.frames_done - section_frames)
      sweep.fail("counter", title, $sformatf("ENC_FRAMES rose by %0d, %0d blocks and frames out",
                                             frames - sweep_frames,
                                             sweep.frames_done - section_frames));
    if (framing - sweep_framing != sweep.framing_errors - section_framing)
      sweep.fail("counter", title, $sformatf("ENC_FRAMING_ERR rose by %0d, expected %0d",
                                             framing - sweep_framing,
                                             sweep.framing_errors - section_framing));
    $display("[%0d] %s: %s done, %0d out, %0d framing errors, %0d of %0d beats on exact latency, %0d errors (%0d in all)",
             sweep.cyc, name, title, sweep.frames_done - section_frames,
             sweep.framing_errors - section_framing, sweep.exact_beats - section_exact,
             sweep.timed_beats - section_timed, sweep.errors - section_errors, sweep.errors);
  endtask

  task progress(string what);
    $display("[%0d] %s: %s, %0d blocks checked, %0d errors", sweep.cyc, name, what,
             sweep.blocks_checked, sweep.errors);
  endtask

  // Open a chain with two full blocks, so that the previous block's columns are never zero
  task open_chain(string why);
    for (int i = 0; i < 2; i++) sweep.send(sweep_block($sformatf("%s, block %0d", why, i)));
  endtask

  task sweep_gaps();
    mgw_enc_sweep_block block;
    section_begin("input gaps of 1 to 8 cycles before each beat");
    for (int length = 1; length <= 8; length++) begin
      for (int beat = 0; beat < ENC_SC_BEATS; beat++) begin
        block = sweep_block($sformatf("gap of %0d before beat %0d", length, beat));
        block.gap[beat] = length;
        sweep.send(block);
      end
      progress($sformatf("gaps of %0d", length));
    end
    section_end("gaps");

    // Require every beat timed exactly, as the output was never stalled
    if (sweep.exact_beats - section_exact != sweep.timed_beats - section_timed)
      sweep.fail("latency", "gaps", $sformatf("%0d of %0d beats on exact latency with the output ready",
                                              sweep.exact_beats - section_exact,
                                              sweep.timed_beats - section_timed));
  endtask

  // Stall m_axis_enc from the cycle in which a beat is first valid, with the input valid
  // throughout or after a gap before the same beat
  task sweep_stalls(int gap_max);
    mgw_enc_sweep_block block;
    string              title = gap_max == 0 ? "stalls of 1 to 6 cycles at each beat" :
        $sformatf("gaps of 1 to %0d and stalls of 1 to 6 cycles at each beat", gap_max);
    section_begin(title);
    for (int beat = 0; beat < ENC_SC_BEATS; beat++) begin
      for (int gap = gap_max == 0 ? 0 : 1; gap <= gap_max; gap++)
        for (int length = 1; length <= 6; length++) begin
          block = sweep_block($sformatf("gap of %0d before and stall of %0d at beat %0d", gap,
                                        length, beat));
          block.gap[beat]   = gap;
          block.stall[beat] = length;
          sweep.send(block);
        end
      if (beat % 8 == 7) progress($sformatf("beats 0 to %0d", beat));
    end
    section_end(gap_max == 0 ? "stalls" : "gaps with stalls");
  endtask

  // End blocks by tlast on beats 0 to 30, the next start of frame waiting at the closed input or
  // coming 0 to 5 cycles after it opens
  task sweep_early_tlast();
    mgw_enc_sweep_block block;
    section_begin("tlast on beats 0 to 30, then the next block");
    for (int beat = 0; beat < ENC_SC_BEATS - 1; beat++) begin
      for (int wait_cycles = -1; wait_cycles <= 5; wait_cycles++) begin
        block = sweep_block($sformatf("tlast on beat %0d", beat));
        block.beats      = beat + 1;
        block.tlast_beat = beat;
        sweep.send(block);
        block = wait_cycles < 0 ?
            sweep_block($sformatf("start of frame waiting after tlast on beat %0d", beat)) :
            sweep_block($sformatf("start of frame %0d cycles after the input opens, tlast on beat %0d",
                                  wait_cycles, beat));
        block.gap[0] = wait_cycles < 0 ? 0 : ENC_SC_BEATS - 1 - beat + wait_cycles;
        sweep.send(block);
      end
      if (beat % 8 == 7) progress($sformatf("tlast on beats 0 to %0d", beat));
    end
    section_end("early tlast");
  endtask

  // Cut blocks at beats 1 to 31 by a start of frame after 0 to 5 idle cycles, and by a start of
  // frame that also carries tlast
  function mgw_enc_sweep_block cut_block(int beat);
    mgw_enc_sweep_block block = sweep_block($sformatf("cut at beat %0d", beat));
    block.beats      = beat;
    block.tlast_beat = -1;
    return block;
  endfunction

  task sweep_cuts();
    mgw_enc_sweep_block block;
    section_begin("start of frame on beats 1 to 31");
    for (int beat = 1; beat < ENC_SC_BEATS; beat++) begin
      for (int wait_cycles = 0; wait_cycles <= 5; wait_cycles++) begin
        sweep.send(cut_block(beat));
        block = sweep_block($sformatf("start of frame cutting at beat %0d after %0d idle cycles",
                                      beat, wait_cycles));
        block.gap[0] = wait_cycles;
        sweep.send(block);
      end
      sweep.send(cut_block(beat));
      block = sweep_block($sformatf("start of frame with tlast cutting at beat %0d", beat));
      block.beats      = 1;
      block.tlast_beat = 0;
      sweep.send(block);
      sweep.send(sweep_block($sformatf("after a one-beat block cutting at beat %0d", beat)));
      if (beat % 8 == 7) progress($sformatf("cuts at beats 1 to %0d", beat));
    end
    section_end("cuts");
  endtask

  // Stall the first zero row of blocks ended by tlast or cut, and the next block's first beats
  // The rules give the cycles of s_axis_enc_tready low after a cut only with the output ready, so
  // here the input must be closed in those cycles and in the holds, and may be closed longer.
  task sweep_framing_stalls();
    mgw_enc_sweep_block block;
    section_begin("stalls on the zero rows of early-ended and cut blocks");
    sweep.ready_loose = 1;
    for (int beat = 0; beat < ENC_SC_BEATS - 1; beat++)
      for (int length = 1; length <= 6; length++) begin
        block = sweep_block($sformatf("tlast on beat %0d, stall of %0d on the first zero row",
                                      beat, length));
        block.beats      = beat + 1;
        block.tlast_beat = beat;
        block.tail_stall = length;
        sweep.send(block);
        block = sweep_block($sformatf("stall of %0d at beat 0 after tlast on beat %0d", length,
                                      beat));
        block.stall[0] = length;
        sweep.send(block);
      end
    progress("early tlast with stalls");
    for (int beat = 1; beat < ENC_SC_BEATS; beat++)
      for (int length = 1; length <= 6; length++) begin
        block = cut_block(beat);
        block.label      = $sformatf("cut at beat %0d, stall of %0d on the first zero row", beat,
                                     length);
        block.tail_stall = length;
        sweep.send(block);
        block = sweep_block($sformatf("stall of %0d at beat 1 of the block cutting at beat %0d",
                                      length, beat));
        block.stall[1] = length;
        sweep.send(block);
      end
    section_end("stalls on zero rows");
    sweep.ready_loose = 0;
  endtask

  task sweep_idle();
    int                 idles[3] = '{100, 129, 257};
    mgw_enc_sweep_block block;
    section_begin("long idles inside chains");
    foreach (idles[i]) begin
      block = sweep_block($sformatf("block after %0d idle cycles", idles[i]));
      block.gap[0] = idles[i];
      sweep.send(block);
      sweep.send(sweep_block($sformatf("block after the one after %0d idle cycles", idles[i])));
    end
    block = sweep_block("idle of 150 cycles before beat 16");
    block.gap[16] = 150;
    sweep.send(block);
    sweep.send(sweep_block("block after an idle inside a block"));
    section_end("long idles");
  endtask

  // Change to the product mode and back, with ENC_CTRL written while idle and inside the last
  // block of each mode, so that the next start of frame waits at the closed input or a few cycles
  task sweep_modes();
    int                 waits[3] = '{-1, 0, 3};
    mgw_enc_sweep_block block;
    section_begin("mode changes between blocks");
    foreach (waits[i]) begin
      string how = waits[i] < 0 ? "after ENC_CTRL written while idle" :
          $sformatf("%0d cycles after the last block", waits[i]);
      block = sweep_block($sformatf("last block before a product frame %s", how));
      if (waits[i] >= 0) block.mode_after_sof = 0;
      sweep.send(block);
      if (waits[i] < 0) begin
        sweep.drain();
        sweep.write_mode(0, 1);
      end
      block = sweep_block($sformatf("product frame %s", how), 0);
      block.gap[0] = waits[i] < 0 ? 0 : waits[i];
      if (waits[i] >= 0) block.mode_after_sof = 1;
      sweep.send(block);
      if (waits[i] < 0) begin
        sweep.drain();
        sweep.write_mode(1, 1);
      end
      block = sweep_block($sformatf("first block of a new chain %s", how));
      block.gap[0] = waits[i] < 0 ? 0 : waits[i];
      sweep.send(block);
      for (int j = 0; j < 2; j++) sweep.send(sweep_block($sformatf("new chain %s", how)));
    end
    section_end("mode changes");
  endtask

  // Pulse rst_n inside blocks and start a fresh chain in the first cycle after it
  // Each case checks the counters on its own, because the edges around the last output beat
  // decide whether the block counts.
  task sweep_resets();
    int                 beats[8] = '{0, 13, 31, 31, 31, 31, 31, 19};
    int                 delays[8] = '{1, 1, 1, 2, 3, 4, 6, 2};
    int                 cycles[8] = '{1, 2, 1, 1, 1, 2, 3, 2};
    mgw_enc_sweep_block block;
    foreach (beats[i]) begin
      string what = $sformatf("rst_n sampled low %0d cycles after beat %0d for %0d cycles%s",
                              delays[i], beats[i], cycles[i], i == 7 ? ", output stalled" : "");
      section_begin(what);
      block = sweep_block(what);
      block.reset_beat   = beats[i];
      block.reset_delay  = delays[i];
      block.reset_cycles = cycles[i];
      if (i == 7) block.stall[16] = 8;
      sweep.send(block);
      for (int j = 0; j < 3; j++) sweep.send(sweep_block($sformatf("fresh chain after %s", what)));
      section_end($sformatf("reset case %0d", i));
    end
  endtask

  task test_stall_sweep();
    if (ENC_LAT_S < 0) $fatal(1, "%s: no staircase latency defined for the encoder", name);
    sweep = new(vif, env.apb, name);
    set_watchdog(2000000);
    fork
      sweep.monitor();
    join_none
    @(negedge vif.clk);

    section_begin("chain start");
    open_chain("chain start");
    section_end("chain start");
    sweep_gaps();
    sweep_stalls(0);
    sweep_stalls(8);
    sweep_early_tlast();
    sweep_cuts();
    sweep_framing_stalls();
    sweep_idle();
    sweep_modes();
    open_chain("chain after the mode changes");
    sweep_resets();

    // Require every kind of check to have run
    sweep.summary();
    if (sweep.exact_beats == 0 || sweep.holds == 0 || sweep.mode_firsts == 0 ||
        sweep.partial_checked == 0 || sweep.releases_checked != 8)
      sweep.fail("sweep", "whole run", "a kind of check never ran");
    if (sweep.errors != 0) $fatal(1, "%s: %0d errors", name, sweep.errors);
    $display("%s: every beat matched the encoder model and every cycle of s_axis_enc_tready the rules",
             name);
  endtask

  // Set the decoder to the staircase mode with four decodes
  task set_decoder();
    mgw_sc_cfg cfg = new();
    cfg.stair  = 1;
    cfg.iters  = 4;
    cfg.window = 2;
    cfg.early  = 0;
    dec.apb.write(12'h008, cfg.ctrl_image());
    dec.apb.write(12'h00C, cfg.scale_word());
    dec.apb.write(12'h010, cfg.weights_word());
    dec.apb.write(12'h014, cfg.thresh_word());
    dec.apb.write(12'h018, 32'd1);
    repeat (4) @(posedge vif.clk);
    dec.baseline();
  endtask

  // Send the blocks seen on m_axis_enc to the decoder, noise-free or through the channel
  task decode_seen(int first, int count, int snr_cdb, int gap_max);
    for (int i = first; i < first + count; i++) begin
      byte code[ENC_SC_BITS];
      byte llr[ENC_SC_BITS];
      byte block[];
      for (int b = 0; b < ENC_SC_BITS; b++) code[b] = enc.seen[i].code[b];
      if (snr_cdb == 0) foreach (llr[b]) llr[b] = code[b] ? -12 : 12;
      else mgw_enc_sc_awgn(code, snr_cdb, $urandom, llr);
      block = new[ENC_SC_BITS];
      foreach (block[b]) begin
        block[b] = hard ? byte'(llr[b] < 0) : llr[b];
        channel_errors += (llr[b] < 0) != (code[b] != 0);
      end
      dec.send_block(block, $urandom_range(gap_max, 0), "from the encoder");
    end
  endtask

  // Compare every decoded block with the encoder's input
  function int compare_decoded(string what, int first, bit require_clean);
    int differ = 0;
    if (dec.results.size() != enc.seen.size() - first)
      $fatal(1, "%s: %0d blocks decoded, %0d encoded", what, dec.results.size(),
             enc.seen.size() - first);
    foreach (dec.results[i]) begin
      mgw_enc_expect source = enc.seen[first+i].expected;
      int            wrong = 0;
      for (int b = 0; b < ENC_SC_INFO_BITS; b++) wrong += dec.results[i].info[b] != source.info[b];
      if (wrong != 0 || dec.results[i].status[30]) begin
        differ++;
        $display("%s: block %0d (seq %0d, status 0x%08h) has %0d information bits unlike the encoder input",
                 what, i, dec.results[i].seq, dec.results[i].status, wrong);
      end
      if (require_clean && (wrong != 0 || dec.results[i].status[30] || dec.results[i].status[29:21] != 0))
        $fatal(1, "%s: block %0d, encoded from %0d input beats, left the decoder with status 0x%08h and %0d wrong bits",
               what, i, source.beats_in, dec.results[i].status, wrong);
    end
    return differ;
  endfunction

  // Encode a chain with cut blocks and decode it noise-free, expecting every block back exact
  task test_decode();
    mgw_enc_frame frames[$];
    mgw_enc_frame frame;
    int           first;
    set_watchdog(80000);
    enc.sink.mode = SINK_READY;
    set_decoder();
    first = enc.seen.size();

    // Cut blocks 5, 8 and 11 of fourteen by tlast on beat 10, a start of frame and a missing tlast
    for (int i = 0; i < 14; i++) begin
      case (i)
        5: frame = early_tlast(10, ENC_SC_BEATS);
        8: frame = cut_by_sof(16);
        11: begin
          frame = block("no tlast");
          frame.tlast_beat = -1;
        end
        default: frame = block("chain");
      endcase
      frames.push_back(frame);
      if (i == 11) frames.push_back(stray_beats(3, 1));
    end
    foreach (frames[i]) enc.src.send(frames[i]);
    expect_all_out("enc_sc decode", 0);
    if (enc.framing_errors != 3 || enc.blocks_out != 14 || enc.chain_starts_seen != 1)
      $fatal(1, "enc_sc decode: %0d framing errors, %0d blocks, %0d chain starts", enc.framing_errors,
             enc.blocks_out, enc.chain_starts_seen);

    // Decode the chain back to back, which the decoder ends by its timeout
    decode_seen(first, 14, 0, 0);
    dec.drain();
    dec.check_accounting();
    void'(compare_decoded("enc_sc decode", first, 1));
    $display("enc_sc decode: 14 blocks with 3 cut blocks decoded to the encoder input, none uncorrectable");
  endtask

  // Encode under gaps and backpressure, pass through the channel and decode
  task test_loopback();
    int blocks = 24;
    int snr = hard ? 900 : 850;
    int first;
    int differ;
    set_watchdog(120000);
    set_decoder();
    set_sink(int'(SINK_RANDOM));
    first = enc.seen.size();
    for (int i = 0; i < blocks; i++) enc.src.send(gapped_block("loopback", 20, 10));
    enc.sink.mode = SINK_READY;
    expect_all_out("enc_sc loopback", 0, 1);

    // Keep the decoder's blocks within the period, so that they form one chain
    decode_seen(first, blocks, snr, 6);
    dec.drain();
    dec.check_accounting();
    differ = compare_decoded("enc_sc loopback", first, 0);
    $display("enc_sc loopback: %0d blocks at %0d.%02d dB with %0d channel sign errors, %0d decoded to the encoder input",
             blocks, snr / 100, snr % 100, channel_errors, blocks - differ);
    if (differ != 0) $fatal(1, "enc_sc loopback: %0d blocks differ from the encoder input", differ);
    if (channel_errors == 0) $fatal(1, "enc_sc loopback: the channel flipped no sign");
  endtask

  // Name a cycle relative to the cycle a in which the new start of frame is accepted
  function string relative(longint cycle, longint accepted);
    if (cycle == accepted) return "a";
    return cycle > accepted ? $sformatf("a+%0d", cycle - accepted) :
        $sformatf("a-%0d", accepted - cycle);
  endfunction

  function string level(bit low);
    if (low) return "low";
    return "high";
  endfunction

  // Send a frame from its start of frame in the current cycle, to be called between edges
  task send_from_here(mgw_enc_frame frame);
    new_frame_sent = 0;
    for (int beat = 0; beat < frame.beats; beat++) enc.src.put_beat(frame, beat);
    enc.src.idle();
    new_frame_sent = 1;
  endtask

  // Change the mode while the old mode's last output beat is held for stall cycles, with the new
  // start of frame accepted lead cycles before that beat is taken
  // Everything is decided between edges, from what the ports show in the current cycle, and the
  // sink's hold set there reaches m_axis_enc_tready in the next cycle.
  task mode_edge(bit stair, int stall, int lead);
    string        what;
    mgw_enc_frame old_frame;
    mgw_enc_frame new_frame;
    int           index;
    int           last;
    int           latency = stair ? ENC_LAT_S : `MGW_ENC_LAT;
    longint       now;
    longint       first = -1;
    longint       taken = -1;
    longint       accepted = -1;
    longint       closed_to = -1;
    longint       first_new;
    bit           ready_low[longint];
    mgw_enc_seen  result;

    what = $sformatf("enc_mode_ready: %s, last beat held %0d cycles, start of frame %0d cycles before it is taken",
                     stair ? "product to staircase" : "staircase to product", stall, lead);
    $display("%s", what);
    old_frame = stair ? product_frame("old mode") : block("old mode");
    new_frame = stair ? block("new mode") : product_frame("new mode");

    // Start the old mode's frame into a ready output
    enc.drain();
    if (enc.stair_next != !stair) set_mode(!stair);
    enc.sink.mode = SINK_READY;
    enc.sink.hold = 0;
    enc.baseline();
    index = enc.started;
    fork
      enc.src.send(old_frame);
    join_none
    do @(negedge vif.clk); while (enc.started == index);
    last = enc.expect_q[0].beats_out() - 1;
    set_mode(stair);

    // Hold the last beat, accept the new start of frame, then take the last beat
    forever begin
      @(negedge vif.clk);
      now = enc.cyc + 1;
      ready_low[now] = !vif.enc_in_tready;
      if (first < 0 && vif.enc_out_tvalid && enc.out_beat == last && enc.expect_q.size() > 0 &&
          enc.expect_q[0].index == index) begin
        first     = now;
        taken     = first + stall;
        accepted  = taken - lead;
        closed_to = taken > accepted + 1 ? taken : accepted + 1;
        if (vif.enc_out_tready != (stall == 0))
          $fatal(1, "%s: m_axis_enc_tready %b in the last beat's first cycle", what,
                 vif.enc_out_tready);
      end
      if (now == accepted) begin
        if (!vif.enc_in_tready)
          $fatal(1, "%s: s_axis_enc_tready low in cycle %0d, where the start of frame was to be accepted",
                 what, now);
        fork
          send_from_here(new_frame);
        join_none
      end
      if (now == taken && !(vif.enc_out_tvalid && vif.enc_out_tready))
        $fatal(1, "%s: the last beat was not taken in cycle %0d", what, now);
      if (first >= 0 && now > closed_to) break;

      // Let the output run until the last beat could be valid in the next cycle
      if (first < 0)
        enc.sink.hold = stall != 0 &&
            enc.out_beat + (vif.enc_out_tvalid && vif.enc_out_tready) >= last;
      else enc.sink.hold = now + 1 < taken;
    end
    enc.sink.hold = 0;
    while (!new_frame_sent) @(posedge vif.clk);
    enc.drain();

    // Compare s_axis_enc_tready with the mode-change and hold rules
    if (enc.last_sof != accepted)
      $fatal(1, "%s: start of frame accepted in cycle %0d, expected %0d", what, enc.last_sof,
             accepted);
    for (longint c = accepted + 1; c <= closed_to + 1; c++) begin
      bit expected_low = c <= closed_to;
      if (ready_low[c] != expected_low)
        $fatal(1, "%s: s_axis_enc_tready %s in cycle %s, expected %s (start of frame accepted in a, old last beat valid from %s, taken in %s)",
               what, level(ready_low[c]), relative(c, accepted), level(expected_low),
               relative(first, accepted), relative(taken, accepted));
    end

    // Check order and the first beat of the new mode, then the counters
    enc.check_counters(what);
    if (enc.frames_out != 2 || enc.framing_errors != 0)
      $fatal(1, "%s: %0d frames out, %0d framing errors, expected 2 and none", what, enc.frames_out,
             enc.framing_errors);
    result = enc.seen[1];
    if (enc.seen[0].expected.index != index || result.expected.index != index + 1 ||
        result.expected.stair != stair)
      $fatal(1, "%s: frames %0d and %0d left in the wrong order or mode", what,
             enc.seen[0].expected.index, result.expected.index);
    if (stair && !result.expected.chain_start)
      $fatal(1, "%s: the first block of the mode did not start a chain", what);
    first_new = taken + 1 > accepted + latency ? taken + 1 : accepted + latency;
    if (result.t_first != first_new)
      $fatal(1, "%s: first beat of the new mode valid in cycle %s, expected %s", what,
             relative(result.t_first, accepted), relative(first_new, accepted));
    if (result.expected.t_in[1] != closed_to + 1)
      $fatal(1, "%s: beat 1 of the new mode accepted in cycle %s, expected %s", what,
             relative(result.expected.t_in[1], accepted), relative(closed_to + 1, accepted));
    $display("%s: s_axis_enc_tready low in a+1 to %s and high in %s, first new beat in %s, as the rules give",
             what, relative(closed_to, accepted), relative(closed_to + 1, accepted),
             relative(result.t_first, accepted));
  endtask

  // Walk the mode change over the cycle in which the old mode's last beat is taken, each way
  task test_mode_ready();
    int stalls[9] = '{1, 2, 3, 6, 0, 2, 2, 5, 0};
    int leads[9] = '{1, 1, 1, 1, 0, 0, 2, 3, 0};
    set_watchdog(200000);
    enc.check_syndromes = 1;

    // Draw one more pair of figures
    stalls[8] = $urandom_range(12, 1);
    leads[8]  = $urandom_range(stalls[8], 0);
    foreach (stalls[i]) begin
      mode_edge(1, stalls[i], leads[i]);
      mode_edge(0, stalls[i], leads[i]);
    end
    $display("enc_mode_ready: %0d mode changes each way", $size(stalls));
  endtask
endclass

// Frame as the soak's reference follows it
class mgw_enc_soak_frame;
  int         index;
  bit         stair;
  bit         chain_start = 0;
  int         chain_index = 0;
  int         beats_in = 0;
  int         beats_out;
  longint     serial;
  longint     t_in[128];
  longint     due[128];
  longint     first_due = -1;
  longint     done = -1;
  bit         complete = 0;
  bit         truncated = 0;
  bit         dropped = 0;
  bit         encoded = 0;
  bit [110:0] rows[128];
  byte        info[];
  bit [511:0] expected[128];
  int         early_beat[$];
  bit [511:0] early_data[$];

  function new(int index, bit stair, longint serial);
    this.index  = index;
    this.stair  = stair;
    this.serial = serial;
    beats_out   = stair ? ENC_SC_BEATS : ENC_BEATS_OUT;
    due         = '{default: -1};
    rows        = '{default: '0};
    if (!stair) info = new[INFO_BITS];
  endfunction

  function int beats_max();
    return stair ? ENC_SC_BEATS : ENC_BEATS_IN;
  endfunction

  function string label();
    if (stair) return $sformatf("block %0d (chain block %0d)", index, chain_index);
    return $sformatf("product frame %0d", index);
  endfunction
endclass

// Cycles in which s_axis_enc_tready must or may be low
// A framing window must be low for length cycles from cycle from. Unless the output was ready
// throughout, it may stay low until its frame's last beat is taken. A mode window must be low
// from cycle from until the last beat of the old mode is taken.
class mgw_enc_soak_window;
  bit                mode = 0;
  longint            from;
  int                length = 0;
  mgw_enc_soak_frame frame;
  bit                decided = 0;
  bit                exact = 0;
  mgw_enc_soak_frame next;
  longint            accepted;
  int                next_length = 0;
  bit                resolved = 0;
endclass

// Beats that the soak's source sends as one piece
class mgw_enc_soak_item;
  string      kind;
  bit         stair;
  bit         sof = 1;
  int         beats;
  int         tlast_beat;
  int         gap[];
  bit [477:0] data[];
  int         write_beat = -1;
  bit         write_values[$];
endclass

// Constrained-random soak of both encoder modes against the reference model
class mgw_enc_soak;
  typedef enum int {
    PACE_NONE,
    PACE_BEAT,
    PACE_GROUP,
    PACE_EVERY_GROUP,
    PACE_DENSE
  } pace_e;

  typedef enum int {
    ERR_DATA,
    ERR_FLAGS,
    ERR_ORDER,
    ERR_LATENCY,
    ERR_HOLD,
    ERR_READY,
    ERR_RESET,
    ERR_COUNT,
    ERR_KINDS
  } error_e;

  localparam int LAT = ENC_LAT_S;
  localparam int PRINT_MAX = 6;
  localparam int ERROR_STOP = 2000;

  virtual mgw_tb_if   vif;
  mgw_apb             apb;
  mgw_sc_env          dec;
  string              name = "enc_sc_soak";
  bit                 hard;
  bit                 verbose;
  int                 target;

  // Reference state on the ports
  longint             cyc = 0;
  bit                 rst_prev = 1;
  bit                 ctrl = 0;
  longint             ctrl_written = -1;
  bit                 mode_run = 0;
  bit                 chain_fresh = 1;
  int                 chain_blocks = 0;
  bit [127:0]         chain_prev[128];
  bit                 in_frame = 0;
  mgw_enc_soak_frame  current;
  mgw_enc_soak_frame  out_q[$];
  mgw_enc_soak_window windows[$];
  bit                 hold_open = 0;
  longint             hold_from = 0;
  longint             ready_low_last = -1000;
  longint             next_serial = 0;
  longint             accepted_serial = 0;
  int                 out_beat = 0;
  bit                 beat_valid = 0;
  bit [511:0]         held_data;
  bit                 held_user;
  bit                 held_last;
  longint             last_activity = 0;
  longint             last_input = -1;
  mgw_enc_soak_frame  last_input_frame;
  bit                 last_input_sof;
  bit                 last_input_tlast;
  mgw_enc_soak_window last_window;
  longint             last_window_end = -1;

  // Beats waiting for the cycle that decides whether their latency is exact
  mgw_enc_soak_frame  timing_frame[$];
  int                 timing_beat[$];
  longint             timing_t[$];

  // Stimulus state
  int                 writes = 0;
  bit                 resetting = 0;
  pace_e              in_pace = PACE_NONE;
  pace_e              out_pace = PACE_NONE;
  int                 idle_stall_permille = 0;
  int                 out_stall = 0;
  bit                 open = 0;

  // Counts
  int                 started = 0;
  int                 blocks_started = 0;
  int                 products_started = 0;
  int                 chains = 0;
  int                 frames_out = 0;
  int                 frames_flushed = 0;
  int                 frames_cut = 0;
  int                 framing_errors = 0;
  int                 strays = 0;
  int                 mode_changes[2] = '{0, 0};
  int                 resets = 0;
  int                 ctrl_writes = 0;
  int                 beats_compared = 0;
  int                 exact_beats = 0;
  int                 first_beats = 0;
  int                 starts_after_write = 0;
  int                 exact_windows = 0;
  int                 loose_windows = 0;
  int                 hold_windows = 0;
  int                 group_stalls = 0;
  int                 group_gaps = 0;
  int                 gap_bins[4] = '{0, 0, 0, 0};
  int                 stall_bins[4] = '{0, 0, 0, 0};
  int                 kind_count[string];
  int                 errors[ERR_KINDS];
  int                 error_total = 0;
  longint unsigned    base_frames = 0;
  longint unsigned    base_errors = 0;
  int                 irq_errors = 0;

  function new(virtual mgw_tb_if vif, mgw_apb apb, mgw_sc_env dec, bit hard);
    this.vif  = vif;
    this.apb  = apb;
    this.dec  = dec;
    this.hard = hard;
    verbose  = $test$plusargs("VERBOSE");
    errors   = '{default: 0};
    chain_prev = '{default: '0};
  endfunction

  // Report a mismatch, printing the first few of each kind
  function void error(error_e kind, string text);
    errors[kind]++;
    error_total++;
    if (errors[kind] <= PRINT_MAX) $display("[%0d] %s: MISMATCH %s", cyc, name, text);
    if (errors[kind] == PRINT_MAX + 1)
      $display("[%0d] %s: further %s mismatches are counted only", cyc, name, kind.name());
    if (error_total == ERROR_STOP) begin
      report();
      $fatal(1, "%s: stopped after %0d mismatches", name, error_total);
    end
  endfunction

  // Draw a length: none with zero_percent, else mostly 1 to 4, sometimes 5 to 40, rarely hundreds
  function int heavy(int zero_percent);
    int roll;
    if ($urandom_range(99, 0) < zero_percent) return 0;
    roll = $urandom_range(999, 0);
    if (roll < 740) return $urandom_range(4, 1);
    if (roll < 985) return $urandom_range(40, 5);
    return $urandom_range(400, 100);
  endfunction

  function int bin(int length);
    return length == 0 ? 0 : length <= 4 ? 1 : length <= 40 ? 2 : 3;
  endfunction

  function int pick(int weights[$]);
    int total = 0;
    int roll;
    foreach (weights[i]) total += weights[i];
    roll = $urandom_range(total - 1, 0);
    foreach (weights[i]) begin
      if (roll < weights[i]) return i;
      roll -= weights[i];
    end
    return 0;
  endfunction

  // Idle cycles before a beat, or stall cycles on it, for a pace
  function int pause(pace_e pace, bit stair, int beat);
    bit group = stair && beat % 4 == 0;
    case (pace)
      PACE_BEAT: return heavy(90);
      PACE_GROUP: return heavy(group ? 35 : 97);
      PACE_EVERY_GROUP: return group ? 1 + heavy(60) : stair ? 0 : heavy(95);
      PACE_DENSE: return heavy(60);
      default: return 0;
    endcase
  endfunction

  function void draw_paces();
    in_pace  = pace_e'(pick('{30, 35, 20, 10, 5}));
    out_pace = pace_e'(pick('{25, 35, 20, 10, 10}));
    case (out_pace)
      PACE_BEAT: idle_stall_permille = 10;
      PACE_DENSE: idle_stall_permille = 40;
      PACE_NONE: idle_stall_permille = 0;
      default: idle_stall_permille = 5;
    endcase
    if (verbose)
      $display("[%0d] %s: input %s, output %s", cyc, name, in_pace.name(), out_pace.name());
  endfunction

  // Reference: input side
  function void framing_error(string reason);
    framing_errors++;
    if (verbose) $display("[%0d] %s: %s framing error (%s)", cyc, name, current.label(), reason);
  endfunction

  function void start_frame(bit stair);
    current = new(started++, stair, next_serial);
    next_serial += current.beats_out;
    if (!stair) begin
      chain_fresh = 1;
      products_started++;
    end else begin
      current.chain_start = chain_fresh;
      if (chain_fresh) begin
        chain_blocks = 0;
        chains++;
      end
      current.chain_index = chain_blocks++;
      chain_fresh = 0;
      blocks_started++;
    end
    out_q.push_back(current);
    in_frame = 1;
  endfunction

  function void store_beat(mgw_enc_soak_frame frame);
    int beat = frame.beats_in;
    bit [477:0] data = vif.enc_in_tdata;
    if (frame.stair)
      for (int i = 0; i < 4; i++) frame.rows[4*beat+i] = data[ENC_SC_INFO*i+:ENC_SC_INFO];
    else
      for (int c = 0; c < 239; c++) begin
        frame.info[2*beat*239+c] = data[c];
        if (beat < ENC_BEATS_IN - 1) frame.info[(2*beat+1)*239+c] = data[239+c];
      end
    frame.t_in[beat] = cyc;
    frame.beats_in++;
    timing_frame.push_back(frame);
    timing_beat.push_back(beat);
    timing_t.push_back(cyc);
  endfunction

  // Encode a finished frame with the model and compare the beats already seen
  function void encode(mgw_enc_soak_frame frame);
    mgw_enc_expect_beats(frame.stair, frame.chain_start, frame.rows, frame.info, chain_prev,
                         frame.expected);
    frame.info.delete();
    frame.encoded = 1;
    foreach (frame.early_beat[i]) compare(frame, frame.early_beat[i], frame.early_data[i]);
    frame.early_beat.delete();
    frame.early_data.delete();
  endfunction

  function void finish_input(mgw_enc_soak_frame frame);
    frame.complete = 1;
    if (frame == current) in_frame = 0;
    encode(frame);
  endfunction

  function void add_window(longint from, int length, mgw_enc_soak_frame frame);
    mgw_enc_soak_window window;
    if (length <= 0) return;
    window        = new();
    window.from   = from;
    window.length = length;
    window.frame  = frame;
    windows.push_back(window);
  endfunction

  // Settle a mode change once the old mode's last beat is taken
  function void resolve_mode(mgw_enc_soak_window window);
    longint taken = window.frame == null ? -1 : window.frame.done;
    longint first = taken + 1 > window.accepted + LAT ? taken + 1 : window.accepted + LAT;
    window.resolved = 1;
    window.next.first_due = first;
    add_window(first - LAT + 1, window.next_length, window.next);
  endfunction

  function void input_step();
    bit sof;
    bit last;
    int beat;
    if (!(vif.enc_in_tvalid && vif.enc_in_tready)) return;
    last_activity = cyc;
    if ($isunknown({vif.enc_in_tuser, vif.enc_in_tlast, vif.enc_in_tdata}))
      $fatal(1, "%s: unknown bits on an accepted input beat", name);
    sof  = vif.enc_in_tuser[0];
    last = vif.enc_in_tlast;
    last_input       = cyc;
    last_input_frame = in_frame ? current : null;
    last_input_sof   = sof;
    last_input_tlast = last;

    // Hold the beat while the output is stalled
    if (vif.enc_out_tvalid && !vif.enc_out_tready) begin
      hold_open = 1;
      hold_from = cyc + 1;
      hold_windows++;
    end

    // Start a frame, cutting the one in progress
    if (sof) begin
      mgw_enc_soak_frame cut = null;
      mgw_enc_soak_frame tail = out_q.size() > 0 ? out_q[$] : null;
      bit                change = ctrl != mode_run;
      int                cut_length = 0;
      int                one_beat;
      if (cyc == ctrl_written) $fatal(1, "%s: start of frame in the cycle of an ENC_CTRL write", name);
      if (cyc == ctrl_written + 1) starts_after_write++;
      if (in_frame) begin
        cut = current;
        cut_length = cut.beats_out + 1 - cut.beats_in;
        framing_error($sformatf("start of frame on beat %0d", cut.beats_in));
        finish_input(cut);
      end
      start_frame(ctrl);
      store_beat(current);
      one_beat = last ? current.beats_out - 1 : 0;
      if (last) framing_error("start of frame with tlast");
      if (change) begin
        mgw_enc_soak_window window = new();
        window.mode        = 1;
        window.from        = cyc + 1;
        window.frame       = tail;
        window.next        = current;
        window.accepted    = cyc;
        window.next_length = one_beat;
        windows.push_back(window);
        if (tail == null) resolve_mode(window);
        add_window(cyc + 1, cut_length, cut);
        mode_changes[ctrl]++;
        if (verbose)
          $display("[%0d] %s: mode change to %s", cyc, name, ctrl ? "staircase" : "product");
      end else if (cut != null) add_window(cyc + 1, cut_length + one_beat, last ? current : cut);
      else add_window(cyc + 1, one_beat, current);
      mode_run = ctrl;
      if (last) finish_input(current);
      return;
    end

    // Discard beats outside a frame
    if (!in_frame) begin
      strays++;
      return;
    end

    // End the information on the last beat or on tlast
    store_beat(current);
    beat = current.beats_in - 1;
    if (current.beats_in == current.beats_max() || last) begin
      if (!last) framing_error($sformatf("no tlast on beat %0d", beat));
      else if (current.beats_in < current.beats_max())
        framing_error($sformatf("tlast on beat %0d", beat));
      add_window(cyc + 1, current.beats_out - 1 - beat, current);
      finish_input(current);
    end
  endfunction

  // Reference: output side
  function void compare(mgw_enc_soak_frame frame, int beat, bit [511:0] data);
    int    rows = frame.stair ? 4 : 2;
    int    width = frame.stair ? ENC_SC_ROWS : 256;
    string text;
    beats_compared++;
    if (data === frame.expected[beat]) return;
    text = $sformatf("%s beat %0d (%0d input beats%s) differs from the model:", frame.label(), beat,
                     frame.beats_in, frame.truncated ? ", cut by reset" : "");
    for (int i = 0; i < rows; i++) begin
      bit [255:0] seen = '0;
      bit [255:0] model = '0;
      for (int c = 0; c < width; c++) begin
        seen[c]  = data[width*i+c];
        model[c] = frame.expected[beat][width*i+c];
      end
      if (seen != model)
        text = {text, $sformatf("\n    row %0d seen  0x%0h\n    row %0d model 0x%0h",
                                rows * beat + i, seen, rows * beat + i, model)};
    end
    error(ERR_DATA, text);
  endfunction

  function void new_beat();
    mgw_enc_soak_frame frame;
    bit [511:0]        data = vif.enc_out_tdata;
    if (out_q.size() == 0) begin
      error(ERR_ORDER, $sformatf("output beat (tuser %b, tlast %b) with no frame started",
                                 vif.enc_out_tuser[0], vif.enc_out_tlast));
      return;
    end
    frame = out_q[0];
    if (vif.enc_out_tuser[0] !== (out_beat == 0) || vif.enc_out_tlast !== (out_beat == frame.beats_out - 1))
      error(ERR_FLAGS, $sformatf("%s beat %0d has tuser %b and tlast %b", frame.label(), out_beat,
                                 vif.enc_out_tuser[0], vif.enc_out_tlast));

    // Time the beat from its input beat, the previous beat or the mode change
    if (out_beat < frame.beats_in) begin
      longint t = frame.t_in[out_beat];
      if (cyc < t + LAT)
        error(ERR_LATENCY, $sformatf("%s beat %0d valid %0d cycles after its input beat", frame.label(),
                                     out_beat, cyc - t));
    end else if (!frame.complete)
      error(ERR_ORDER, $sformatf("%s beat %0d valid before its input beat", frame.label(), out_beat));
    if (frame.due[out_beat] >= 0) begin
      exact_beats++;
      if (cyc != frame.due[out_beat])
        error(ERR_LATENCY, $sformatf("%s beat %0d valid in cycle %0d, expected %0d (input beat in %0d)",
                                     frame.label(), out_beat, cyc, frame.due[out_beat],
                                     out_beat < frame.beats_in ? frame.t_in[out_beat] : -1));
    end
    if (out_beat == 0 && frame.first_due >= 0) first_beats++;
    if (out_beat == 0 && frame.first_due >= 0 && cyc != frame.first_due)
      error(ERR_LATENCY, $sformatf("%s, first of its mode, valid in cycle %0d, expected %0d",
                                   frame.label(), cyc, frame.first_due));

    if (frame.encoded) compare(frame, out_beat, data);
    else begin
      frame.early_beat.push_back(out_beat);
      frame.early_data.push_back(data);
    end
  endfunction

  function void output_step();
    mgw_enc_soak_frame frame;
    if (!vif.enc_out_tvalid) begin
      if (beat_valid) error(ERR_HOLD, $sformatf("m_axis_enc_tvalid fell before beat %0d was taken", out_beat));
      beat_valid = 0;
      return;
    end
    last_activity = cyc;
    if ($isunknown({vif.enc_out_tdata, vif.enc_out_tuser, vif.enc_out_tlast}))
      error(ERR_HOLD, $sformatf("unknown bits on output beat %0d", out_beat));

    // Keep a stalled beat stable
    if (beat_valid) begin
      if (vif.enc_out_tdata !== held_data || vif.enc_out_tuser[0] !== held_user ||
          vif.enc_out_tlast !== held_last)
        error(ERR_HOLD, $sformatf("output beat %0d changed while stalled", out_beat));
    end else begin
      beat_valid = 1;
      held_data  = vif.enc_out_tdata;
      held_user  = vif.enc_out_tuser[0];
      held_last  = vif.enc_out_tlast;
      new_beat();
    end
    if (!vif.enc_out_tready) return;

    // Take the beat
    beat_valid = 0;
    if (out_q.size() == 0) return;
    frame = out_q[0];
    accepted_serial++;
    if (!frame.stair && out_beat >= ENC_BEATS_IN - 1 && out_beat < ENC_BEATS_OUT - 1 &&
        frame.beats_in == ENC_BEATS_IN && ready_low_last < frame.t_in[ENC_BEATS_IN-1])
      frame.due[out_beat+1] = cyc + 1;
    if (out_beat == frame.beats_out - 1) begin
      frame.done = cyc;
      void'(out_q.pop_front());
      frames_out++;
      out_beat = 0;
      if (verbose) $display("[%0d] %s: %s out", cyc, name, frame.label());
    end else out_beat++;
  endfunction

  function string describe_input();
    string text = last_input_sof ? "start of frame" :
        last_input_frame == null ? "beat outside a frame" : last_input_frame.label();
    return last_input_tlast ? {text, " with tlast"} : text;
  endfunction

  function string describe(mgw_enc_soak_window window);
    if (window.mode)
      return $sformatf("mode change accepted in %0d, old mode's last beat taken in %0d",
                       window.accepted, window.frame == null ? -1 : window.frame.done);
    return $sformatf("%0d cycles from %0d for %s, whose last beat was taken in %0d%s", window.length,
                     window.from, window.frame.label(), window.frame.done,
                     window.exact ? "" : ", output stalled");
  endfunction

  // Check s_axis_enc_tready against the hold, framing and mode-change rules
  function void check_ready();
    bit    must = hold_open && cyc >= hold_from;
    bit    may = 0;
    string reasons = must ? $sformatf("; hold from %0d", hold_from) : "";
    foreach (windows[i]) begin
      mgw_enc_soak_window window = windows[i];
      if (cyc < window.from) continue;
      if (window.mode) begin
        if (cyc == window.from || (window.frame != null && (window.frame.done < 0 ||
                                                            window.frame.done >= cyc))) begin
          must = 1;
          reasons = {reasons, "; ", describe(window)};
        end
      end else if (cyc < window.from + window.length) begin
        must = 1;
        reasons = {reasons, "; ", describe(window)};
      end else if (!window.exact && (window.frame.done < 0 || window.frame.done >= cyc))
        may = 1;
    end
    if (vif.enc_in_tready === 1'b1 && must)
      error(ERR_READY, $sformatf("s_axis_enc_tready high, expected low (%s)",
                                 reasons.substr(2, reasons.len() - 1)));
    if (vif.enc_in_tready !== 1'b1 && !must && !may)
      error(ERR_READY, $sformatf("s_axis_enc_tready low, expected high (last input beat in %0d, %s; last rule %s, retired in %0d)",
                                 last_input, describe_input(),
                                 last_window == null ? "none" : describe(last_window),
                                 last_window_end));
  endfunction

  // Close, settle and retire windows after the cycle's beats
  function void update_windows();
    mgw_enc_soak_window kept[$];
    if (hold_open && cyc >= hold_from && vif.enc_out_tready) hold_open = 0;
    for (int i = 0; i < windows.size(); i++) begin
      mgw_enc_soak_window window = windows[i];
      bit                 done;
      if (window.mode) begin
        if (!window.resolved && window.frame.done >= 0) resolve_mode(window);
        done = cyc >= window.from && window.resolved;
      end else begin
        if (!window.decided && cyc >= window.from + window.length - 1) begin
          window.decided = 1;
          window.exact   = ready_low_last < window.from - 1 - LAT;
          if (window.exact) exact_windows++;
          else loose_windows++;
        end
        done = window.decided && (window.exact || (window.frame.done >= 0 && window.frame.done <= cyc));
      end
      if (!done) kept.push_back(window);
      else begin
        last_window     = window;
        last_window_end = cyc;
      end
    end
    windows = kept;
  endfunction

  // Fix the latency of beats whose own cycle and the two after it had the output ready
  function void time_beats();
    while (timing_t.size() > 0 && timing_t[0] + LAT - 1 <= cyc) begin
      mgw_enc_soak_frame frame = timing_frame.pop_front();
      int                beat = timing_beat.pop_front();
      longint            t = timing_t.pop_front();
      if (!frame.dropped && ready_low_last < t && accepted_serial >= frame.serial + beat)
        frame.due[beat] = t + LAT;
    end
  endfunction

  // Take the output beat on the edge that samples rst_n low, then drop every frame
  function void datapath_reset();
    if (in_frame) begin
      current.truncated = 1;
      finish_input(current);
    end
    if (out_beat != 0 || beat_valid) frames_cut++;
    foreach (out_q[i]) out_q[i].dropped = 1;
    frames_flushed += out_q.size();
    out_q.delete();
    windows.delete();
    hold_open   = 0;
    beat_valid  = 0;
    out_beat    = 0;
    in_frame    = 0;
    mode_run    = 0;
    chain_fresh = 1;
    next_serial = accepted_serial;
    resets++;
    if (verbose) $display("[%0d] %s: rst_n sampled low", cyc, name);
  endfunction

  // Follow ENC_CTRL from the writes that complete on the bus
  function void apb_step();
    if (vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == 12'h100 &&
        vif.pstrb[0]) begin
      ctrl = vif.pwdata[0];
      ctrl_written = cyc;
    end
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!rst_prev) begin
        if (vif.enc_in_tready !== 1'b0 || vif.enc_out_tvalid !== 1'b0)
          error(ERR_RESET, $sformatf("s_axis_enc_tready %b and m_axis_enc_tvalid %b during rst_n",
                                     vif.enc_in_tready, vif.enc_out_tvalid));
        if (!vif.enc_out_tready) ready_low_last = cyc;
      end else begin
        check_ready();
        if (!vif.enc_out_tready) ready_low_last = cyc;
        if (vif.rst_n) input_step();
        output_step();
        update_windows();
        time_beats();
        if (!vif.rst_n) datapath_reset();
      end
      apb_step();
      rst_prev = vif.rst_n;
    end
  endtask

  // Drive m_axis_enc_tready between edges, deciding each stall in a beat's first valid cycle
  task sink();
    forever begin
      bit ready = 1;
      @(negedge vif.clk);
      if (out_stall > 0) begin
        ready = 0;
        out_stall--;
      end else if (vif.enc_out_tvalid === 1'b1 && !beat_valid) begin
        bit stair = out_q.size() > 0 ? out_q[0].stair : 1;
        int length = pause(out_pace, stair, out_beat);
        stall_bins[bin(length)]++;
        if (length > 0) begin
          ready = 0;
          out_stall = length - 1;
          if (stair && out_beat % 4 == 0) group_stalls++;
        end
      end else if (vif.enc_out_tvalid !== 1'b1 && $urandom_range(999, 0) < idle_stall_permille) begin
        ready = 0;
        out_stall = heavy(0) - 1;
      end
      vif.enc_out_tready <= ready;
    end
  endtask

  // Stimulus
  function bit [477:0] random_data(int fill);
    bit [477:0] data;
    for (int w = 0; w < 15; w++) data[32*w+:32] = $urandom;
    case (fill)
      1: for (int i = 0; i < 478; i++) data[i] = $urandom_range(49, 0) == 0;
      2: data = '1;
      3: data = '0;
      default: ;
    endcase
    return data;
  endfunction

  // Keep the ignored bits random, so that the encoder must leave them out
  function void fill_item(mgw_enc_soak_item item, int fill);
    item.data = new[item.beats];
    item.gap  = new[item.beats];
    foreach (item.data[beat]) begin
      item.data[beat] = random_data(fill);
      if (item.stair) item.data[beat][477:4*ENC_SC_INFO] = random_data(0);
      else if (beat == ENC_BEATS_IN - 1) item.data[beat][477:239] = random_data(0);
      item.gap[beat] = pause(in_pace, item.stair, beat);
      if (item.stair && beat % 4 == 0 && item.gap[beat] > 0) group_gaps++;
      gap_bins[bin(item.gap[beat])]++;
    end
  endfunction

  function mgw_enc_soak_item frame_item(string kind, bit stair, int beats, int tlast_beat,
                                        int fill);
    mgw_enc_soak_item item = new();
    item.kind       = kind;
    item.stair      = stair;
    item.beats      = beats;
    item.tlast_beat = tlast_beat;
    fill_item(item, fill);
    return item;
  endfunction

  function mgw_enc_soak_item stray_item(bit stair);
    mgw_enc_soak_item item = new();
    item.kind       = "stray beats";
    item.stair      = stair;
    item.sof        = 0;
    item.beats      = $urandom_range(6, 1);
    item.tlast_beat = $urandom_range(2, 0) == 0 ? $urandom_range(item.beats - 1, 0) : -1;
    fill_item(item, 0);
    return item;
  endfunction

  // Draw one frame with its framing case, as one to three pieces
  function void draw_frame(bit stair, output mgw_enc_soak_item items[$]);
    int    beats = stair ? ENC_SC_BEATS : ENC_BEATS_IN;
    int    fill = pick('{90, 5, 3, 2});
    string kinds[7] = '{"complete", "early tlast", "cut", "no tlast", "one beat", "stray beats after",
                        "cut then one beat"};
    int    kind = pick('{72, 7, 7, 4, 3, 5, 2});
    items.delete();
    case (kind)
      1: begin
        int last = $urandom_range(beats - 2, 1);
        items.push_back(frame_item(kinds[kind], stair, $urandom_range(1, 0) ? beats : last + 1, last,
                                   fill));
      end
      2, 6: items.push_back(frame_item(kinds[kind], stair, $urandom_range(beats - 1, 1), -1, fill));
      3: items.push_back(frame_item(kinds[kind], stair, beats, -1, fill));
      4: items.push_back(frame_item(kinds[kind], stair, 1, 0, fill));
      default: items.push_back(frame_item(kinds[kind], stair, beats, beats - 1, fill));
    endcase
    if (kind == 5) items.push_back(stray_item(stair));
    if (kind == 6) items.push_back(frame_item(kinds[kind], stair, 1, 0, fill));
    if (kind_count.exists(kinds[kind])) kind_count[kinds[kind]]++;
    else kind_count[kinds[kind]] = 1;
  endfunction

  task write_ctrl(bit values[$]);
    writes++;
    foreach (values[i]) begin
      apb.write(12'h100, {31'b0, values[i]});
      ctrl_writes++;
      if (verbose) $display("[%0d] %s: ENC_CTRL = %0d", cyc, name, values[i]);
    end
    writes--;
  endtask

  task drive(mgw_enc_soak_item item, int beat);
    vif.enc_in_tvalid <= 1'b1;
    vif.enc_in_tdata  <= item.data[beat];
    vif.enc_in_tuser  <= item.sof && beat == 0;
    vif.enc_in_tlast  <= beat == item.tlast_beat;
    do @(posedge vif.clk); while (!(vif.enc_in_tready && vif.rst_n));
  endtask

  function void idle();
    vif.enc_in_tvalid <= 1'b0;
    vif.enc_in_tuser  <= 1'b0;
    vif.enc_in_tlast  <= 1'b0;
  endfunction

  // Send a piece, never presenting a start of frame while ENC_CTRL is being written
  task send(mgw_enc_soak_item item);
    for (int beat = 0; beat < item.beats; beat++) begin
      if (item.gap[beat] > 0) begin
        idle();
        repeat (item.gap[beat]) @(posedge vif.clk);
      end
      if (beat == item.write_beat)
        fork
          write_ctrl(item.write_values);
        join_none

      // Look between edges, so that a start of frame follows a write in the next cycle
      if (beat == 0 && item.sof) while (writes != 0) @(negedge vif.clk);
      drive(item, beat);
    end
    idle();
  endtask

  // Pulse rst_n once, some cycles into the traffic
  task pulse_reset(int delay, int length);
    resetting = 1;
    repeat (delay) @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (length) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
    resetting = 0;
  endtask

  // Read ENC_FRAMES and ENC_FRAMING_ERR from a fresh snapshot
  task read_counters(output longint unsigned frames, output longint unsigned framing);
    bit [31:0] low;
    bit [31:0] high;
    apb.write(12'h038, 32'd1);
    apb.read(12'h040 + 12'(8 * CNT_ENC_FRAMES), low);
    apb.read(12'h044 + 12'(8 * CNT_ENC_FRAMES), high);
    frames = {high[15:0], low};
    apb.read(12'h040 + 12'(8 * CNT_ENC_FRAMING_ERR), low);
    apb.read(12'h044 + 12'(8 * CNT_ENC_FRAMING_ERR), high);
    framing = {high[15:0], low};
  endtask

  // Wait until every frame has left and both streams are quiet
  // Stop at a stuck output, because no stall of the sink lasts 2000 cycles.
  task drain();
    do @(posedge vif.clk); while (writes != 0 || resetting);
    while (out_q.size() != 0 || cyc - last_activity < 16) begin
      @(posedge vif.clk);
      if (out_q.size() != 0 && cyc - last_activity >= 2000) begin
        error(ERR_ORDER, $sformatf("%s and %0d more frames never left", out_q[0].label(),
                                   out_q.size() - 1));
        report();
        $fatal(1, "%s: m_axis_enc stuck with %0d mismatches", name, error_total);
      end
    end
  endtask

  // Compare the counters, IRQ_STATUS bit 4 and ENC_CTRL with the reference while quiet
  task checkpoint();
    longint unsigned frames;
    longint unsigned framing;
    bit [31:0]       data;
    drain();
    read_counters(frames, framing);
    if (frames - base_frames != frames_out || framing - base_errors != framing_errors)
      error(ERR_COUNT, $sformatf("ENC_FRAMES +%0d and ENC_FRAMING_ERR +%0d, expected %0d and %0d",
                                 frames - base_frames, framing - base_errors, frames_out,
                                 framing_errors));
    apb.read(12'h030, data);
    if (data[4] !== (framing_errors != irq_errors))
      error(ERR_COUNT, $sformatf("IRQ_STATUS bit 4 is %b after %0d new framing errors", data[4],
                                 framing_errors - irq_errors));
    apb.write(12'h030, 32'h10);
    irq_errors = framing_errors;
    apb.read(12'h100, data);
    if (data !== {31'b0, ctrl})
      error(ERR_COUNT, $sformatf("ENC_CTRL reads 0x%08h, written %0d", data, ctrl));
  endtask

  function void progress();
    $display("[%0d] %s: %0d of %0d frames started (%0d blocks in %0d chains, %0d product frames), %0d out, %0d mode changes, %0d resets, %0d mismatches",
             cyc, name, started, target, blocks_started, chains, products_started, frames_out,
             mode_changes[0] + mode_changes[1], resets, error_total);
    dec.watchdog = dec.cyc + 1000000;
  endfunction

  function void report();
    string kinds = "";
    foreach (kind_count[kind]) kinds = {kinds, $sformatf(", %s %0d", kind, kind_count[kind])};
    $display("%s: %0d frames started, %0d blocks in %0d chains and %0d product frames", name,
             started, blocks_started, chains, products_started);
    $display("%s: %0d frames out, %0d flushed and %0d cut by %0d resets, %0d beats compared with the model",
             name, frames_out, frames_flushed, frames_cut, resets, beats_compared);
    $display("%s: %0d framing errors, %0d stray beats, %0d mode changes to staircase and %0d to product",
             name, framing_errors, strays, mode_changes[1], mode_changes[0]);
    $display("%s: %0d ENC_CTRL writes, %0d starts of frame in the cycle after one", name,
             ctrl_writes, starts_after_write);
    $display("%s: frame kinds%s", name, kinds.substr(1, kinds.len() - 1));
    $display("%s: %0d beats on exact latency, %0d first beats of a mode timed, %0d tready windows exact and %0d behind a stall, %0d holds",
             name, exact_beats, first_beats, exact_windows, loose_windows, hold_windows);
    $display("%s: input gaps before %0d beats: none %0d, 1 to 4 %0d, 5 to 40 %0d, 100 to 400 %0d, %0d on the first beat of a group",
             name, gap_bins.sum(), gap_bins[0], gap_bins[1], gap_bins[2], gap_bins[3], group_gaps);
    $display("%s: output stalls on %0d beats: none %0d, 1 to 4 %0d, 5 to 40 %0d, 100 to 400 %0d, %0d on the first beat of a group",
             name, stall_bins.sum(), stall_bins[0], stall_bins[1], stall_bins[2], stall_bins[3],
             group_stalls);
    $display("%s: mismatches: data %0d, flags %0d, order %0d, latency %0d, hold %0d, tready %0d, reset %0d, counters %0d",
             name, errors[ERR_DATA], errors[ERR_FLAGS], errors[ERR_ORDER], errors[ERR_LATENCY],
             errors[ERR_HOLD], errors[ERR_READY], errors[ERR_RESET], errors[ERR_COUNT]);
  endfunction

  function int segment_length(bit stair);
    if (!stair) return pick('{75, 25}) == 0 ? 1 : $urandom_range(3, 2);
    case (pick('{40, 40, 17, 3}))
      0: return $urandom_range(3, 1);
      1: return $urandom_range(16, 4);
      2: return $urandom_range(64, 17);
      default: return $urandom_range(160, 65);
    endcase
  endfunction

  function int reset_length();
    case (pick('{70, 25, 5}))
      0: return $urandom_range(3, 1);
      1: return $urandom_range(20, 4);
      default: return $urandom_range(200, 50);
    endcase
  endfunction

  // Send chains of random length and product runs, changing the mode between and inside frames
  task run();
    int               progress_step;
    int               progress_next;
    int               pace_left = 0;
    bit               stair = 1;
    bit               at_edge = 0;
    mgw_enc_soak_item items[$];

    // Keep the run short for the coverage build, which takes five to twenty times as long
    if (!$value$plusargs("SOAK_FRAMES=%d", target)) target = hard ? 10000 : 5000;
    progress_step = target / 40 > 100 ? target / 40 : 100;
    progress_next = progress_step;
    dec.watchdog = dec.cyc + 1000000;
    fork
      monitor();
      sink();
    join_none
    read_counters(base_frames, base_errors);
    $display("[%0d] %s: %0d frames to send", cyc, name, target);
    write_ctrl('{stair});

    while (started < target) begin
      int count = segment_length(stair);
      int placement = pick('{40, 35, 25});
      bit changed = 0;
      if (verbose)
        $display("[%0d] %s: %0d %s", cyc, name, count, stair ? "blocks" : "product frames");
      for (int i = 0; i < count && started < target; i++) begin
        if (pace_left == 0) begin
          draw_paces();
          pace_left = $urandom_range(8, 1);
        end
        pace_left--;
        draw_frame(stair, items);
        if (i == 0 && at_edge) items[0].gap[0] = 0;

        // Change the mode inside the segment's last frame, or rewrite ENC_CTRL without a change
        if (items[0].beats >= 2 && i == count - 1 && placement == 1) begin
          items[0].write_beat   = $urandom_range(items[0].beats - 1, 1);
          items[0].write_values = '{!stair};
          changed = 1;
        end else if (items[0].beats >= 2 && i < count - 1 && $urandom_range(99, 0) < 4) begin
          items[0].write_beat   = $urandom_range(items[0].beats - 1, 1);
          items[0].write_values = $urandom_range(3, 0) == 0 ? '{!stair, stair} : '{stair};
        end

        // Reset the encoder under traffic, rarely
        if (!resetting && $urandom_range(999, 0) < 2)
          fork
            pulse_reset($urandom_range(3 * items[0].beats, 0), reset_length());
          join_none

        foreach (items[piece]) send(items[piece]);
        open = items[$].kind == "cut";
        if (started >= progress_next && !open) begin
          checkpoint();
          progress();
          progress_next += progress_step;
        end
      end

      // Change the mode between segments, at a distance or right before the next start of frame
      if (!changed) write_ctrl('{!stair});
      at_edge = placement == 2;
      stair   = !stair;
    end

    // Close an open frame and take every frame out
    if (open)
      send(frame_item("complete", ctrl, ctrl ? ENC_SC_BEATS : ENC_BEATS_IN,
                      ctrl ? ENC_SC_BEATS - 1 : ENC_BEATS_IN - 1, 0));
    out_pace = PACE_NONE;
    idle_stall_permille = 0;
    checkpoint();
    progress();
    report();
    if (exact_beats == 0 || exact_windows == 0 || beats_compared == 0)
      error(ERR_COUNT, "no beat or tready window was timed exactly");
    if (error_total != 0) $fatal(1, "%s: %0d mismatches", name, error_total);
    $display("%s: every output beat matched the model and every port rule held", name);
  endtask
endclass
