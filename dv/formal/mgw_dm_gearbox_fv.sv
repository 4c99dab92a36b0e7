// Demapper gearbox proof harness

module mgw_dm_gearbox_fv (
    input logic clk,
    input logic rst_n,

    input logic offer,
    input logic marked,
    input logic table_ready,
    input logic advance_in_next,

    input logic present_req,
    input logic out_start,
    input logic out_flush_req,
    input logic out_keep,
    input logic out_ready
);

  // A group of four beats is 16 quarters, five words of three and one of one.
  // Each quarter and chunk carries its own sequence number, wide enough that no two
  // items held at once share one.
  localparam int QW = 6;
  localparam int CW = 7;
  localparam int GROUP_BEATS = 4;
  localparam int GROUP_Q = 4 * GROUP_BEATS;
  localparam int WORDS = 6;
  localparam int IN_SLOTS = 16;
  localparam int OUT_SLOTS = 32;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Input gearbox

  logic tready_reg;
  logic advance_in_reg;
  logic [1:0] gpos_reg;
  logic keep_reg;
  logic [QW-1:0] q_count_reg;
  logic [QW-1:0] out_q_reg;
  logic [QW-1:0] young_q_reg;
  logic [3:0] qpos_reg;
  logic loaded_reg;
  logic loaded_short_reg;
  logic [QW-1:0] loaded_q_reg;

  logic room_next;
  logic load_first;
  logic [3*QW-1:0] word_data;
  logic word_valid;
  logic word_first;
  logic word_last;
  logic word_young;

  // Form the beat events as the input unit does, without the reset
  wire accept = offer && tready_reg;
  wire in_start = accept && (gpos_reg == 2'd0 || marked);
  wire in_flush = accept && marked && gpos_reg != 2'd0;
  wire in_valid = accept && (in_start ? table_ready : keep_reg);

  // Number the beat's quarters, reusing the numbers of quarters a flush drops
  wire [QW-1:0] cut_q = q_count_reg - young_q_reg;
  wire [QW-1:0] past_cut_q = out_q_reg - cut_q;
  wire out_q_young = past_cut_q < QW'(32);
  wire [QW-1:0] keep_end_q = out_q_young ? out_q_reg : cut_q;
  wire [QW-1:0] first_q = in_flush ? keep_end_q : q_count_reg;
  wire [4*QW-1:0] in_data = {first_q + QW'(3), first_q + QW'(2), first_q + QW'(1), first_q};

  mgw_dm_in_gear #(
      .QUARTER_W(QW),
      .SLOTS    (IN_SLOTS),
      .WORDS    (WORDS),
      .KEY_WORD1(2),
      .KEY_WORD2(4)
  ) u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (in_start),
      .flush        (in_flush),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .advance      (advance_in_reg),
      .advance_next (advance_in_next),
      .room_one_next(room_next),
      .load_first   (load_first),
      .word_data    (word_data),
      .word_valid   (word_valid),
      .word_first   (word_first),
      .word_last    (word_last),
      .word_young   (word_young)
  );

  wire load = u_in.load;
  wire short_word = u_in.at_last;
  wire [QW-1:0] need = short_word ? QW'(1) : QW'(3);

  // Follow the input side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_reg <= 1'b0;
      advance_in_reg <= 1'b1;
      gpos_reg <= 2'd0;
      keep_reg <= 1'b0;
      q_count_reg <= '0;
      out_q_reg <= '0;
      young_q_reg <= '0;
      qpos_reg <= '0;
      loaded_reg <= 1'b0;
    end else begin
      logic [QW-1:0] young_q;
      logic [QW-1:0] out_q;
      logic [3:0] qpos;
      tready_reg <= room_next;
      advance_in_reg <= advance_in_next;
      if (in_start) begin
        gpos_reg <= 2'd1;
        keep_reg <= table_ready;
      end else if (accept) begin
        gpos_reg <= gpos_reg + 2'd1;
      end

      loaded_reg <= load;
      loaded_short_reg <= short_word;
      loaded_q_reg <= out_q_reg;
      out_q = out_q_reg;
      qpos  = qpos_reg;
      if (load) begin
        out_q = out_q_reg + need;
        qpos  = qpos_reg + need[3:0];
      end
      if (in_flush && out_q_young) qpos = '0;
      out_q_reg <= out_q;
      qpos_reg  <= qpos;

      young_q = in_flush ? '0 : young_q_reg;
      if (in_start) young_q = '0;
      if (in_valid) young_q = young_q + QW'(4);
      young_q_reg <= young_q;
      q_count_reg <= first_q + (in_valid ? QW'(4) : QW'(0));
    end
  end

  // Check every word against the quarters' numbers and the group's cut
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (u_in.fill_reg <= IN_SLOTS);
      assert (QW'(u_in.fill_reg) == q_count_reg - out_q_reg);
      if (loaded_reg) begin
        assert (word_valid);
        assert (word_data[0+:QW] == loaded_q_reg);
        assert (word_data[QW+:QW] == (loaded_short_reg ? '0 : loaded_q_reg + QW'(1)));
        assert (word_data[2*QW+:QW] == (loaded_short_reg ? '0 : loaded_q_reg + QW'(2)));
        assert (word_last == loaded_short_reg);
      end
      if (load) begin
        assert (short_word == (qpos_reg == 4'(GROUP_Q - 1)));
        assert (load_first == (qpos_reg == 4'd0));
        assert (u_in.load_old == !out_q_young);
      end
    end
  end

  // Output gearbox

  logic advance_out_reg;
  logic present_reg;
  logic [2:0] old_rem_reg;
  logic [2:0] cur_rem_reg;
  logic [CW-1:0] c_count_reg;
  logic [CW-1:0] out_c_reg;
  logic [CW-1:0] young_c_reg;
  logic [CW-1:0] shown_c_reg;

  logic room_full_next;
  logic room_short_next;
  logic emit;
  logic emit_young;
  logic out_valid;
  logic [8*CW-1:0] out_data;

  // Present the words of at most two groups, the older one first
  wire writing_old = old_rem_reg != 3'd0;
  wire [2:0] rem = writing_old ? old_rem_reg : cur_rem_reg;
  wire wr_short = rem == 3'd1;
  wire wr_young = !writing_old;
  wire out_flush = out_start && out_flush_req;
  wire wr_en = advance_out_reg && present_reg && !(out_flush && wr_young);
  wire [CW-1:0] wr_size = wr_short ? CW'(3) : CW'(9);

  wire [CW-1:0] cut_c = c_count_reg - young_c_reg;
  wire [CW-1:0] past_cut_c = out_c_reg - cut_c;
  wire out_c_young = past_cut_c < CW'(64);
  wire [CW-1:0] keep_end_c = out_c_young ? out_c_reg : cut_c;

  logic [9*CW-1:0] wr_data;
  always_comb begin
    for (int part = 0; part < 9; part++) wr_data[part*CW+:CW] = c_count_reg + CW'(part);
  end

  mgw_dm_out_gear #(
      .CHUNK_W(CW),
      .SLOTS  (OUT_SLOTS)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (out_start),
      .flush          (out_flush),
      .wr_en          (wr_en),
      .wr_short       (wr_short),
      .wr_young       (wr_young),
      .wr_data        (wr_data),
      .room_full_next (room_full_next),
      .room_short_next(room_short_next),
      .emit           (emit),
      .emit_young     (emit_young),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_data       (out_data)
  );

  logic [2:0] old_rem_next;
  logic [2:0] cur_rem_next;
  logic present_next;
  logic short_next;

  // Keep the groups upstream as the units do: a start ages the current group, a flush drops it
  always_comb begin
    old_rem_next = old_rem_reg;
    cur_rem_next = cur_rem_reg;
    if (wr_en) begin
      if (writing_old) old_rem_next = old_rem_reg - 3'd1;
      else cur_rem_next = cur_rem_reg - 3'd1;
    end
    if (out_start) begin
      if (!out_flush) begin
        old_rem_next = old_rem_next + cur_rem_next;
      end
      cur_rem_next = out_keep ? 3'(WORDS) : 3'd0;
    end
    present_next = present_reg && !wr_en && !(out_flush && wr_young);
    if (!present_next) present_next = present_req && (old_rem_next != 3'd0 || cur_rem_next != 3'd0);
    short_next = (old_rem_next != 3'd0) ? old_rem_next == 3'd1 : cur_rem_next == 3'd1;
  end

  // At most two groups are upstream, because a group is far longer than the pipeline
  always_comb begin
    if (started && rst_n && out_start && !out_flush) begin
      assume (old_rem_reg == 3'd0 || cur_rem_reg == 3'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_out_reg <= 1'b1;
      present_reg <= 1'b0;
      old_rem_reg <= '0;
      cur_rem_reg <= '0;
      c_count_reg <= '0;
      out_c_reg <= '0;
      young_c_reg <= '0;
    end else begin
      logic [CW-1:0] young_c;
      advance_out_reg <= !present_next || (short_next ? room_short_next : room_full_next);
      present_reg <= present_next;
      old_rem_reg <= old_rem_next;
      cur_rem_reg <= cur_rem_next;
      out_c_reg <= out_c_reg + (emit ? CW'(8) : CW'(0));
      if (emit) shown_c_reg <= out_c_reg;

      young_c = out_flush ? '0 : young_c_reg;
      if (out_start) young_c = '0;
      if (wr_en && wr_young && !out_start) young_c = young_c + wr_size;
      young_c_reg <= young_c;
      c_count_reg <= (out_flush ? keep_end_c : c_count_reg) + (wr_en ? wr_size : CW'(0));
    end
  end

  // Check every beat against the chunks' numbers
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assert (u_out.fill_reg <= OUT_SLOTS);
      assert (CW'(u_out.fill_reg) == c_count_reg - out_c_reg);
      if (wr_en) assert (u_out.fill_reg + wr_size <= OUT_SLOTS + (emit ? 8 : 0));
      if (emit) begin
        assert (emit_young == out_c_young);
      end
      if (out_valid) begin
        for (int part = 0; part < 8; part++) begin
          assert (out_data[part*CW+:CW] == shown_c_reg + CW'(part));
        end
      end
    end
  end

endmodule
