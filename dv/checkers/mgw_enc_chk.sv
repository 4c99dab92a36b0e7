// Encoder checker

`include "mgw_defs.vh"

module mgw_enc_chk (
    input                      clk,
    input                      rst_n,
    input                      s_tvalid,
    input                      s_tready,
    input [ `MGW_ENC_IN_W-1:0] s_tdata,
    input                      s_tuser,
    input                      s_tlast,
    input                      leave,
    input                      m_tvalid,
    input                      m_tready,
    input [`MGW_ENC_OUT_W-1:0] m_tdata,
    input                      m_tuser,
    input                      m_tlast,
    input                      ev_enc_frame,
    input [               1:0] ev_enc_framing_err,
    input                      advance,
    input                      keep,
    input                      cut_beat,
    input                      data_beat,
    input                      at_last_info,
    input                      info_end,
    input                      hold_valid,
    input                      hold_keep,
    input                      hold_end,
    input                      inject_hold,
    input                      fill_valid
);

  localparam integer LAT = `MGW_ENC_LAT;
  localparam integer PARITY_BEATS = `MGW_ENC_BEATS_OUT - `MGW_ENC_BEATS_IN;
  localparam [6:0] LAST_BEAT = `MGW_ENC_BEATS_OUT - 1;

  wire accept = s_tvalid && s_tready;
  wire stall = m_tvalid && !m_tready;

  // Track a held cutting start of frame
  reg  cut_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_held_reg <= 1'b0;
    end else if (cut_beat) begin
      cut_held_reg <= 1'b1;
    end else if (inject_hold) begin
      cut_held_reg <= 1'b0;
    end
  end

  // Count output beats
  wire [6:0] out_beat;

  mgw_enc_track u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_enc_tvalid(s_tvalid),
      .s_axis_enc_tready(s_tready),
      .s_axis_enc_tuser (s_tuser),
      .s_axis_enc_tlast (s_tlast),
      .leave            (leave),
      .m_axis_enc_tvalid(m_tvalid),
      .m_axis_enc_tready(m_tready),
      .accept           (),
      .sof              (),
      .kept             (),
      .index            (),
      .frame            (),
      .ends             (),
      .in_frame         (),
      .in_beat          (),
      .opened           (),
      .closed           (),
      .kept_beats       (),
      .handshake        (),
      .out_frame        (),
      .out_beat         (out_beat),
      .out_limit        ()
  );

  // Check the reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready)
  else $error("s_axis_enc_tready high after a reset cycle");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_tvalid)
  else $error("m_axis_enc_tvalid high after a reset cycle");

  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> s_tready)
  else $error("s_axis_enc_tready low in the first cycle after reset");

  // Check the stream rules on both ports
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> m_tvalid)
  else $error("m_axis_enc_tvalid dropped before its beat was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> $stable(
      m_tdata
  ) && $stable(
      m_tuser
  ) && $stable(
      m_tlast
  ))
  else $error("m_axis_enc payload changed while stalled");

  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_tvalid && !s_tready |=> s_tvalid)
  else $error("s_axis_enc_tvalid dropped before its beat was taken");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_tvalid && !s_tready |=> $stable(
      s_tdata
  ) && $stable(
      s_tuser
  ) && $stable(
      s_tlast
  ))
  else $error("s_axis_enc payload changed while waiting");

  // Check the output frame
  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_tvalid |-> m_tuser == (out_beat == 7'd0))
  else $error("m_axis_enc tuser[0] not on exactly beat 0");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_tvalid |-> m_tlast == (out_beat == LAST_BEAT))
  else $error("m_axis_enc tlast not on exactly beat 127");

  a_frame_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_enc_frame == (m_tvalid && m_tready && m_tlast))
  else $error("ev_enc_frame differs from the beat 127 handshake");

  // Check the framing error events
  a_error_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ev_enc_framing_err != 2'd0) |-> accept)
  else $error("encoder framing error without an accepted beat");

  a_error_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (ev_enc_framing_err == 2'd2) |-> cut_beat && s_tlast)
  else $error("two encoder framing errors without a one-beat frame that cuts a frame");

  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_enc_framing_err != 2'd3)
  else $error("three encoder framing errors in one cycle");

  // Check the latency with the output ready
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && keep && !cut_beat && m_tready ##1 m_tready [* LAT-1] |=> m_tvalid && m_tuser == $past(
      s_tuser, LAT
  ))
  else $error("information beat not on the output MGW_ENC_LAT cycles after it was accepted");

  // Check when the input is not ready
  a_ready_reason :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (!s_tready && $past(
      rst_n
  )) |-> fill_valid || cut_held_reg || $past(
      stall
  ))
  else
    $error(
        "s_axis_enc_tready low without parity rows, zero rows, a held start of frame or a stall"
    );

  a_ready_stall :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && accept && stall |=> !s_tready)
  else $error("s_axis_enc_tready high after a beat was accepted during a stall");

  a_ready_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !s_tready && !fill_valid && m_tready && !(hold_keep && hold_end) |=> s_tready)
  else $error("s_axis_enc_tready still low after the held beat could move on");

  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (hold_valid || fill_valid) |-> !s_tready)
  else $error("s_axis_enc_tready high while a beat is held or rows are filled");

  a_parity_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (info_end || cut_beat) |=> !s_tready [* PARITY_BEATS])
  else $error("s_axis_enc_tready high within eight cycles of the end of a frame's information");

  a_parity_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && data_beat && at_last_info && advance ##1 m_tready [* PARITY_BEATS] |=> s_tready)
  else $error("s_axis_enc_tready low more than eight cycles after beat 119 with the output ready");

  a_room_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && accept |-> !hold_valid && !fill_valid)
  else $error("beat accepted while another is held or rows are filled");

endmodule

bind mgw_enc_prod mgw_enc_chk u_enc_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_tvalid          (s_axis_enc_tvalid),
    .s_tready          (s_axis_enc_tready),
    .s_tdata           (s_axis_enc_tdata),
    .s_tuser           (s_axis_enc_tuser[0]),
    .s_tlast           (s_axis_enc_tlast),
    .leave             (leave),
    .m_tvalid          (m_axis_enc_tvalid),
    .m_tready          (m_axis_enc_tready),
    .m_tdata           (m_axis_enc_tdata),
    .m_tuser           (m_axis_enc_tuser[0]),
    .m_tlast           (m_axis_enc_tlast),
    .ev_enc_frame      (ev_enc_frame),
    .ev_enc_framing_err(ev_enc_framing_err),
    .advance           (advance),
    .keep              (keep),
    .cut_beat          (cut_beat),
    .data_beat         (data_beat),
    .at_last_info      (at_last_info),
    .info_end          (info_end),
    .hold_valid        (hold_valid_reg),
    .hold_keep         (hold_keep_reg),
    .hold_end          (hold_end_reg),
    .inject_hold       (inject_hold),
    .fill_valid        (fill_valid_reg)
);

// Staircase encoder path checker

module mgw_enc_stair_chk (
    input       clk,
    input       rst_n,
    input       s_valid,
    input       s_ready,
    input       s_sof,
    input       m_valid,
    input       m_ready,
    input       m_sof,
    input       m_last,
    input [1:0] ev_framing_err,
    input       advance,
    input       accept,
    input       keep,
    input       cut_beat,
    input       info_end,
    input       at_last,
    input       hold_valid,
    input       fill_valid,
    input       read,
    input [3:0] read_address,
    input       fetch,
    input [3:0] fetch_address,
    input       take,
    input       write,
    input       write_pending,
    input       load_valid,
    input [4:0] in_beat,
    input       in_valid,
    input       in_first,
    input       in_slot,
    input       restart,
    input       leave,
    input       inject,
    input       inject_start,
    input       inject_first,
    input       load_first,
    input       load_columns_zero
);

  localparam integer LAT_S = `MGW_ENC_LAT_S;

  // Restart the chain at the first block after reset and at every block that came with restart
  bit chained;
  bit first_q [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      chained = 1'b0;
      first_q.delete();
    end else begin
      if (accept && s_sof && !leave) begin
        first_q.push_back(restart || !chained);
        chained = 1'b1;
      end
      if (inject && inject_start) begin
        if (first_q.size() == 0) begin
          $error("encoder block entered its pipeline without an accepted start of frame");
        end else if (first_q.pop_front() != inject_first) begin
          $error("encoder block %s the chain against its start of frame",
                 inject_first ? "restarted" : "continued");
        end
      end
    end
  end

  a_first_block_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load_first |=> load_columns_zero)
  else $error("first block of a chain encoded against a block that is not zero");

  wire stall = m_valid && !m_ready;

  // Give the store one access in a cycle, so no bank sees a read and a write together
  a_store_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch && write))
  else $error("encoder store read and written in one cycle");

  // Write a finished tile row before the output register or the stage can take the next beat
  a_store_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_pending && advance && load_valid |-> write)
  else $error("encoder tile row not written before its coded rows could change");

  a_store_write_soon :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && write_pending && !write |=> write)
  else $error("encoder tile row waited more than one cycle for the store");

  // Use tiles of the right column and block: follow the address of the macro outputs and of the
  // gather register, and compare at each use
  reg [3:0] macro_address_reg;
  reg [3:0] gather_address_reg;
  reg fetched_reg;

  always @(posedge clk) begin
    fetched_reg <= rst_n && fetch;
    if (fetch) begin
      macro_address_reg <= fetch_address;
    end
    if (take) begin
      gather_address_reg <= macro_address_reg;
    end
  end

  wire [3:0] used_address = take ? macro_address_reg : gather_address_reg;

  a_read_predicted :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> fetch_address == read_address)
  else $error("encoder beat read a tile column that the store was not given");

  a_tiles_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first && advance |-> used_address == {!in_slot, in_beat[4:2]})
  else $error("encoder beat took columns of another tile column or block");

  a_take_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fetched_reg)
  else $error("encoder took tiles from the store in a cycle after no read");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !(in_valid && !in_first && in_beat[1:0] != 2'd0))
  else $error("encoder replaced the kept tiles while a beat still used them");

  // Read each tile column once unless the beat before it stalls
  a_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch && $past(fetch) && $past(rst_n) |-> !$past(advance) || $past(fetch_address) != fetch_address)
  else $error("encoder store read a tile column again without a stall");

  // Keep tready high for whole blocks back to back with the output ready
  a_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && accept && advance && !cut_beat && !(info_end && !at_last) |=> s_ready)
  else $error("encoder tready fell after a beat that neither cut nor ended its block early");

  a_ready_reason :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && !s_ready |-> hold_valid || fill_valid)
  else $error("encoder tready low without a held beat or zero rows to fill");

  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_valid || fill_valid) |-> !s_ready)
  else $error("encoder tready high while a beat is held or rows are filled");

  // Send each kept beat LAT_S cycles after it was accepted with the output ready
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && keep && !cut_beat && m_ready ##1 m_ready [* LAT_S-1] |=> m_valid && m_sof == $past(
      s_sof, LAT_S
  ))
  else $error("encoder block beat not on the output MGW_ENC_LAT_S cycles after it was accepted");

  // Keep the output beat while it waits
  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> m_valid)
  else $error("encoder block beat dropped before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && stall |=> $stable(
      m_sof
  ) && $stable(
      m_last
  ))
  else $error("encoder block beat flags changed while stalled");

  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_framing_err != 2'd3)
  else $error("three encoder framing errors in one cycle");

  a_error_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ev_framing_err != 2'd0 |-> accept)
  else $error("encoder framing error without an accepted beat");

endmodule

bind mgw_enc_stair mgw_enc_stair_chk u_enc_stair_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_valid          (s_valid),
    .s_ready          (s_ready),
    .s_sof            (s_sof),
    .m_valid          (m_valid),
    .m_ready          (m_ready),
    .m_sof            (m_sof),
    .m_last           (m_last),
    .ev_framing_err   (ev_framing_err),
    .advance          (advance),
    .accept           (accept),
    .keep             (keep),
    .cut_beat         (cut_beat),
    .info_end         (info_end),
    .at_last          (at_last),
    .hold_valid       (hold_valid_reg),
    .fill_valid       (fill_valid_reg),
    .read             (inject && inject_beat[1:0] == 2'd0 && !inject_first),
    .read_address     ({!inject_slot, inject_beat[4:2]}),
    .fetch            (fetch),
    .fetch_address    (need_address),
    .take             (take),
    .write            (write),
    .write_pending    (write_pending_reg),
    .load_valid       (load_valid_reg),
    .in_beat          (in_beat_reg),
    .in_valid         (in_valid_reg),
    .in_first         (in_first_reg),
    .in_slot          (in_slot_reg),
    .restart          (restart),
    .leave            (leave),
    .inject           (inject),
    .inject_start     (inject_start),
    .inject_first     (inject_first),
    .load_first       (advance && in_valid_reg && in_first_reg),
    .load_columns_zero(load_columns_reg == '0)
);

// Encoder mode checker

module mgw_enc_mode_chk (
    input clk,
    input rst_n,
    input enc_stair,
    input take,
    input sof,
    input s_tready,
    input m_tready,
    input mode,
    input out_mode,
    input product_ready,
    input product_drained,
    input product_valid,
    input product_last,
    input stair_ready,
    input stair_drained,
    input stair_valid,
    input stair_last,
    input [1:0] ev_enc_framing_err
);

  localparam integer PENDING_W = 3;

  // Count the frames each path has opened and not yet sent
  wire product_sent = product_valid && m_tready && !out_mode && product_last;
  wire stair_sent = stair_valid && m_tready && out_mode && stair_last;
  reg [PENDING_W-1:0] product_pending_reg;
  reg [PENDING_W-1:0] stair_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_pending_reg <= '0;
      stair_pending_reg   <= '0;
    end else begin
      product_pending_reg <= product_pending_reg + PENDING_W'(take && sof && !enc_stair) -
          PENDING_W'(product_sent);
      stair_pending_reg <= stair_pending_reg + PENDING_W'(take && sof && enc_stair) -
          PENDING_W'(stair_sent);
    end
  end

  wire [PENDING_W-1:0] old_pending = out_mode ? stair_pending_reg : product_pending_reg;
  wire old_sent = out_mode ? stair_sent : product_sent;
  wire new_ready = mode ? stair_ready : product_ready;

  // Hold the input from the cycle after a mode change until the old mode's last beat is taken
  a_change_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && take && sof && enc_stair != mode |=> !s_tready)
  else $error("s_axis_enc_tready high in the cycle after a mode change");

  a_change_ready_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mode != out_mode && (old_pending == '0 || (old_pending == PENDING_W'(1) && old_sent)) |=>
      s_tready == new_ready)
  else $error("s_axis_enc_tready still held after the old mode's last beat was taken");

  // Change the mode only into an empty path that can take the beat
  a_change_into_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && sof && enc_stair != mode |->
      (enc_stair ? stair_drained && stair_ready : product_drained && product_ready))
  else $error("encoder mode changed into a path that still held a frame");

  // Keep the path that is off the output empty until its turn
  a_waiting_path_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == out_mode |-> (out_mode ? product_drained : stair_drained))
  else $error("encoder path off the output holds a frame outside a mode change");

  // Send from one path at a time
  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_mode ? product_valid : stair_valid) || mode != out_mode)
  else $error("encoder path off the output has a beat outside a mode change");

  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_enc_framing_err != 2'd3)
  else $error("three encoder framing errors in one cycle");

endmodule

bind mgw_enc mgw_enc_mode_chk u_enc_mode_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .enc_stair         (enc_stair),
    .take              (take),
    .sof               (sof),
    .s_tready          (s_axis_enc_tready),
    .m_tready          (m_axis_enc_tready),
    .mode              (mode_reg),
    .out_mode          (out_mode_reg),
    .product_ready     (product_ready),
    .product_drained   (product_drained),
    .product_valid     (product_valid),
    .product_last      (product_last),
    .stair_ready       (stair_ready),
    .stair_drained     (stair_drained),
    .stair_valid       (stair_valid),
    .stair_last        (stair_last),
    .ev_enc_framing_err(ev_enc_framing_err)
);
