// Bounded-distance decoder testbench
`include "mgw_defs.vh"

module tb_bdd;

  localparam int LAT = `MGW_BDD_LAT;
  localparam int N = `MGW_N;
  localparam int SYM_W = `MGW_POS_W;
  localparam int GAP_PERCENT = 25;
  localparam int RESET_CYCLES = 3;
  localparam int PROGRESS_STEP = 1000;

  typedef struct {
    logic [N-1:0]     y;
    logic [SYM_W-1:0] lr;
    int               a_ok;
    int               a_count;
    int               a_pos[2];
    int               b_ok;
    int               b_count;
    int               b_pos[2];
    int               line;
  } vector_t;

  typedef struct {
    int index;
    longint cycle;
  } issue_t;

  logic                clk;
  logic                rst_n;
  logic                in_valid;
  logic    [    N-1:0] in_y;
  logic    [SYM_W-1:0] in_lr;

  logic                out_valid;
  logic                a_ok;
  logic                a_flip0_en;
  logic    [SYM_W-1:0] a_flip0_pos;
  logic                a_flip1_en;
  logic    [SYM_W-1:0] a_flip1_pos;
  logic                b_ok;
  logic                b_flip0_en;
  logic    [SYM_W-1:0] b_flip0_pos;
  logic                b_flip1_en;
  logic    [SYM_W-1:0] b_flip1_pos;

  logic                hard_valid;
  logic                hard_a_ok;
  logic                hard_a_flip0_en;
  logic    [SYM_W-1:0] hard_a_flip0_pos;
  logic                hard_a_flip1_en;
  logic    [SYM_W-1:0] hard_a_flip1_pos;
  logic                hard_b_ok;
  logic                hard_b_flip0_en;
  logic    [SYM_W-1:0] hard_b_flip0_pos;
  logic                hard_b_flip1_en;
  logic    [SYM_W-1:0] hard_b_flip1_pos;

  vector_t             vectors          [$];
  issue_t              pending          [$];
  logic    [SYM_W-1:0] lr_line          [2];
  longint              cycle;
  int                  checked;
  int                  gaps;
  bit                  compare;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  mgw_bdd #(
      .HARD(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_y       (in_y),
      .in_lr      (in_lr),
      .out_valid  (out_valid),
      .a_ok       (a_ok),
      .a_flip0_en (a_flip0_en),
      .a_flip0_pos(a_flip0_pos),
      .a_flip1_en (a_flip1_en),
      .a_flip1_pos(a_flip1_pos),
      .b_ok       (b_ok),
      .b_flip0_en (b_flip0_en),
      .b_flip0_pos(b_flip0_pos),
      .b_flip1_en (b_flip1_en),
      .b_flip1_pos(b_flip1_pos)
  );

  mgw_bdd #(
      .HARD(1)
  ) u_dut_hard (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_y       (in_y),
      .in_lr      (in_lr),
      .out_valid  (hard_valid),
      .a_ok       (hard_a_ok),
      .a_flip0_en (hard_a_flip0_en),
      .a_flip0_pos(hard_a_flip0_pos),
      .a_flip1_en (hard_a_flip1_en),
      .a_flip1_pos(hard_a_flip1_pos),
      .b_ok       (hard_b_ok),
      .b_flip0_en (hard_b_flip0_en),
      .b_flip0_pos(hard_b_flip0_pos),
      .b_flip1_en (hard_b_flip1_en),
      .b_flip1_pos(hard_b_flip1_pos)
  );

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
  endtask

  // Read the vector file
  task automatic load_vectors(string path);
    int fd;
    int line_no = 0;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_bdd: cannot open %s", path);
    while ($fgets(
        text, fd
    ) > 0) begin
      vector_t vec;
      int fields;
      line_no++;
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(
          text,
          "%h %h %d %d %d %d %d %d %d %d",
          vec.y,
          vec.lr,
          vec.a_ok,
          vec.a_count,
          vec.a_pos[0],
          vec.a_pos[1],
          vec.b_ok,
          vec.b_count,
          vec.b_pos[0],
          vec.b_pos[1]
      );
      if (fields != 10) $fatal(1, "tb_bdd: %s line %0d is malformed", path, line_no);
      vec.line = line_no;
      vectors.push_back(vec);
    end
    $fclose(fd);
    $display("tb_bdd: loaded %0d vectors from %s", vectors.size(), path);
  endtask

  // Compare one attempt as a set of flipped positions
  function automatic string attempt_error(string name, logic ok, logic en0, logic [SYM_W-1:0] pos0,
                                          logic en1, logic [SYM_W-1:0] pos1, int exp_ok,
                                          int exp_count, int exp_pos0, int exp_pos1);
    int got[$];
    if (en0) got.push_back(int'(pos0));
    if (en1) got.push_back(int'(pos1));
    got.sort();
    if (int'(ok) != exp_ok || got.size() != exp_count ||
        (exp_count > 0 && got[0] != exp_pos0) || (exp_count > 1 && got[1] != exp_pos1))
      return $sformatf(
          "%s got ok=%0d flips=%p, expected ok=%0d flips(%0d)=%0d,%0d",
          name,
          ok,
          got,
          exp_ok,
          exp_count,
          exp_pos0,
          exp_pos1
      );
    return "";
  endfunction

  // Check the outputs of this cycle
  task automatic check_outputs();
    issue_t  issue;
    vector_t vec;
    string   msg;
    if (hard_valid !== out_valid) $fatal(1, "tb_bdd: hard build valid differs at cycle %0d", cycle);
    // Leave every result check to the bound checker when comparisons are off
    if (!out_valid || !compare) return;
    if (pending.size() == 0) $fatal(1, "tb_bdd: unexpected output at cycle %0d", cycle);
    issue = pending.pop_front();
    vec   = vectors[issue.index];
    if (cycle != issue.cycle + longint'(LAT))
      $fatal(
          1, "tb_bdd: vector at line %0d came out after %0d cycles", vec.line, cycle - issue.cycle
      );
    msg = attempt_error(
        "A",
        a_ok,
        a_flip0_en,
        a_flip0_pos,
        a_flip1_en,
        a_flip1_pos,
        vec.a_ok,
        vec.a_count,
        vec.a_pos[0],
        vec.a_pos[1]
    );
    if (msg == "")
      msg = attempt_error(
          "B",
          b_ok,
          b_flip0_en,
          b_flip0_pos,
          b_flip1_en,
          b_flip1_pos,
          vec.b_ok,
          vec.b_count,
          vec.b_pos[0],
          vec.b_pos[1]
      );
    if (msg == "")
      msg = attempt_error(
          "hard A",
          hard_a_ok,
          hard_a_flip0_en,
          hard_a_flip0_pos,
          hard_a_flip1_en,
          hard_a_flip1_pos,
          vec.a_ok,
          vec.a_count,
          vec.a_pos[0],
          vec.a_pos[1]
      );
    if (msg == "" && {hard_b_ok, hard_b_flip0_en, hard_b_flip0_pos, hard_b_flip1_en,
                      hard_b_flip1_pos} != '0)
      msg = "hard build drives attempt B";
    if (msg != "") $fatal(1, "tb_bdd: vector at line %0d (b=%0d): %s", vec.line, vec.lr, msg);
    checked++;
    if (checked % PROGRESS_STEP == 0) $display("tb_bdd: %0d vectors checked", checked);
  endtask

  // Present a vector or an idle cycle with random data
  task automatic drive(bit send, int index);
    logic [SYM_W-1:0] lr;
    in_lr      = lr_line[1];
    lr_line[1] = lr_line[0];
    in_valid   = send;
    if (send) begin
      in_y = vectors[index].y;
      lr   = vectors[index].lr;
      pending.push_back('{index: index, cycle: cycle});
    end else begin
      for (int w = 0; w < N / 32; w++) in_y[w*32+:32] = $urandom();
      lr = SYM_W'($urandom());
    end
    lr_line[0] = lr;
  endtask

  initial begin
    string path;
    int    next;
    int    reset_at;
    bit    reset_done;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/tests/cases/bdd_vectors.txt";
    compare = !$test$plusargs("NO_COMPARE");
    load_vectors(path);
    reset_at   = vectors.size() / 2;
    reset_done = 1'b0;
    next       = 0;
    cycle      = 0;
    checked    = 0;
    gaps       = 0;
    rst_n      = 1'b0;
    in_valid   = 1'b0;
    in_y       = '0;
    in_lr      = '0;

    // Hold reset with valid inputs
    lr_line    = '{default: '0};
    repeat (RESET_CYCLES) begin
      next_cycle();
      drive(1'b1, 0);
      pending.delete();
    end
    next_cycle();
    rst_n = 1'b1;
    drive(1'b0, 0);
    $display("tb_bdd: reset released, streaming with %0d%% gaps", GAP_PERCENT);

    // Stream every vector
    while (next < vectors.size()) begin
      next_cycle();
      check_outputs();
      if (next == reset_at && !reset_done) begin
        $display("tb_bdd: reset with %0d vectors in flight", pending.size());
        rst_n = 1'b0;
        reset_done = 1'b1;
        drive(1'b1, next);
        // Send the discarded vectors again after the reset
        next = pending[0].index;
        pending.delete();
      end else if (!rst_n) begin
        rst_n = 1'b1;
        drive(1'b0, 0);
      end else if ($urandom_range(99) < GAP_PERCENT) begin
        gaps++;
        drive(1'b0, 0);
      end else begin
        drive(1'b1, next);
        next++;
      end
    end

    // Drain the pipeline
    repeat (LAT + 2) begin
      next_cycle();
      check_outputs();
      drive(1'b0, 0);
    end
    if (!compare) begin
      $display("tb_bdd: comparisons off, results checked by assertions only");
      $finish;
    end
    if (pending.size() != 0) $fatal(1, "tb_bdd: %0d vectors never came out", pending.size());
    $display("tb_bdd: %0d vectors checked, %0d idle cycles", checked, gaps);
    $display("PASS tb_bdd");
    $finish;
  end

endmodule
