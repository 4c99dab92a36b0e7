// Demapper output checker

`include "mgw_dm_defs.vh"

module mgw_dm_out_chk #(
    parameter integer LAT = 9
) (
    input         clk,
    input         rst_n,
    input         advance,
    input         flow_start,
    input         flow_flush,
    input [LAT:1] valid_tag,
    input [LAT:1] first_tag,
    input [LAT:1] last_tag,
    input [LAT:1] young_tag,
    input         take,
    input         emit,
    input         emit_young,
    input [  5:0] fill,
    input [  5:0] old,
    input [  5:0] written,
    input [  5:0] removed,
    input         m_axis_llr_tvalid,
    input         m_axis_llr_tready,
    input         m_axis_llr_tuser,
    input         m_axis_llr_tlast,
    input         stair,
    input         emit_stair,
    input         frame_start,
    input [ 63:0] tdata_hash
);

  localparam integer SLOTS = 32;
  localparam integer WORDS = `MGW_DM_WORDS_GROUP;
  localparam integer FRAME_BEATS = `MGW_DM_FRAME_BEATS;
  localparam integer BLOCK_BEATS = `MGW_DM_BLOCK_BEATS;

  // Keep the LLR stream to AXI4-Stream rules
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_llr_tvalid)
  else $error("m_axis_llr_tvalid high after a reset cycle");

  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(tdata_hash)
      && $stable(m_axis_llr_tuser) && $stable(m_axis_llr_tlast))
  else $error("LLR beat changed before it was taken");

  // Advance only when the gearbox can take the word leaving the units
  a_advance_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && advance && valid_tag[LAT] |-> fill - removed + (last_tag[LAT] ? 6'd3 : 6'd9) <= SLOTS)
  else $error("advance with no room for the word leaving the units");

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> take == (advance && valid_tag[LAT] && !(flow_flush && young_tag[LAT])))
  else $error("word taken without advance or over a flush");

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> fill <= SLOTS && old <= fill)
  else $error("output gearbox over its slots");

  a_emit_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && emit |-> fill >= 6'd8 && (!m_axis_llr_tvalid || m_axis_llr_tready))
  else $error("beat emitted without eight chunks or a free output");

  a_old_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && emit && !emit_young |-> old >= 6'd8)
  else $error("beat of an earlier group split across groups");

  // Start every group on a beat boundary
  a_group_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && take && first_tag[LAT] |-> (fill - removed) % 6'd8 == 6'd0)
  else $error("group's first word not on a beat boundary");

  // Drop exactly the cut group at a flush
  a_flush_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && flow_flush |=> (valid_tag & young_tag) == '0)
  else $error("young word kept over a flush");

  a_start_ages :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flow_start |=> young_tag == '0)
  else $error("word still young after a group start");

  a_flush_keeps_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && flow_flush |=> fill == $past(old - removed + (take ? written : 6'd0)))
  else $error("flush kept chunks of the cut group or dropped older ones");

  a_tags_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !advance && !flow_flush |=> $stable(valid_tag) && $stable(last_tag) && $stable(first_tag))
  else $error("tags moved on a held edge");

  // Change the framing only at the first beat of a frame
  a_framing_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) emit && emit_stair != stair |-> frame_start)
  else $error("demapper framing changed inside a frame");

  // Count the words and frame beats
  integer words_seen;
  logic cut_seen;
  integer beats_seen;
  logic frame_cut;
  always @(posedge clk) begin
    if (!rst_n) begin
      words_seen <= 0;
      cut_seen <= 1'b1;
      beats_seen <= 0;
      frame_cut <= 1'b1;
    end else begin
      if (take && first_tag[LAT]) begin
        if (!cut_seen && words_seen != WORDS) begin
          $error("group of %0d words taken", words_seen);
        end
        words_seen <= 1;
        cut_seen <= 1'b0;
      end else if (take) begin
        words_seen <= words_seen + 1;
      end
      if (flow_flush) cut_seen <= 1'b1;

      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        if (m_axis_llr_tuser && beats_seen != 0 && !frame_cut) begin
          $error("start of frame after %0d beats of a frame", beats_seen);
        end
        if (!m_axis_llr_tuser && beats_seen == 0) begin
          $error("frame without a start-of-frame beat");
        end
        if (m_axis_llr_tlast != (beats_seen == (stair ? BLOCK_BEATS : FRAME_BEATS) - 1) &&
            !frame_cut) begin
          $error("tlast on beat %0d of a frame", beats_seen);
        end
        if (m_axis_llr_tuser) begin
          beats_seen <= m_axis_llr_tlast ? 0 : 1;
          frame_cut <= 1'b0;
        end else begin
          beats_seen <= m_axis_llr_tlast ? 0 : beats_seen + 1;
        end
      end
      if (flow_flush) frame_cut <= 1'b1;
    end
  end

endmodule

bind mgw_dm_out mgw_dm_out_chk #(
    .LAT(LAT)
) u_dm_out_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .advance          (advance),
    .flow_start       (flow_start),
    .flow_flush       (flow_flush),
    .valid_tag        (valid_tag),
    .first_tag        (first_tag),
    .last_tag         (last_tag),
    .young_tag        (young_tag),
    .take             (take),
    .emit             (emit),
    .emit_young       (emit_young),
    .fill             (u_gear.fill_reg),
    .old              (u_gear.old_reg),
    .written          (u_gear.written),
    .removed          (u_gear.removed),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tuser (m_axis_llr_tuser[0]),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .stair            (stair_reg),
    .emit_stair       (beat_stair),
    .frame_start      (frame_start),
    .tdata_hash       (m_axis_llr_tdata[63:0] ^ m_axis_llr_tdata[$bits(m_axis_llr_tdata)-1-:64])
);
