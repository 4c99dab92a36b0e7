// Scheduler frame tracking model

`include "mgw_defs.vh"

module mgw_sched_track #(
    parameter int AGE_W  = 9,
    parameter int WAIT_W = 6
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [`MGW_STAMP_W-1:0]                 time_now,
    input  logic                                    fill_done,
    input  logic [  `MGW_SET_W-1:0]                 fill_rec_set,
    input  logic [`MGW_STAMP_W-1:0]                 fill_rec_stamp,
    input  logic                                    fill_rec_mode,
    input  logic                                    dec_start,
    input  logic [  `MGW_SET_W-1:0]                 dec_start_set,
    input  logic                                    dec_drop,
    output logic                                    chan_now,
    output logic                                    slot_start,
    output logic                                    pend,
    output logic                                    pend_next,
    output logic [  `MGW_SET_W-1:0]                 pend_set,
    output logic                                    pend_mode,
    output logic [`MGW_STAMP_W-1:0]                 pend_age,
    output logic                                    pend_ready,
    output logic [      WAIT_W-1:0]                 wait_count,
    output logic [             1:0]                 live,
    output logic [             1:0][     AGE_W-1:0] age,
    output logic [             1:0][`MGW_SET_W-1:0] chan_set,
    output logic [             1:0]                 chan_mode,
    output logic [             1:0]                 ending
);

  localparam int SET_W = `MGW_SET_W;
  localparam int STAMP_W = `MGW_STAMP_W;
  localparam logic [AGE_W-1:0] DECODE_4 = AGE_W'(`MGW_DECODE_CYCLES);
  localparam logic [AGE_W-1:0] DECODE_6 = AGE_W'(`MGW_DECODE_CYCLES_6);
  localparam logic [STAMP_W-1:0] START_6 = STAMP_W'(`MGW_START_6);
  localparam logic [STAMP_W-1:0] WAIT_TOP = STAMP_W'({WAIT_W{1'b1}});

  logic pend_reg;
  logic next_reg;
  logic [SET_W-1:0] next_set_reg;
  logic next_mode_reg;
  logic [STAMP_W-1:0] next_stamp_reg;
  logic [SET_W-1:0] pend_set_reg;
  logic pend_mode_reg;
  logic [STAMP_W-1:0] pend_stamp_reg;
  logic [WAIT_W-1:0] wait_reg;
  logic [1:0] live_reg;
  logic [AGE_W-1:0] age_reg[2];
  logic [SET_W-1:0] chan_set_reg[2];
  logic [1:0] chan_mode_reg;
  logic [STAMP_W-1:0] over_start;
  logic fresh_reg;

  // fill_done comes a cycle before the last stripe write, so the slot start in the cycle after
  // it is not a candidate
  // The scheduler decides two cycles before the slot start, so the next frame's fill_done may
  // come in the cycle before the pending frame starts or drops. That frame waits behind it.
  logic queue_fill;
  assign queue_fill = fill_done && pend_reg && !dec_start && !dec_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) fresh_reg <= 1'b0;
    else fresh_reg <= fill_done && !queue_fill;
  end

  // Name the slot and the channel frames that end now
  // A six-iteration frame waits from t0 + START_6 rather than from its fill, and its slot starts
  // count only once they come strictly after that cycle.
  always_comb begin
    chan_now   = time_now[4];
    slot_start = (time_now[3:0] == 4'd0);
    for (int chan = 0; chan < 2; chan++) begin
      ending[chan] = live_reg[chan] &&
          (age_reg[chan] == (chan_mode_reg[chan] ? DECODE_6 : DECODE_4));
      age[chan] = age_reg[chan];
      chan_set[chan] = chan_set_reg[chan];
    end
    chan_mode = chan_mode_reg;
    pend = pend_reg;
    pend_next = next_reg;
    pend_set = pend_set_reg;
    pend_mode = pend_mode_reg;
    pend_age = time_now - pend_stamp_reg;
    over_start = pend_age - START_6;
    pend_ready = !fresh_reg && (!pend_mode_reg || (pend_age > START_6));
    wait_count = wait_reg;
    if (pend_mode_reg) begin
      if (pend_age <= START_6) wait_count = '0;
      else if (over_start < WAIT_TOP && WAIT_W'(over_start) < wait_reg)
        wait_count = WAIT_W'(over_start);
    end
    live = live_reg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
      next_reg <= 1'b0;
      wait_reg <= '0;
      live_reg <= 2'b00;
    end else begin

      // Wait for the start or drop
      if (queue_fill) begin
        next_reg <= 1'b1;
        next_set_reg <= fill_rec_set;
        next_mode_reg <= fill_rec_mode;
        next_stamp_reg <= fill_rec_stamp;
        if (wait_reg != '1) wait_reg <= wait_reg + 1'b1;
      end else if (fill_done) begin
        pend_reg <= 1'b1;
        pend_set_reg <= fill_rec_set;
        pend_mode_reg <= fill_rec_mode;
        pend_stamp_reg <= fill_rec_stamp;
        wait_reg <= '0;
      end else if ((dec_start || dec_drop) && next_reg) begin
        next_reg <= 1'b0;
        pend_set_reg <= next_set_reg;
        pend_mode_reg <= next_mode_reg;
        pend_stamp_reg <= next_stamp_reg;
        wait_reg <= WAIT_W'(1);
      end else if (dec_start || dec_drop) begin
        pend_reg <= 1'b0;
      end else if (pend_reg && wait_reg != '1) begin
        wait_reg <= wait_reg + 1'b1;
      end

      // Age the channel frames
      for (int chan = 0; chan < 2; chan++) begin
        if (dec_start && chan_now == chan) begin
          live_reg[chan] <= 1'b1;
          age_reg[chan] <= AGE_W'(1);
          chan_set_reg[chan] <= dec_start_set;
          chan_mode_reg[chan] <= pend_mode_reg;
        end else if (ending[chan]) begin
          live_reg[chan] <= 1'b0;
        end else if (live_reg[chan]) begin
          age_reg[chan] <= age_reg[chan] + 1'b1;
        end
      end
    end
  end

endmodule
