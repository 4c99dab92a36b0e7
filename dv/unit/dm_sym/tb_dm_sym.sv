// Demapper symbol unit testbench

`include "mgw_dm_defs.vh"

module tb_dm_sym;

  localparam int DIMS = `MGW_DM_DIMS;
  localparam int MAGS = `MGW_DM_MAGS;
  localparam int POINTS = `MGW_DM_POINTS;
  localparam int BITS = `MGW_DM_BITS;
  localparam int LLR_W = `MGW_DM_LLR_W;
  localparam int LLR_MAX = `MGW_DM_LLR_MAX;
  localparam int MAG_W = `MGW_DM_MAG_W;
  localparam int ENTRY_W = `MGW_DM_ENTRY_W;
  localparam int ENERGY_W = `MGW_DM_ENERGY_W;
  localparam int PICK_W = `MGW_DM_PICK_W;
  localparam int PART_E_W = `MGW_DM_PART_E_W;
  localparam int CUT = `MGW_DM_CUT;
  localparam int SOFT_LAT = `MGW_DM_SYM_LAT(0);
  localparam int HARD_LAT = `MGW_DM_SYM_LAT(1);
  localparam int MAG_STAGE = `MGW_DM_STAGE_MAG;
  localparam int TAB_STAGE = `MGW_DM_STAGE_TAB;
  localparam int SOFT_SHIFT_STAGE = `MGW_DM_STAGE_SHIFT(0);
  localparam int HARD_SHIFT_STAGE = `MGW_DM_STAGE_SHIFT(1);

  // Symbols and tables are kept in rings longer than any symbol stays in the unit.
  localparam int RING = 32;
  localparam int SLOTS = 8;
  localparam int DEFAULT_SYMBOLS = 200000;

  import "DPI-C" function void mgw_dm_dpi_clear(input int slot);
  import "DPI-C" function void mgw_dm_dpi_set_mag(
    input int slot,
    input int dim,
    input int index,
    input int value
  );
  import "DPI-C" function void mgw_dm_dpi_set_point(
    input int slot,
    input int label,
    input int entry
  );
  import "DPI-C" function void mgw_dm_dpi_set_shift(
    input int slot,
    input int shift
  );
  import "DPI-C" function int mgw_dm_dpi_get_mag(
    input int slot,
    input int dim,
    input int index
  );
  import "DPI-C" function int mgw_dm_dpi_get_point(
    input int slot,
    input int label
  );
  import "DPI-C" function int mgw_dm_dpi_get_shift(input int slot);
  import "DPI-C" function int mgw_dm_dpi_energy(
    input int slot,
    input int label
  );
  import "DPI-C" function int mgw_dm_dpi_llr(
    input int slot,
    input int sym,
    input int bit_index
  );
  import "DPI-C" function int mgw_dm_dpi_sat(
    input int slot,
    input int sym
  );
  import "DPI-C" function int mgw_dm_dpi_label(
    input int slot,
    input int sym
  );
  import "DPI-C" function void mgw_dm_dpi_format(
    input int slot,
    input int format,
    input int seed
  );
  import "DPI-C" function int mgw_dm_dpi_map(
    input int slot,
    input int label
  );
  import "DPI-C" function int mgw_dm_dpi_channel(
    input int slot,
    input int label,
    input int snr_cdb,
    input int seed,
    input int index
  );

  // Table kinds
  typedef enum int {
    TABLE_RANDOM,
    TABLE_PM8QAM,
    TABLE_RING,
    TABLE_ZERO,
    TABLE_TIES,
    TABLE_ZERO_MAG,
    TABLE_FULL_MAG,
    TABLE_KINDS
  } table_kind_t;

  // Symbol kinds
  typedef enum int {
    SYM_RANDOM,
    SYM_ZERO,
    SYM_FULL_SCALE,
    SYM_EDGE,
    SYM_POINT,
    SYM_NOISY,
    SYM_SMALL,
    SYM_KINDS
  } sym_kind_t;

  // Clock and edge count
  bit clk;
  int edges;

  always #1 clk = ~clk;

  // Units under test, fed the same symbols and table fields
  logic [        `MGW_DM_SYM_W-1:0] sym;
  logic [       `MGW_DM_MAGS_W-1:0] mag;
  logic [      `MGW_DM_PICKS_W-1:0] pick;
  logic [    `MGW_DM_PART_ES_W-1:0] energy;
  logic [      `MGW_DM_SHIFT_W-1:0] soft_shift;
  logic [      `MGW_DM_SHIFT_W-1:0] hard_shift;
  wire  [`MGW_DM_UNIT_OUT_W(0)-1:0] soft_result;
  wire  [         `MGW_DM_BITS-1:0] soft_sat;
  wire  [`MGW_DM_UNIT_OUT_W(1)-1:0] hard_result;
  wire  [         `MGW_DM_BITS-1:0] hard_sat;

  mgw_dm_sym #(
      .HARD(0)
  ) u_soft (
      .clk   (clk),
      .sym   (sym),
      .mag   (mag),
      .pick  (pick),
      .energy(energy),
      .shift (soft_shift),
      .result(soft_result),
      .sat   (soft_sat)
  );

  mgw_dm_sym #(
      .HARD(1)
  ) u_hard (
      .clk   (clk),
      .sym   (sym),
      .mag   (mag),
      .pick  (pick),
      .energy(energy),
      .shift (hard_shift),
      .result(hard_result),
      .sat   (hard_sat)
  );

  // Table copies, one a segment of symbols that share a table
  logic [    `MGW_DM_MAGS_W-1:0] copy_mag     [RING];
  logic [     `MGW_DM_TAB_W-1:0] copy_tab     [RING];
  logic [`MGW_DM_ENERGIES_W-1:0] copy_energy  [RING];
  int                            copy_shift   [RING];

  // Symbols and their expected results
  int                            ring_sym     [RING];
  int                            ring_copy    [RING];
  int                            ring_llr     [RING] [BITS];
  int                            ring_sat     [RING];
  int                            ring_label   [RING];

  int                            seed;
  int                            symbols;
  int                            segment;
  int                            segment_left;
  int                            slot;
  int                            shift_turn;
  int soft_checks, hard_checks, model_checks, errors;
  int table_count[TABLE_KINDS];
  int sym_count[SYM_KINDS];
  int shift_count[16];
  int exact_halves, top_unsaturated, first_saturated;
  int sat_positive, sat_negative, zero_llrs, mid_llrs, global_ties, half_ties, single_segments;

  function automatic string list(int counts[]);
    string text = "";
    foreach (counts[index]) text = {text, $sformatf(" %0d", counts[index])};
    return text;
  endfunction

  function automatic int component(int packed_sym, int dim);
    return int'($signed(packed_sym[8*dim+:8]));
  endfunction

  // Decode a table copy into the one-hot picks and the cut energies that the units take
  function automatic logic [`MGW_DM_PICKS_W-1:0] picks(logic [`MGW_DM_TAB_W-1:0] table_bits);
    logic [`MGW_DM_PICKS_W-1:0] value = '0;
    for (int point = 0; point < POINTS; point++) begin
      for (int dim = 0; dim < DIMS; dim++) begin
        int entry = table_bits[point*ENTRY_W+:ENTRY_W];
        value[(point*DIMS+dim)*PICK_W+((entry>>(4*dim))&7)] = 1'b1;
        value[(point*DIMS+dim)*PICK_W+MAGS] = (entry >> (4 * dim + 3)) & 1;
      end
    end
    return value;
  endfunction

  function automatic logic [`MGW_DM_PART_ES_W-1:0] part_energies(
      logic [`MGW_DM_ENERGIES_W-1:0] energies);
    logic [`MGW_DM_PART_ES_W-1:0] value;
    for (int point = 0; point < POINTS; point++)
    value[point*PART_E_W+:PART_E_W] = PART_E_W'(energies[point*ENERGY_W+:ENERGY_W] >> (CUT + 1));
    return value;
  endfunction

  // Load the next table into a model slot and the copy ring
  task automatic load_table(int copy, table_kind_t kind);
    int table_seed = seed * 7919 + segment;
    slot = (slot + 1) % SLOTS;
    case (kind)
      TABLE_PM8QAM: mgw_dm_dpi_format(slot, 0, table_seed);
      TABLE_RING: mgw_dm_dpi_format(slot, 1, table_seed);
      TABLE_ZERO: mgw_dm_dpi_clear(slot);
      default: mgw_dm_dpi_format(slot, 2, table_seed);
    endcase

    // Copy points onto others so that equal metrics are common
    if (kind == TABLE_TIES) begin
      for (int pair = 0; pair < 24; pair++) begin
        int from = $urandom_range(0, POINTS - 1);
        int to = $urandom_range(0, POINTS - 1);
        mgw_dm_dpi_set_point(slot, to, mgw_dm_dpi_get_point(slot, from));
      end
    end
    if (kind == TABLE_ZERO_MAG) begin
      for (int dim = 0; dim < DIMS; dim++) begin
        mgw_dm_dpi_set_mag(slot, dim, $urandom_range(0, MAGS - 1), 0);
      end
      mgw_dm_dpi_set_mag(slot, 0, 0, 0);
    end
    if (kind == TABLE_FULL_MAG) begin
      for (int dim = 0; dim < DIMS; dim++) begin
        for (int index = 0; index < MAGS; index++) begin
          mgw_dm_dpi_set_mag(slot, dim, index, (index < 4) ? 'h3F : $urandom_range(0, 63));
        end
      end
    end

    // Step through every shift, keeping the format's own shift now and then
    if (kind != TABLE_ZERO && $urandom_range(0, 3) != 0) begin
      mgw_dm_dpi_set_shift(slot, shift_turn);
      shift_turn = (shift_turn + 1) % 16;
    end

    for (int dim = 0; dim < DIMS; dim++) begin
      for (int index = 0; index < MAGS; index++) begin
        copy_mag[copy][(dim*MAGS+index)*MAG_W+:MAG_W] = mgw_dm_dpi_get_mag(slot, dim, index);
      end
    end
    for (int label = 0; label < POINTS; label++) begin
      copy_tab[copy][label*ENTRY_W+:ENTRY_W] = mgw_dm_dpi_get_point(slot, label);
      copy_energy[copy][label*ENERGY_W+:ENERGY_W] = mgw_dm_dpi_energy(slot, label);
    end
    copy_shift[copy] = mgw_dm_dpi_get_shift(slot);
    table_count[kind]++;
  endtask

  // Work out one symbol from the table copy, apart from the model
  task automatic reference(int copy, int packed_sym, output int llr[BITS], output int sat_mask,
                           output int label);
    int metric[POINTS];
    int best[BITS][2];
    int best_count[BITS][2];
    int global_min = 0;
    int global_count = 0;
    int shift_value = copy_shift[copy];
    sat_mask = 0;
    label = 0;

    for (int point = 0; point < POINTS; point++) begin
      int entry = copy_tab[copy][point*ENTRY_W+:ENTRY_W];
      int energy_sum = 0;
      int dot = 0;
      for (int dim = 0; dim < DIMS; dim++) begin
        int index = (entry >> (4 * dim)) & 7;
        int a = copy_mag[copy][(dim*MAGS+index)*MAG_W+:MAG_W];
        int y = component(packed_sym, dim);
        int cut = ((y < 0 ? -y : y) * a) >> CUT;
        int signed_cut = (y < 0) ? -cut : cut;
        energy_sum += a * a;
        dot += ((entry >> (4 * dim + 3)) & 1) ? -signed_cut : signed_cut;
      end
      if (energy_sum != copy_energy[copy][point*ENERGY_W+:ENERGY_W]) begin
        $error("tb_dm_sym: model energy %0d of point %0d, expected %0d",
               copy_energy[copy][point*ENERGY_W+:ENERGY_W], point, energy_sum);
        errors++;
      end
      // Keep the metric at the full scale, cut as the units cut it
      metric[point] = ((energy_sum >> (CUT + 1)) - dot) * (1 << (CUT + 1));
      if (point == 0 || metric[point] < global_min) begin
        global_min = metric[point];
        global_count = 1;
        label = point;
      end else if (metric[point] == global_min) begin
        global_count++;
      end
    end
    if (global_count > 1) global_ties++;

    for (int b = 0; b < BITS; b++) begin
      for (int v = 0; v < 2; v++) begin
        best_count[b][v] = 0;
        for (int point = 0; point < POINTS; point++) begin
          if (((point >> b) & 1) != v) continue;
          if (best_count[b][v] == 0 || metric[point] < best[b][v]) begin
            best[b][v] = metric[point];
            best_count[b][v] = 1;
          end else if (metric[point] == best[b][v]) begin
            best_count[b][v]++;
          end
        end
        if (best_count[b][v] > 1) half_ties++;
      end
    end

    // Round |D| halves up by the shift and saturate
    for (int b = 0; b < BITS; b++) begin
      int d = best[b][1] - best[b][0];
      int magnitude = (d < 0) ? -d : d;
      int half = (shift_value == 0) ? 0 : (1 << (shift_value - 1));
      int r = (magnitude + half) >> shift_value;
      if (shift_value > 0 && (magnitude & ((1 << shift_value) - 1)) == half) exact_halves++;
      if (r == LLR_MAX) top_unsaturated++;
      if (r == LLR_MAX + 1) first_saturated++;
      if (r > LLR_MAX) begin
        r = LLR_MAX;
        sat_mask |= 1 << b;
      end
      llr[b] = (d < 0) ? -r : r;
    end
  endtask

  // Draw a symbol of the given kind for the table in the model slot
  function automatic int draw_symbol(sym_kind_t kind, int index);
    int value = 0;
    case (kind)
      SYM_ZERO: value = 0;
      SYM_FULL_SCALE: begin
        for (int dim = 0; dim < DIMS; dim++) value[8*dim+:8] = $urandom_range(0, 1) ? 8'h80 : 8'h7F;
      end
      SYM_EDGE: begin
        value = $urandom;
        for (int dim = 0; dim < DIMS; dim++) begin
          case ($urandom_range(
              0, 3
          ))
            0: value[8*dim+:8] = 8'h80;
            1: value[8*dim+:8] = 8'h7F;
            2: value[8*dim+:8] = 8'h00;
            default: ;
          endcase
        end
      end
      SYM_POINT: value = mgw_dm_dpi_map(slot, $urandom_range(0, POINTS - 1));
      SYM_NOISY:
      value = mgw_dm_dpi_channel(slot, $urandom_range(0, POINTS - 1), $urandom_range(0, 2400), seed,
                                 index);
      SYM_SMALL: begin
        for (int dim = 0; dim < DIMS; dim++)
        value[8*dim+:8] = 8'($signed($urandom_range(0, 6)) - 3);
      end
      default: value = $urandom;
    endcase
    return value;
  endfunction

  // Start a segment with a fresh table: directed kinds first, then mostly random ones
  task automatic start_segment(int index);
    table_kind_t kind;
    int pick;
    segment++;
    if (segment <= TABLE_KINDS) kind = table_kind_t'(segment - 1);
    else begin
      pick = $urandom_range(0, 19);
      kind = (pick < 10) ? TABLE_RANDOM : table_kind_t'(pick % TABLE_KINDS);
    end
    load_table(segment % RING, kind);

    // Mix short segments, down to one symbol, with long ones
    pick = $urandom_range(0, 9);
    segment_left = (pick < 2) ? 1 : (pick < 5) ? $urandom_range(2, 12) : $urandom_range(13, 300);
    if (segment_left == 1) single_segments++;
  endtask

  // Make symbol n, its table and its expected results
  task automatic make_symbol(int index);
    int position = index % RING;
    sym_kind_t kind;
    int model_llr;
    int ref_llr[BITS];
    int ref_sat;
    int ref_label;

    if (segment_left == 0) start_segment(index);
    segment_left--;

    kind = ($urandom_range(0, 3) == 0) ? SYM_RANDOM : sym_kind_t'($urandom_range(0, SYM_KINDS - 1));
    ring_sym[position] = draw_symbol(kind, index);
    ring_copy[position] = segment % RING;
    sym_count[kind]++;
    shift_count[copy_shift[segment%RING]]++;

    // Take the model's results, and hold them against the testbench's own arithmetic
    for (int b = 0; b < BITS; b++)
      ring_llr[position][b] = mgw_dm_dpi_llr(slot, ring_sym[position], b);
    ring_sat[position]   = mgw_dm_dpi_sat(slot, ring_sym[position]);
    ring_label[position] = mgw_dm_dpi_label(slot, ring_sym[position]);

    reference(segment % RING, ring_sym[position], ref_llr, ref_sat, ref_label);
    model_checks++;
    for (int b = 0; b < BITS; b++) begin
      model_llr = ring_llr[position][b];
      if (model_llr != ref_llr[b]) begin
        $error("tb_dm_sym: symbol %0d (%08h) bit %0d: model LLR %0d, testbench %0d", index,
               ring_sym[position], b, model_llr, ref_llr[b]);
        errors++;
      end
      if (ref_llr[b] == LLR_MAX && ref_sat[b]) sat_positive++;
      if (ref_llr[b] == -LLR_MAX && ref_sat[b]) sat_negative++;
      if (ref_llr[b] == 0) zero_llrs++;
      if (ref_llr[b] != 0 && ref_llr[b] > -LLR_MAX && ref_llr[b] < LLR_MAX) mid_llrs++;
    end
    if (ring_sat[position] != ref_sat || ring_label[position] != ref_label) begin
      $error(
          "tb_dm_sym: symbol %0d (%08h): model sat %02h label %0d, testbench sat %02h label %0d",
          index, ring_sym[position], ring_sat[position], ring_label[position], ref_sat, ref_label);
      errors++;
    end
  endtask

  // Drive the symbol at stage 0 and every field from the symbol at its stage
  task automatic drive(int cycle);
    mag = copy_mag[ring_copy[(cycle-MAG_STAGE+RING)%RING]];
    pick = picks(copy_tab[ring_copy[(cycle-TAB_STAGE+RING)%RING]]);
    energy = part_energies(copy_energy[ring_copy[(cycle-TAB_STAGE+RING)%RING]]);
    soft_shift = 4'(copy_shift[ring_copy[(cycle-SOFT_SHIFT_STAGE+RING)%RING]]);
    hard_shift = 4'(copy_shift[ring_copy[(cycle-HARD_SHIFT_STAGE+RING)%RING]]);
    sym = ring_sym[cycle%RING];
  endtask

  // Compare both units with the model once their latency has passed
  task automatic check(int cycle);
    if (cycle >= SOFT_LAT && cycle - SOFT_LAT < symbols) begin
      int index = cycle - SOFT_LAT;
      int position = index % RING;
      soft_checks++;
      if ($isunknown({soft_result, soft_sat})) begin
        $error("tb_dm_sym: soft symbol %0d (%08h): unknown result %h sat %h", index,
               ring_sym[position], soft_result, soft_sat);
        errors++;
      end
      for (int b = 0; b < BITS; b++) begin
        int got = int'($signed(soft_result[b*LLR_W+:LLR_W]));
        if (got != ring_llr[position][b]) begin
          $error("tb_dm_sym: soft symbol %0d (%08h, shift %0d) bit %0d: LLR %0d, expected %0d",
                 index, ring_sym[position], copy_shift[ring_copy[position]], b, got,
                 ring_llr[position][b]);
          errors++;
        end
      end
      if (soft_sat !== 6'(ring_sat[position])) begin
        $error("tb_dm_sym: soft symbol %0d (%08h): sat %02h, expected %02h", index,
               ring_sym[position], soft_sat, ring_sat[position]);
        errors++;
      end
    end
    if (cycle >= HARD_LAT && cycle - HARD_LAT < symbols) begin
      int index = cycle - HARD_LAT;
      int position = index % RING;
      hard_checks++;
      if (hard_result !== 6'(ring_label[position]) || hard_sat !== 6'b0) begin
        $error("tb_dm_sym: hard symbol %0d (%08h): label %0d sat %02h, expected label %0d sat 00",
               index, ring_sym[position], hard_result, hard_sat, ring_label[position]);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = DEFAULT_SYMBOLS;
    $display("tb_dm_sym: seed %0d, %0d symbols, latency %0d soft and %0d hard", seed, symbols,
             SOFT_LAT, HARD_LAT);
    slot = 0;
    segment = 0;
    segment_left = 0;
    shift_turn = 0;
    edges = 0;

    // Make the first symbol, whose table also stands in for the stages before it
    make_symbol(0);
    for (int position = 1; position < RING; position++) ring_copy[position] = ring_copy[0];
    drive(0);

    // Run one symbol an edge, then drain the pipeline with zero symbols
    for (int cycle = 1; cycle < symbols + SOFT_LAT; cycle++) begin
      @(posedge clk);
      edges++;
      @(negedge clk);
      check(cycle);
      if (cycle < symbols) make_symbol(cycle);
      else begin
        ring_sym[cycle%RING]  = 0;
        ring_copy[cycle%RING] = segment % RING;
      end
      drive(cycle);
      if (cycle % 10000 == 0) begin
        $display("tb_dm_sym: %0d symbols sent, %0d soft and %0d hard results checked, %0d errors",
                 cycle, soft_checks, hard_checks, errors);
      end
    end

    $display("tb_dm_sym: %0d segments, %0d of them one symbol long", segment, single_segments);
    $display("tb_dm_sym: tables by kind %s", list(table_count));
    $display("tb_dm_sym: symbols by kind %s", list(sym_count));
    $display("tb_dm_sym: symbols by shift %s", list(shift_count));
    $display(
        "tb_dm_sym: %0d saturated positive, %0d saturated negative, %0d zero and %0d other LLRs",
        sat_positive, sat_negative, zero_llrs, mid_llrs);
    $display("tb_dm_sym: %0d exact halves, %0d rounded to 31, %0d rounded to 32", exact_halves,
             top_unsaturated, first_saturated);
    $display("tb_dm_sym: %0d global ties, %0d ties within a half", global_ties, half_ties);
    $display("tb_dm_sym: %0d soft, %0d hard and %0d model checks, %0d errors", soft_checks,
             hard_checks, model_checks, errors);

    // Refuse a run that missed a directed case
    foreach (table_count[kind]) begin
      if (table_count[kind] == 0) begin
        $error("tb_dm_sym: no table of kind %0d", kind);
        errors++;
      end
    end
    foreach (sym_count[kind]) begin
      if (sym_count[kind] == 0) begin
        $error("tb_dm_sym: no symbol of kind %0d", kind);
        errors++;
      end
    end
    foreach (shift_count[value]) begin
      if (shift_count[value] == 0) begin
        $error("tb_dm_sym: no symbol with shift %0d", value);
        errors++;
      end
    end
    if (sat_positive == 0 || sat_negative == 0 || mid_llrs == 0 || exact_halves == 0
        || top_unsaturated == 0 || first_saturated == 0 || global_ties == 0 || half_ties == 0
        || single_segments == 0) begin
      $error("tb_dm_sym: a directed case was not reached");
      errors++;
    end

    if (errors == 0 && soft_checks > 0 && hard_checks > 0) $display("PASS tb_dm_sym");
    else $fatal(1, "tb_dm_sym: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
