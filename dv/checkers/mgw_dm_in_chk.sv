// Demapper input checker

`include "mgw_dm_defs.vh"

module mgw_dm_in_chk (
    input        clk,
    input        rst_n,
    input        s_axis_sym_tvalid,
    input        s_axis_sym_tready,
    input        s_axis_sym_tuser,
    input [63:0] tdata_hash,
    input        offer,
    input        marked,
    input [63:0] head_hash,
    input        head_valid,
    input        group_start,
    input        group_resync,
    input        group_discard,
    input        table_ready,
    input        synced,
    input        advance,
    input        advance_next,
    input        load,
    input        load_first,
    input        load_last,
    input        word_valid,
    input        word_first,
    input        word_last,
    input        word_young,
    input        word_head_first,
    input        flow_flush,
    input [ 4:0] fill,
    input [ 4:0] old,
    input [ 4:0] removed
);

  localparam integer SLOTS = 16;
  localparam integer WORDS = `MGW_DM_WORDS_GROUP;

  wire handshake = s_axis_sym_tvalid && s_axis_sym_tready;

  // Follow the reset with ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axis_sym_tready)
  else $error("s_axis_sym_tready high after a reset cycle");

  a_no_load_in_reset :
  assert property (@(posedge clk) !rst_n |-> !load)
  else $error("word load in a reset cycle");

  a_no_event_after_reset_edge :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !group_start && !offer)
  else $error("group event or offered beat after a reset edge");

  // Hold an offered beat until it is taken
  a_sym_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_sym_tvalid && !s_axis_sym_tready |=> s_axis_sym_tvalid && $stable(
      s_axis_sym_tuser
  ) && $stable(
      tdata_hash
  ))
  else $error("symbol beat withdrawn or changed before it was taken");

  // Pass every accepted beat to the gearbox once and in order
  typedef struct packed {
    logic        mark;
    logic [63:0] hash;
  } beat_t;
  beat_t slice_q[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      slice_q.delete();
    end else begin
      if (offer) begin
        if (slice_q.size() == 0) begin
          $error("gearbox offered a beat that the port never took");
        end else begin
          if (slice_q[0].mark !== marked || slice_q[0].hash !== head_hash) begin
            $error("beat reached the gearbox changed or out of order");
          end
          void'(slice_q.pop_front());
        end
      end
      if (handshake) slice_q.push_back('{s_axis_sym_tuser, tdata_hash});
      if (slice_q.size() > 1) $error("input register holds %0d beats", slice_q.size());
    end
  end

  // Offer every head beat to the gearbox
  a_offer_head :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> offer == head_valid)
  else $error("offered beat differs from the head beat");

  // Tie the group events to offered beats
  a_start_on_beat :
  assert property (@(posedge clk) group_start |-> offer)
  else $error("group_start without an offered beat");

  a_marked_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && offer && marked |-> group_start)
  else $error("marked beat offered without a group start");

  a_sync_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && group_start && !synced |-> marked && !group_resync)
  else $error("group start before synchronisation without a mark");

  a_resync_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && group_resync |-> group_start && marked && synced)
  else $error("resynchronisation without a marked group start");

  a_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> group_discard == (group_start && !table_ready))
  else $error("group_discard differs from a start without a table");

  a_flush_on_resync :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> flow_flush == group_resync)
  else $error("flush differs from resynchronisation");

  // Keep the buffer within its slots
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> fill <= SLOTS && old <= fill)
  else $error("input gearbox over its slots");

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && head_valid && !flow_flush |-> fill - removed <= SLOTS - 4)
  else $error("head beat offered with no room");

  // Change stage 0 only at advancing edges, or drop a young word at a flush
  a_load_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load |-> advance && !flow_flush)
  else $error("word loaded without advance");

  // Follow the predicted advance, which the gearbox's registered take relies on
  a_advance_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> advance == $past(
      advance_next
  ))
  else $error("advance differs from the advance predicted at the previous edge");

  a_stage0_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !advance |=> $stable(
      word_first
  ) && $stable(
      word_last
  ) && (word_valid == $past(
      word_valid && !(flow_flush && word_young)
  )))
  else $error("stage 0 changed on a held edge");

  a_stage0_load :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && advance |=> word_valid == $past(
      load
  ) && word_first == $past(
      load_first
  ) && word_last == $past(
      load && load_last
  ))
  else $error("stage 0 differs from the word loaded");

  a_flush_young :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flow_flush |=> !(word_valid && word_young))
  else $error("young word kept over a flush");

  // Raise the table copies' load flag for every first-word load, and only where a load would be
  // a first-word load
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load && load_first |-> word_head_first)
  else $error("first word loaded without the table copies' load flag");

  a_head_first_only :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load && word_head_first |-> load_first)
  else $error("table copies' load flag with a later word loaded");

  // Load a group's first word no earlier than the edge after its start
  a_first_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && group_start |-> !(load && load_first))
  else $error("first word loaded on its group-start edge");

  // Count the words of each group
  integer words_seen;
  logic   cut_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      words_seen <= 0;
      cut_seen   <= 1'b1;
    end else begin
      if (load && load_first) begin
        if (!cut_seen && words_seen != WORDS) begin
          $error("group of %0d words", words_seen);
        end
        words_seen <= 1;
        cut_seen   <= flow_flush;
      end else begin
        if (load) words_seen <= words_seen + 1;
        if (flow_flush) cut_seen <= 1'b1;
      end
      if (load && load_last && !cut_seen && words_seen + 1 != WORDS) begin
        $error("short word at word %0d of a group", words_seen);
      end
    end
  end

endmodule

bind mgw_dm_in mgw_dm_in_chk u_dm_in_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_sym_tvalid(s_axis_sym_tvalid),
    .s_axis_sym_tready(s_axis_sym_tready),
    .s_axis_sym_tuser (s_axis_sym_tuser[0]),
    .tdata_hash       (s_axis_sym_tdata[63:0] ^ s_axis_sym_tdata[4095:4032]),
    .offer            (offer),
    .marked           (head_mark_reg),
    .head_hash        (head_data_reg[63:0] ^ head_data_reg[4095:4032]),
    .head_valid       (head_valid),
    .group_start      (group_start),
    .group_resync     (group_resync),
    .group_discard    (group_discard),
    .table_ready      (table_ready),
    .synced           (synced_reg),
    .advance          (advance),
    .advance_next     (flow_advance_next),
    .load             (u_gear.load),
    .load_first       (u_gear.load_first),
    .load_last        (u_gear.at_last),
    .word_valid       (word_valid),
    .word_first       (word_first),
    .word_last        (word_last),
    .word_young       (word_young),
    .word_head_first  (word_head_first),
    .flow_flush       (flow_flush),
    .fill             (u_gear.fill_reg),
    .old              (u_gear.old_reg),
    .removed          (u_gear.removed)
);
