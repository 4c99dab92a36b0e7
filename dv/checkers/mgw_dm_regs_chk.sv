// Demapper register file checker

`include "mgw_dm_defs.vh"

module mgw_dm_regs_chk (
    input                             clk,
    input                             presetn,
    input                             psel,
    input                             penable,
    input                             pwrite,
    input [     `MGW_DM_ADDR_W-1:0]   paddr,
    input [                   31:0]   pwdata,
    input [                    3:0]   pstrb,
    input                             pready,
    input                             group_start,
    input                             group_resync,
    input                             group_discard,
    input [`MGW_DM_SAT_COUNT_W-1:0]   sat_count,
    input                             table_ready,
    input [     `MGW_DM_MAGS_W-1:0]   act_mag,
    input [      `MGW_DM_TAB_W-1:0]   act_tab,
    input [ `MGW_DM_ENERGIES_W-1:0]   act_energy,
    input [    `MGW_DM_PICKS_W-1:0]   act_pick,
    input [  `MGW_DM_PART_ES_W-1:0]   act_part_energy,
    input [    `MGW_DM_SHIFT_W-1:0]   act_shift,
    input                             act_stair,
    input                             dec_commit,
    input                             irq,
    input [     `MGW_DM_MAGS_W-1:0]   mag_reg,
    input [      `MGW_DM_TAB_W-1:0]   tab_reg,
    input [    `MGW_DM_SHIFT_W-1:0]   shift_reg,
    input                             stair_reg,
    input                             pending_reg,
    input                             system_reg,
    input                             valid_reg,
    input [       `MGW_DM_IRQ_W-1:0]  irq_status_reg,
    input [       `MGW_DM_IRQ_W-1:0]  irq_enable_reg,
    input [`MGW_DM_COUNTERS*`MGW_DM_SAT_COUNT_W-1:0] amount_reg,
    input [  `MGW_DM_COUNTER_W-1:0]   count0,
    input [  `MGW_DM_COUNTER_W-1:0]   count1,
    input [  `MGW_DM_COUNTER_W-1:0]   count2,
    input [  `MGW_DM_COUNTER_W-1:0]   count3
);

  localparam [11:0] ADDR_COMMIT = 12'h00C;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam COUNTERS = `MGW_DM_COUNTERS;
  localparam COUNT_W = `MGW_DM_COUNTER_W;
  localparam AMOUNT_W = `MGW_DM_SAT_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam IRQ_RESYNC = 0;
  localparam IRQ_DISCARD = 1;
  localparam IRQ_LLR_SAT = 2;
  localparam IRQ_CNT_SAT = 3;
  localparam IRQ_COMMIT = 4;

  wire write_access = psel && penable && pwrite && pready;
  wire commit_write = write_access && paddr == ADDR_COMMIT && pstrb[0] && (pwdata[1:0] != 2'd0);
  wire system_write = commit_write && pwdata[1];
  wire clear_write = write_access && paddr == ADDR_IRQ_STATUS && pstrb[0];
  wire apply = presetn && group_start && pending_reg;
  wire [`MGW_DM_IRQ_W-1:0] events = {
    apply, 1'b0, sat_count != 0, group_start && group_discard, group_start && group_resync
  };
  wire [COUNTERS*COUNT_W-1:0] counts = {count3, count2, count1, count0};

  // Note the first applied table, as the applied copy has no reset
  logic applied_once = 1'b0;
  always @(posedge clk) if (apply) applied_once <= 1'b1;

  // Energies by multiplication, as a second form of the shift-and-add sum
  function automatic [`MGW_DM_ENERGIES_W-1:0] energies(input [`MGW_DM_MAGS_W-1:0] mag,
                                                       input [`MGW_DM_TAB_W-1:0] tab);
    integer point, dim, index, magnitude, sum;
    begin
      energies = '0;
      for (point = 0; point < `MGW_DM_POINTS; point++) begin
        sum = 0;
        for (dim = 0; dim < `MGW_DM_DIMS; dim++) begin
          index = tab[16*point+4*dim+:3];
          magnitude = mag[48*dim+6*index+:6];
          sum += magnitude * magnitude;
        end
        energies[14*point+:14] = sum[13:0];
      end
    end
  endfunction

  // One-hot picks and cut energies by a loop over every magnitude index
  function automatic [`MGW_DM_PICKS_W-1:0] picks(input [`MGW_DM_TAB_W-1:0] tab);
    integer point, dim, mag;
    begin
      picks = '0;
      for (point = 0; point < `MGW_DM_POINTS; point++) begin
        for (dim = 0; dim < `MGW_DM_DIMS; dim++) begin
          for (mag = 0; mag < `MGW_DM_MAGS; mag++) begin
            picks[9*(4*point+dim)+mag] = tab[16*point+4*dim+:3] == mag;
          end
          picks[9*(4*point+dim)+`MGW_DM_PICK_SIGN] = tab[16*point+4*dim+3];
        end
      end
    end
  endfunction

  function automatic [`MGW_DM_PART_ES_W-1:0] cut_energies(input [`MGW_DM_ENERGIES_W-1:0] energy);
    integer point;
    begin
      for (point = 0; point < `MGW_DM_POINTS; point++) begin
        cut_energies[8*point+:8] = energy[14*point+:14] >> (`MGW_DM_CUT + 1);
      end
    end
  endfunction

  // Table applied only at a group start
  a_table_on_apply_only :
  assert property (@(posedge clk) applied_once && !apply |=> $stable(
      {act_mag, act_tab, act_shift, act_stair}
  ))
  else $error("applied table changed without a commit applied at a group start");

  a_apply_takes_shadow :
  assert property (@(posedge clk) apply |=>
      act_mag == $past(mag_reg) && act_tab == $past(tab_reg) && act_shift == $past(shift_reg) &&
      act_stair == $past(stair_reg))
  else $error("applied table differs from the shadow at the group start");

  a_energy_after_apply :
  assert property (@(posedge clk) applied_once && $stable({act_mag, act_tab}) |->
      act_energy == energies(act_mag, act_tab))
  else $error("energies differ from the applied table one edge after the apply");

  a_energy_late_change :
  assert property (@(posedge clk) applied_once && $past(applied_once) && $changed(act_energy) |->
      $past($changed({act_mag, act_tab})))
  else $error("energies changed other than one edge after the applied table");

  a_picks_from_table :
  assert property (@(posedge clk) applied_once |-> act_pick == picks(act_tab))
  else $error("picks differ from the applied table");

  a_cut_energies :
  assert property (@(posedge clk) applied_once && $past(applied_once) |->
      act_part_energy == cut_energies(act_energy))
  else $error("cut energies differ from the applied energies");

  // Pending commit and system commit
  a_commit_sets_pending :
  assert property (@(posedge clk) presetn && commit_write |=> pending_reg)
  else $error("a DM_COMMIT write did not set pending");

  a_apply_clears_pending :
  assert property (@(posedge clk) apply && !commit_write |=> !pending_reg && !system_reg)
  else $error("an applied commit stayed pending");

  a_pending_holds :
  assert property (@(posedge clk) presetn && !commit_write && !group_start |=>
      pending_reg == $past(pending_reg) && system_reg == $past(system_reg))
  else $error("pending commit changed without a write or a group start");

  a_system_merges :
  assert property (@(posedge clk) presetn && system_write |=> system_reg)
  else $error("a system commit write did not mark the pending commit");

  a_system_kept :
  assert property (@(posedge clk) presetn && system_reg && !apply |=> system_reg)
  else $error("a pending system commit was lost before a group start");

  a_dec_commit :
  assert property (@(posedge clk) ##1 dec_commit == $past(apply && system_reg))
  else $error("dec_commit differs from a system commit applied one cycle earlier");

  // Table-valid flag and table_ready
  a_valid_set_by_apply :
  assert property (@(posedge clk) presetn && !valid_reg |=> valid_reg == $past(apply))
  else $error("table-valid flag set without an applied commit");

  a_valid_cleared_by_reset :
  assert property (@(posedge clk) presetn && valid_reg |=> valid_reg)
  else $error("table-valid flag cleared without presetn");

  // Note the first reset, before which the table-valid flag is unknown
  bit presetn_seen = 1'b0;

  always @(posedge clk) begin
    if (!presetn) presetn_seen <= 1'b1;
  end

  a_table_ready :
  assert property (@(posedge clk) presetn_seen |-> table_ready == (valid_reg || (pending_reg && presetn)))
  else $error("table_ready differs from the table-valid flag and pending commit");

  a_discard_without_table :
  assert property (@(posedge clk) group_start |-> group_discard == !table_ready)
  else $error("group discarded although a table was ready, or demapped without one");

  // Counters count their events and hold at 2^48-1. The previous values are kept in
  // registers rather than taken with $past, which one of the simulators mixes up between
  // the instances of a generate loop.
  logic presetn_before = 1'b0;
  always @(posedge clk) presetn_before <= presetn;

  genvar i;
  generate
    for (i = 0; i < COUNTERS; i++) begin : g_count
      wire [COUNT_W-1:0] count = counts[i*COUNT_W+:COUNT_W];
      wire [COUNT_W:0] sum = {1'b0, count} + amount_reg[i*AMOUNT_W+:AMOUNT_W];
      logic [COUNT_W:0] sum_before;
      logic at_max_before;

      always @(posedge clk) begin
        sum_before <= sum;
        at_max_before <= count == COUNT_MAX;
      end

      a_counts :
      assert property (@(posedge clk) presetn_before |->
          count == (sum_before > COUNT_MAX ? COUNT_MAX : sum_before[COUNT_W-1:0]))
      else $error("counter %0d is not its previous value plus the increment", i);

      a_saturation_flagged :
      assert property (@(posedge clk) presetn && count == COUNT_MAX && !at_max_before
          ##1 presetn |=> irq_status_reg[IRQ_CNT_SAT])
      else $error("counter %0d reached 2^48-1 without the saturation interrupt", i);
    end
  endgenerate

  a_saturation_from_counter :
  assert property (@(posedge clk) $rose(irq_status_reg[IRQ_CNT_SAT]) |->
      $past(counts != $past(counts), 2) && $past(presetn, 2))
  else $error("counter saturation flagged without a counter moving");

  // Interrupt status and line
  a_events_set_status :
  assert property (@(posedge clk) presetn |=> (irq_status_reg & $past(events)) == $past(events))
  else $error("an event did not set its interrupt status bit");

  a_status_from_events :
  assert property (@(posedge clk) presetn |=>
      (irq_status_reg & ~$past(irq_status_reg) & ~$past(events) & ~(1 << IRQ_CNT_SAT)) == 0)
  else $error("an interrupt status bit was set without its event");

  a_status_cleared :
  assert property (@(posedge clk) presetn && clear_write |=>
      (irq_status_reg & $past(pwdata[`MGW_DM_IRQ_W-1:0] & ~events & ~(1 << IRQ_CNT_SAT))) == 0)
  else $error("a written one did not clear its interrupt status bit");

  a_irq_line :
  assert property (@(posedge clk) disable iff (!presetn) irq == |(irq_status_reg & irq_enable_reg))
  else $error("irq differs from the enabled status bits");

endmodule

bind mgw_dm_regs mgw_dm_regs_chk u_dm_regs_chk (
    .clk           (clk),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pready        (pready),
    .group_start   (group_start),
    .group_resync  (group_resync),
    .group_discard (group_discard),
    .sat_count     (sat_count),
    .table_ready   (table_ready),
    .act_mag       (act_mag),
    .act_tab       (act_tab_reg),
    .act_energy    (act_energy),
    .act_pick      (act_pick),
    .act_part_energy(act_part_energy),
    .act_shift     (act_shift),
    .act_stair     (act_stair),
    .dec_commit    (dec_commit),
    .irq           (irq),
    .mag_reg       (mag_reg),
    .tab_reg       (tab_reg),
    .shift_reg     (shift_reg),
    .stair_reg     (stair_reg),
    .pending_reg   (pending_reg),
    .system_reg    (system_reg),
    .valid_reg     (valid_reg),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .amount_reg    (u_counters.amount_reg),
    .count0        (u_counters.g_counter[0].value),
    .count1        (u_counters.g_counter[1].value),
    .count2        (u_counters.g_counter[2].value),
    .count3        (u_counters.g_counter[3].value)
);
